// RAM with one read port and one write port on the same clock.
module udc_ram_1r1w #(
    parameter  int Depth     = 64,
    parameter  int Width     = 32,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata
);

  // A read and a write to the same address in one cycle return the old data
  // (read-before-write). rdata is valid in the cycle after a read.

`ifdef UDC_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacro = MacroBuild && ((Depth * Width) > udc_ram_pkg::FlopMaxBits);

  if (!UseMacro) begin : gen_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;
  end

`ifdef UDC_ASAP7_MACROS
  if (UseMacro) begin : gen_macro
    localparam int Macro = udc_ram_pkg::udc_cheapest_regfile_macro(Depth, Width);
    localparam int TileDepth = udc_ram_pkg::RegfileMacroDepth[Macro];
    localparam int TileWidth = udc_ram_pkg::RegfileMacroWidth[Macro];
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PadWidth = Columns * TileWidth;

    logic [TileAddrWidth+RowWidth-1:0]               raddr_wide;
    logic [TileAddrWidth+RowWidth-1:0]               waddr_wide;
    logic [         TileAddrWidth-1:0]               tile_raddr;
    logic [         TileAddrWidth-1:0]               tile_waddr;
    logic [              RowWidth-1:0]               read_row;
    logic [              RowWidth-1:0]               read_row_q;
    logic [              RowWidth-1:0]               write_row;
    logic [              PadWidth-1:0]               wdata_pad;
    logic [                  Rows-1:0][PadWidth-1:0] rdata_rows;
    logic [              PadWidth-1:0]               rdata_pad;

    // ADDRESS SPLIT
    assign raddr_wide = (TileAddrWidth + RowWidth)'(raddr);
    assign waddr_wide = (TileAddrWidth + RowWidth)'(waddr);
    assign tile_raddr = raddr_wide[TileAddrWidth-1:0];
    assign tile_waddr = waddr_wide[TileAddrWidth-1:0];
    assign read_row   = raddr_wide[TileAddrWidth+:RowWidth];
    assign write_row  = waddr_wide[TileAddrWidth+:RowWidth];
    assign wdata_pad  = PadWidth'(wdata);

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    // TILES
    // The register file macros are taken to be read-before-write like the
    // flop model. The platform gives them timing views only.
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic tile_re;
      logic tile_we;

      assign tile_re = re && (read_row == RowWidth'(row));
      assign tile_we = we && (write_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[column*TileWidth+:TileWidth];
        assign rdata_rows[row][column*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          2: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // READ MUX
    assign rdata_pad = rdata_rows[read_row_q];
    assign rdata = rdata_pad[Width-1:0];

    if (PadWidth > Width) begin : gen_pad
      logic [PadWidth-Width-1:0] unused_rdata_pad;

      assign unused_rdata_pad = rdata_pad[PadWidth-1:Width];
    end
  end
`endif

endmodule
