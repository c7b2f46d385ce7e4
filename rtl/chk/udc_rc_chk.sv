// Checker of the rate controller: timing contracts, QP range and the buffer bounds.
// The disable clauses read the reset synchronously while the design resets asynchronously.
/* verilator lint_off SYNCASYNCNET */
module udc_rc_chk
  import udc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input udc_cfg_sets_t              cfg_sets,
    input logic                       pred_rc_qp_req_valid,
    input udc_gtag_t                  pred_rc_qp_req_tag,
    input logic                       rc_pred_qp_valid,
    input logic          [   QpW-1:0] rc_pred_qp,
    input logic                       pred_rc_size_valid,
    input logic          [ SizeW-1:0] pred_rc_size,
    input udc_gtag_t                  pred_rc_size_tag,
    input logic                       rc_ec_stuff_valid,
    input logic          [StuffW-1:0] rc_ec_stuff,
    input logic                       rc_stat_overflow,
    input logic          [GroupW-1:0] cur_group,
    input logic signed   [   RcW-1:0] c_next,
    input logic signed   [   RcW-1:0] size_rate_sum,
    input logic signed   [   RcW-1:0] size_room,
    input logic signed   [   RcW-1:0] size_removal
);

  localparam int unsigned CountW = 16;
  localparam int unsigned TagDepth = 8;
  localparam int unsigned TagPtrW = $clog2(TagDepth);
  localparam int unsigned StableW = 2;
  // A set appears in the cycle after its write, and stable_q reads 0 in the cycle after that.
  localparam int unsigned SettleCount = CfgSettleCycles - 2;
  localparam int unsigned MinRemovalDelay = 2;  // the lag sequence restarts on the slice set
  localparam int unsigned MaxOpen = 2;  // groups n - 2 and n - 1 at the request of group n
  localparam int unsigned RingDepth = 4;
  localparam int unsigned ByteShift = 3;
  localparam int unsigned SingleCol = 1;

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

  // SHADOW STATE
  logic          [  CountW-1:0]              req_count_q;
  logic          [  CountW-1:0]              size_count_q;
  logic          [  CountW-1:0]              req_count_prev_q;
  logic          [  CountW-1:0]              open_now;  // requested groups without a size
  logic          [  CountW-1:0]              open_before;  // the same against last cycle's requests
  logic                                      started_q;
  logic                                      slice_set_q;
  logic          [   LineW-1:0]              last_line_q;
  logic          [  GroupW-1:0]              last_group_q;
  logic                                      last_line_last_q;
  udc_gtag_t     [TagDepth-1:0]              tags_q;
  logic          [         1:0][StableW-1:0] stable_q;
  udc_cfg_sets_t                             cfg_prev_q;
  logic          [     QpW-1:0]              qp_max_q1;
  logic          [     QpW-1:0]              qp_max_q2;
  logic          [  RateQW-1:0]              stuff_limit_q;
  logic                                      in_order;
  /* verilator lint_off UNUSEDSIGNAL */
  udc_cfg_t                                  size_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed   [     RcW-1:0]              line_budget;
  logic signed   [     RcW-1:0]              slice_budget;
  logic signed   [     RcW-1:0]              size_cap;
  logic signed   [     RcW-1:0]              fill_q;  // C(n - 1) of the last size
  logic signed   [     RcW-1:0]              fill_plain;  // C(n - 1) + S(n)

  // The counters wrap, so only their differences are compared.
  assign open_now = req_count_q - size_count_q;
  assign open_before = req_count_prev_q - size_count_q;
  assign in_order = (pred_rc_qp_req_tag.line == last_line_q &&
                     pred_rc_qp_req_tag.group == last_group_q + GroupW'(1)) ||
      (pred_rc_qp_req_tag.line_first && last_line_last_q &&
       pred_rc_qp_req_tag.line == last_line_q + LineW'(1));

  assign size_cap = (size_rate_sum <= size_room) ? size_rate_sum : size_room;
  assign fill_plain = (pred_rc_size_tag.slice_first ? '0 : fill_q) + RcW'(pred_rc_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (pred_rc_size_valid) begin
      fill_q <= c_next;
    end
  end

  // Line and slice budgets of the group in the size stage
  assign size_cfg = cfg_sets[pred_rc_size_tag.set_id];
  assign line_budget = ((RcW'(pred_rc_size_tag.line) + RcW'(1)) * RcW'(size_cfg.chunk_size) <<
                        ByteShift) - RcW'(size_cfg.mux_reserve);
  assign slice_budget = RcW'(size_cfg.slice_bits) - RcW'(size_cfg.mux_reserve);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_count_q      <= '0;
      req_count_prev_q <= '0;
      size_count_q     <= '0;
      started_q        <= 1'b0;
      slice_set_q      <= 1'b0;
      last_line_q      <= '0;
      last_group_q     <= '0;
      last_line_last_q <= 1'b0;
      tags_q           <= '0;
    end else begin
      req_count_prev_q <= req_count_q;
      if (pred_rc_qp_req_valid) begin
        req_count_q <= req_count_q + CountW'(1);
        started_q <= 1'b1;
        last_line_q <= pred_rc_qp_req_tag.line;
        last_group_q <= pred_rc_qp_req_tag.group;
        last_line_last_q <= pred_rc_qp_req_tag.line_last;
        tags_q[req_count_q[TagPtrW-1:0]] <= pred_rc_qp_req_tag;
        if (pred_rc_qp_req_tag.slice_first) begin
          slice_set_q <= pred_rc_qp_req_tag.set_id;
        end
      end
      if (pred_rc_size_valid) begin
        size_count_q <= size_count_q + CountW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_prev_q <= '0;
    end else begin
      cfg_prev_q <= cfg_sets;
    end
  end

  for (genvar set = 0; set < 2; set++) begin : gen_stable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stable_q[set] <= '0;
      end else if (cfg_sets[set] != cfg_prev_q[set]) begin
        stable_q[set] <= '0;
      end else if (stable_q[set] != '1) begin
        stable_q[set] <= stable_q[set] + StableW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_max_q1     <= '0;
      qp_max_q2     <= '0;
      stuff_limit_q <= '0;
    end else begin
      qp_max_q1     <= cfg_sets[pred_rc_qp_req_tag.set_id].qp_max;
      qp_max_q2     <= qp_max_q1;
      stuff_limit_q <= cfg_sets[pred_rc_size_tag.set_id].rate_q + RateQW'(1);
    end
  end

  // REQUEST CONTRACT
  first_request_starts_slice_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && !started_q |-> pred_rc_qp_req_tag.slice_first)
  else $error("first request after reset is not the first group of a slice");

  request_order_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && started_q && !pred_rc_qp_req_tag.slice_first |-> in_order)
  else $error("QP requests out of group order");

  request_set_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && !pred_rc_qp_req_tag.slice_first |->
      pred_rc_qp_req_tag.set_id == slice_set_q)
  else $error("set changed inside a slice");

  request_after_first_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && pred_rc_qp_req_tag.slice_first |=> !pred_rc_qp_req_valid)
  else $error("request in the cycle after the first group of a slice");

  request_set_settled_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid |-> cfg_sets[pred_rc_qp_req_tag.set_id] ==
      cfg_prev_q[pred_rc_qp_req_tag.set_id] &&
      stable_q[pred_rc_qp_req_tag.set_id] >= StableW'(SettleCount))
  else $error("set written less than %0d cycles before a request", CfgSettleCycles);

  removal_delay_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && pred_rc_qp_req_tag.slice_first |->
      cfg_sets[pred_rc_qp_req_tag.set_id].removal_delay >= DelayW'(MinRemovalDelay))
  else $error("removal delay K below %0d", MinRemovalDelay);

  // The rule holds across slice boundaries too, which bounds the groups in flight to three.
  size_before_request_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid |-> open_now <= CountW'(MaxOpen))
  else $error("size of group n - 3 missing at the request of group n");

  // SIZE CONTRACT
  size_after_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid |-> open_before != '0 && open_before < CountW'(TagDepth))
  else $error("size before its QP request was two cycles old");

  size_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid |-> pred_rc_size_tag == tags_q[size_count_q[TagPtrW-1:0]])
  else $error("size tag does not match the requested group");

  ring_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid |-> open_now < CountW'(RingDepth))
  else $error("more than four groups between QP request and size");

  // ANSWERS
  qp_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid |-> ##RcQpLatency rc_pred_qp_valid)
  else $error("QP answer late");

  qp_unrequested_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_pred_qp_valid |-> $past(
      pred_rc_qp_req_valid, RcQpLatency
  ))
  else $error("QP answer without a request");

  qp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_pred_qp_valid |-> rc_pred_qp <= qp_max_q2)
  else $error("QP above QPmax");

  stuff_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid |-> ##RcStuffLatency rc_ec_stuff_valid)
  else $error("stuffing count late");

  stuff_unrequested_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_ec_stuff_valid |-> $past(
      pred_rc_size_valid, RcStuffLatency
  ))
  else $error("stuffing count without a size");

  stuff_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      rc_ec_stuff_valid |-> RateQW'(rc_ec_stuff) <= stuff_limit_q)
  else $error("stuffing above the group rate");

  // BUFFER BOUNDS
  rate_position_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && !pred_rc_qp_req_tag.slice_first |->
      cur_group == pred_rc_qp_req_tag.group)
  else $error("rate sequence out of step with the groups");

  cap_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) pred_rc_size_valid |-> c_next <= size_cap)
  else $error("C(n) %0d above cap(n) %0d", c_next, size_cap);

  removal_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid |-> c_next >= size_removal)
  else $error("C(n) below R(n - K)");

  line_budget_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid && pred_rc_size_tag.line_last && size_cfg.slice_cols > 3'(SingleCol) |->
      c_next <= line_budget)
  else $error("C(n) %0d above (l + 1) x B - X = %0d at a line end", c_next, line_budget);

  slice_budget_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid && pred_rc_size_tag.slice_last |-> c_next <= slice_budget)
  else $error("C(n) %0d above SB - X = %0d at the end of the slice", c_next, slice_budget);

  // Stuffing adds exactly what lifts C(n) to R(n - K), and nothing to a group already above it.
  stuff_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_size_valid |-> c_next == ((fill_plain >= size_removal) ? fill_plain : size_removal))
  else $error("C(n) %0d is not max(C(n - 1) + S(n), R(n - K))", c_next);

  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !rc_stat_overflow)
  else $error("virtual buffer overflow");

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !$isunknown(
      {rc_pred_qp_valid, rc_ec_stuff_valid, rc_stat_overflow}
  ))
  else $error("rate controller valid unknown");

  // COVERAGE
  stuffing_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_ec_stuff_valid && rc_ec_stuff != '0);

  tight_size_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid && open_now == CountW'(MaxOpen) && $past(
      pred_rc_size_valid
  ));

  back_to_back_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) pred_rc_qp_req_valid && $past(
      pred_rc_qp_req_valid
  ));

  qp_max_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_pred_qp_valid && rc_pred_qp == qp_max_q2);

endmodule

bind udc_rc udc_rc_chk u_rc_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_sets            (cfg_sets),
    .pred_rc_qp_req_valid(pred_rc_qp_req_valid),
    .pred_rc_qp_req_tag  (pred_rc_qp_req_tag),
    .rc_pred_qp_valid    (rc_pred_qp_valid),
    .rc_pred_qp          (rc_pred_qp),
    .pred_rc_size_valid  (pred_rc_size_valid),
    .pred_rc_size        (pred_rc_size),
    .pred_rc_size_tag    (pred_rc_size_tag),
    .rc_ec_stuff_valid   (rc_ec_stuff_valid),
    .rc_ec_stuff         (rc_ec_stuff),
    .rc_stat_overflow    (rc_stat_overflow),
    .cur_group           (cur_group),
    .c_next              (c_next),
    .size_rate_sum       (size_record_q.rate_sum),
    .size_room           (size_record_q.room),
    .size_removal        (size_record_q.removal)
);
