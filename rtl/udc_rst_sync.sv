// Reset synchronizer: asserts asynchronously, releases on the clock.
module udc_rst_sync #(
    parameter int Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [Stages-1:0] rst_sync_q;

  // The chain shifts on every clock, so it has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_q <= '0;
    end else begin
      rst_sync_q <= Stages'({rst_sync_q, 1'b1});
    end
  end

  assign rst_sync_n = rst_sync_q[Stages-1];

endmodule
