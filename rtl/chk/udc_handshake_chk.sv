// Valid/ready handshake rules for one interface.
module udc_handshake_chk #(
    parameter int Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] data
);

  // RESET SEEN
  // Flops start random, so no property is evaluated before the first reset. The initial
  // value serves simulation only, and nothing in the design relies on it.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  logic stall;

  assign stall = valid && !ready;

  // HANDSHAKE RULES
  valid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) stall |=> valid)
  else $error("valid dropped before ready");

  data_held_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) stall |=> $stable(data))
  else $error("data changed while valid waited for ready");

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !$isunknown(valid))
  else $error("valid is unknown out of reset");

  // COVERAGE
  transfer_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) valid && ready);

  stall_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) stall);

endmodule
