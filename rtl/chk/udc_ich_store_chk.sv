// Bound checker of udc_ich_store: pending queue and history shape.
module udc_ich_store_chk
  import udc_pkg::*;
#(
    localparam int unsigned PendingDepth  = HistoryLag - 1,
    localparam int unsigned PendingCountW = $clog2(PendingDepth + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            match_store_apply_d,
    input udc_pixel_t [HistoryEntries-1:0] history_colour_q,
    input logic       [HistoryEntries-1:0] history_valid_q,
    input logic       [ PendingCountW-1:0] pending_count_q,
    input logic                            push,
    input logic                            flush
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

  // PENDING QUEUE
  pending_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    push && !flush && !match_store_apply_d |-> pending_count_q < PendingCountW'(PendingDepth))
  else $error("reconstruction pushed into a full pending queue");

  pending_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    match_store_apply_d |-> pending_count_q != '0)
  else $error("history update applied with no reconstruction pending");

  flush_apply_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(flush && match_store_apply_d))
  else $error("slice change of the update stream while an update is applied");

  // HISTORY SHAPE
  // Valid entries form a prefix and never repeat a colour.
  logic history_prefix;
  logic history_distinct;

  always_comb begin
    history_prefix   = 1'b1;
    history_distinct = 1'b1;
    for (int e = 1; e < HistoryEntries; e++) begin
      if (history_valid_q[e] && !history_valid_q[e-1]) begin
        history_prefix = 1'b0;
      end
      for (int f = 0; f < e; f++) begin
        if (history_valid_q[e] && history_colour_q[e] == history_colour_q[f]) begin
          history_distinct = 1'b0;
        end
      end
    end
  end

  history_prefix_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) history_prefix)
  else $error("history has an invalid entry ahead of a valid one");

  history_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) history_distinct)
  else $error("history holds one colour twice");

  // COVERAGE
  full_pending_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pending_count_q == PendingCountW'(PendingDepth));

  full_history_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) &history_valid_q);

endmodule

bind udc_ich_store udc_ich_store_chk u_store_chk (.*);
