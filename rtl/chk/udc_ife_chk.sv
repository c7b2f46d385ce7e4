// Assertions on the input front end: pixel input, start handshake, deal buffers and group stream.
module udc_ife_chk
  import udc_pkg::*;
#(
    localparam int unsigned OccW     = $clog2(DealPixels + 1),
    localparam int unsigned WordPtrW = $clog2(DealPixels / BeatPix) + 1,
    localparam int unsigned CountW   = 2
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input udc_cfg_sets_t                              cfg_sets,
    input logic                                       s_axis_tvalid,
    input logic                                       s_axis_tready,
    input logic          [ InBeatW-1:0]               s_axis_tdata,
    input logic                                       s_axis_tuser,
    input logic                                       s_axis_tlast,
    input logic                                       cfg_ife_start_ok,
    input logic                                       cfg_ife_start_drop,
    input logic                                       cfg_ife_set_id,
    input logic          [LatencyW-1:0]               cfg_ife_start_latency,
    input logic                                       ife_cfg_start,
    input logic          [NumCores-1:0]               ife_core_group_valid,
    input udc_sgroup_t   [NumCores-1:0]               ife_core_group,
    input logic          [NumCores-1:0]               rbuf_ife_stop,
    input logic                                       ife_stat_framing,
    input logic                                       frame_set_q,
    input logic          [    ColW-1:0]               col_q,
    input logic                                       frame_last,
    input logic                                       frame_beat,
    input logic                                       pad_beat,
    input logic                                       outside,
    input logic          [NumCores-1:0][    OccW-1:0] occ_q,
    input logic          [NumCores-1:0][WordPtrW-1:0] wr_ptr_q,
    input logic          [NumCores-1:0][WordPtrW-1:0] rd_ptr_q,
    input logic          [NumCores-1:0]               ram_we,
    input logic          [NumCores-1:0]               ram_re,
    input logic          [NumCores-1:0]               join_valid_q,
    input logic          [NumCores-1:0][  CountW-1:0] slot_count_q,
    input logic          [NumCores-1:0][  CountW-1:0] frame_count_q,
    input logic          [NumCores-1:0]               frame_push,
    input logic          [NumCores-1:0]               frame_pop
);

  localparam int unsigned DealWords = DealPixels / BeatPix;
  localparam int unsigned GroupSlots = 2;
  localparam int unsigned FrameSlots = 2;
  localparam int unsigned SinceW = LatencyW + 1;

  // RESET SEEN
  // Flops start random, so no property is evaluated before the first reset. The initial
  // value serves simulation only, and nothing in the design relies on it.
  logic reset_seen_q;
  logic checks_off;
  logic checks_rst_n;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_off   = !rst_n || !reset_seen_q;
  assign checks_rst_n = !checks_off;

  // PIXEL INPUT
  udc_handshake_chk #(
      .Width(InBeatW + 2)
  ) u_axis_chk (
      .clk  (clk),
      .rst_n(checks_rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data ({s_axis_tdata, s_axis_tuser, s_axis_tlast})
  );

  ready_low_in_reset_a :
  assert property (@(posedge clk) disable iff (!reset_seen_q) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  ready_known_a :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(s_axis_tready))
  else $error("s_axis_tready unknown");

  logic [OccW-1:0] deal_limit;
  logic [OccW-1:0] col_occ;

  assign deal_limit = OccW'(cfg_sets[frame_set_q].deal_limit);
  assign col_occ    = occ_q[col_q];

  admission_a :
  assert property (@(posedge clk) disable iff (checks_off) frame_beat || pad_beat |-> col_occ < deal_limit)
  else $error("beat dealt to a column at its admission limit");

  sof_held_a :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tready && s_axis_tuser |-> outside && (cfg_ife_start_ok || cfg_ife_start_drop))
  else $error("start of frame taken without a set decision");

  // START HANDSHAKE
  start_decision_a :
  assert property (@(posedge clk) disable iff (checks_off) !(cfg_ife_start_ok && cfg_ife_start_drop))
  else $error("start_ok and start_drop together");

  start_pulse_a :
  assert property (@(posedge clk) disable iff (checks_off)
      ife_cfg_start |-> cfg_ife_start_ok && s_axis_tvalid && s_axis_tready && s_axis_tuser)
  else $error("ife_cfg_start without an accepted start of frame");

  start_taken_a :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && s_axis_tready && s_axis_tuser && cfg_ife_start_ok |-> ife_cfg_start)
  else $error("start of frame accepted with start_ok but not bound");

  framing_pulse_a :
  assert property (@(posedge clk) disable iff (checks_off) ife_stat_framing |=> !ife_stat_framing)
  else $error("framing error pulse longer than a cycle");

  // START HOLD
  // Cycles since the last beat or padding beat of the previous bound frame,
  // and that frame's D. A start with start_ok is due exactly when the new D
  // covers what is left of D_prev.
  logic                frame_end;
  logic                prev_valid_frame_q;
  logic [  SinceW-1:0] since_q;
  logic [LatencyW-1:0] prev_latency_q;
  logic                hold_over;
  logic                sof_offered;

  assign frame_end = (frame_beat || pad_beat) && frame_last;
  assign hold_over = !prev_valid_frame_q ||
      ((SinceW + 1)'(since_q) + (SinceW + 1)'(cfg_ife_start_latency) >= (SinceW + 1)'(prev_latency_q));
  assign sof_offered = s_axis_tvalid && s_axis_tuser && outside && cfg_ife_start_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_frame_q <= 1'b0;
      since_q            <= '0;
      prev_latency_q     <= '0;
    end else begin
      if (frame_end) begin
        prev_valid_frame_q <= 1'b1;
        prev_latency_q     <= cfg_sets[frame_set_q].latency;
        since_q            <= SinceW'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  hold_kept_a :
  assert property (@(posedge clk) disable iff (checks_off) ife_cfg_start |-> hold_over)
  else $error("start of frame taken before the previous frame's D_prev - D");

  hold_exact_a :
  assert property (@(posedge clk) disable iff (checks_off) sof_offered && hold_over |-> s_axis_tready)
  else $error("start of frame held past the previous frame's D_prev - D");

  drop_no_hold_a :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && s_axis_tuser && outside && cfg_ife_start_drop |-> s_axis_tready)
  else $error("dropped frame held at its start");

  hold_latency_a :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_end |-> cfg_sets[frame_set_q].latency != '0)
  else $error("frame bound to a set with no latency");

  hold_wait_c :
  cover property (@(posedge clk) disable iff (checks_off) sof_offered && !hold_over ##1 ife_cfg_start);

  // DEAL BUFFERS AND GROUP STREAM
  udc_gtag_t [       NumCores-1:0]               group_tag;
  // verilator lint_off UNUSEDSIGNAL
  udc_gtag_t [       NumCores-1:0]               prev_tag_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [       NumCores-1:0]               prev_valid_q;
  logic      [       NumCores-1:0][    OccW-1:0] issued;
  logic      [       NumCores-1:0][WordPtrW-1:0] words;

  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t  [       NumCores-1:0]               group_cfg;
  // verilator lint_on UNUSEDSIGNAL

  // SET SETTLING
  // A set is written in its start cycle and read by a core no earlier than
  // CfgSettleCycles later, so no group of that set is issued before.
  logic      [CfgSettleCycles-1:0]               settle_start;
  logic      [CfgSettleCycles-1:0]               settle_set;
  logic      [CfgSettleCycles-1:1]               settle_start_q;
  logic      [CfgSettleCycles-1:1]               settle_set_q;

  assign settle_start = {settle_start_q, ife_cfg_start};
  assign settle_set   = {settle_set_q, cfg_ife_set_id};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_start_q <= '0;
      settle_set_q   <= '0;
    end else begin
      settle_start_q <= settle_start[CfgSettleCycles-2:0];
      settle_set_q   <= settle_set[CfgSettleCycles-2:0];
    end
  end

  // Chroma units a subsampled group codes: Cb unit u in group 2u, Cr unit u
  // in group min(2u + 1, G - 1), on the lines that carry them.
  logic [NumCores-1:0][NumComp-1:1] group_codes;
  logic [NumCores-1:0]              group_settling;

  // Per-column nets live in arrays outside the loop, because Verilator mixes
  // up nets local to a generate block in multi-cycle properties.
  for (genvar col = 0; col < NumCores; col++) begin : gen_col

    assign group_tag[col] = ife_core_group[col].tag;
    assign group_cfg[col] = cfg_sets[group_tag[col].set_id];
    assign issued[col]    = OccW'(group_tag[col].last_pix) + 1'b1;
    assign words[col]     = wr_ptr_q[col] - rd_ptr_q[col];

    always_comb begin
      group_settling[col] = 1'b0;
      for (int cycle = 0; cycle < CfgSettleCycles; cycle++) begin
        if (settle_start[cycle] && settle_set[cycle] == group_tag[col].set_id) begin
          group_settling[col] = 1'b1;
        end
      end
    end

    assign group_codes[col][1] = group_tag[col].chroma_lines[0] && !group_tag[col].group[0];
    assign group_codes[col][2] = group_tag[col].chroma_lines[1] &&
        (group_tag[col].group[0] || group_tag[col].line_last);

    settle_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] |-> !group_settling[col])
    else $error("column %0d: group issued within CfgSettleCycles of its set's start", col);

    for (genvar comp = 1; comp < NumComp; comp++) begin : gen_uncoded
      for (genvar pix = 0; pix < GroupPix; pix++) begin : gen_pix
        uncoded_zero_a :
        assert property (@(posedge clk) disable iff (checks_off)
            ife_core_group_valid[col] && group_cfg[col].chroma != Chroma444 &&
            !group_codes[col][comp] |-> ife_core_group[col].pix[pix][comp] == '0)
        else $error("column %0d: component a subsampled group does not code is not zero", col);
      end
    end

    // Occupancy
    occ_range_a :
    assert property (@(posedge clk) disable iff (checks_off) occ_q[col] <= OccW'(DealPixels))
    else $error("column %0d: deal occupancy above the physical size", col);

    occ_underflow_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] |-> occ_q[col] >= issued[col])
    else $error("column %0d: group issued from pixels never accepted", col);

    ram_words_a :
    assert property (@(posedge clk) disable iff (checks_off) words[col] <= WordPtrW'(DealWords))
    else $error("column %0d: deal RAM overrun", col);

    ram_full_write_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ram_we[col] |-> words[col] < WordPtrW'(DealWords))
    else $error("column %0d: write into a full deal RAM", col);

    ram_empty_read_a :
    assert property (@(posedge clk) disable iff (checks_off) ram_re[col] |-> words[col] != '0)
    else $error("column %0d: read of an empty deal RAM", col);

    group_slots_a :
    assert property (@(posedge clk) disable iff (checks_off)
        CountW'(join_valid_q[col]) + slot_count_q[col] <= CountW'(GroupSlots))
    else $error("column %0d: group queue overflow", col);

    group_underflow_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] |-> slot_count_q[col] != '0)
    else $error("column %0d: group issued[col] from an empty queue", col);

    frame_overflow_a :
    assert property (@(posedge clk) disable iff (checks_off)
        frame_push[col] |-> frame_count_q[col] < CountW'(FrameSlots))
    else $error("column %0d: frame queue overflow", col);

    frame_underflow_a :
    assert property (@(posedge clk) disable iff (checks_off) frame_pop[col] |-> frame_count_q[col] != '0)
    else $error("column %0d: frame queue underflow", col);

    // Cadence and stop
    cadence_three_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && group_tag[col].last_pix == 2'd2 |=> !ife_core_group_valid[col] ##1 !ife_core_group_valid[col])
    else $error("column %0d: group less than 3 cycles after a full group", col);

    cadence_two_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] && group_tag[col].last_pix == 2'd1 |=> !ife_core_group_valid[col])
    else $error("column %0d: group 1 cycle after a 2-pixel group", col);

    no_issue_in_stop_a :
    assert property (@(posedge clk) disable iff (checks_off) !(ife_core_group_valid[col] && rbuf_ife_stop[col]))
    else $error("column %0d: group issued[col] during stop", col);

    // Tag fields
    tag_line_first_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] |-> group_tag[col].line_first == (group_tag[col].group == '0))
    else $error("column %0d: line_first disagrees with group", col);

    tag_line_last_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] |-> group_tag[col].line_last == (group_tag[col].group == group_cfg[col].groups - 1'b1))
    else $error("column %0d: line_last disagrees with group", col);

    tag_first_line_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] |-> group_tag[col].first_line == (group_tag[col].line == '0))
    else $error("column %0d: first_line disagrees with line", col);

    tag_slice_first_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] |-> group_tag[col].slice_first == (group_tag[col].line_first && group_tag[col].first_line))
    else $error("column %0d: slice_first off the first group of a slice", col);

    tag_slice_last_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] |-> group_tag[col].slice_last == (group_tag[col].line_last && group_tag[col].line == LineW'(group_cfg[col].slice_height - 1'b1)))
    else $error("column %0d: slice_last off the last group of a slice", col);

    tag_frame_first_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] && group_tag[col].frame_first |-> group_tag[col].slice_first)
    else $error("column %0d: frame_first off a slice start", col);

    tag_frame_last_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] && group_tag[col].frame_last |-> group_tag[col].slice_last)
    else $error("column %0d: frame_last off a slice end", col);

    tag_last_pix_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] |-> group_tag[col].line_last ? (group_tag[col].last_pix ==
        2'(group_cfg[col].slice_width - SliceWidthW'(GroupPix) * SliceWidthW'(group_cfg[col].groups - 1'b1) - 1'b1)) :
        (group_tag[col].last_pix == 2'd2))
    else $error("column %0d: last_pix disagrees with the line", col);

    tag_chroma_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && group_cfg[col].chroma == Chroma444 |-> group_tag[col].chroma_lines == 2'b11)
    else $error("column %0d: chroma_lines in 4:4:4", col);

    tag_column_a :
    assert property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] |-> 3'(unsigned'(col)) < group_cfg[col].slice_cols)
    else $error("column %0d: group of a column outside the frame", col);

    // Sample range in coded space
    for (genvar pix = 0; pix < GroupPix; pix++) begin : gen_pix
      for (genvar comp = 0; comp < NumComp; comp++) begin : gen_comp
        logic [BpcW:0] depth;

        assign depth = (BpcW + 1)'(group_cfg[col].bpc) + (BpcW + 1)'(comp != 0 && !group_cfg[col].ycbcr);

        sample_range_a :
        assert property (@(posedge clk) disable iff (checks_off)
            ife_core_group_valid[col] |-> (ife_core_group[col].pix[pix][comp] >> depth) == '0)
        else $error("column %0d: sample outside its coded depth", col);
      end
    end

    // Group order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_valid_q[col] <= 1'b0;
      end else if (ife_core_group_valid[col]) begin
        prev_valid_q[col] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (ife_core_group_valid[col]) begin
        prev_tag_q[col] <= group_tag[col];
      end
    end

    order_frame_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && prev_valid_q[col] |-> group_tag[col].frame_first == prev_tag_q[col].frame_last)
    else $error("column %0d: frame boundary out of order", col);

    order_set_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && prev_valid_q[col] && !prev_tag_q[col].frame_last |-> group_tag[col].set_id == prev_tag_q[col].set_id)
    else $error("column %0d: set changed inside a frame", col);

    order_slice_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && prev_valid_q[col] |-> group_tag[col].slice_first == prev_tag_q[col].slice_last)
    else $error("column %0d: slice boundary out of order", col);

    order_line_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && prev_valid_q[col] |-> group_tag[col].line_first == prev_tag_q[col].line_last)
    else $error("column %0d: line boundary out of order", col);

    order_group_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && prev_valid_q[col] && !prev_tag_q[col].line_last |->
        group_tag[col].group == prev_tag_q[col].group + 1'b1 && group_tag[col].line == prev_tag_q[col].line)
    else $error("column %0d: group skipped inside a line", col);

    order_next_line_a :
    assert property (@(posedge clk) disable iff (checks_off)
        ife_core_group_valid[col] && prev_valid_q[col] && prev_tag_q[col].line_last && !prev_tag_q[col].slice_last |->
        group_tag[col].line == prev_tag_q[col].line + 1'b1)
    else $error("column %0d: line skipped inside a slice", col);

    // COVERAGE
    short_group_c :
    cover property (@(posedge clk) disable iff (checks_off) ife_core_group_valid[col] && group_tag[col].last_pix == 2'd0 ##1 ife_core_group_valid[col]);

    stop_hold_c :
    cover property (@(posedge clk) disable iff (checks_off) rbuf_ife_stop[col] && slot_count_q[col] != '0);
  end

  sof_wait_c :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && s_axis_tuser && !s_axis_tready ##1 ife_cfg_start);

  framing_c :
  cover property (@(posedge clk) disable iff (checks_off) ife_stat_framing);

endmodule

bind udc_ife udc_ife_chk u_ife_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_sets(cfg_sets),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tuser(s_axis_tuser),
    .s_axis_tlast(s_axis_tlast),
    .cfg_ife_start_ok(cfg_ife_start_ok),
    .cfg_ife_start_drop(cfg_ife_start_drop),
    .cfg_ife_set_id(cfg_ife_set_id),
    .cfg_ife_start_latency(cfg_ife_start_latency),
    .ife_cfg_start(ife_cfg_start),
    .ife_core_group_valid(ife_core_group_valid),
    .ife_core_group(ife_core_group),
    .rbuf_ife_stop(rbuf_ife_stop),
    .ife_stat_framing(ife_stat_framing),
    .frame_set_q(frame_set_q),
    .col_q(col_q),
    .frame_last(frame_last),
    .frame_beat(frame_beat),
    .pad_beat(pad_beat),
    .outside(outside),
    .occ_q(occ_q),
    .wr_ptr_q({
      gen_deal[3].u_deal.wr_ptr_q,
      gen_deal[2].u_deal.wr_ptr_q,
      gen_deal[1].u_deal.wr_ptr_q,
      gen_deal[0].u_deal.wr_ptr_q
    }),
    .rd_ptr_q({
      gen_deal[3].u_deal.rd_ptr_q,
      gen_deal[2].u_deal.rd_ptr_q,
      gen_deal[1].u_deal.rd_ptr_q,
      gen_deal[0].u_deal.rd_ptr_q
    }),
    .ram_we({
      gen_deal[3].u_deal.ife_deal_wr_valid,
      gen_deal[2].u_deal.ife_deal_wr_valid,
      gen_deal[1].u_deal.ife_deal_wr_valid,
      gen_deal[0].u_deal.ife_deal_wr_valid
    }),
    .ram_re({
      gen_deal[3].u_deal.read_word,
      gen_deal[2].u_deal.read_word,
      gen_deal[1].u_deal.read_word,
      gen_deal[0].u_deal.read_word
    }),
    .join_valid_q({
      gen_deal[3].u_deal.join_valid_q,
      gen_deal[2].u_deal.join_valid_q,
      gen_deal[1].u_deal.join_valid_q,
      gen_deal[0].u_deal.join_valid_q
    }),
    .slot_count_q({
      gen_deal[3].u_deal.slot_count_q,
      gen_deal[2].u_deal.slot_count_q,
      gen_deal[1].u_deal.slot_count_q,
      gen_deal[0].u_deal.slot_count_q
    }),
    .frame_count_q({
      gen_deal[3].u_deal.frame_count_q,
      gen_deal[2].u_deal.frame_count_q,
      gen_deal[1].u_deal.frame_count_q,
      gen_deal[0].u_deal.frame_count_q
    }),
    .frame_push({
      gen_deal[3].u_deal.ife_deal_frame_valid,
      gen_deal[2].u_deal.ife_deal_frame_valid,
      gen_deal[1].u_deal.ife_deal_frame_valid,
      gen_deal[0].u_deal.ife_deal_frame_valid
    }),
    .frame_pop({
      gen_deal[3].u_deal.frame_pop,
      gen_deal[2].u_deal.frame_pop,
      gen_deal[1].u_deal.frame_pop,
      gen_deal[0].u_deal.frame_pop
    })
);
