// Single-port RAM with a registered read port.
module udc_ram_sp #(
    parameter  int Depth     = 64,
    parameter  int Width     = 32,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // rdata is valid in the cycle after a read and must not be used later,
  // because a macro may change it on a write.

`ifdef UDC_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacro = MacroBuild && ((Depth * Width) > udc_ram_pkg::FlopMaxBits);

  logic read_en;

  assign read_en = en && !we;

  if (!UseMacro) begin : gen_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

`ifdef UDC_ASAP7_MACROS
  if (UseMacro) begin : gen_macro
    localparam int Macro = udc_ram_pkg::udc_cheapest_sp_macro(Depth, Width);
    localparam int TileDepth = udc_ram_pkg::SpMacroDepth[Macro];
    localparam int TileWidth = udc_ram_pkg::SpMacroWidth[Macro];
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PadWidth = Columns * TileWidth;

    logic [TileAddrWidth+RowWidth-1:0]               addr_wide;
    logic [         TileAddrWidth-1:0]               tile_addr;
    logic [              RowWidth-1:0]               row_sel;
    logic [              RowWidth-1:0]               row_sel_q;
    logic [              PadWidth-1:0]               wdata_pad;
    logic [                  Rows-1:0][PadWidth-1:0] rdata_rows;
    logic [              PadWidth-1:0]               rdata_pad;

    // ADDRESS SPLIT
    assign addr_wide = (TileAddrWidth + RowWidth)'(addr);
    assign tile_addr = addr_wide[TileAddrWidth-1:0];
    assign row_sel   = addr_wide[TileAddrWidth+:RowWidth];
    assign wdata_pad = PadWidth'(wdata);

    always_ff @(posedge clk) begin
      if (read_en) begin
        row_sel_q <= row_sel;
      end
    end

    // TILES
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic tile_ce;

      assign tile_ce = en && (row_sel == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[column*TileWidth+:TileWidth];
        assign rdata_rows[row][column*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // READ MUX
    assign rdata_pad = rdata_rows[row_sel_q];
    assign rdata = rdata_pad[Width-1:0];

    if (PadWidth > Width) begin : gen_pad
      logic [PadWidth-Width-1:0] unused_rdata_pad;

      assign unused_rdata_pad = rdata_pad[PadWidth-1:Width];
    end
  end
`endif

endmodule
