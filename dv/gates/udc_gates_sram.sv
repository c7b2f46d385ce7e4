// Behavioural model of a single-port fakeram7 macro for gate-level simulation.
module udc_gates_sram #(
    parameter  int Depth     = 64,
    parameter  int Width     = 32,
    localparam int AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] memory[Depth];

  // A read returns the old word, also on a write. The read data holds while the
  // macro is not enabled. An unknown enable or address makes the read data
  // unknown and, where a write may happen, every word.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (^{ce_in, we_in, addr_in} === 1'bx) begin
        rd_out <= 'x;
        if (we_in !== 1'b0) begin
          for (int index = 0; index < Depth; index++) begin
            memory[index] <= 'x;
          end
        end
      end else begin
        if (we_in) begin
          memory[addr_in] <= wd_in;
        end
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
