// Behavioural model of a fakeregfile macro, one read and one write port, for gate-level simulation.
module udc_gates_regfile #(
    parameter  int Depth     = 64,
    parameter  int Width     = 64,
    localparam int AddrWidth = $clog2(Depth)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] memory[Depth];

  // WRITE PORT
  // An unknown enable or address makes every word unknown.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^{wen_in, waddr_in} === 1'bx) begin
        for (int index = 0; index < Depth; index++) begin
          memory[index] <= 'x;
        end
      end else begin
        memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

  // READ PORT
  // A read and a write of one address in one cycle return the old word, as
  // the wrapper's flop model does. The read data holds while not enabled.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      rdata_out <= ^{ren_in, raddr_in} === 1'bx ? 'x : memory[raddr_in];
    end
  end

endmodule
