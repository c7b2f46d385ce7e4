// Reset synchronizer: asserts asynchronously, releases on the clock.
module udc_rst_sync #(
    parameter int Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic rst_sync_run
);

  logic [Stages-1:0] rst_sync_q;
  logic              run_q;

  // The chain shifts on every clock, so it has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_q <= '0;
    end else begin
      rst_sync_q <= Stages'({rst_sync_q, 1'b1});
    end
  end

  // A copy of the last stage feeds logic, so that no data pin hangs on the
  // unbuffered reset tree before placement. It is set once rather than
  // shifted, because synthesis merges two flops with the same input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (rst_sync_q[Stages-2]) begin
      run_q <= 1'b1;
    end
  end

  assign rst_sync_n   = rst_sync_q[Stages-1];
  assign rst_sync_run = run_q;

endmodule
