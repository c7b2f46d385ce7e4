module udc_rc_formal
  import udc_pkg::*;
  import udc_rc_pkg::*;
  import udc_formal_cfg_pkg::*;
#(
    parameter bit Eager = 1'b0,  // every request and size at its first legal cycle
    parameter int Part  = 0      // claims proved here, all when 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             req_go,    // a request when the contract allows one
    input logic             req_flat,
    input logic             size_go,   // a size when its QP is known
    input logic [SizeW-1:0] size_bits
);

  localparam int unsigned IndexW = $clog2(SliceGroups);
  localparam int unsigned CountW = 4;
  localparam int unsigned RingW = 3;  // QPs of the last eight groups
  localparam int unsigned BitsW = RateSumW;  // C(n) and its bounds, up to SB
  localparam int unsigned SettleW = 3;
  localparam int unsigned MaxOpen = 2;  // groups n - 2 and n - 1 at the request of group n
  localparam int unsigned CreditBits = Credit * RateQ;
  localparam int unsigned Smin = midpoint_bits(QpMax);  // every group at QPmax

  typedef logic [BitsW-1:0] bits_t;

  // RESET
  // The trace starts in reset and leaves it after one cycle. Only this start value is relied on.
  logic started_q = 1'b0;
  logic [SettleW-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + SettleW'(1);
    end
  end

  assign settled = (settle_q == SettleW'(CfgSettleCycles));

  // GROUP POSITIONS
  // Each side walks the slice's groups in order, one slice to a frame.
  typedef struct packed {
    logic [IndexW-1:0] index;  // n
    logic [LineW-1:0]  line;
    logic [GroupW-1:0] group;
  } position_t;

  function automatic position_t next_position(input position_t position);
    position_t result;
    result = position;
    if (position.index == IndexW'(SliceGroups - 1)) begin
      result = '0;
    end else if (position.group == GroupW'(Groups - 1)) begin
      result.index = position.index + IndexW'(1);
      result.line  = position.line + LineW'(1);
      result.group = '0;
    end else begin
      result.index = position.index + IndexW'(1);
      result.group = position.group + GroupW'(1);
    end
    return result;
  endfunction

  function automatic udc_gtag_t group_tag(input position_t position);
    udc_gtag_t tag;
    tag              = '0;
    tag.frame_first  = (position.index == '0);
    tag.frame_last   = (position.index == IndexW'(SliceGroups - 1));
    tag.slice_first  = tag.frame_first;
    tag.slice_last   = tag.frame_last;
    tag.line_first   = (position.group == '0);
    tag.line_last    = (position.group == GroupW'(Groups - 1));
    tag.first_line   = (position.line == '0);
    tag.chroma_lines = 2'b11;
    tag.group        = position.group;
    tag.line         = position.line;
    tag.last_pix     = tag.line_last ? 2'(SliceWidth % GroupPix - 1) : 2'(GroupPix - 1);
    return tag;
  endfunction

  // REQUESTS
  localparam int unsigned Window = 8;  // groups back from the next request that the invariants see
  localparam int unsigned HistoryW = 4;

  logic      [  HistoryW-1:0]          history_q;  // groups requested since reset, up to the window
  logic                                req_valid;
  udc_gtag_t                           req_tag;
  position_t                           req_position_q;
  logic                                req_first_q;
  logic      [    CountW-1:0]          req_count_q;
  logic      [    CountW-1:0]          size_count_q;
  logic      [    CountW-1:0]          answer_count_q;
  logic      [    CountW-1:0]          open_groups;
  logic                                qp_valid;
  logic      [       QpW-1:0]          qp;
  logic                                size_valid;
  udc_gtag_t                           size_tag;
  position_t                           size_position_q;
  logic      [       QpW-1:0]          size_qp;
  logic      [(1<<RingW)-1:0][QpW-1:0] qp_ring_q;
  logic                                stuff_valid;
  logic      [    StuffW-1:0]          stuff;
  logic                                overflow;

  assign open_groups = req_count_q - size_count_q;
  assign req_valid = (req_go || Eager) && settled && !req_first_q &&
      (open_groups <= CountW'(MaxOpen));
  assign req_tag = group_tag(req_position_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_position_q <= '0;
      req_first_q <= 1'b0;
      req_count_q <= '0;
      history_q <= '0;
    end else begin
      if (req_valid && (history_q != HistoryW'(Window))) begin
        history_q <= history_q + HistoryW'(1);
      end
      req_first_q <= req_valid && req_tag.slice_first;
      if (req_valid) begin
        req_position_q <= next_position(req_position_q);
        req_count_q <= req_count_q + CountW'(1);
      end
    end
  end

  // QP ANSWERS
  // Sizes follow in order, each once its QP is out, the earliest in the cycle of the QP.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_count_q <= '0;
      qp_ring_q      <= '0;
    end else if (qp_valid) begin
      answer_count_q <= answer_count_q + CountW'(1);
      qp_ring_q[answer_count_q[RingW-1:0]] <= qp;
    end
  end

  assign size_valid = (size_go || Eager) && ((size_count_q != answer_count_q) || qp_valid);
  assign size_qp = (size_count_q == answer_count_q) ? qp : qp_ring_q[size_count_q[RingW-1:0]];
  assign size_tag = group_tag(size_position_q);

  // The coder returns at least three padded units and at most the midpoint group at its QP.
  always_comb begin
    if (size_valid) begin
      assume (size_bits >= SizeW'(MinGroupBits));
      assume (size_bits <= SizeW'(midpoint_bits(size_qp)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_position_q <= '0;
      size_count_q <= '0;
    end else if (size_valid) begin
      size_position_q <= next_position(size_position_q);
      size_count_q <= size_count_q + CountW'(1);
    end
  end

  // DESIGN
  udc_rc u_rc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sets({formal_cfg(), formal_cfg()}),
      .cfg_sets_load(2'b11),  // constant sets, copies load every cycle
      .pred_rc_qp_req_valid(req_valid),
      .pred_rc_qp_req_tag(req_tag),
      .pred_rc_qp_req_flat(req_flat),
      .rc_pred_qp_valid(qp_valid),
      .rc_pred_qp(qp),
      .pred_rc_size_valid(size_valid),
      .pred_rc_size(size_bits),
      .pred_rc_size_tag(size_tag),
      .rc_ec_stuff_valid(stuff_valid),
      .rc_ec_stuff(stuff),
      .rc_stat_overflow(overflow)
  );

  // BUFFER BOUNDS FROM THE SPECIFICATION
  // R(n), E(n) and the removal R(n - K) come from the set's constants. The bits of a group are
  // counted once its stuffing is out, a cycle after its size.
  logic  [IndexW-1:0] done_index_q;
  logic  [ SizeW-1:0] done_size_q;
  bits_t              fill_q;  // C(n - 1)
  bits_t              fill_prev;
  bits_t              fill_now;  // C(n)
  bits_t              fill_plain;  // C(n - 1) + S(n)
  bits_t              rate_sum;  // R(n)
  bits_t              removal;  // R(n - K)
  bits_t              room;  // E(n)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_index_q <= '0;
      done_size_q  <= '0;
    end else if (size_valid) begin
      done_index_q <= size_position_q.index;
      done_size_q  <= size_bits;
    end
  end

  assign rate_sum = RateTable[done_index_q];
  assign removal = (done_index_q >= IndexW'(RemovalDelay)) ?
      RateTable[done_index_q - IndexW'(RemovalDelay)] : '0;

  assign room = BitsW'(SliceBits - MuxReserve) -
      BitsW'(Smin) * (BitsW'(SliceGroups - 1) - BitsW'(done_index_q));
  assign fill_prev = (done_index_q == '0) ? '0 : fill_q;
  assign fill_plain = fill_prev + BitsW'(done_size_q);
  assign fill_now = fill_plain + BitsW'(stuff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (stuff_valid) begin
      fill_q <= fill_now;
    end
  end

  // C(n) of the last eight groups, for the invariants
  bits_t [Window-1:0] fill_ring_q;

  always_ff @(posedge clk) begin
    if (stuff_valid) begin
      fill_ring_q[done_index_q[2:0]] <= fill_now;
    end
  end

  // PROPERTIES
  udc_formal_claim #(
      .Prove(Part == 0 || Part == 1)
  ) fill_below_rate_p (
      .clk  (clk),
      .holds(!rst_n || !stuff_valid || fill_now <= rate_sum + BitsW'(CreditBits))
  );

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 1)
  ) fill_below_room_p (
      .clk  (clk),
      .holds(!rst_n || !stuff_valid || fill_now <= room)
  );

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 1)
  ) fill_above_removal_p (
      .clk  (clk),
      .holds(!rst_n || !stuff_valid || fill_now >= removal)
  );

  logic stuff_exact_holds;

  assign stuff_exact_holds = !rst_n || !stuff_valid ||
      fill_now == ((fill_plain >= removal) ? fill_plain : removal);

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 1)
  ) stuff_exact_p (
      .clk  (clk),
      .holds(stuff_exact_holds)
  );

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 1)
  ) no_overflow_p (
      .clk  (clk),
      .holds(!rst_n || !overflow)
  );

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 1)
  ) qp_range_p (
      .clk  (clk),
      .holds(!rst_n || !qp_valid || qp <= QpW'(QpMax))
  );

  // INVARIANTS
  // The induction needs the design's state tied to the groups the harness has seen. Groups are
  // named by their distance d back from the next request, and slots of the rings by the group
  // index, which the slice of 48 groups keeps aligned with the counters.
  typedef logic signed [7:0] group_t;  // group of a slice, below zero before its first

  function automatic group_t group_back(input logic [IndexW-1:0] index, input int distance);
    if (index >= IndexW'(distance)) begin
      return group_t'({2'b00, index}) - group_t'(distance);
    end
    return group_t'({2'b00, index}) + group_t'(SliceGroups - distance);
  endfunction

  // A part-select of a signed group is taken into an unsigned index first, because yosys-slang
  // extends it with its sign when it indexes an array.
  function automatic rc_bits_t rate_sum_of(input group_t group);  // R(n)
    logic [IndexW-1:0] index;
    index = group[IndexW-1:0];
    if (group < 0) begin
      return '0;
    end
    return rc_bits_t'(RateTable[index]);
  endfunction

  function automatic rc_bits_t removal_of(input group_t group);  // R(n - K)
    return rate_sum_of(group - group_t'(RemovalDelay));
  endfunction

  function automatic rc_bits_t rate_of(input group_t group);  // r(n)
    return rate_sum_of(group) - rate_sum_of(group - group_t'(1));
  endfunction

  function automatic rc_bits_t room_of(input group_t group);  // E(n), from E(-1) on
    group_t last;
    last = (group < 0) ? -group_t'(1) : group;
    return rc_bits_t'(SliceBits - MuxReserve) -
        rc_bits_t'(Smin) * (rc_bits_t'(SliceGroups - 1) - rc_bits_t'(last));
  endfunction

  function automatic rc_bits_t step_of(input group_t group);  // E(n) - E(n - 1)
    return (group < 0) ? '0 : rc_bits_t'(Smin);
  endfunction

  function automatic rc_head_t rate_margin_of(input group_t group);
    if (group < 0) begin
      return rc_head_t'(CreditBits);
    end
    return saturate(rate_sum_of(group) + rc_bits_t'(CreditBits) - removal_of(group));
  endfunction

  function automatic rc_head_t room_margin_of(input group_t group);
    return saturate(room_of(group) - removal_of(group));
  endfunction

  function automatic rc_bits_t cap_of(input group_t group);  // cap(n)
    rc_bits_t rate_cap;
    rate_cap = rate_sum_of(group) + rc_bits_t'(CreditBits);
    return (rate_cap <= room_of(group)) ? rate_cap : room_of(group);
  endfunction

  function automatic rc_bits_t bits_max(input rc_bits_t first, input rc_bits_t second);
    return (first >= second) ? first : second;
  endfunction

  // Rate sequence state at group m: its step, the next step and the accumulator after it
  typedef struct packed {
    logic [GroupW-1:0]     group;
    logic [RateQW-1:0]     rate;
    logic [SliceBitsW-1:0] sum;
    logic [GroupW-1:0]     next_group;
    logic [RateQW-1:0]     next_rate;
    logic [GroupW-1:0]     next_acc;
  } sequence_t;

  typedef sequence_t [SliceGroups:0] sequence_table_t;

  function automatic sequence_table_t sequence_table();
    sequence_table_t table_out;
    int unsigned     acc;
    int unsigned     rate;
    int unsigned     sum;
    acc = 0;
    sum = 0;
    for (int unsigned n = 0; n <= SliceGroups + 1; n++) begin
      if (n % Groups == 0) begin
        acc = 0;
      end
      acc = acc + RateR;
      if (acc >= Groups) begin
        acc  = acc - Groups;
        rate = RateQ + 1;
      end else begin
        rate = RateQ;
      end
      if (n <= SliceGroups) begin
        sum                = sum + rate;
        table_out[n].group = GroupW'(n % Groups);
        table_out[n].rate  = RateQW'(rate);
        table_out[n].sum   = SliceBitsW'(sum);
      end
      if (n > 0) begin
        table_out[n-1].next_group = GroupW'(n % Groups);
        table_out[n-1].next_rate  = RateQW'(rate);
        table_out[n-1].next_acc   = GroupW'(acc);
      end
    end
    return table_out;
  endfunction

  localparam sequence_table_t SequenceTable = sequence_table();

  // Positions and counters
  logic [IndexW-1:0] req_index;  // p, the next request
  logic [IndexW-1:0] size_index;  // s, the next size
  logic [       2:0] open_now;  // p - s
  logic [       1:0] issue_first;  // distance of the last group with a QP out
  logic              q1_valid;
  logic              qp_out;

  assign req_index   = req_position_q.index;
  assign size_index  = size_position_q.index;
  assign open_now    = 3'(open_groups);
  assign q1_valid    = u_rc.q1_valid_q;
  assign qp_out      = qp_valid;
  assign issue_first = 2'(1) + 2'(q1_valid);

  // Each group at distance 1 to 8: its index, C(n) once sized and Smax at its QP once out
  group_t             group_at [Window+1];
  logic               known_at [Window+1];  // requested since reset
  logic               sized_at [Window+1];
  logic               issued_at[Window+1];
  rc_bits_t           fill_at  [Window+1];
  logic     [QpW-1:0] qp_at    [Window+1];
  rc_bits_t           smax_at  [Window+1];

  assign group_at[0]  = '0;
  assign known_at[0]  = 1'b0;
  assign sized_at[0]  = 1'b0;
  assign issued_at[0] = 1'b0;
  assign fill_at[0]   = '0;
  assign qp_at[0]     = '0;
  assign smax_at[0]   = '0;

  for (genvar d = 1; d <= Window; d++) begin : gen_at
    logic [2:0] slot;

    assign group_at[d] = group_back(req_index, d);
    assign slot = group_at[d][2:0];
    assign known_at[d] = (history_q >= HistoryW'(d));
    assign sized_at[d] = known_at[d] && (3'(d) > open_now);
    assign issued_at[d] = known_at[d] && (4'(d) >= 4'(issue_first));
    assign fill_at[d]   = rc_bits_t'(((3'(d) == open_now + 3'(1)) && stuff_valid) ?
                                      fill_now : fill_ring_q[slot]);
    assign qp_at[d] = (qp_out && (4'(d) == 4'(issue_first))) ? qp : qp_ring_q[slot];
    assign smax_at[d] = rc_bits_t'(midpoint_bits(qp_at[d]));
  end

  // Values of the groups before the one at distance d, zero before the slice's first group
  function automatic rc_bits_t fill_before(input int d, input int back);
    return (group_at[d] >= group_t'(back)) ? fill_at[d+back] : '0;
  endfunction

  function automatic rc_bits_t smax_before(input int d, input int back);
    return (group_at[d] >= group_t'(back)) ? smax_at[d+back] : '0;
  endfunction

  group_t done_group;  // s - 1

  assign done_group = group_at[open_now+1];

  function automatic logic position_ok(input position_t position);
    return (position.index < IndexW'(SliceGroups)) && (position.group < GroupW'(Groups)) &&
        (position.index == IndexW'(position.line) * IndexW'(Groups) + IndexW'(position.group));
  endfunction

  // Harness state
  logic [15:0] counters_terms;

  assign counters_terms[0] = settle_q <= SettleW'(CfgSettleCycles);
  assign counters_terms[1] = position_ok(req_position_q);
  assign counters_terms[2] = position_ok(size_position_q);
  assign counters_terms[3] = done_index_q < IndexW'(SliceGroups);
  assign counters_terms[4] = settled ||
      ((history_q == '0) && !req_first_q && !q1_valid && !qp_out && !stuff_valid);
  assign counters_terms[5] = history_q <= HistoryW'(Window);
  assign counters_terms[6] = (history_q == HistoryW'(Window)) || (req_index == IndexW'(history_q));
  assign counters_terms[7] = req_count_q == CountW'(req_index);
  assign counters_terms[8] = size_count_q == CountW'(size_index);
  assign counters_terms[9] = open_groups <= CountW'(MaxOpen + 1);
  assign counters_terms[10] = IndexW'(open_groups) == ((req_index >= size_index) ?
      req_index - size_index : req_index + IndexW'(SliceGroups) - size_index);
  assign counters_terms[11] = HistoryW'(open_groups) <= history_q;
  assign counters_terms[12] = answer_count_q == req_count_q - CountW'(q1_valid) - CountW'(qp_out);
  assign counters_terms[13] = open_now >= 3'(q1_valid) + 3'(qp_out);
  assign counters_terms[14] = !req_first_q || ((req_index == IndexW'(1)) && q1_valid);
  assign counters_terms[15] = !stuff_valid ||
      ((HistoryW'(open_now) < history_q) && (done_index_q == done_group[IndexW-1:0]));

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 2)
  ) counters_p (
      .clk  (clk),
      .holds(!rst_n || &counters_terms)
  );

  // Set registers: the formed values load in the first cycle after reset and the derived values
  // in the next
  logic [1:0] set_copy_terms;

  assign set_copy_terms[0] = (settle_q == '0) || ((u_rc.u_set.formed_q == u_rc.u_set.formed_d) &&
      u_rc.u_set.gen_set[0].derive_load_q && u_rc.u_set.gen_set[1].derive_load_q);
  assign set_copy_terms[1] = (settle_q <= SettleW'(1)) || (u_rc.derived_q == u_rc.u_set.derived_d);

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 2)
  ) set_copy_p (
      .clk  (clk),
      .holds(!rst_n || &set_copy_terms)
  );

  // Request side after the request of group p - 1
  group_t last_group;
  group_t second_group;

  assign last_group   = group_t'({2'b00, req_index}) - group_t'(1);
  assign second_group = group_t'({2'b00, req_index}) - group_t'(2);

  logic [3:0] request_state_terms;
  logic [9:0] request_open_terms;  // after a request of this slice

  assign request_open_terms[0] = u_rc.group_count_q ==
      ((req_index >= IndexW'(3)) ? 2'(3) : 2'(req_index));
  assign request_open_terms[1] = (req_index >= IndexW'(RemovalDelay)) ? u_rc.lag_on_q :
      (!u_rc.lag_on_q && (u_rc.lag_left_q == DelayW'(RemovalDelay - 1) - DelayW'(req_index)));
  assign request_open_terms[2] = u_rc.room_q == room_of(last_group);
  assign request_open_terms[3] = u_rc.room_start_sat_q == saturate(room_of(-group_t'(1)));
  assign request_open_terms[4] = u_rc.rate_start_q == rc_head_t'(CreditBits);
  assign request_open_terms[5] = (u_rc.rate_margin2_q == rate_margin_of(
      second_group
  )) && (u_rc.room_margin2_q == room_margin_of(
      second_group
  ));
  assign request_open_terms[6] = rc_bits_t'(u_rc.rate1_q) == rate_of(last_group);
  assign request_open_terms[7] = rc_bits_t'(u_rc.rate_pair_q) == rate_of(
      second_group
  ) + rate_of(
      last_group
  );
  assign request_open_terms[8] = u_rc.room_inc1_q == 14'(Smin);
  assign request_open_terms[9] = rc_bits_t'(u_rc.room_inc_pair_q) == step_of(
      second_group
  ) + rc_bits_t'(Smin);

  assign request_state_terms[0] = u_rc.slice_set_q == 1'b0;
  assign request_state_terms[1] = u_rc.req_ptr_q == req_index[1:0];
  assign request_state_terms[2] = u_rc.catchup_q == req_first_q;
  assign request_state_terms[3] = (req_index == '0) || (&request_open_terms);

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 2)
  ) request_state_p (
      .clk  (clk),
      .holds(!rst_n || &request_state_terms)
  );

  // Rate sequences: the current one shows group p, the lagged one group p - K
  sequence_t current_state;
  sequence_t lag_state;

  assign current_state.group      = u_rc.g_cur[0].u_rate_cur.group_q;
  assign current_state.rate       = u_rc.g_cur[0].u_rate_cur.rate_cur_q;
  assign current_state.sum        = u_rc.g_cur[0].u_rate_cur.sum_q;
  assign current_state.next_group = u_rc.g_cur[0].u_rate_cur.next_group_q;
  assign current_state.next_rate  = u_rc.g_cur[0].u_rate_cur.next_rate_q;
  assign current_state.next_acc   = u_rc.g_cur[0].u_rate_cur.next_acc_q;
  assign lag_state.group          = u_rc.u_rate_lag.group_q;
  assign lag_state.rate           = u_rc.u_rate_lag.rate_cur_q;
  assign lag_state.sum            = u_rc.u_rate_lag.sum_q;
  assign lag_state.next_group     = u_rc.u_rate_lag.next_group_q;
  assign lag_state.next_rate      = u_rc.u_rate_lag.next_rate_q;
  assign lag_state.next_acc       = u_rc.u_rate_lag.next_acc_q;

  logic [1:0] sequence_terms;

  assign sequence_terms[0] = current_state == SequenceTable[req_first_q?'0 : req_index];
  assign sequence_terms[1] = (req_index < IndexW'(RemovalDelay)) ||
      (lag_state == SequenceTable[req_index-IndexW'(RemovalDelay)]);

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 2)
  ) sequence_p (
      .clk  (clk),
      .holds(!rst_n || (req_index == '0) || &sequence_terms)
  );

  // Stage 1 holds group p - 1, at distance 1.
  group_t stage_group;

  assign stage_group = group_at[1];

  logic [11:0] stage_terms;

  assign stage_terms[0] = u_rc.q1_first_q == (stage_group == '0);
  assign stage_terms[1] = u_rc.q1_ptr_q == stage_group[1:0];
  assign stage_terms[2] = u_rc.q1_units_q == UnitsFull;
  assign stage_terms[3] = u_rc.q1_bpc_q == BpcW'(Bpc);
  assign stage_terms[4] = u_rc.q1_qp_max_q == QpW'(QpMax);
  assign stage_terms[5] = u_rc.q1_rate_sum_q == rate_sum_of(stage_group) + rc_bits_t'(CreditBits);
  assign stage_terms[6] = u_rc.q1_room_q == room_of(stage_group);
  assign stage_terms[7] = u_rc.q1_removal_q == removal_of(stage_group);
  assign stage_terms[8] = u_rc.q1_head_rate_1_q == rate_margin_of(
      stage_group - group_t'(1)
  ) + rc_head_t'(rate_of(
      stage_group
  ));
  assign stage_terms[9] = u_rc.q1_head_room_1_q == room_margin_of(
      stage_group - group_t'(1)
  ) + rc_head_t'(Smin);
  assign stage_terms[10] = u_rc.q1_head_rate_2_q == rate_margin_of(
      stage_group - group_t'(2)
  ) + rc_head_t'(rate_of(
      stage_group - group_t'(1)
  ) + rate_of(
      stage_group
  ));
  assign stage_terms[11] = u_rc.q1_head_room_2_q == room_margin_of(
      stage_group - group_t'(2)
  ) + rc_head_t'(step_of(
      stage_group - group_t'(1)
  ) + rc_bits_t'(Smin));

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 3)
  ) stage_p (
      .clk  (clk),
      .holds(!rst_n || !known_at[1] || &stage_terms)
  );

  // The guard of group p - 1 read C(p - 4) and Smax(p - 3).
  rc_head_t stage_prior_rate;
  rc_head_t stage_prior_room;

  assign stage_prior_rate = (stage_group < group_t'(3)) ? rc_head_t'(CreditBits) : saturate(
      rate_sum_of(stage_group - group_t'(3)) + rc_bits_t'(CreditBits) - fill_at[4]
  );
  assign stage_prior_room = (stage_group < group_t'(3)) ? saturate(
      room_of(-group_t'(1))
  ) : saturate(
      room_of(stage_group - group_t'(3)) - fill_at[4]
  );

  logic [1:0] stage_guard_terms;

  assign stage_guard_terms[0] = u_rc.q1_head_rate_c_q == stage_prior_rate + rc_head_t'(rate_of(
      stage_group - group_t'(2)
  ) + rate_of(
      stage_group - group_t'(1)
  ) + rate_of(
      stage_group
  ) - smax_before(
      1, 2
  ));
  assign stage_guard_terms[1] = u_rc.q1_head_room_c_q == stage_prior_room + rc_head_t'(step_of(
      stage_group - group_t'(2)
  ) + step_of(
      stage_group - group_t'(1)
  ) + rc_bits_t'(Smin) - smax_before(
      1, 2
  ));

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 3)
  ) stage_guard_p (
      .clk  (clk),
      .holds(!rst_n || !known_at[1] || &stage_guard_terms)
  );

  // QP and Smax of the last group out, and of the one before it in its slice
  logic [1:0] issue_distance;

  assign issue_distance = issue_first;

  logic [3:0] issue_terms;

  assign issue_terms[0] = qp == qp_at[issue_distance];
  assign issue_terms[1] = qp <= QpW'(QpMax);
  assign issue_terms[2] = rc_bits_t'(u_rc.smax_last_q) == smax_at[issue_distance];
  assign issue_terms[3] = rc_bits_t'(u_rc.smax_prev_q) == smax_before(issue_distance, 1);

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 3)
  ) issue_p (
      .clk  (clk),
      .holds(!rst_n || (history_q < HistoryW'(issue_distance)) || &issue_terms)
  );

  // Record ring: every group with its QP out and no size yet, and the head register
  logic [3:0][  RcW-1:0] record_rate_sum;
  logic [3:0][  RcW-1:0] record_room;
  logic [3:0][  RcW-1:0] record_removal;
  logic [3:0][HeadW-1:0] record_rate_margin;
  logic [3:0][HeadW-1:0] record_room_margin;

  for (genvar slot = 0; slot < 4; slot++) begin : gen_record
    assign record_rate_sum[slot]    = u_rc.record_q[slot].rate_sum;
    assign record_room[slot]        = u_rc.record_q[slot].room;
    assign record_removal[slot]     = u_rc.record_q[slot].removal;
    assign record_rate_margin[slot] = u_rc.record_q[slot].rate_margin;
    assign record_room_margin[slot] = u_rc.record_q[slot].room_margin;
  end

  for (genvar d = 1; d <= 3; d++) begin : gen_record_check
    group_t       group;
    logic   [1:0] slot;

    assign group = group_at[d];
    assign slot  = group[1:0];

    logic [4:0] record_terms;

    assign record_terms[0] = record_rate_sum[slot] == rate_sum_of(group) + rc_bits_t'(CreditBits);
    assign record_terms[1] = record_room[slot] == room_of(group);
    assign record_terms[2] = record_removal[slot] == removal_of(group);
    assign record_terms[3] = record_rate_margin[slot] == rate_margin_of(group);
    assign record_terms[4] = record_room_margin[slot] == room_margin_of(group);

    udc_formal_claim #(
        .Prove(Part == 0 || Part == 40 + d)
    ) record_p (
        .clk  (clk),
        .holds(!rst_n || !issued_at[d] || (3'(d) > open_now) || &record_terms)
    );

    // Results of sized groups that requests p to p + 2 still read
    logic [1:0] result_terms;

    assign result_terms[0] = u_rc.result_q[slot].rate_slack == saturate(
        rate_sum_of(group) + rc_bits_t'(CreditBits) - fill_at[d]
    );
    assign result_terms[1] = u_rc.result_q[slot].room_slack == saturate(
        room_of(group) - fill_at[d]
    );

    udc_formal_claim #(
        .Prove(Part == 0 || Part == 44 + d)
    ) result_p (
        .clk  (clk),
        .holds(!rst_n || !sized_at[d] || &result_terms)
    );
  end

  group_t head_group;

  assign head_group = group_at[open_now];

  logic [4:0] head_record_terms;

  assign head_record_terms[0] = u_rc.size_record_q.rate_sum == rate_sum_of(
      head_group
  ) + rc_bits_t'(CreditBits);
  assign head_record_terms[1] = u_rc.size_record_q.room == room_of(head_group);
  assign head_record_terms[2] = u_rc.size_record_q.removal == removal_of(head_group);
  assign head_record_terms[3] = u_rc.size_record_q.rate_margin == rate_margin_of(head_group);
  assign head_record_terms[4] = u_rc.size_record_q.room_margin == room_margin_of(head_group);

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 48)
  ) head_record_p (
      .clk  (clk),
      .holds(!rst_n || (open_now < 3'(issue_first)) || &head_record_terms)
  );

  // Size side: C(s - 1) in c_q and in the harness's running sum

  logic [1:0] fill_state_terms;

  assign fill_state_terms[0] = u_rc.size_ptr_q == size_index[1:0];
  assign fill_state_terms[1] = !known_at[open_now+1] || ((u_rc.c_q == fill_at[open_now+1]) &&
      (stuff_valid ? ((done_group == '0) || (rc_bits_t'(fill_q) == fill_at[open_now+2])) &&
       (rc_bits_t'(done_size_q) <= smax_at[open_now+1]) :
       (rc_bits_t'(fill_q) == fill_at[open_now+1])));

  udc_formal_claim #(
      .Prove(Part == 0 || Part == 49)
  ) fill_state_p (
      .clk  (clk),
      .holds(!rst_n || &fill_state_terms)
  );

  // Buffer chain of every sized group, and the guard bound of every group with its QP out
  for (genvar d = 1; d <= 5; d++) begin : gen_chain
    logic [1:0] chain_terms;

    assign chain_terms[0] = fill_at[d] >= removal_of(group_at[d]);
    assign chain_terms[1] = fill_at[d] <= bits_max(
        fill_before(d, 1) + smax_at[d], removal_of(group_at[d])
    );

    udc_formal_claim #(
        .Prove(Part == 0 || Part == 50 + d)
    ) chain_p (
        .clk  (clk),
        .holds(!rst_n || !sized_at[d] || &chain_terms)
    );
  end

  for (genvar d = 1; d <= 3; d++) begin : gen_guard
    group_t   group;
    rc_bits_t through_prior;
    rc_bits_t through_second;
    rc_bits_t through_last;

    assign group          = group_at[d];
    assign through_prior  = fill_before(d, 3) + smax_before(d, 2) + smax_before(d, 1) + smax_at[d];
    assign through_second = removal_of(group - group_t'(2)) + smax_before(d, 1) + smax_at[d];
    assign through_last   = removal_of(group - group_t'(1)) + smax_at[d];

    logic [4:0] guard_terms;

    assign guard_terms[0] = through_prior <= cap_of(group);
    assign guard_terms[1] = through_second <= cap_of(group);
    assign guard_terms[2] = through_last <= cap_of(group);
    assign guard_terms[3] = removal_of(group) <= cap_of(group);
    assign guard_terms[4] = qp_at[d] <= QpW'(QpMax);

    udc_formal_claim #(
        .Prove(Part == 0 || Part == 60 + d)
    ) guard_p (
        .clk  (clk),
        .holds(!rst_n || !issued_at[d] || &guard_terms)
    );
  end

  // COVERAGE
  slice_end_c :
  cover property (@(posedge clk) rst_n && stuff_valid && done_index_q == IndexW'(SliceGroups - 1));

  stuffed_c :
  cover property (@(posedge clk) rst_n && stuff_valid && stuff != '0);

endmodule
