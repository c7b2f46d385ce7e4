// Rate controller: QP of every group from the virtual buffer, and the stuffing that keeps it full.
module udc_rc
  import udc_pkg::*;
  import udc_rc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  udc_cfg_sets_t              cfg_sets,
    input  logic          [       1:0] cfg_sets_load,
    input  logic                       pred_rc_qp_req_valid,
    // A tag carries fields for every unit, and this unit reads only its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input  udc_gtag_t                  pred_rc_qp_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       pred_rc_qp_req_flat,
    output logic                       rc_pred_qp_valid,
    output logic          [   QpW-1:0] rc_pred_qp,
    input  logic                       pred_rc_size_valid,
    input  logic          [ SizeW-1:0] pred_rc_size,
    /* verilator lint_off UNUSEDSIGNAL */
    input  udc_gtag_t                  pred_rc_size_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       rc_ec_stuff_valid,
    output logic          [StuffW-1:0] rc_ec_stuff,
    output logic                       rc_stat_overflow
);

  // LOCAL TYPES
  localparam int unsigned RingDepth = 4;  // groups between a QP request and its size
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned CountW = 2;  // groups of the slice so far, saturating at 3
  localparam int unsigned IdxW = $clog2(QpTableEntries);
  localparam int unsigned PairW = RateQW + 1;
  localparam int unsigned IncPairW = IncW + 1;

  // The request side and the size side run apart by up to three groups. They meet in two
  // four-entry rings indexed by the group number: a record per request for the group's size,
  // and the state after each size for the QP request three groups later.
  typedef struct packed {
    rc_bits_t rate_sum;     // R(n) + J x rq
    rc_bits_t room;         // E(n)
    rc_bits_t removal;      // R(n - K)
    rc_head_t rate_margin;  // R(n) + J x rq - R(n - K)
    rc_head_t room_margin;  // E(n) - R(n - K)
  } rc_record_t;

  // Size side to request side, the state after group n for the QP of group n + 3.
  typedef struct packed {
    logic [NumThresholds-1:0] flags;       // F(n) >= T(i)
    rc_head_t                 rate_slack;  // R(n) + J x rq - C(n)
    rc_head_t                 room_slack;  // E(n) - C(n)
  } rc_result_t;

  // Set-dependent values of one request, narrow enough to be formed for both sets and picked
  // by the tag's set bit last.
  typedef struct packed {
    units_e                unit_set;
    logic [IncW-1:0]       room_inc;
    logic [QpW-1:0]        qp_start;
    logic [QpW-1:0]        qp_max;
    logic [BpcW-1:0]       bpc;
    logic [RateQW-1:0]     rate_q;
    rc_bits_t              room_start;
    rc_head_t              room_start_sat;
    rc_head_t              rate_start;
    rc_bits_t              rate_first;
    logic [PicHeightW-1:0] lines_after;
    logic                  next_last_row;
    logic [DelayW-1:0]     lag_start;       // K - 1
  } rc_view_t;

  // FUNCTIONS
  function automatic logic [IdxW-1:0] count_flags(input logic [NumThresholds-1:0] flags);
    logic [15:0]      padded;
    logic [ 7:0][1:0] pairs;
    logic [ 3:0][2:0] quads;
    logic [ 1:0][3:0] octets;
    padded = 16'(flags);
    for (int i = 0; i < 8; i++) begin
      pairs[i] = 2'(padded[2*i]) + 2'(padded[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    return IdxW'(octets[0]) + IdxW'(octets[1]);
  endfunction

  // SET REGISTERS
  rc_set_t     [1:0] set_q;
  rc_derived_t [1:0] derived_q;

  udc_rc_set u_set (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_sets     (cfg_sets),
      .cfg_sets_load(cfg_sets_load),
      .set_q        (set_q),
      .derived_q    (derived_q)
  );

  // REQUEST STAGE 0
  logic req_accept;
  logic req_first;
  rc_view_t [1:0] set_view;
  rc_view_t req_view;
  logic slice_set_q;
  logic [1:0] cur_restart_set;
  logic [1:0] cur_advance_set;
  logic [CountW-1:0] group_count_q;
  logic [CountW-1:0] group_count_now;
  logic index_below_two;
  logic index_below_three;
  logic [RingW-1:0] req_ptr_q;
  logic [RingW-1:0] req_result_ptr;

  logic cur_restart;
  logic cur_advance;
  logic catchup_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GroupW-1:0] cur_group;  // observed by the checker
  logic [1:0][GroupW-1:0] cur_group_set;
  logic [GroupW-1:0] lag_group;  // the lagged sequence serves its sum only
  logic [RateQW-1:0] lag_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RateQW-1:0] cur_rate;
  logic [SliceBitsW-1:0] cur_sum;
  logic [1:0][RateQW-1:0] cur_rate_set;
  logic [1:0][SliceBitsW-1:0] cur_sum_set;
  logic lag_on_q;
  logic lag_on_now;
  logic [DelayW-1:0] lag_left_q;
  logic [DelayW-1:0] lag_left_now;
  logic lag_due;
  logic lag_restart;
  logic lag_advance;
  logic [SliceBitsW-1:0] lag_sum;

  logic [PicHeightW-1:0] lines_after_q;
  logic next_last_row_q;

  logic [IncW-1:0] req_room_inc;
  logic [RateQW-1:0] req_rate;
  rc_bits_t req_rate_sum;
  rc_bits_t req_removal;
  rc_bits_t room_q;
  rc_bits_t room_prev;
  rc_bits_t room_now;
  rc_head_t prev_rate_margin;
  rc_head_t prev_room_margin;

  rc_head_t rate_margin2_q;
  rc_head_t room_margin2_q;
  rc_head_t room_start_sat_q;
  rc_head_t rate_start_q;
  logic [RateQW-1:0] rate1_q;
  logic [PairW-1:0] rate_pair_q;
  logic [IncW-1:0] room_inc1_q;
  logic [IncPairW-1:0] room_inc_pair_q;
  rc_head_t rate_margin1;
  rc_head_t rate_margin2;
  rc_head_t room_margin1;
  rc_head_t room_margin2;
  logic [RateQW-1:0] rate1;
  logic [PairW-1:0] rate_pair;
  logic [IncW-1:0] room_inc1;
  logic [IncPairW-1:0] room_inc_pair;

  rc_result_t [RingDepth-1:0] result_q;
  rc_head_t prior_rate_slack;
  rc_head_t prior_room_slack;
  logic q1_valid_q;
  logic [SmaxW-1:0] smax_last_q;
  logic [SmaxW-1:0] smax_prev_q;
  logic [SmaxW-1:0] smax_before_last;
  rc_head_t base_rate_c;
  rc_head_t base_room_c;
  rc_head_t base_rate_2;
  rc_head_t base_room_2;
  rc_head_t head_rate_c;
  rc_head_t head_room_c;
  rc_head_t head_rate_2;
  rc_head_t head_room_2;
  rc_head_t head_rate_1;
  rc_head_t head_room_1;

  // The lagged sequence reads only the rate fields of a set.
  /* verilator lint_off UNUSEDSIGNAL */
  rc_set_t slice_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_accept = pred_rc_qp_req_valid;
  assign req_first = pred_rc_qp_req_tag.slice_first;
  assign slice_set = set_q[slice_set_q];
  assign req_view = set_view[pred_rc_qp_req_tag.set_id];

  // Group index in the slice
  assign group_count_now = req_first ? '0 : group_count_q;
  assign index_below_two = (group_count_now < CountW'(2));
  assign index_below_three = (group_count_now < CountW'(3));
  assign req_result_ptr = req_ptr_q + RingW'(1);

  // Rate sequences
  // Each set has its own current sequence, so a slice restarts one without a set select in
  // front of its first step. The sequence then catches up one group in the next cycle and
  // shows group n at request n from the second request on.
  assign cur_restart = req_accept && req_first;
  assign cur_advance = (req_accept && !req_first) || catchup_q;

  for (genvar set = 0; set < 2; set++) begin : g_cur
    assign cur_restart_set[set] = cur_restart && (pred_rc_qp_req_tag.set_id == 1'(set));
    assign cur_advance_set[set] = cur_advance && (slice_set_q == 1'(set));

    udc_rate_seq u_rate_cur (
        .clk     (clk),
        .rst_n   (rst_n),
        .restart (cur_restart_set[set]),
        .advance (cur_advance_set[set]),
        .rate_q  (set_q[set].rate_q),
        .rate_r  (set_q[set].rate_r),
        .groups  (set_q[set].groups),
        .group   (cur_group_set[set]),
        .rate    (cur_rate_set[set]),
        .rate_sum(cur_sum_set[set])
    );
  end

  assign cur_group = cur_group_set[slice_set_q];
  assign cur_rate = cur_rate_set[slice_set_q];
  assign cur_sum = cur_sum_set[slice_set_q];

  // The lagged sequence restarts at group K - 1 of the slice. Validation keeps K at 3 or more,
  // so that group is never the slice's first and the slice register already holds its set.
  assign lag_on_now = !req_first && lag_on_q;
  assign lag_left_now = req_first ? req_view.lag_start : lag_left_q;
  assign lag_due = (lag_left_now == '0);
  assign lag_restart = req_accept && !lag_on_now && lag_due;
  assign lag_advance = req_accept && lag_on_now;

  udc_rate_seq u_rate_lag (
      .clk     (clk),
      .rst_n   (rst_n),
      .restart (lag_restart),
      .advance (lag_advance),
      .rate_q  (slice_set.rate_q),
      .rate_r  (slice_set.rate_r),
      .groups  (slice_set.groups),
      .group   (lag_group),
      .rate    (lag_rate),
      .rate_sum(lag_sum)
  );

  // Request view of each set
  // The set bit of the tag picks from these narrow results. A select ahead of them would load
  // that input with every field of a set.
  for (genvar set = 0; set < 2; set++) begin : g_view
    rc_bits_t                               start_frame;
    rc_bits_t                               start_next;
    rc_head_t                               start_frame_sat;
    rc_head_t                               start_next_sat;
    logic     [    PicHeightW-1:0]          lines_left;
    logic     [ NumThresholds-1:0]          flags;
    logic     [QpTableEntries-1:0][QpW-1:0] table_pick;
    rc_view_t                               view;

    // Last slice row of the frame
    // Both candidates come from registers, so the frame flag of the tag is the last select.
    assign start_frame = set_q[set].single_row ? derived_q[set].room_start_last :
        derived_q[set].room_start;
    assign start_next = next_last_row_q ? derived_q[set].room_start_last :
        derived_q[set].room_start;
    assign start_frame_sat = set_q[set].single_row ? derived_q[set].room_start_last_sat :
        derived_q[set].room_start_sat;
    assign start_next_sat = next_last_row_q ? derived_q[set].room_start_last_sat :
        derived_q[set].room_start_sat;
    assign lines_left = pred_rc_qp_req_tag.frame_first ? set_q[set].pic_height : lines_after_q;

    // Table, first line and flatness
    assign flags = index_below_three ? set_q[set].start_flags : result_q[req_result_ptr].flags;

    always_comb begin
      for (int i = 0; i < QpTableEntries; i++) begin
        table_pick[i] = pred_rc_qp_req_tag.first_line ? derived_q[set].table_first[i] :
            set_q[set].table_norm[i];
        if (pred_rc_qp_req_flat && (table_pick[i] > set_q[set].flat_qp)) begin
          table_pick[i] = set_q[set].flat_qp;
        end
      end
    end

    always_comb begin
      view.unit_set = units_of(set_q[set].chroma, pred_rc_qp_req_tag);
      if (pred_rc_qp_req_tag.line_first) begin
        view.room_inc = derived_q[set].line_step[pred_rc_qp_req_tag.chroma_lines];
      end else begin
        view.room_inc = IncW'(smax_at_qpmax(view.unit_set));
      end
      view.qp_start = table_pick[count_flags(flags)];
      view.qp_max = set_q[set].qp_max;
      view.bpc = set_q[set].bpc;
      view.rate_q = set_q[set].rate_q;
      view.room_start = pred_rc_qp_req_tag.frame_first ? start_frame : start_next;
      view.room_start_sat = pred_rc_qp_req_tag.frame_first ? start_frame_sat : start_next_sat;
      view.rate_start = derived_q[set].rate_start;
      view.rate_first = derived_q[set].rate_first;
      view.lines_after = lines_left - PicHeightW'(set_q[set].slice_height);
      view.next_last_row = (view.lines_after == PicHeightW'(set_q[set].slice_height));
      view.lag_start = set_q[set].removal_delay - DelayW'(1);
    end

    assign set_view[set] = view;
  end

  // Rate, removal and room of group n
  assign req_room_inc = req_view.room_inc;
  assign req_rate = req_first ? req_view.rate_q : cur_rate;
  assign req_rate_sum = req_first ? req_view.rate_first :
      rc_bits_t'(cur_sum) + rc_bits_t'(rate_start_q);
  assign req_removal = lag_on_now ? rc_bits_t'(lag_sum) : '0;

  assign room_prev = req_first ? req_view.room_start : room_q;
  assign room_now = room_prev + rc_bits_t'(req_room_inc);

  // History of groups n - 1 and n - 2; none before the first group of a slice
  assign rate_margin1 = req_first ? req_view.rate_start : prev_rate_margin;
  assign rate_margin2 = req_first ? req_view.rate_start : rate_margin2_q;
  assign room_margin1 = req_first ? req_view.room_start_sat : prev_room_margin;
  assign room_margin2 = req_first ? req_view.room_start_sat : room_margin2_q;
  assign rate1 = req_first ? '0 : rate1_q;
  assign rate_pair = req_first ? '0 : rate_pair_q;
  assign room_inc1 = req_first ? '0 : room_inc1_q;
  assign room_inc_pair = req_first ? '0 : room_inc_pair_q;

  // State after group n - 3
  always_comb begin
    if (index_below_three) begin
      prior_rate_slack = req_first ? req_view.rate_start : rate_start_q;
      prior_room_slack = req_first ? req_view.room_start_sat : room_start_sat_q;
    end else begin
      prior_rate_slack = result_q[req_result_ptr].rate_slack;
      prior_room_slack = result_q[req_result_ptr].room_slack;
    end
  end

  // Guard terms: Y projected over groups n - 2 and n - 1 against cap(n)
  assign smax_before_last = index_below_two ? '0 : (q1_valid_q ? smax_last_q : smax_prev_q);

  // The rate and the increment of group n come from the tag late, so they are added last.
  assign base_rate_c = prior_rate_slack + rc_head_t'(rate_pair) - rc_head_t'(smax_before_last);
  assign base_room_c = prior_room_slack + rc_head_t'(room_inc_pair) - rc_head_t'(smax_before_last);
  assign base_rate_2 = rate_margin2 + rc_head_t'(rate1);
  assign base_room_2 = room_margin2 + rc_head_t'(room_inc1);

  assign head_rate_c = base_rate_c + rc_head_t'(req_rate);
  assign head_room_c = base_room_c + rc_head_t'(req_room_inc);
  assign head_rate_2 = base_rate_2 + rc_head_t'(req_rate);
  assign head_room_2 = base_room_2 + rc_head_t'(req_room_inc);
  assign head_rate_1 = rate_margin1 + rc_head_t'(req_rate);
  assign head_room_1 = room_margin1 + rc_head_t'(req_room_inc);

  // Request side state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_set_q      <= 1'b0;
      group_count_q    <= '0;
      req_ptr_q        <= '0;
      lag_on_q         <= 1'b0;
      lag_left_q       <= '0;
      lines_after_q    <= '0;
      next_last_row_q  <= 1'b0;
      room_q           <= '0;
      room_start_sat_q <= '0;
      rate_start_q     <= '0;
      rate_margin2_q   <= '0;
      room_margin2_q   <= '0;
      rate1_q          <= '0;
      rate_pair_q      <= '0;
      room_inc1_q      <= '0;
      room_inc_pair_q  <= '0;
    end else if (req_accept) begin
      group_count_q  <= (group_count_now == CountW'(3)) ? group_count_now :
          group_count_now + CountW'(1);
      req_ptr_q <= req_ptr_q + RingW'(1);
      lag_on_q <= lag_on_now || lag_due;
      lag_left_q <= lag_left_now - DelayW'(1);
      room_q <= room_now;
      rate_margin2_q <= rate_margin1;
      room_margin2_q <= room_margin1;
      rate1_q <= req_rate;
      rate_pair_q <= PairW'(rate1) + PairW'(req_rate);
      room_inc1_q <= req_room_inc;
      room_inc_pair_q <= IncPairW'(room_inc1) + IncPairW'(req_room_inc);
      if (req_first) begin
        slice_set_q      <= pred_rc_qp_req_tag.set_id;
        lines_after_q    <= req_view.lines_after;
        next_last_row_q  <= req_view.next_last_row;
        room_start_sat_q <= req_view.room_start_sat;
        rate_start_q     <= req_view.rate_start;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      catchup_q <= 1'b0;
    end else if (cur_restart || catchup_q) begin
      catchup_q <= cur_restart;
    end
  end

  // REQUEST STAGE 1
  logic                 q1_first_q;
  logic     [RingW-1:0] q1_ptr_q;
  units_e               q1_units_q;
  logic     [ BpcW-1:0] q1_bpc_q;
  logic     [  QpW-1:0] q1_qp_start_q;
  logic     [  QpW-1:0] q1_qp_max_q;
  rc_head_t             q1_head_rate_1_q;
  rc_head_t             q1_head_room_1_q;
  rc_head_t             q1_head_rate_c_q;
  rc_head_t             q1_head_room_c_q;
  rc_head_t             q1_head_rate_2_q;
  rc_head_t             q1_head_room_2_q;
  rc_bits_t             q1_rate_sum_q;
  rc_bits_t             q1_room_q;
  rc_bits_t             q1_removal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= 1'b0;
    end else if (req_accept || q1_valid_q) begin
      q1_valid_q <= req_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_first_q       <= 1'b0;
      q1_ptr_q         <= '0;
      q1_units_q       <= UnitsFull;
      q1_bpc_q         <= '0;
      q1_qp_start_q    <= '0;
      q1_qp_max_q      <= '0;
      q1_head_rate_1_q <= '0;
      q1_head_room_1_q <= '0;
      q1_head_rate_c_q <= '0;
      q1_head_room_c_q <= '0;
      q1_head_rate_2_q <= '0;
      q1_head_room_2_q <= '0;
      q1_rate_sum_q    <= '0;
      q1_room_q        <= '0;
      q1_removal_q     <= '0;
    end else if (req_accept) begin
      q1_first_q       <= req_first;
      q1_ptr_q         <= req_ptr_q;
      q1_units_q       <= req_view.unit_set;
      q1_bpc_q         <= req_view.bpc;
      q1_qp_start_q    <= req_view.qp_start;
      q1_qp_max_q      <= req_view.qp_max;
      q1_head_rate_1_q <= head_rate_1;
      q1_head_room_1_q <= head_room_1;
      q1_head_rate_c_q <= head_rate_c;
      q1_head_room_c_q <= head_room_c;
      q1_head_rate_2_q <= head_rate_2;
      q1_head_room_2_q <= head_room_2;
      q1_rate_sum_q    <= req_rate_sum;
      q1_room_q        <= room_now;
      q1_removal_q     <= req_removal;
    end
  end

  // Guard search over all QPs in parallel
  smax_row_t                      smax_row_now;
  logic      [SmaxW-1:0]          smax_last;
  logic      [NumQp-1:0][SmaxW:0] smax_pair;
  rc_head_t                       head_1;
  logic      [NumQp-1:0]          qp_fits;
  logic      [NumQp-1:0]          qp_fits_below;
  logic      [NumQp-1:0]          qp_at_start;
  logic      [NumQp-1:0]          qp_ok;
  logic      [NumQp-1:0]          qp_pick;
  logic      [  QpW-1:0]          qp_pick_value;
  logic      [SmaxW-1:0]          smax_pick_value;
  logic      [  QpW-1:0]          qp_issue;
  logic      [SmaxW-1:0]          smax_issue;

  assign smax_row_now = smax_lookup(q1_bpc_q, q1_units_q);
  assign smax_last = q1_first_q ? '0 : smax_last_q;

  // The size of group n - 1 is added to each QP's size rather than taken from the limits,
  // which keeps a wide subtract out of the loop through smax_last_q. The four limits over two
  // groups are compared one by one and not through their minimum, which would put a compare
  // and a wide select ahead of every QP's compare.
  assign head_1 = head_min(q1_head_rate_1_q, q1_head_room_1_q);

  always_comb begin
    for (int qp = 0; qp < NumQp; qp++) begin
      smax_pair[qp] = (SmaxW + 1)'(smax_row_now[qp]) + (SmaxW + 1)'(smax_last);
      qp_fits[qp] = (rc_head_t'(smax_row_now[qp]) <= head_1) &&
          (rc_head_t'(smax_pair[qp]) <= q1_head_rate_c_q) &&
          (rc_head_t'(smax_pair[qp]) <= q1_head_room_c_q) &&
          (rc_head_t'(smax_pair[qp]) <= q1_head_rate_2_q) &&
          (rc_head_t'(smax_pair[qp]) <= q1_head_room_2_q);
      qp_at_start[qp] = (QpW'(qp) == q1_qp_start_q);
      qp_ok[qp] = (QpW'(qp) <= q1_qp_max_q) && (QpW'(qp) >= q1_qp_start_q) && qp_fits[qp];
    end
  end

  // Lowest QP that fits
  // Every midpoint row falls as the QP rises, so the QPs that fit run from one QP to the top.
  // The lowest in range is then the one at the start or above a QP that does not fit, with no
  // priority chain across the row. The checker holds the rows to that order.
  assign qp_fits_below = {qp_fits[NumQp-2:0], 1'b0};

  always_comb begin
    qp_pick_value   = '0;
    smax_pick_value = '0;
    for (int qp = 0; qp < NumQp; qp++) begin
      qp_pick[qp] = qp_ok[qp] && (qp_at_start[qp] || !qp_fits_below[qp]);
      qp_pick_value |= qp_pick[qp] ? QpW'(qp) : '0;
      smax_pick_value |= qp_pick[qp] ? smax_row_now[qp] : '0;
    end
  end

  assign qp_issue   = (|qp_ok) ? qp_pick_value : q1_qp_max_q;
  assign smax_issue = (|qp_ok) ? smax_pick_value : smax_at_qpmax(q1_units_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smax_last_q <= '0;
      smax_prev_q <= '0;
      rc_pred_qp  <= '0;
    end else if (q1_valid_q) begin
      smax_last_q <= smax_issue;
      smax_prev_q <= smax_last;
      rc_pred_qp  <= qp_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_pred_qp_valid <= 1'b0;
    end else if (q1_valid_q || rc_pred_qp_valid) begin
      rc_pred_qp_valid <= q1_valid_q;
    end
  end

  // Margins of the group in stage 1
  // They are formed from the stage 1 registers rather than ahead of them, which keeps a
  // subtract and a saturation off the request input. The next request reads them as group
  // n - 1.
  assign prev_rate_margin = saturate(q1_rate_sum_q - q1_removal_q);
  assign prev_room_margin = saturate(q1_room_q - q1_removal_q);

  // Record of group n for its size
  rc_record_t                 record_now;
  rc_record_t [RingDepth-1:0] record_q;

  always_comb begin
    record_now.rate_sum    = q1_rate_sum_q;
    record_now.room        = q1_room_q;
    record_now.removal     = q1_removal_q;
    record_now.rate_margin = prev_rate_margin;
    record_now.room_margin = prev_room_margin;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (q1_valid_q) begin
      record_q[q1_ptr_q] <= record_now;
    end
  end

  // SIZE STAGE
  // Every term is taken against C(n - 1) from registers first, so the size arrives at one add.
  logic                           size_first;
  /* verilator lint_off UNUSEDSIGNAL */
  rc_set_t                        size_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumThresholds-1:0] size_zero_flags;
  logic       [        RingW-1:0] size_ptr_q;
  logic       [        RingW-1:0] head_ptr_next;
  rc_record_t                     size_record_q;
  rc_bits_t                       c_q;
  rc_bits_t                       fill_base;
  rc_bits_t                       stuff_base;
  logic                           removal_over;
  rc_bits_t                       rate_base;
  rc_bits_t                       room_base;
  rc_bits_t                       c_sum;
  rc_bits_t                       fill_now;
  rc_bits_t                       stuff_diff;
  logic                           stuff_take;
  logic       [       StuffW-1:0] stuff_now;
  rc_bits_t                       c_next;
  logic                           over_now;
  rc_result_t                     result_now;

  assign size_first = pred_rc_size_tag.slice_first;
  assign size_set = set_q[pred_rc_size_tag.set_id];
  assign size_zero_flags = size_set.start_flags;

  // Head of the record ring
  // The record of the next size is held in its own register, from the ring when the head moves
  // on or from stage 1 when that writes the head entry. The size stage then starts from one
  // register and not from a ring read.
  assign head_ptr_next = pred_rc_size_valid ? size_ptr_q + RingW'(1) : size_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_record_q <= '0;
    end else if (q1_valid_q && (q1_ptr_q == head_ptr_next)) begin
      size_record_q <= record_now;
    end else if (pred_rc_size_valid) begin
      size_record_q <= record_q[head_ptr_next];
    end
  end

  // The first group of a slice starts from C(-1) = 0. Both cases are formed from registers, and
  // the slice flag of the tag input only picks one.
  assign fill_base = size_first ? -size_record_q.removal : c_q - size_record_q.removal;
  assign stuff_base = size_first ? size_record_q.removal : size_record_q.removal - c_q;
  assign rate_base = size_first ? size_record_q.rate_sum : size_record_q.rate_sum - c_q;
  assign room_base = size_first ? size_record_q.room : size_record_q.room - c_q;

  assign c_sum = size_first ? rc_bits_t'(pred_rc_size) : c_q + rc_bits_t'(pred_rc_size);
  assign fill_now = fill_base + rc_bits_t'(pred_rc_size);  // F(n) before stuffing
  assign stuff_diff = stuff_base - rc_bits_t'(pred_rc_size);
  assign stuff_take = (stuff_diff > 0);
  assign stuff_now = stuff_take ? StuffW'(stuff_diff) : '0;
  assign c_next = stuff_take ? size_record_q.removal : c_sum;
  // cap(n) = min(R(n) + J x rq, E(n)) is exceeded when either bound is.
  assign removal_over = (size_record_q.removal > size_record_q.rate_sum) ||
      (size_record_q.removal > size_record_q.room);
  assign over_now = stuff_take ? removal_over :
      (rate_base < rc_bits_t'(pred_rc_size)) || (room_base < rc_bits_t'(pred_rc_size));

  // F(n) = C(n) - R(n - K) against every threshold. A stuffed group has F(n) = 0, which only
  // the zero thresholds pass, and its unstuffed fill is negative and passes none.
  always_comb begin
    for (int i = 0; i < NumThresholds; i++) begin
      result_now.flags[i] = size_zero_flags[i] || (fill_now >= rc_bits_t'(size_set.thresh[i]));
    end
    if (stuff_take) begin
      result_now.rate_slack = size_record_q.rate_margin;
      result_now.room_slack = size_record_q.room_margin;
    end else begin
      result_now.rate_slack = saturate(rate_base - rc_bits_t'(pred_rc_size));
      result_now.room_slack = saturate(room_base - rc_bits_t'(pred_rc_size));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_ptr_q  <= '0;
      c_q         <= '0;
      result_q    <= '0;
      rc_ec_stuff <= '0;
    end else if (pred_rc_size_valid) begin
      size_ptr_q           <= size_ptr_q + RingW'(1);
      c_q                  <= c_next;
      result_q[size_ptr_q] <= result_now;
      rc_ec_stuff          <= stuff_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_ec_stuff_valid <= 1'b0;
      rc_stat_overflow  <= 1'b0;
    end else if (pred_rc_size_valid || rc_ec_stuff_valid) begin
      rc_ec_stuff_valid <= pred_rc_size_valid;
      rc_stat_overflow  <= pred_rc_size_valid && over_now;
    end
  end

endmodule
