// Bound checker of udc_pred: cadence, QP and window timing, error bound and group size.
module udc_pred_chk
  import udc_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input udc_cfg_sets_t                cfg_sets,
    input logic                         ife_pred_group_valid,
    input udc_sgroup_t                  ife_pred_group,
    input logic                         lbuf_pred_above_valid,
    input logic                         pred_rc_qp_req_valid,
    input udc_gtag_t                    pred_rc_qp_req_tag,
    input logic                         rc_pred_qp_valid,
    input logic          [     QpW-1:0] rc_pred_qp,
    input logic                         ich_pred_cand_valid,
    input udc_ich_cand_t                ich_pred_cand,
    input logic                         pred_rc_size_valid,
    input logic          [   SizeW-1:0] pred_rc_size,
    input udc_gtag_t                    pred_rc_size_tag,
    input logic                         pred_ec_group_valid,
    input udc_cgroup_t                  pred_ec_group,
    input logic                         pred_lbuf_wr_valid,
    input udc_gtag_t                    pred_lbuf_wr_tag,
    input udc_pixel_t    [GroupPix-1:0] pred_lbuf_wr_pix,
    input logic          [ NumComp-1:0] pred_lbuf_wr_comp,
    input logic                         front_loop_valid,
    input udc_gtag_t                    front_loop_tag,
    input logic          [ NumComp-1:0] front_loop_unit_present,
    input logic          [     QpW-1:0] front_loop_qp,
    input logic                         front_loop_subsampled,
    input logic                         front_loop_bp_use,
    input logic          [ NumComp-1:0] front_loop_left_first
);

  localparam int unsigned ExitLatency = 7;
  localparam int unsigned EntryToExit = ExitLatency - PredEntryLatency;
  localparam int unsigned LoopCycles = 3;
  localparam int unsigned QpLookahead = 3;
  localparam int unsigned MaxUnitWidth = 12;
  localparam int unsigned OutstandingW = 4;
  localparam int unsigned FlagBits = 1;
  localparam int unsigned MidFieldBits = 3;  // 10 0
  localparam int unsigned IchFieldBits = 4;  // 10 10
  localparam int unsigned BpNewFieldBits = 10;  // 10 110 and the vector
  localparam int unsigned BpRepeatFieldBits = 5;  // 10 111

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

  // PAST WINDOW
  // A reset of a cycle or two drops groups that a deep $past still holds, so the latency
  // properties start again only once the longest latency has passed after the reset.
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [SettleW-1:0] since_reset_q;
  logic               settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != SettleW'(SettleCycles)) begin
      since_reset_q <= since_reset_q + SettleW'(1);
    end
  end

  assign settled = since_reset_q == SettleW'(SettleCycles);

  // GROUP SIZE FROM THE CODED FIELDS
  function automatic int unsigned pad_len(input int unsigned len, input int unsigned floor_len);
    return (len < floor_len) ? floor_len : len;
  endfunction

  function automatic int unsigned group_size(
      input udc_mode_e mode, input logic repeat_vector, input logic [NumComp-1:0] unit_present,
      input logic [NumComp-1:0][WidthW-1:0] width, input logic [NumComp-1:0][WidthW-1:0] prefix,
      input logic subsampled);
    int unsigned total;
    total = 0;
    for (int c = 0; c < NumComp; c++) begin
      int unsigned len;
      int unsigned floor_len;
      floor_len = (c != 0 && subsampled) ? MinSubUnitBits : MinUnitBits;
      case (mode)
        ModeIch: len = (c == 0) ? FlagBits + IchFieldBits + HistoryIndexW : HistoryIndexW;
        ModeMid: len = GroupPix * int'(width[c]) + ((c == 0) ? FlagBits + MidFieldBits : 0);
        default: begin
          if (c == 0) begin
            len = FlagBits + ((prefix[c] == '0) ? 1 : int'(prefix[c]) + 2) +
                GroupPix * int'(width[c]);
            if (mode == ModeBp) begin
              len += repeat_vector ? BpRepeatFieldBits : BpNewFieldBits;
            end
          end else begin
            len = int'(prefix[c]) + 1 + GroupPix * int'(width[c]);
          end
        end
      endcase
      if (unit_present[c]) begin
        total += pad_len(len, floor_len);
      end
    end
    return total;
  endfunction

  // value fits the unit width: signed residuals in P-mode, unsigned samples in midpoint
  function automatic logic values_fit(
      input udc_mode_e mode, input logic [NumComp-1:0] unit_present,
      input logic [NumComp-1:0][WidthW-1:0] width,
      input logic [NumComp-1:0][GroupPix-1:0][ResidualW-1:0] values);
    logic fit;
    fit = 1'b1;
    for (int c = 0; c < NumComp; c++) begin
      int bits;
      bits = int'(width[c]);
      for (int j = 0; j < GroupPix; j++) begin
        int value;
        value = int'($signed(values[c][j]));
        if (mode == ModeMid) begin
          if (int'(values[c][j]) >= (1 << bits)) fit = 1'b0;
        end else if (mode != ModeIch && unit_present[c]) begin
          if (bits == 0) begin
            if (value != 0) fit = 1'b0;
          end else if (value < -(1 << (bits - 1)) || value > (1 << (bits - 1)) - 1) begin
            fit = 1'b0;
          end
        end
      end
    end
    return fit;
  endfunction

  // Every coded sample is within its error bound and its range. Subsampled chroma arrives
  // padded, so only luma and 4:4:4 samples repeat the last real pixel here.
  function automatic logic within_bound(
      input udc_pixel_t [GroupPix-1:0] source, input logic [1:0] last_pix,
      input udc_pixel_t [GroupPix-1:0] rec, input logic [NumComp-1:0] coded, input logic subsampled,
      input logic [BpcW-1:0] bpc, input logic ycbcr, input logic [QpW-1:0] qp);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NumComp; c++) begin
      int depth;
      int shift;
      int bound;
      depth = int'(bpc) + ((c != 0 && !ycbcr) ? 1 : 0);
      shift = (c == 0) ? int'(qp) / 2 : (int'(qp) + 1) / 2 + depth - int'(bpc);
      bound = (shift == 0) ? 0 : (1 << (shift - 1));
      for (int j = 0; j < GroupPix; j++) begin
        int x;
        int r;
        x = int'(source[j][c]);
        if ((c == 0 || !subsampled) && j > int'(last_pix)) begin
          x = int'(source[last_pix][c]);
        end
        r = int'(rec[j][c]);
        if (coded[c] && r > (1 << depth) - 1) ok = 1'b0;
        if (coded[c] && (x - r > bound || r - x > bound)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  udc_cfg_t in_cfg;
  udc_cfg_t exit_cfg;
  udc_cfg_t qp_cfg;

  assign in_cfg   = cfg_sets[ife_pred_group.tag.set_id];
  assign exit_cfg = cfg_sets[pred_ec_group.tag.set_id];
  assign qp_cfg   = cfg_sets[pred_rc_qp_req_tag.set_id];

  // Only some fields of the configuration and tags are checked here.
  logic unused_fields;
  assign unused_fields = ^{in_cfg, exit_cfg, qp_cfg, ich_pred_cand, front_loop_tag, pred_ec_group};

  // INPUT CADENCE
  // After a group of n real pixels the next group comes no earlier than n cycles later.
  group_gap_short_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_pred_group_valid && ife_pred_group.tag.last_pix != 2'd0 |=> !ife_pred_group_valid)
  else $error("group follows a group of two or three pixels after one cycle");

  group_gap_full_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    ife_pred_group_valid && ife_pred_group.tag.last_pix == 2'd2 |=> ##1 !ife_pred_group_valid)
  else $error("group follows a full group after two cycles");

  short_group_last_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_pred_group_valid && ife_pred_group.tag.last_pix != 2'd2 |-> ife_pred_group.tag.line_last)
  else $error("short group inside a line");

  // LOOP CADENCE
  // Inside a line the loop takes a group at most every three cycles.
  loop_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    front_loop_valid && !front_loop_tag.line_last |=> !front_loop_valid [* (LoopCycles - 1)])
  else $error("two groups of one line less than three cycles apart in the loop");

  loop_gap_last_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    front_loop_valid && front_loop_tag.line_last && front_loop_tag.last_pix != 2'd0
    |=> !front_loop_valid)
  else $error("a line of two or three pixels in its last group followed after one cycle");

  logic [GroupW-1:0] loop_next_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_next_group_q <= '0;
    end else if (front_loop_valid) begin
      loop_next_group_q <= front_loop_tag.group + GroupW'(1);
    end
  end

  loop_order_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    front_loop_valid |-> front_loop_tag.line_first || front_loop_tag.group == loop_next_group_q)
  else $error("groups of a line enter the loop out of order");

  loop_line_start_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    front_loop_valid |-> front_loop_tag.line_first == (front_loop_tag.group == '0))
  else $error("line start flag and group number disagree");

  // QP REQUEST AND ANSWER
  qp_req_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_pred_group_valid |=> pred_rc_qp_req_valid && pred_rc_qp_req_tag == $past(
      ife_pred_group.tag
  ))
  else $error("QP request not one cycle after the group");

  qp_req_only_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_rc_qp_req_valid |-> $past(
      ife_pred_group_valid
  ))
  else $error("QP request without a group");

  qp_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    pred_rc_qp_req_valid |-> ##RcQpLatency rc_pred_qp_valid)
  else $error("QP missing when the group needs it");

  qp_answer_only_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled) rc_pred_qp_valid |-> $past(
      pred_rc_qp_req_valid, RcQpLatency
  ))
  else $error("QP answer without a request");

  qp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    rc_pred_qp_valid |-> int'(rc_pred_qp) <= 2 * (int'($past(
      qp_cfg.bpc, RcQpLatency
  )) - 1))
  else $error("QP above QPmax");

  // Group n + 3 may be requested only after the size of group n was reported.
  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (pred_rc_qp_req_valid || pred_rc_size_valid) begin
      outstanding_q <= outstanding_q + OutstandingW'(pred_rc_qp_req_valid) -
          OutstandingW'(pred_rc_size_valid);
    end
  end

  size_before_request_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_rc_qp_req_valid |-> outstanding_q < OutstandingW'(QpLookahead))
  else $error("QP of group n + 3 requested before the size of group n");

  size_after_request_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_rc_size_valid |-> outstanding_q != '0)
  else $error("size reported for a group never requested");

  // LINE ABOVE
  window_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    ife_pred_group_valid |-> ##LbufLatency lbuf_pred_above_valid)
  else $error("line-above window missing two cycles after the group");

  window_only_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    lbuf_pred_above_valid |-> $past(
      ife_pred_group_valid, LbufLatency
  ))
  else $error("line-above window without a group");

  // HISTORY CANDIDATE
  cand_at_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ich_pred_cand_valid |-> front_loop_valid)
  else $error("history candidate outside the cycle of a loop entry");

  entry_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled) front_loop_valid == $past(
      ife_pred_group_valid, PredEntryLatency
  ))
  else $error("loop entry not four cycles after the group");

  subsampled_tools_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && exit_cfg.chroma != Chroma444 |->
    pred_ec_group.mode == ModeMap || pred_ec_group.mode == ModeMid)
  else $error("history or BP mode in a subsampled format");

  // BP QP GATE
  logic entry_bp_keep;

  assign entry_bp_keep = front_loop_bp_use && (int'(front_loop_qp) >= int'(BpMinQp));

  bp_full_format_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    front_loop_valid && front_loop_bp_use |-> !front_loop_subsampled && front_loop_left_first == '0)
  else $error("BP decision at the loop entry of a subsampled group or a line start");

  entry_qp_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    front_loop_valid |-> $past(
      rc_pred_qp_valid
  ) && front_loop_qp == $past(
      rc_pred_qp
  ))
  else $error("loop entry QP not the QP answered the cycle before");

  bp_min_qp_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && pred_ec_group.mode == ModeBp |-> int'(pred_ec_group.qp) >= int'(BpMinQp))
  else $error("BP group below the lowest BP QP");

  bp_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    front_loop_valid |=> ##(EntryToExit - 1)
    (pred_ec_group.mode == ModeMid) || (pred_ec_group.mode == ModeIch) ||
    ((pred_ec_group.mode == ModeBp) == $past(
      entry_bp_keep, EntryToExit
  )))
  else $error("P-mode group not coded as the BP decision and its QP select");

  // LOOP EXIT
  exit_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    pred_ec_group_valid == $past(
      ife_pred_group_valid, ExitLatency
  ))
  else $error("coded group not seven cycles after the group");

  exit_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    pred_ec_group_valid |-> pred_ec_group.tag == $past(
      ife_pred_group.tag, ExitLatency
  ))
  else $error("coded group out of order");

  exit_outputs_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_rc_size_valid == pred_ec_group_valid && pred_lbuf_wr_valid == pred_ec_group_valid)
  else $error("size, coded group and line-store write not together");

  exit_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |-> pred_rc_size == pred_ec_group.size &&
    pred_rc_size_tag == pred_ec_group.tag && pred_lbuf_wr_tag == pred_ec_group.tag)
  else $error("size or tag differ between the exit outputs");

  write_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid |-> pred_lbuf_wr_comp == pred_ec_group.unit_present &&
    (exit_cfg.chroma != Chroma444 || pred_lbuf_wr_comp == '1))
  else $error("line-store write mask differs from the coded units");

  present_luma_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |-> pred_ec_group.unit_present[0])
  else $error("group without its luma unit");

  entry_present_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    front_loop_valid |=> ##(EntryToExit - 1) pred_ec_group.unit_present == $past(
      front_loop_unit_present, EntryToExit
  ))
  else $error("unit presence changed inside the loop");

  // source of the group at the loop exit
  udc_pixel_t [ExitLatency-1:0][GroupPix-1:0] source_q;

  always_ff @(posedge clk) begin
    source_q <= {source_q[ExitLatency-2:0], ife_pred_group.pix};
  end

  logic exit_within_bound;
  logic exit_size_ok;
  logic exit_values_fit;

  assign exit_within_bound = within_bound(
      source_q[ExitLatency-1],
      pred_lbuf_wr_tag.last_pix,
      pred_lbuf_wr_pix,
      pred_lbuf_wr_comp,
      exit_cfg.chroma != Chroma444,
      exit_cfg.bpc,
      exit_cfg.ycbcr,
      pred_ec_group.qp
  );
  assign exit_size_ok = int'(pred_ec_group.size) == group_size(
      pred_ec_group.mode,
      pred_ec_group.bp.repeat_vector,
      pred_ec_group.unit_present,
      pred_ec_group.width,
      pred_ec_group.prefix,
      exit_cfg.chroma != Chroma444
  );
  assign exit_values_fit = values_fit(
      pred_ec_group.mode, pred_ec_group.unit_present, pred_ec_group.width, pred_ec_group.value
  );

  error_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid |-> exit_within_bound)
  else $error("reconstruction outside the sample range or the error bound of its QP");

  size_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |-> exit_size_ok)
  else $error("group size is not the sum of its unit lengths");

  values_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |-> exit_values_fit)
  else $error("coded value does not fit its unit width");

  width_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |-> pred_ec_group.width[0] <= WidthW'(MaxUnitWidth) &&
    pred_ec_group.width[1] <= WidthW'(MaxUnitWidth) &&
    pred_ec_group.width[2] <= WidthW'(MaxUnitWidth))
  else $error("unit width above 12");

  prefix_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |-> pred_ec_group.prefix[0] <= pred_ec_group.width[0] &&
    pred_ec_group.prefix[1] <= pred_ec_group.width[1] &&
    pred_ec_group.prefix[2] <= pred_ec_group.width[2])
  else $error("prefix larger than the unit width");

  // A BP unit is coded against a predicted size of 0, so its prefix is its width.
  bp_prefix_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && pred_ec_group.mode == ModeBp |->
    pred_ec_group.prefix[0] == pred_ec_group.width[0] &&
    pred_ec_group.prefix[1] == pred_ec_group.width[1] &&
    pred_ec_group.prefix[2] == pred_ec_group.width[2])
  else $error("BP unit prefix differs from its width");

  tool_mode_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid |->
    (pred_ec_group.mode != ModeIch || exit_cfg.ich_en) &&
    (pred_ec_group.mode != ModeBp || exit_cfg.bp_en) &&
    pred_ec_group.bp.use_bp == (pred_ec_group.mode == ModeBp))
  else $error("ICH or BP mode chosen while the tool is disabled");

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !$isunknown(
      {pred_rc_qp_req_valid, pred_rc_size_valid, pred_ec_group_valid, pred_lbuf_wr_valid}
  ))
  else $error("predictor valid unknown out of reset");

  // COVERAGE
  mode_map_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && pred_ec_group.mode == ModeMap);

  mode_mid_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && pred_ec_group.mode == ModeMid);

  mode_ich_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && pred_ec_group.mode == ModeIch);

  mode_bp_repeat_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ec_group_valid && pred_ec_group.mode == ModeBp && pred_ec_group.bp.repeat_vector);

  bp_below_min_qp_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    front_loop_valid && front_loop_bp_use && (int'(front_loop_qp) < int'(BpMinQp)));

  line_change_one_cycle_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !settled)
    front_loop_valid && front_loop_tag.line_last ##1 front_loop_valid);

endmodule

bind udc_pred udc_pred_chk u_pred_chk (.*);
