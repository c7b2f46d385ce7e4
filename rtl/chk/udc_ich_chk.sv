// Bound checker of udc_ich: timing, the history each lookup sees and the candidate rule.
module udc_ich_chk
  import udc_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input udc_cfg_sets_t                                   cfg_sets,
    input logic                                            ife_ich_group_valid,
    input udc_sgroup_t                                     ife_ich_group,
    input logic                                            lbuf_ich_above_valid,
    input udc_pixel_t    [   AboveWindow-1:0]              lbuf_ich_above,
    input logic                                            rc_ich_qp_valid,
    input logic          [           QpW-1:0]              rc_ich_qp,
    input logic                                            pred_ich_rec_valid,
    input udc_gtag_t                                       pred_ich_rec_tag,
    input udc_pixel_t    [      GroupPix-1:0]              pred_ich_rec_pix,
    input logic                                            ich_pred_cand_valid,
    input udc_ich_cand_t                                   ich_pred_cand,
    input logic          [               1:0]              set_enable_q,
    input logic          [               1:0][NumComp-1:0] set_wide_q,
    input logic                                            serve_first,
    input logic                                            serve_second,
    input logic                                            serve_third,
    input logic                                            lookup_slice_first,
    input logic                                            staged_q,
    input udc_pixel_t                                      staged_pix_q,
    input logic                                            above_q,
    input logic                                            shared_staged_q,
    input udc_pixel_t                                      shared_pix_q,
    input logic                                            valid_q3,
    input udc_pixel_t    [HistoryEntries-1:0]              cand_colour_d4,
    input udc_pixel_t    [HistoryEntries-1:0]              history_colour_q,
    input logic          [HistoryEntries-1:0]              history_valid_q
);

  localparam int unsigned QpArrival = 1 + RcQpLatency;  // the request leaves one cycle after the group
  localparam int unsigned LoopCycles = 3;
  localparam int unsigned ExitLatency = PredEntryLatency + LoopCycles;
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingW = $clog2(RingDepth);

  typedef struct packed {
    logic [HistoryEntries-1:0] valid;
    udc_pixel_t [HistoryEntries-1:0] colour;
  } history_t;

  // Sequential move-to-front of one colour, as the specification states it.
  function automatic history_t history_insert(input history_t old, input udc_pixel_t colour);
    history_t next;
    int       hit;
    hit = HistoryEntries - 1;
    for (int e = HistoryEntries - 1; e >= 0; e--) begin
      if (old.valid[e] && old.colour[e] == colour) begin
        hit = e;
      end
    end
    next = old;
    for (int e = 1; e < HistoryEntries; e++) begin
      if (e <= hit) begin
        next.valid[e]  = old.valid[e-1];
        next.colour[e] = old.colour[e-1];
      end
    end
    next.valid[0]  = 1'b1;
    next.colour[0] = colour;
    return next;
  endfunction

  function automatic logic [SampleW:0] distance(input udc_sample_t a, input udc_sample_t b);
    return (a > b) ? (SampleW + 1)'(a - b) : (SampleW + 1)'(b - a);
  endfunction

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

  // TIMING
  cand_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid |-> ##PredEntryLatency ich_pred_cand_valid)
  else $error("history candidate not at loop entry");

  cand_only_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ich_pred_cand_valid |-> $past(
      ife_ich_group_valid, PredEntryLatency
  ))
  else $error("history candidate without a group");

  window_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid |-> ##LbufLatency lbuf_ich_above_valid)
  else $error("line-above window not two cycles after the group");

  qp_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid |-> ##QpArrival rc_ich_qp_valid)
  else $error("QP not at the select stage");

  rec_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_ich_rec_valid |-> $past(
      ife_ich_group_valid, ExitLatency
  ))
  else $error("reconstruction not at the loop exit of a group");

  // SET REGISTERS
  // The lookup reads what it derives from a set one cycle late, so the set must be settled
  // by the time a group that uses it arrives.
  udc_cfg_t               arrive_cfg;
  logic     [NumComp-1:0] arrive_wide;

  assign arrive_cfg = cfg_sets[ife_ich_group.tag.set_id];

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      arrive_wide[c] = (c != 0) && !arrive_cfg.ycbcr;
    end
  end

  set_settled_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid |->
    set_wide_q[ife_ich_group.tag.set_id] == arrive_wide &&
    set_enable_q[ife_ich_group.tag.set_id] ==
    (arrive_cfg.ich_en && arrive_cfg.chroma == Chroma444))
  else $error("set changed within a cycle of a group that uses it");

  // GROUP CADENCE
  // The deferred update relies on group n - 3 issuing at least 7 cycles and group n - 4 at
  // least 10 cycles before group n, so that the reconstruction of n - 3 is pending when
  // group n looks up and that of n - 4 has been applied.
  localparam int unsigned ThreeGroupSpan = 7;
  localparam int unsigned FourGroupSpan = 10;

  logic [FourGroupSpan-2:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[FourGroupSpan-3:0], ife_ich_group_valid};
    end
  end

  three_group_span_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid |-> $countones(
      issued_q[ThreeGroupSpan-2:0]
  ) < HistoryLag - 1)
  else $error("group three back less than 7 cycles earlier");

  // A group with one real pixel is looked up, and applies the update, in the cycle it
  // arrives, so group n - 3 must be one cycle further back. Short groups only end lines,
  // which are 16 pixels or more, so the three groups before one are full.
  one_pixel_span_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid && ife_ich_group.tag.last_pix == 2'd0 |-> $countones(
      issued_q[ThreeGroupSpan-1:0]
  ) < HistoryLag - 1)
  else $error("one-pixel group with group three back less than 8 cycles earlier");

  four_group_span_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid |-> $countones(
      issued_q
  ) < HistoryLag)
  else $error("group four back less than 10 cycles earlier");

  // The result slots rely on a group that follows another within two cycles having three
  // real pixels, which holds because such a group starts a line.
  close_group_full_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_ich_group_valid && (issued_q[0] || issued_q[1]) |-> ife_ich_group.tag.last_pix == 2'd2)
  else $error("group within two cycles of another is short");

  // REFERENCE HISTORY
  // Every reconstruction updates a reference history at once, and the history after
  // update u of the slice is kept in a ring. Group n of the slice expects entry n - 4.
  history_t                   update_now;
  history_t                   update_q;
  history_t [  RingDepth-1:0] ring_q;
  logic     [SliceGroupW-1:0] update_count_q;
  logic     [SliceGroupW-1:0] update_index;
  logic     [SliceGroupW-1:0] issue_count_q;
  logic     [SliceGroupW-1:0] issue_index;
  history_t                   expect_d1;

  always_comb begin
    update_now = pred_ich_rec_tag.slice_first ? '0 : update_q;
    for (int j = 0; j < GroupPix; j++) begin
      if (j <= int'(pred_ich_rec_tag.last_pix)) begin
        update_now = history_insert(update_now, pred_ich_rec_pix[j]);
      end
    end
  end

  assign update_index = pred_ich_rec_tag.slice_first ? '0 : update_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_count_q <= '0;
    end else if (pred_ich_rec_valid) begin
      update_count_q <= update_index + SliceGroupW'(1);
    end
  end

  // A ring entry is read only after the update that writes it.
  always_ff @(posedge clk) begin
    if (pred_ich_rec_valid) begin
      update_q                     <= update_now;
      ring_q[RingW'(update_index)] <= update_now;
    end
  end

  assign issue_index = ife_ich_group.tag.slice_first ? '0 : issue_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q <= '0;
    end else if (ife_ich_group_valid) begin
      issue_count_q <= issue_index + SliceGroupW'(1);
    end
  end

  always_comb begin
    expect_d1 = '0;
    if (issue_index >= SliceGroupW'(HistoryLag)) begin
      expect_d1 = ring_q[RingW'(issue_index-SliceGroupW'(HistoryLag))];
    end
  end

  // GROUP DELAY LINE
  // Values move every cycle, because groups can follow each other in consecutive cycles.
  udc_sgroup_t [            PredEntryLatency:1]                  group_q;
  history_t    [            PredEntryLatency:1]                  expect_q;
  udc_pixel_t  [PredEntryLatency:LbufLatency+1][AboveWindow-1:0] window_q;
  logic        [                       QpW-1:0]                  qp_q4;

  always_ff @(posedge clk) begin
    group_q[1]  <= ife_ich_group;
    expect_q[1] <= expect_d1;
    for (int s = 2; s <= PredEntryLatency; s++) begin
      group_q[s]  <= group_q[s-1];
      expect_q[s] <= expect_q[s-1];
    end
    window_q[LbufLatency+1] <= lbuf_ich_above;
    for (int s = LbufLatency + 2; s <= PredEntryLatency; s++) begin
      window_q[s] <= window_q[s-1];
    end
    qp_q4 <= rc_ich_qp;
  end

  // LOOKUP
  // Every lookup of group n sees H(n - 4), and the select sees the same colours.
  localparam int unsigned SelectStage = QpArrival;

  history_t lookup_expect;
  logic     lookup_ok;
  logic     select_ok;

  always_comb begin
    lookup_expect = serve_first ? expect_d1 : serve_second ? expect_q[1] : expect_q[2];
    lookup_ok = 1'b1;
    for (int k = 0; k < HistoryEntries; k++) begin
      if ((history_valid_q[k] && !lookup_slice_first) != lookup_expect.valid[k] ||
          (lookup_expect.valid[k] && history_colour_q[k] != lookup_expect.colour[k])) begin
        lookup_ok = 1'b0;
      end
    end
  end

  always_comb begin
    select_ok = 1'b1;
    for (int k = 0; k < HistoryEntries; k++) begin
      if (group_q[SelectStage].tag.first_line || k < HistoryHistEntries) begin
        if (expect_q[SelectStage].valid[k] &&
            cand_colour_d4[k] != expect_q[SelectStage].colour[k]) begin
          select_ok = 1'b0;
        end
      end else if (cand_colour_d4[k] != window_q[SelectStage][k-HistoryHistEntries]) begin
        select_ok = 1'b0;
      end
    end
  end

  one_lookup_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $onehot0(
      {serve_first, serve_second, serve_third}
  ))
  else $error("two groups looked up in one cycle");

  lookup_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    serve_first || serve_second || serve_third |-> lookup_ok)
  else $error("lookup does not see the history four groups back");

  select_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) valid_q3 |-> select_ok)
  else $error("select does not see the colours of the lookup");

  // STAGED LOOKUP
  // The pixel of a lookup from the stage registers is registered a cycle ahead. It is
  // compared here with the group as it arrived, with the luma top bit dropped.
  function automatic logic same_trimmed(input udc_pixel_t a, input udc_pixel_t b);
    return a[0][InSampleW-1:0] == b[0][InSampleW-1:0] && a[NumComp-1:1] == b[NumComp-1:1];
  endfunction

  logic       above_expect;
  udc_pixel_t staged_expect;
  udc_pixel_t shared_expect;

  assign above_expect = issued_q[1] && !group_q[2].tag.first_line;
  assign staged_expect = serve_third ? group_q[2].pix[GroupPix-1] : group_q[1].pix[1];
  assign shared_expect = (serve_third || above_expect) ?
      group_q[2].pix[group_q[2].tag.last_pix] : group_q[1].pix[1];

  staged_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    staged_q == (serve_second || serve_third) &&
    (!staged_q || same_trimmed(
      staged_pix_q, staged_expect
  )))
  else $error("staged lookup pixel is not the one its stage holds");

  above_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) above_q == above_expect)
  else $error("window compare flag is not the one its stage holds");

  shared_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    shared_staged_q == (above_expect || serve_second || serve_third) &&
    (!shared_staged_q || same_trimmed(
      shared_pix_q, shared_expect
  )))
  else $error("staged window pixel is not the one its stage holds");

  // CANDIDATE RULE
  // Each pixel takes the lowest index whose colour is within eb(c) on every component.
  udc_sgroup_t                               out_group;
  udc_cfg_t                                  out_cfg;
  logic          [ NumComp-1:0][SampleW-1:0] bound;
  udc_ich_cand_t                             want;
  logic          [GroupPix-1:0]              want_found;

  assign out_group = group_q[PredEntryLatency];
  assign out_cfg   = cfg_sets[out_group.tag.set_id];

  // Only some fields of the configuration and tags are checked here.
  logic unused_fields;
  assign unused_fields = ^{out_cfg, arrive_cfg, pred_ich_rec_tag};

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      logic [ShiftW-1:0] shift;
      shift    = udc_shift(qp_q4, c, (c != 0) && !out_cfg.ycbcr);
      bound[c] = (shift == '0) ? '0 : SampleW'(1) << (shift - ShiftW'(1));
    end
  end

  always_comb begin
    want       = '0;
    want_found = '0;
    for (int j = 0; j < GroupPix; j++) begin
      int         real_j;
      udc_pixel_t source;
      real_j = (j > int'(out_group.tag.last_pix)) ? int'(out_group.tag.last_pix) : j;
      source = out_group.pix[real_j];
      for (int k = HistoryEntries - 1; k >= 0; k--) begin
        logic       present;
        udc_pixel_t colour;
        logic       inside_bound;
        if (out_group.tag.first_line || k < HistoryHistEntries) begin
          present = expect_q[PredEntryLatency].valid[k];
          colour  = expect_q[PredEntryLatency].colour[k];
        end else begin
          present = 1'b1;
          colour  = window_q[PredEntryLatency][k-HistoryHistEntries];
        end
        inside_bound = present;
        for (int c = 0; c < NumComp; c++) begin
          if (distance(colour[c], source[c]) > (SampleW + 1)'(bound[c])) begin
            inside_bound = 1'b0;
          end
        end
        if (inside_bound) begin
          want_found[j]  = 1'b1;
          want.index[j]  = HistoryIndexW'(k);
          want.colour[j] = colour;
        end
      end
    end
    want.hit = out_cfg.ich_en && (out_cfg.chroma == Chroma444) && (&want_found);
  end

  hit_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ich_pred_cand_valid |-> ich_pred_cand.hit == want.hit)
  else $error("history hit differs from the candidate rule");

  index_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ich_pred_cand_valid && want.hit |->
    ich_pred_cand.index == want.index && ich_pred_cand.colour == want.colour)
  else $error("history index or colour differs from the candidate rule");

  // COVERAGE
  hit_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ich_pred_cand_valid && ich_pred_cand.hit);

  window_hit_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ich_pred_cand_valid && ich_pred_cand.hit && ich_pred_cand.index[0] >= HistoryIndexW'(HistoryHistEntries) &&
    !out_group.tag.first_line);

endmodule

// The lookup's own signals are taken from the instances of its parts.
bind udc_ich udc_ich_chk u_ich_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_sets            (cfg_sets),
    .ife_ich_group_valid (ife_ich_group_valid),
    .ife_ich_group       (ife_ich_group),
    .lbuf_ich_above_valid(lbuf_ich_above_valid),
    .lbuf_ich_above      (lbuf_ich_above),
    .rc_ich_qp_valid     (rc_ich_qp_valid),
    .rc_ich_qp           (rc_ich_qp),
    .pred_ich_rec_valid  (pred_ich_rec_valid),
    .pred_ich_rec_tag    (pred_ich_rec_tag),
    .pred_ich_rec_pix    (pred_ich_rec_pix),
    .ich_pred_cand_valid (ich_pred_cand_valid),
    .ich_pred_cand       (ich_pred_cand),
    .set_enable_q        (u_match.set_enable_q),
    .set_wide_q          (u_match.set_wide_q),
    .serve_first         (u_match.lookup.serve_first),
    .serve_second        (u_match.lookup.serve_second),
    .serve_third         (u_match.lookup.serve_third),
    .lookup_slice_first  (u_match.lookup_slice_first),
    .staged_q            (u_match.staged_q),
    .staged_pix_q        (u_match.staged_pix_q),
    .above_q             (u_match.above_q),
    .shared_staged_q     (u_match.shared_staged_q),
    .shared_pix_q        (u_match.shared_pix_q),
    .valid_q3            (match_select_valid_q3),
    .cand_colour_d4      (u_select.cand_colour_d4),
    .history_colour_q    ({store_window_colour_q, store_match_colour_q}),
    .history_valid_q     ({store_window_valid_q, store_match_valid_q})
);
