// Checker of the rate controller: timing contracts, QP range and the buffer bounds.
// The disable clauses read the reset synchronously while the design resets asynchronously.
/* verilator lint_off SYNCASYNCNET */
module udc_rc_chk
  import udc_pkg::*;
  import udc_rc_pkg::SetLoadCycles;
#(
    parameter int unsigned HeadBitsW = 16,
    parameter int unsigned RecordW   = 3 * RcW + 2 * HeadBitsW,
    parameter int unsigned ResultW   = NumThresholds + 2 * HeadBitsW
) (
    input logic clk,
    input logic rst_n,
    input udc_cfg_sets_t cfg_sets,
    input logic [1:0] cfg_sets_load,
    input logic pred_rc_qp_req_valid,
    input udc_gtag_t pred_rc_qp_req_tag,
    input logic rc_pred_qp_valid,
    input logic [QpW-1:0] rc_pred_qp,
    input logic pred_rc_size_valid,
    input logic [SizeW-1:0] pred_rc_size,
    input udc_gtag_t pred_rc_size_tag,
    input logic rc_ec_stuff_valid,
    input logic [StuffW-1:0] rc_ec_stuff,
    input logic rc_stat_overflow,
    input logic [GroupW-1:0] cur_group,
    input logic signed [RcW-1:0] c_next,
    input logic signed [RcW-1:0] size_rate_sum,
    input logic signed [RcW-1:0] size_room,
    input logic signed [RcW-1:0] size_removal,
    // State tied to the groups by the invariants
    input logic q1_valid,
    input logic [1:0] size_ptr,
    input logic signed [RcW-1:0] c_fill,
    input logic [RecordW-1:0] size_record,
    input logic [3:0][RecordW-1:0] records,
    input logic [3:0][ResultW-1:0] results,
    input logic signed [RcW-1:0] q1_room,
    input logic signed [RcW-1:0] q1_rate_sum,
    input logic signed [RcW-1:0] q1_removal,
    input logic [5:0][HeadBitsW-1:0] q1_heads,  // rate and room: 1, 2, c
    input logic [6:0] smax_last,
    input logic [6:0] smax_prev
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
  localparam int unsigned HistoryDepth = 8;  // groups the invariants look back on
  localparam int unsigned HistoryPtrW = $clog2(HistoryDepth);
  localparam int unsigned SliceCountW = SliceGroupW + 1;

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

  // Load strobes of the last SetLoadCycles cycles, this one included
  logic [1:0][SetLoadCycles-1:0] load_recent;
  logic [1:0][SetLoadCycles-1:1] load_recent_q;

  for (genvar set = 0; set < 2; set++) begin : gen_load_recent
    assign load_recent[set] = {load_recent_q[set], cfg_sets_load[set]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_recent_q[set] <= '0;
      end else begin
        load_recent_q[set] <= load_recent[set][SetLoadCycles-2:0];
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

  // The set registers of the controller take SetLoadCycles from the strobe to the derived values.
  request_set_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_rc_qp_req_valid |-> load_recent[pred_rc_qp_req_tag.set_id] == '0)
  else $error("request within %0d cycles of its set's load strobe", SetLoadCycles);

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

  // The guard takes as the lowest fitting QP the one whose lower neighbour does not fit, which
  // holds only while every midpoint row falls as the QP rises.
  function automatic bit smax_rows_fall();
    udc_rc_pkg::smax_row_t row;
    bit                    falls;
    falls = 1'b1;
    for (int depth = 8; depth <= 12; depth += 2) begin
      for (int unit_set = 0; unit_set < 4; unit_set++) begin
        row = udc_rc_pkg::smax_lookup(BpcW'(depth), udc_rc_pkg::units_e'(unit_set));
        for (int qp = 1; qp < NumQp; qp++) begin
          falls &= (row[qp] <= row[qp-1]);
        end
      end
    end
    return falls;
  endfunction

  initial begin
    smax_rows_a :
    assert (smax_rows_fall())
    else $error("midpoint row rises with the QP");
  end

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

  // INVARIANTS
  // The state that the occupancy proof ties to the groups, checked against values formed here
  // from the set and the ports: R(n), R(n - K), C(n) and Smax at each group's QP. E(n) is the
  // room stage 1 gave the group, which line_budget_a and slice_budget_a check at its ends.
  typedef logic signed [RcW-1:0] bits_t;
  typedef logic signed [HeadBitsW-1:0] head_t;

  typedef struct packed {
    bits_t rate_sum;
    bits_t room;
    bits_t removal;
    head_t rate_margin;
    head_t room_margin;
  } record_t;

  typedef struct packed {
    logic [NumThresholds-1:0] flags;
    head_t                    rate_slack;
    head_t                    room_slack;
  } result_t;

  localparam head_t SatHigh = head_t'(16383);
  localparam head_t SatLow = -head_t'(16384);

  function automatic head_t clip(input bits_t value);
    if (value > bits_t'(SatHigh)) begin
      return SatHigh;
    end else if (value < bits_t'(SatLow)) begin
      return SatLow;
    end
    return head_t'(value);
  endfunction

  function automatic bits_t bits_max(input bits_t first, input bits_t second);
    return (first >= second) ? first : second;
  endfunction

  // Midpoint group at QP q for the components the group codes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bits_t midpoint_size(input udc_cfg_t cfg, input udc_gtag_t tag,
                                          input logic [QpW-1:0] qp);
    int unsigned luma_width;
    int unsigned chroma_width;
    int unsigned full_unit;
    int unsigned sub_unit;
    int unsigned size;
    logic        cb_unit;
    logic        cr_unit;
    luma_width   = int'(cfg.bpc) - int'(qp) / 2;
    chroma_width = int'(cfg.bpc) - (int'(qp) + 1) / 2;
    full_unit    = (3 * chroma_width > MinUnitBits) ? 3 * chroma_width : MinUnitBits;
    sub_unit     = (3 * chroma_width > MinSubUnitBits) ? 3 * chroma_width : MinSubUnitBits;
    cb_unit      = tag.chroma_lines[0] && !tag.group[0];
    cr_unit      = tag.chroma_lines[1] && (tag.group[0] || tag.line_last);
    size         = 4 + 3 * luma_width;
    if (cfg.chroma == Chroma444) begin
      size = size + 2 * full_unit;
    end else begin
      size = size + (cb_unit ? sub_unit : 0) + (cr_unit ? sub_unit : 0);
    end
    return bits_t'(size);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rate of the next group of a line from the remainder accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RateQW:0] rate_step(input udc_cfg_t cfg, input logic line_start,
                                                input logic [GroupW-1:0] acc,
                                                output logic [GroupW-1:0] acc_next);
    logic [GroupW:0] sum;
    sum = (line_start ? '0 : (GroupW + 1)'(acc)) + (GroupW + 1)'(cfg.rate_r);
    if (sum >= (GroupW + 1)'(cfg.groups)) begin
      acc_next = GroupW'(sum - (GroupW + 1)'(cfg.groups));
      return (RateQW + 1)'(cfg.rate_q) + (RateQW + 1)'(1);
    end
    acc_next = GroupW'(sum);
    return (RateQW + 1)'(cfg.rate_q);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Per request: R(n) + J x rq, R(n - K) and the group's place in its slice
  /* verilator lint_off UNUSEDSIGNAL */
  udc_cfg_t                   req_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [     GroupW-1:0] rate_acc_q;
  logic     [     GroupW-1:0] rate_acc_next;
  logic     [       RateQW:0] rate_now;
  bits_t                      rate_sum_q;
  bits_t                      rate_sum_now;
  logic     [SliceCountW-1:0] slice_count_q;  // groups of the slice requested so far
  logic     [SliceCountW-1:0] slice_index;
  logic     [     GroupW-1:0] lag_group_q;  // group n - K in its line
  logic     [     GroupW-1:0] lag_acc_q;
  logic     [     GroupW-1:0] lag_acc_next;
  logic     [       RateQW:0] lag_rate;
  bits_t                      lag_sum_q;
  bits_t                      lag_sum_now;
  logic                       lag_due;
  bits_t                      credit_bits;

  assign req_cfg = cfg_sets[pred_rc_qp_req_tag.set_id];
  assign slice_index = pred_rc_qp_req_tag.slice_first ? '0 : slice_count_q;
  assign credit_bits = bits_t'(req_cfg.credit) * bits_t'(req_cfg.rate_q);

  always_comb begin
    rate_now = rate_step(req_cfg, pred_rc_qp_req_tag.line_first, rate_acc_q, rate_acc_next);
    rate_sum_now = (pred_rc_qp_req_tag.slice_first ? '0 : rate_sum_q) + bits_t'(rate_now);
    lag_due = (slice_index >= SliceCountW'(req_cfg.removal_delay));
    lag_rate = rate_step(req_cfg, lag_group_q == '0, lag_acc_q, lag_acc_next);
    lag_sum_now = (slice_index == SliceCountW'(req_cfg.removal_delay) ? '0 : lag_sum_q) +
        bits_t'(lag_rate);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_acc_q    <= '0;
      rate_sum_q    <= '0;
      slice_count_q <= '0;
      lag_group_q   <= '0;
      lag_acc_q     <= '0;
      lag_sum_q     <= '0;
    end else if (pred_rc_qp_req_valid) begin
      rate_acc_q    <= rate_acc_next;
      rate_sum_q    <= rate_sum_now;
      slice_count_q <= (slice_index == '1) ? slice_index : slice_index + SliceCountW'(1);
      if (pred_rc_qp_req_tag.slice_first) begin
        lag_group_q <= '0;
        lag_acc_q   <= '0;
        lag_sum_q   <= '0;
      end else if (lag_due) begin
        lag_group_q <= (lag_group_q == req_cfg.groups - GroupW'(1)) ? '0 : lag_group_q + GroupW'(1);
        lag_acc_q <= lag_acc_next;
        lag_sum_q <= lag_sum_now;
      end
    end
  end

  // Group history by request count
  logic      [      CountW-1:0]                  issue_count_q;  // groups past stage 1
  logic      [      CountW-1:0]                  answer_count_q;
  bits_t     [HistoryDepth-1:0]                  hist_rate_sum_q;  // R(n) + J x rq
  bits_t     [HistoryDepth-1:0]                  hist_removal_q;
  bits_t     [HistoryDepth-1:0]                  hist_room_q;
  bits_t     [HistoryDepth-1:0]                  hist_smax_q;
  bits_t     [HistoryDepth-1:0]                  hist_fill_q;
  logic      [HistoryDepth-1:0][SliceCountW-1:0] hist_index_q;
  bits_t                                         fill_now;  // C(n) of the size a cycle ago
  bits_t                                         own_fill_q;  // C(n) from the sizes and stuffing
  logic      [       SizeW-1:0]                  last_size_q;
  logic      [             3:0]                  sized_total_q;  // sizes since reset, up to 8
  logic      [             3:0]                  issued_total_q;
  logic      [      CountW-1:0]                  last_size_count;
  udc_gtag_t                                     answer_tag;

  assign last_size_count = size_count_q - CountW'(1);
  assign answer_tag = tags_q[answer_count_q[TagPtrW-1:0]];
  assign fill_now = (tags_q[last_size_count[TagPtrW-1:0]].slice_first ? '0 : own_fill_q) +
      bits_t'(last_size_q) + bits_t'(rc_ec_stuff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q  <= '0;
      answer_count_q <= '0;
      own_fill_q     <= '0;
      last_size_q    <= '0;
      sized_total_q  <= '0;
      issued_total_q <= '0;
    end else begin
      if (rc_ec_stuff_valid) begin
        own_fill_q <= fill_now;
      end
      if (pred_rc_size_valid) begin
        last_size_q <= pred_rc_size;
        if (sized_total_q != 4'(HistoryDepth)) begin
          sized_total_q <= sized_total_q + 4'(1);
        end
      end
      if (q1_valid) begin
        issue_count_q <= issue_count_q + CountW'(1);
        if (issued_total_q != 4'(HistoryDepth)) begin
          issued_total_q <= issued_total_q + 4'(1);
        end
      end
      if (rc_pred_qp_valid) begin
        answer_count_q <= answer_count_q + CountW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pred_rc_qp_req_valid) begin
      hist_rate_sum_q[req_count_q[HistoryPtrW-1:0]] <= rate_sum_now + credit_bits;
      hist_removal_q[req_count_q[HistoryPtrW-1:0]]  <= lag_due ? lag_sum_now : '0;
      hist_index_q[req_count_q[HistoryPtrW-1:0]]    <= slice_index;
    end
    if (q1_valid) begin
      hist_room_q[issue_count_q[HistoryPtrW-1:0]] <= q1_room;
    end
    if (rc_pred_qp_valid) begin
      hist_smax_q[answer_count_q[HistoryPtrW-1:0]] <=
          midpoint_size(cfg_sets[answer_tag.set_id], answer_tag, rc_pred_qp);
    end
    if (rc_ec_stuff_valid) begin
      hist_fill_q[last_size_count[HistoryPtrW-1:0]] <= fill_now;
    end
  end

  // Views of a group by its request count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HistoryPtrW-1:0] slot_of(input logic [CountW-1:0] count);
    return count[HistoryPtrW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bits_t fill_of(input logic [CountW-1:0] count);
    if (rc_ec_stuff_valid && (count == last_size_count)) begin
      return fill_now;
    end
    return hist_fill_q[slot_of(count)];
  endfunction

  function automatic bits_t smax_of(input logic [CountW-1:0] count);
    if (rc_pred_qp_valid && (count == answer_count_q)) begin
      return midpoint_size(cfg_sets[answer_tag.set_id], answer_tag, rc_pred_qp);
    end
    return hist_smax_q[slot_of(count)];
  endfunction

  function automatic record_t record_of(input logic [CountW-1:0] count);
    record_t record;
    record.rate_sum    = hist_rate_sum_q[slot_of(count)];
    record.room        = hist_room_q[slot_of(count)];
    record.removal     = hist_removal_q[slot_of(count)];
    record.rate_margin = clip(record.rate_sum - record.removal);
    record.room_margin = clip(record.room - record.removal);
    return record;
  endfunction

  // C(s - 1) in the size stage
  inv_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (size_ptr == size_count_q[1:0]) &&
      ((sized_total_q == '0) || (c_fill == fill_of(
      last_size_count
  ))))
  else $error("c_q %0d differs from C(n) %0d", c_fill, fill_of(last_size_count));

  // Records of the groups with their QP out and no size yet
  for (genvar ahead = 0; ahead < RingDepth; ahead++) begin : gen_record_check
    logic [CountW-1:0] count;

    assign count = size_count_q + CountW'(ahead);

    inv_record_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        CountW'(ahead) < issue_count_q - size_count_q |->
        records[count[1:0]] == record_of(
        count
    ))
    else $error("record ring entry %0d differs from the group's bounds", count[1:0]);
  end

  inv_head_record_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      issue_count_q != size_count_q |-> size_record == record_of(
      size_count_q
  ))
  else $error("head record differs from the next size's bounds");

  // Results of sized groups that later requests read
  for (genvar back = 1; back < RingDepth; back++) begin : gen_result_check
    logic    [CountW-1:0] count;
    // The flags feed the QP table only, which the bound leaves free.
    /* verilator lint_off UNUSEDSIGNAL */
    result_t              result;
    /* verilator lint_on UNUSEDSIGNAL */

    assign count  = size_count_q - CountW'(back);
    assign result = results[count[1:0]];

    inv_result_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        (sized_total_q >= 4'(back)) && (req_count_q - count <= CountW'(3)) |->
        (result.rate_slack == clip(
        hist_rate_sum_q[slot_of(count)] - fill_of(count)
    )) && (result.room_slack == clip(
        hist_room_q[slot_of(count)] - fill_of(count)
    )))
    else $error("result ring entry %0d differs from the group's slack", count[1:0]);
  end

  // Smax of the last group out and of the one before it in its slice
  logic [CountW-1:0] last_issue;
  logic              last_issue_first;

  assign last_issue = issue_count_q - CountW'(1);
  assign last_issue_first = (hist_index_q[slot_of(last_issue)] == '0);

  inv_smax_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      issued_total_q != '0 |-> (bits_t'(smax_last) == smax_of(
      last_issue
  )) && (bits_t'(smax_prev) == (last_issue_first ? '0 : smax_of(
      last_issue - CountW'(1)
  ))))
  else $error("Smax registers differ from the midpoint sizes of the last groups");

  // Every sized group stays within one midpoint group of the one before, or at R(n - K).
  for (genvar back = 1; back <= 5; back++) begin : gen_chain_check
    logic  [CountW-1:0] count;
    bits_t              removal;
    bits_t              previous;

    assign count = size_count_q - CountW'(back);
    assign removal = hist_removal_q[slot_of(count)];
    assign previous = (hist_index_q[slot_of(count)] == '0) ? '0 : fill_of(count - CountW'(1));

    inv_chain_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        (sized_total_q >= 4'(back)) && (req_count_q - count < CountW'(HistoryDepth)) |->
        (fill_of(
        count
    ) >= removal) && (fill_of(
        count
    ) <= bits_max(
        previous + smax_of(count), removal
    )))
    else $error("C(n) %0d outside its chain", fill_of(count));
  end

  // The guard of every group out: C(n - 3) and the midpoint sizes after it stay within cap(n)
  // however groups n - 2 to n are stuffed.
  for (genvar back = 1; back <= 3; back++) begin : gen_guard_check
    logic  [     CountW-1:0] count;
    logic  [SliceCountW-1:0] index;
    bits_t                   cap;
    bits_t                   through_prior;
    bits_t                   through_second;
    bits_t                   through_last;

    assign count = issue_count_q - CountW'(back);
    assign index = hist_index_q[slot_of(count)];
    assign cap = (hist_rate_sum_q[slot_of(
        count
    )] <= hist_room_q[slot_of(
        count
    )]) ? hist_rate_sum_q[slot_of(
        count
    )] : hist_room_q[slot_of(
        count
    )];
    assign through_last = ((index >= SliceCountW'(1)) ? hist_removal_q[slot_of(
        count-CountW'(1)
    )] : '0) + smax_of(
        count
    );
    assign through_second = ((index >= SliceCountW'(2)) ? hist_removal_q[slot_of(
        count-CountW'(2)
    )] : '0) + ((index >= SliceCountW'(1)) ? smax_of(
        count - CountW'(1)
    ) : '0) + smax_of(
        count
    );
    assign through_prior = ((index >= SliceCountW'(3)) ? fill_of(
        count - CountW'(3)
    ) : '0) + ((index >= SliceCountW'(2)) ? smax_of(
        count - CountW'(2)
    ) : '0) + ((index >= SliceCountW'(1)) ? smax_of(
        count - CountW'(1)
    ) : '0) + smax_of(
        count
    );

    inv_guard_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        issued_total_q >= 4'(back) |->
        (through_prior <= cap) && (through_second <= cap) && (through_last <= cap) &&
        (hist_removal_q[slot_of(
        count
    )] <= cap))
    else $error("guard of group %0d exceeds cap(n) %0d", index, cap);
  end

  // Guard terms of the group in stage 1, from the groups before it in its slice: the margins
  // of n - 1 and n - 2, the slack of n - 3 and Smax(n - 2), each step of R and E added once.
  // Before the slice's third group the room terms start from E(-1), which the checker does not
  // form, so only the rate terms are checked there.
  logic  [     CountW-1:0] stage_count;
  logic  [SliceCountW-1:0] stage_index;
  bits_t                   stage_credit;
  bits_t [            3:0] stage_rate_sum;  // R + J x rq of n, n - 1, n - 2, n - 3
  bits_t [            3:0] stage_room;
  bits_t [            2:1] stage_removal;
  head_t [            5:0] stage_heads;  // rate and room: 1, 2, c

  assign stage_count = issue_count_q;
  assign stage_index = hist_index_q[slot_of(stage_count)];
  assign stage_credit = bits_t'(cfg_sets[tags_q[stage_count[TagPtrW-1:0]].set_id].credit) *
      bits_t'(cfg_sets[tags_q[stage_count[TagPtrW-1:0]].set_id].rate_q);

  always_comb begin
    stage_rate_sum[0] = q1_rate_sum;
    stage_room[0]     = q1_room;
    for (int back = 1; back < 4; back++) begin
      stage_rate_sum[back] = (stage_index >= SliceCountW'(back)) ?
          hist_rate_sum_q[slot_of(stage_count-CountW'(back))] : stage_credit;
      stage_room[back] = hist_room_q[slot_of(stage_count-CountW'(back))];
    end
    for (int back = 1; back < 3; back++) begin
      stage_removal[back] = (stage_index >= SliceCountW'(back)) ?
          hist_removal_q[slot_of(stage_count-CountW'(back))] : '0;
    end
    stage_heads[5] = clip(stage_rate_sum[1] - stage_removal[1]) +
        head_t'(stage_rate_sum[0] - stage_rate_sum[1]);
    stage_heads[4] = clip(stage_room[1] - stage_removal[1]) +
        head_t'(stage_room[0] - stage_room[1]);
    stage_heads[3] = clip(stage_rate_sum[2] - stage_removal[2]) +
        head_t'(stage_rate_sum[0] - stage_rate_sum[2]);
    stage_heads[2] = clip(stage_room[2] - stage_removal[2]) +
        head_t'(stage_room[0] - stage_room[2]);
    stage_heads[1] = ((stage_index >= SliceCountW'(3)) ?
                      clip(stage_rate_sum[3] - fill_of(stage_count - CountW'(3))) :
                      head_t'(stage_credit)) + head_t'(stage_rate_sum[0] - stage_rate_sum[3]);
    stage_heads[0] = clip(stage_room[3] - fill_of(stage_count - CountW'(3))) +
        head_t'(stage_room[0] - stage_room[3]);
    if (stage_index >= SliceCountW'(2)) begin
      stage_heads[1] = stage_heads[1] - head_t'(smax_of(stage_count - CountW'(2)));
      stage_heads[0] = stage_heads[0] - head_t'(smax_of(stage_count - CountW'(2)));
    end
  end

  inv_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) q1_valid |->
      (q1_rate_sum == hist_rate_sum_q[slot_of(
      stage_count
  )]) && (q1_removal == hist_removal_q[slot_of(
      stage_count
  )]) && (q1_heads[5] == stage_heads[5]) && (q1_heads[3] == stage_heads[3]) &&
      (q1_heads[1] == stage_heads[1]) &&
      ((stage_index < SliceCountW'(3)) || (q1_heads[4] == stage_heads[4]) &&
       (q1_heads[2] == stage_heads[2]) && (q1_heads[0] == stage_heads[0])))
  else $error("stage 1 guard terms differ from the groups before it");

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
    .clk(clk),
    .rst_n(rst_n),
    .cfg_sets(cfg_sets),
    .cfg_sets_load(cfg_sets_load),
    .pred_rc_qp_req_valid(pred_rc_qp_req_valid),
    .pred_rc_qp_req_tag(pred_rc_qp_req_tag),
    .rc_pred_qp_valid(rc_pred_qp_valid),
    .rc_pred_qp(rc_pred_qp),
    .pred_rc_size_valid(pred_rc_size_valid),
    .pred_rc_size(pred_rc_size),
    .pred_rc_size_tag(pred_rc_size_tag),
    .rc_ec_stuff_valid(rc_ec_stuff_valid),
    .rc_ec_stuff(rc_ec_stuff),
    .rc_stat_overflow(rc_stat_overflow),
    .cur_group(cur_group),
    .c_next(c_next),
    .size_rate_sum(size_record_q.rate_sum),
    .size_room(size_record_q.room),
    .size_removal(size_record_q.removal),
    .q1_valid(q1_valid_q),
    .size_ptr(size_ptr_q),
    .c_fill(c_q),
    .size_record(size_record_q),
    .records(record_q),
    .results(result_q),
    .q1_room(q1_room_q),
    .q1_rate_sum(q1_rate_sum_q),
    .q1_removal(q1_removal_q),
    .q1_heads({
      q1_head_rate_1_q,
      q1_head_room_1_q,
      q1_head_rate_2_q,
      q1_head_room_2_q,
      q1_head_rate_c_q,
      q1_head_room_c_q
    }),
    .smax_last(smax_last_q),
    .smax_prev(smax_prev_q)
);
