// Index colour history of one slice core and the history candidate of every group.
module udc_ich
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic                            ife_ich_group_valid,
    input  udc_sgroup_t                     ife_ich_group,
    input  logic                            lbuf_ich_above_valid,
    input  udc_pixel_t    [AboveWindow-1:0] lbuf_ich_above,
    input  logic                            rc_ich_qp_valid,
    input  logic          [        QpW-1:0] rc_ich_qp,
    input  logic                            pred_ich_rec_valid,
    input  udc_gtag_t                       pred_ich_rec_tag,
    input  udc_pixel_t    [   GroupPix-1:0] pred_ich_rec_pix,
    output logic                            ich_pred_cand_valid,
    output udc_ich_cand_t                   ich_pred_cand
);

  localparam int unsigned Slots = HistoryEntries;
  localparam int unsigned WindowBase = HistoryHistEntries;
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned PendingDepth = HistoryLag - 1;
  localparam int unsigned PendingCountW = $clog2(PendingDepth + 1);
  localparam int unsigned LookupCountW = $clog2(HistoryLag);
  localparam int unsigned DistinctW = $clog2(GroupPix + 1);
  localparam logic [QpW-1:0] QpNever = '1;  // above every QP

  // Smallest s with |x - h| <= eb(s): 0 when equal, else one more than the bit length of
  // |x - h| - 1. Both differences are formed minus one, so the one that is not negative
  // already holds |x - h| - 1.
  function automatic logic [ShiftW-1:0] needed_shift(input udc_sample_t x, input udc_sample_t h);
    logic [  DiffW-1:0] above;
    logic [  DiffW-1:0] below;
    logic [SampleW-1:0] excess;
    logic [SampleW-1:0] reach;
    logic [ ShiftW-1:0] length;
    above  = DiffW'(x) + ~DiffW'(h);
    below  = DiffW'(h) + ~DiffW'(x);
    excess = above[DiffW-1] ? below[SampleW-1:0] : above[SampleW-1:0];
    for (int b = 0; b < SampleW; b++) begin
      reach[b] = |(excess >> b);
    end
    length = '0;
    for (int b = 0; b < SampleW; b++) begin
      logic top;
      top    = (b == SampleW - 1) ? reach[b] : (reach[b] && !reach[b+1]);
      length = length | (top ? ShiftW'(b + 1) : '0);
    end
    return (above[DiffW-1] && below[DiffW-1]) ? '0 : length + ShiftW'(1);
  endfunction

  // Smallest QP whose udc_shift reaches the needed shift of every component. Luma takes
  // floor(QP / 2) and chroma ceil(QP / 2) plus the extra bit.
  function automatic logic [QpW-1:0] least_qp(input logic [NumComp-1:0][ShiftW-1:0] need,
                                              input logic [NumComp-1:0] wide);
    logic [QpW-1:0] least;
    least = QpW'(need[0]) << 1;
    for (int c = 1; c < NumComp; c++) begin
      logic [QpW-1:0] chroma;
      chroma = (need[c] > ShiftW'(wide[c])) ?
          (QpW'(need[c] - ShiftW'(wide[c])) << 1) - QpW'(1) : '0;
      if (chroma > least) begin
        least = chroma;
      end
    end
    return least;
  endfunction

  // STAGE 0: ARRIVAL
  udc_cfg_t                  cfg_d1;
  udc_gtag_t                 tag_d1;
  udc_pixel_t [GroupPix-1:0] pix_d1;
  logic       [ NumComp-1:0] wide_d1;
  logic                      enable_d1;

  assign cfg_d1    = cfg_sets[ife_ich_group.tag.set_id];
  assign tag_d1    = ife_ich_group.tag;
  assign enable_d1 = cfg_d1.ich_en && (cfg_d1.chroma == Chroma444);

  // padding repeats the last real pixel
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      pix_d1[j] = (j > int'(tag_d1.last_pix)) ? ife_ich_group.pix[tag_d1.last_pix] :
          ife_ich_group.pix[j];
    end
  end

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      wide_d1[c] = (c != 0) && !cfg_d1.ycbcr;
    end
  end

  // STAGE 1 REGISTERS
  logic                      valid_q1;
  logic                      slice_first_q1;
  logic                      first_line_q1;
  logic                      enable_q1;
  logic       [ NumComp-1:0] wide_q1;
  udc_pixel_t [GroupPix-1:0] pix_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else if (ife_ich_group_valid || valid_q1) begin
      valid_q1 <= ife_ich_group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_ich_group_valid) begin
      slice_first_q1 <= tag_d1.slice_first;
      first_line_q1  <= tag_d1.first_line;
      enable_q1      <= enable_d1;
      wide_q1        <= wide_d1;
      pix_q1         <= pix_d1;
    end
  end

  // STAGE 2 REGISTERS
  logic                      valid_q2;
  logic                      slice_first_q2;
  logic                      first_line_q2;
  logic                      enable_q2;
  logic       [ NumComp-1:0] wide_q2;
  udc_pixel_t [GroupPix-1:0] pix_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else if (valid_q1 || valid_q2) begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      slice_first_q2 <= slice_first_q1;
      first_line_q2  <= first_line_q1;
      enable_q2      <= enable_q1;
      wide_q2        <= wide_q1;
      pix_q2         <= pix_q1;
    end
  end

  // HISTORY STATE
  // The history seen by a lookup is H(n - 4) of the group n in it. The update of group
  // n - 3 is held back in the pending queue and applied in the cycle of that lookup.
  udc_pixel_t [        Slots-1:0]                history_colour_q;
  logic       [        Slots-1:0]                history_valid_q;
  udc_pixel_t [ PendingDepth-1:0][ GroupPix-1:0] pending_front_q;
  logic       [ PendingDepth-1:0][DistinctW-1:0] pending_distinct_q;
  logic       [PendingCountW-1:0]                pending_count_q;
  logic       [ LookupCountW-1:0]                lookup_count_q;
  logic                                          clear_d3;
  logic                                          apply_d3;

  assign clear_d3 = valid_q2 && slice_first_q2;
  assign apply_d3 = valid_q2 && !slice_first_q2 && (lookup_count_q == LookupCountW'(HistoryLag - 1));

  // lookups of the slice so far, up to the lag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_count_q <= '0;
    end else if (valid_q2) begin
      if (slice_first_q2) begin
        lookup_count_q <= LookupCountW'(1);
      end else if (lookup_count_q != LookupCountW'(HistoryLag - 1)) begin
        lookup_count_q <= lookup_count_q + LookupCountW'(1);
      end
    end
  end

  // STAGE 2: LOOKUP
  // Index 25 + d selects window entry d off a first line, where the window is never empty.
  udc_pixel_t [   Slots-1:0]                     cand_colour_d3;
  logic       [   Slots-1:0]                     cand_valid_d3;
  logic       [GroupPix-1:0][Slots-1:0][QpW-1:0] least_qp_d3;

  always_comb begin
    for (int k = 0; k < WindowBase; k++) begin
      cand_colour_d3[k] = history_colour_q[k];
      cand_valid_d3[k]  = history_valid_q[k] && !slice_first_q2;
    end
    for (int d = 0; d < AboveWindow; d++) begin
      cand_colour_d3[WindowBase+d] = first_line_q2 ? history_colour_q[WindowBase+d] :
          lbuf_ich_above[d];
      cand_valid_d3[WindowBase+d] = first_line_q2 ?
          (history_valid_q[WindowBase+d] && !slice_first_q2) : 1'b1;
    end
  end

  for (genvar j = 0; j < GroupPix; j++) begin : g_pixel
    for (genvar k = 0; k < Slots; k++) begin : g_slot
      logic [NumComp-1:0][ShiftW-1:0] need_d3;

      always_comb begin
        for (int c = 0; c < NumComp; c++) begin
          need_d3[c] = needed_shift(pix_q2[j][c], cand_colour_d3[k][c]);
        end
      end

      assign least_qp_d3[j][k] = cand_valid_d3[k] ? least_qp(need_d3, wide_q2) : QpNever;
    end
  end

  // STAGE 3 REGISTERS
  // The candidate colours are a snapshot, because the history moves on in this cycle.
  logic                                          valid_q3;
  logic                                          enable_q3;
  udc_pixel_t [   Slots-1:0]                     cand_colour_q3;
  logic       [GroupPix-1:0][Slots-1:0][QpW-1:0] least_qp_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else if (valid_q2 || valid_q3) begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      enable_q3      <= enable_q2;
      cand_colour_q3 <= cand_colour_d3;
      least_qp_q3    <= least_qp_d3;
    end
  end

  // STAGE 3: SELECT
  logic          [GroupPix-1:0][Slots-1:0] accept_d4;
  logic          [GroupPix-1:0][Slots-1:0] pick_d4;
  logic          [GroupPix-1:0]            found_d4;
  udc_ich_cand_t                           cand_d4;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int k = 0; k < Slots; k++) begin
        accept_d4[j][k] = rc_ich_qp >= least_qp_q3[j][k];
      end
    end
  end

  // lowest accepted index
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int k = 0; k < Slots; k++) begin
        logic [Slots-1:0] lower;
        lower = Slots'((64'(1) << k) - 64'(1));
        pick_d4[j][k] = accept_d4[j][k] && !(|(accept_d4[j] & lower));
      end
      found_d4[j] = |accept_d4[j];
    end
  end

  always_comb begin
    cand_d4 = '0;
    for (int j = 0; j < GroupPix; j++) begin
      for (int k = 0; k < Slots; k++) begin
        cand_d4.index[j] = cand_d4.index[j] | (pick_d4[j][k] ? HistoryIndexW'(k) : '0);
        cand_d4.colour[j] = cand_d4.colour[j] |
            (cand_colour_q3[k] & {(NumComp * SampleW) {pick_d4[j][k]}});
      end
    end
    cand_d4.hit = enable_q3 && (&found_d4);
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ich_pred_cand_valid <= 1'b0;
    end else if (valid_q3 || ich_pred_cand_valid) begin
      ich_pred_cand_valid <= valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      ich_pred_cand <= cand_d4;
    end
  end

  // PENDING UPDATES
  // Reconstructions wait here until the lookup that follows them by three groups. The
  // first reconstruction of a slice drops what is left of the previous slice.
  udc_pixel_t [     GroupPix-1:0] rec_front;
  logic       [    DistinctW-1:0] rec_distinct;
  logic                           push;
  logic                           flush;
  logic       [PendingCountW-1:0] push_slot;

  // distinct real colours of the group, the last pixel first
  always_comb begin
    rec_front    = '0;
    rec_distinct = '0;
    for (int j = GroupPix - 1; j >= 0; j--) begin
      logic repeated;
      repeated = 1'b0;
      for (int l = j + 1; l < GroupPix; l++) begin
        if (l <= int'(pred_ich_rec_tag.last_pix) && pred_ich_rec_pix[l] == pred_ich_rec_pix[j]) begin
          repeated = 1'b1;
        end
      end
      if (j <= int'(pred_ich_rec_tag.last_pix) && !repeated) begin
        rec_front[rec_distinct] = pred_ich_rec_pix[j];
        rec_distinct            = rec_distinct + DistinctW'(1);
      end
    end
  end

  assign push      = pred_ich_rec_valid;
  assign flush     = pred_ich_rec_valid && pred_ich_rec_tag.slice_first;
  assign push_slot = flush ? '0 : pending_count_q - PendingCountW'(apply_d3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (push || apply_d3) begin
      pending_count_q <= push_slot + PendingCountW'(push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_distinct_q <= '0;
    end else begin
      for (int p = 0; p < PendingDepth; p++) begin
        if (push && push_slot == PendingCountW'(p)) begin
          pending_distinct_q[p] <= rec_distinct;
        end else if (apply_d3 && p + 1 < PendingDepth) begin
          pending_distinct_q[p] <= pending_distinct_q[p+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PendingDepth; p++) begin
      if (push && push_slot == PendingCountW'(p)) begin
        pending_front_q[p] <= rec_front;
      end else if (apply_d3 && p + 1 < PendingDepth) begin
        pending_front_q[p] <= pending_front_q[p+1];
      end
    end
  end

  // HISTORY UPDATE
  // The new colours go in front, newest first. An entry that matches one of them leaves
  // its place, and every other entry moves down by the new colours less the matched
  // entries above it. At most three entries match, because the entries are distinct.
  logic       [GroupPix-1:0][    Slots-1:0] match_d3;
  logic       [   Slots-1:0]                matched_d3;
  logic       [   Slots-1:0][DistinctW-1:0] move_d3;
  udc_pixel_t [   Slots-1:0]                history_colour_d3;
  logic       [   Slots-1:0]                history_valid_d3;

  always_comb begin
    for (int f = 0; f < GroupPix; f++) begin
      for (int e = 0; e < Slots; e++) begin
        match_d3[f][e] = (f < int'(pending_distinct_q[0])) && history_valid_q[e] &&
            (history_colour_q[e] == pending_front_q[0][f]);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Slots; e++) begin
      logic [    Slots-1:0] lower;
      logic [DistinctW-1:0] passed;
      lower         = Slots'((64'(1) << e) - 64'(1));
      passed        = '0;
      matched_d3[e] = 1'b0;
      for (int f = 0; f < GroupPix; f++) begin
        passed        = passed + DistinctW'(|(match_d3[f] & lower));
        matched_d3[e] = matched_d3[e] || match_d3[f][e];
      end
      move_d3[e] = pending_distinct_q[0] - passed;
    end
  end

  for (genvar k = 0; k < Slots; k++) begin : g_entry
    udc_pixel_t moved_colour;
    logic       moved_valid;

    always_comb begin
      moved_colour = '0;
      moved_valid  = 1'b0;
      for (int d = 0; d <= GroupPix; d++) begin
        if (k >= d) begin
          if (!matched_d3[k-d] && move_d3[k-d] == DistinctW'(d)) begin
            moved_colour = moved_colour | history_colour_q[k-d];
            moved_valid  = moved_valid | history_valid_q[k-d];
          end
        end
      end
    end

    if (k < GroupPix) begin : g_front
      always_comb begin
        if (k < int'(pending_distinct_q[0])) begin
          history_colour_d3[k] = pending_front_q[0][k];
          history_valid_d3[k]  = 1'b1;
        end else begin
          history_colour_d3[k] = moved_colour;
          history_valid_d3[k]  = moved_valid;
        end
      end
    end else begin : g_back
      assign history_colour_d3[k] = moved_colour;
      assign history_valid_d3[k]  = moved_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else if (clear_d3 || apply_d3) begin
      history_valid_q <= clear_d3 ? '0 : history_valid_d3;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_d3) begin
      history_colour_q <= history_colour_d3;
    end
  end

  // UNUSED INPUTS
  // The window and QP valids are checked against the pipeline in the bound checker.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_d1, tag_d1, lbuf_ich_above_valid, rc_ich_qp_valid, pred_ich_rec_tag};

endmodule
