// History lookup of the index colour history, with its result slots and candidate select.
module udc_ich_lookup
  import udc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  udc_cfg_sets_t                      cfg_sets,
    input  logic          [               1:0] cfg_sets_load,
    input  logic                               ife_ich_group_valid,
    input  udc_sgroup_t                        ife_ich_group,
    input  logic                               lbuf_ich_above_valid,
    input  udc_pixel_t    [   AboveWindow-1:0] lbuf_ich_above,
    input  logic                               rc_ich_qp_valid,
    input  logic          [           QpW-1:0] rc_ich_qp,
    input  udc_pixel_t    [HistoryEntries-1:0] history_colour_q,
    input  logic          [HistoryEntries-1:0] history_valid_q,
    output logic                               clear_history,
    output logic                               apply_update,
    output logic                               ich_pred_cand_valid,
    output udc_ich_cand_t                      ich_pred_cand
);

  localparam int unsigned Slots = HistoryEntries;
  localparam int unsigned WindowBase = HistoryHistEntries;
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned NeedW = SampleW + 1;
  localparam int unsigned LookupCountW = $clog2(HistoryLag);
  localparam int unsigned QpRange = 1 << QpW;
  localparam logic [QpW-1:0] QpNever = '1;  // above every QP

  // Needed shift n of one sample as a thermometer, bit b set when n > b, where n is the
  // smallest s with |x - h| <= eb(s). The difference is formed minus one, so that with
  // x > h it is |x - h| - 1 and otherwise inverts to |x - h|.
  function automatic logic [NeedW-1:0] need_therm(input udc_sample_t x, input udc_sample_t h);
    logic [  DiffW-1:0] short_diff;
    logic               negative;
    logic [SampleW-1:0] size;
    logic [SampleW-1:0] high;  // size >= 2^b
    logic [SampleW-1:0] low;  // size mod 2^(b + 1) != 0
    logic [  NeedW-1:0] therm;
    short_diff      = DiffW'(x) + ~DiffW'(h);
    negative        = short_diff[DiffW-1];
    size            = short_diff[SampleW-1:0] ^ {SampleW{negative}};
    high[SampleW-1] = size[SampleW-1];
    for (int b = SampleW - 2; b >= 0; b--) begin
      high[b] = high[b+1] || size[b];
    end
    low[0] = size[0];
    for (int b = 1; b < SampleW; b++) begin
      low[b] = low[b-1] || size[b];
    end
    therm[0] = !negative || high[0];
    for (int b = 1; b < NeedW; b++) begin
      if (!negative) begin
        therm[b] = high[b-1];
      end else begin
        therm[b] = ((b < SampleW) && high[b]) || (size[b-1] && (b >= 2) && low[b-2]);
      end
    end
    return therm;
  endfunction

  // An entry is accepted at qp when no component needs more shift than udc_shift gives.
  function automatic logic accepts(input logic [NumComp-1:0][NeedW-1:0] need,
                                   input logic [NumComp-1:0] wide, input logic [QpW-1:0] qp);
    logic fail;
    fail = 1'b0;
    for (int c = 0; c < NumComp; c++) begin
      fail = fail || need[c][udc_shift(qp, c, wide[c])];
    end
    return !fail;
  endfunction

  // QPs at which an entry is not accepted, a run from QP 0
  function automatic logic [NumQp-1:0] fail_run(input logic [NumComp-1:0][NeedW-1:0] need,
                                                input logic [NumComp-1:0] wide);
    logic [NumQp-1:0] fail;
    for (int q = 0; q < NumQp; q++) begin
      fail[q] = !accepts(need, wide, QpW'(q));
    end
    return fail;
  endfunction

  // Smallest QP that keeps every component within its bound. It is the length of the
  // failing run, and bit b of it is set where the run ends in the upper half of a block
  // of 2^(b + 1) QPs.
  function automatic logic [QpW-1:0] least_qp(input logic [NumQp-1:0] fail);
    logic [QpW-1:0] least;
    least = '0;
    for (int b = 0; b < QpW; b++) begin
      for (int q = (1 << b) - 1; q < NumQp; q += 1 << (b + 1)) begin
        if (q + (1 << b) < NumQp) begin
          least[b] = least[b] || (fail[q] && !fail[q+(1<<b)]);
        end else begin
          least[b] = least[b] || fail[q];
        end
      end
    end
    return fail[NumQp-1] ? QpNever : least;
  endfunction

  // Luma never passes InSampleW bits, so its top bit is dropped wherever a colour enters
  // and the history, comparators and select carry it as a constant.
  function automatic udc_pixel_t luma_trim(input udc_pixel_t pixel);
    udc_pixel_t trimmed;
    trimmed = pixel;
    trimmed[0][SampleW-1:InSampleW] = '0;
    return trimmed;
  endfunction

  // COLOUR INPUTS
  udc_pixel_t [   GroupPix-1:0] group_pix;
  udc_pixel_t [AboveWindow-1:0] above;
  udc_pixel_t [      Slots-1:0] history;
  logic       [   GroupPix-1:0] group_luma_top;
  logic       [AboveWindow-1:0] above_luma_top;
  logic       [      Slots-1:0] history_luma_top;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      group_pix[j]      = luma_trim(ife_ich_group.pix[j]);
      group_luma_top[j] = |ife_ich_group.pix[j][0][SampleW-1:InSampleW];
    end
    for (int d = 0; d < AboveWindow; d++) begin
      above[d]          = luma_trim(lbuf_ich_above[d]);
      above_luma_top[d] = |lbuf_ich_above[d][0][SampleW-1:InSampleW];
    end
    for (int e = 0; e < Slots; e++) begin
      history[e]          = luma_trim(history_colour_q[e]);
      history_luma_top[e] = |history_colour_q[e][0][SampleW-1:InSampleW];
    end
  end

  // SET REGISTERS
  // A set is written CfgSettleCycles or more before its first group arrives, so what the
  // lookup needs from it is registered and no path runs from cfg_sets into the comparators.
  // The registers of a set load in the cycle after it is written, on its bit of cfg_sets_load.
  logic [1:0][NumComp-1:0] set_wide_d;
  logic [1:0][NumComp-1:0] set_wide_q;
  logic [1:0]              set_enable_d;
  logic [1:0]              set_enable_q;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      set_enable_d[set] = cfg_sets[set].ich_en && (cfg_sets[set].chroma == Chroma444);
      for (int c = 0; c < NumComp; c++) begin
        set_wide_d[set][c] = (c != 0) && !cfg_sets[set].ycbcr;
      end
    end
  end

  for (genvar set = 0; set < 2; set++) begin : gen_set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_wide_q[set]   <= '0;
        set_enable_q[set] <= 1'b0;
      end else if (cfg_sets_load[set]) begin
        set_wide_q[set]   <= set_wide_d[set];
        set_enable_q[set] <= set_enable_d[set];
      end
    end
  end

  // STAGE 0: ARRIVAL
  udc_gtag_t                 tag_d1;
  udc_pixel_t [GroupPix-1:0] pix_d1;
  logic       [ NumComp-1:0] wide_d1;
  logic                      enable_d1;

  assign tag_d1    = ife_ich_group.tag;
  assign wide_d1   = set_wide_q[tag_d1.set_id];
  assign enable_d1 = set_enable_q[tag_d1.set_id];

  // padding repeats the last real pixel
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      pix_d1[j] = (j > int'(tag_d1.last_pix)) ? group_pix[tag_d1.last_pix] : group_pix[j];
    end
  end

  // STAGE 1 REGISTERS
  logic                      valid_q1;
  logic                      slice_first_q1;
  logic                      first_line_q1;
  logic       [         1:0] last_pix_q1;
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
      last_pix_q1    <= tag_d1.last_pix;
      enable_q1      <= enable_d1;
      wide_q1        <= wide_d1;
      pix_q1         <= pix_d1;
    end
  end

  // STAGE 2 REGISTERS
  logic                      valid_q2;
  logic                      slice_first_q2;
  logic                      first_line_q2;
  logic       [         1:0] last_pix_q2;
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
      last_pix_q2    <= last_pix_q1;
      enable_q2      <= enable_q1;
      wide_q2        <= wide_q1;
      pix_q2         <= pix_q1;
    end
  end

  // STAGE 3 REGISTERS
  logic                     valid_q3;
  logic                     enable_q3;
  logic                     slice_first_q3;
  logic                     first_line_q3;
  logic       [        1:0] last_pix_q3;
  logic       [NumComp-1:0] wide_q3;
  udc_pixel_t               pix_last_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else if (valid_q2 || valid_q3) begin
      valid_q3 <= valid_q2;
    end
  end

  // A group that starts a slice sees an empty history, so it never hits. Its lookups are
  // not gated, and its slots can hold the window of the group before it.
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      enable_q3      <= enable_q2 && !slice_first_q2;
      slice_first_q3 <= slice_first_q2;
      first_line_q3  <= first_line_q2;
      last_pix_q3    <= last_pix_q2;
      wide_q3        <= wide_q2;
      pix_last_q3    <= pix_q2[GroupPix-1];
    end
  end

  // HISTORY LOOKUP
  // The history seen by the lookups of group n is H(n - 4). The store holds back the update
  // of group n - 3 and applies it in the cycle of the last lookup of group n.
  // The history is searched for one real pixel a cycle, pixel p in the cycle p + 1 after
  // the group, so every comparator input comes from a register. A group keeps the next one
  // back by its real pixels, so lookups never overlap.
  logic                                   serve_first;
  logic                                   serve_second;
  logic                                   serve_third;
  logic                                   lookup_valid;
  logic                                   lookup_last;
  logic                                   lookup_slice_first;
  udc_pixel_t                             lookup_pix;
  logic       [     NumComp-1:0]          lookup_wide;
  logic       [    GroupPix-1:0]          lookup_write;
  logic       [       Slots-1:0][QpW-1:0] lookup_least;
  logic       [       Slots-1:0]          lookup_accept;
  logic                                   above_compare;
  udc_pixel_t                             shared_pix;
  logic       [     NumComp-1:0]          shared_wide;
  logic       [LookupCountW-1:0]          lookup_count_q;

  assign serve_first  = valid_q1;
  assign serve_second = valid_q2 && (last_pix_q2 != 2'd0);
  assign serve_third  = valid_q3 && (last_pix_q3 == 2'd2);
  assign lookup_valid = serve_first || serve_second || serve_third;

  always_comb begin
    if (serve_third) begin
      lookup_pix         = pix_last_q3;
      lookup_wide        = wide_q3;
      lookup_slice_first = slice_first_q3;
      lookup_last        = 1'b1;
    end else if (serve_second) begin
      lookup_pix         = pix_q2[1];
      lookup_wide        = wide_q2;
      lookup_slice_first = slice_first_q2;
      lookup_last        = (last_pix_q2 == 2'd1);
    end else begin
      lookup_pix         = pix_q1[0];
      lookup_wide        = wide_q1;
      lookup_slice_first = slice_first_q1;
      lookup_last        = (last_pix_q1 == 2'd0);
    end
  end

  // Result slot, the last real pixel in slot 2. The third lookup meets the QP in its own
  // cycle, so it goes straight to the select and writes no slot.
  always_comb begin
    lookup_write = '0;
    if (serve_second) begin
      if (last_pix_q2 == 2'd1) begin
        lookup_write[2] = 1'b1;
      end else begin
        lookup_write[1] = 1'b1;
      end
    end else if (serve_first) begin
      case (last_pix_q1)
        2'd0:    lookup_write[2] = 1'b1;
        2'd1:    lookup_write[1] = 1'b1;
        default: lookup_write[0] = 1'b1;
      endcase
    end
  end

  // Off the first line the top seven entries are never indexed, so their comparators
  // take the window for slot 2 of the group at stage 2, whichever group looks up.
  assign above_compare = valid_q2 && !first_line_q2;
  assign shared_pix    = above_compare ? pix_q2[GroupPix-1] : lookup_pix;
  assign shared_wide   = above_compare ? wide_q2 : lookup_wide;

  for (genvar k = 0; k < Slots; k++) begin : g_lookup
    udc_pixel_t                          source;
    udc_pixel_t                          colour;
    logic       [NumComp-1:0]            wide;
    logic                                present;
    logic       [NumComp-1:0][NeedW-1:0] need;
    logic       [  NumQp-1:0]            fail;
    logic       [QpRange-1:0]            fail_any_qp;

    if (k < WindowBase) begin : g_history
      assign source  = lookup_pix;
      assign colour  = history[k];
      assign wide    = lookup_wide;
      assign present = history_valid_q[k];
    end else begin : g_shared
      assign source  = shared_pix;
      assign colour  = above_compare ? above[k-WindowBase] : history[k];
      assign wide    = shared_wide;
      assign present = above_compare || history_valid_q[k];
    end

    always_comb begin
      for (int c = 0; c < NumComp; c++) begin
        need[c] = need_therm(source[c], colour[c]);
      end
    end

    // A QP past the last one fails as the last one does, as in the slot compare.
    assign fail             = fail_run(need, wide);
    assign fail_any_qp      = {{(QpRange - NumQp) {fail[NumQp-1]}}, fail};
    assign lookup_least[k]  = present ? least_qp(fail) : QpNever;
    assign lookup_accept[k] = present && !fail_any_qp[rc_ich_qp];
  end

  assign clear_history = lookup_valid && lookup_last && lookup_slice_first;
  assign apply_update = lookup_valid && lookup_last && !lookup_slice_first &&
      (lookup_count_q == LookupCountW'(HistoryLag - 1));

  // groups of the slice looked up so far, up to the lag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_count_q <= '0;
    end else if (lookup_valid && lookup_last) begin
      if (lookup_slice_first) begin
        lookup_count_q <= LookupCountW'(1);
      end else if (lookup_count_q != LookupCountW'(HistoryLag - 1)) begin
        lookup_count_q <= lookup_count_q + LookupCountW'(1);
      end
    end
  end

  // The colours are kept for the select, because the history moves on after the last lookup.
  // Entries 25 to 31 are kept with the window, which no first-line group needs.
  udc_pixel_t [ WindowBase-1:0] history_snapshot_q;
  udc_pixel_t [AboveWindow-1:0] top_colour_q;

  always_ff @(posedge clk) begin
    if (lookup_valid && lookup_last) begin
      history_snapshot_q <= history[WindowBase-1:0];
    end
  end

  // The window wins a tie, because the group that looks up then never uses these entries.
  always_ff @(posedge clk) begin
    if (above_compare) begin
      top_colour_q <= above;
    end else if (lookup_valid && lookup_last) begin
      top_colour_q <= history[Slots-1:WindowBase];
    end
  end

  // STAGE 2: LINE ABOVE
  // Slots 0 and 1 compare the window here. Slot 2 is compared by the shared comparators.
  udc_pixel_t [GroupPix-2:0]                           above_pix_d3;
  logic       [GroupPix-2:0]                           above_write;
  logic       [GroupPix-2:0][AboveWindow-1:0][QpW-1:0] above_least_d3;

  assign above_pix_d3[0] = pix_q2[0];
  assign above_pix_d3[1] = (last_pix_q2 == 2'd2) ? pix_q2[1] : pix_q2[0];
  assign above_write[0]  = above_compare && (last_pix_q2 == 2'd2);
  assign above_write[1]  = above_compare && (last_pix_q2 != 2'd0);

  for (genvar s = 0; s < GroupPix - 1; s++) begin : g_slot
    for (genvar d = 0; d < AboveWindow; d++) begin : g_above
      logic [NumComp-1:0][NeedW-1:0] need;

      always_comb begin
        for (int c = 0; c < NumComp; c++) begin
          need[c] = need_therm(above_pix_d3[s][c], above[d][c]);
        end
      end

      assign above_least_d3[s][d] = least_qp(fail_run(need, wide_q2));
    end
  end

  // RESULT SLOTS
  // The real pixels of a group fill the slots up to slot 2, so that the next group,
  // which can follow a short group by one cycle, overwrites only slots already read.
  logic [GroupPix-1:0][Slots-1:0][QpW-1:0] slot_least_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < GroupPix; s++) begin
      for (int k = 0; k < WindowBase; k++) begin
        if (lookup_write[s]) begin
          slot_least_q[s][k] <= lookup_least[k];
        end
      end
    end
    for (int s = 0; s < GroupPix - 1; s++) begin
      for (int d = 0; d < AboveWindow; d++) begin
        if (above_write[s]) begin
          slot_least_q[s][WindowBase+d] <= above_least_d3[s][d];
        end else if (lookup_write[s]) begin
          slot_least_q[s][WindowBase+d] <= lookup_least[WindowBase+d];
        end
      end
    end
    for (int d = 0; d < AboveWindow; d++) begin
      if (lookup_write[GroupPix-1] || above_compare) begin
        slot_least_q[GroupPix-1][WindowBase+d] <= lookup_least[WindowBase+d];
      end
    end
  end

  // STAGE 3: SELECT
  udc_pixel_t    [   Slots-1:0]                    cand_colour_d4;
  logic          [GroupPix-1:0][        Slots-1:0] accept_d4;
  logic          [GroupPix-1:0]                    found_d4;
  logic          [GroupPix-1:0][HistoryIndexW-1:0] slot_index_d4;
  udc_pixel_t    [GroupPix-1:0]                    slot_colour_d4;
  udc_ich_cand_t                                   cand_d4;

  // A group with three real pixels looks up its last one here, before the history moves.
  always_comb begin
    cand_colour_d4 = {top_colour_q, history_snapshot_q};
    if (serve_third) begin
      cand_colour_d4[WindowBase-1:0] = history[WindowBase-1:0];
      if (first_line_q3) begin
        cand_colour_d4[Slots-1:WindowBase] = history[Slots-1:WindowBase];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < GroupPix; s++) begin
      for (int k = 0; k < Slots; k++) begin
        if (s == GroupPix - 1 && serve_third && (k < WindowBase || first_line_q3)) begin
          accept_d4[s][k] = lookup_accept[k];
        end else begin
          accept_d4[s][k] = rc_ich_qp >= slot_least_q[s][k];
        end
      end
    end
  end

  // Lowest accepted index, from a tree of pairs in which the lower half wins when it holds
  // an accepted entry. The QP reaches the output through log-depth steps instead of a
  // chain over the entries. Entries not accepted enter as zero, so no hit selects zero.
  always_comb begin
    for (int s = 0; s < GroupPix; s++) begin
      logic       [Slots-1:0]                    node_found;
      logic       [Slots-1:0][HistoryIndexW-1:0] node_index;
      udc_pixel_t [Slots-1:0]                    node_colour;
      for (int k = 0; k < Slots; k++) begin
        node_found[k]  = accept_d4[s][k];
        node_index[k]  = accept_d4[s][k] ? HistoryIndexW'(k) : '0;
        node_colour[k] = accept_d4[s][k] ? cand_colour_d4[k] : '0;
      end
      for (int width = 1; width < Slots; width = width * 2) begin
        for (int k = 0; k + width < Slots; k = k + 2 * width) begin
          if (!node_found[k]) begin
            node_index[k]  = node_index[k+width];
            node_colour[k] = node_colour[k+width];
          end
          node_found[k] = node_found[k] || node_found[k+width];
        end
      end
      found_d4[s]       = node_found[0];
      slot_index_d4[s]  = node_index[0];
      slot_colour_d4[s] = node_colour[0];
    end
  end

  // A padded pixel repeats the slot of the last real one.
  always_comb begin
    logic [GroupPix-1:0] found_pix;
    cand_d4 = '0;
    for (int j = 0; j < GroupPix; j++) begin
      int slot;
      slot = GroupPix - 1 - int'(last_pix_q3) + ((j > int'(last_pix_q3)) ? int'(last_pix_q3) : j);
      cand_d4.index[j] = slot_index_d4[slot];
      cand_d4.colour[j] = slot_colour_d4[slot];
      found_pix[j] = found_d4[slot];
    end
    cand_d4.hit = enable_q3 && (&found_pix);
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

  // UNUSED INPUTS
  // The window and QP valids are checked against the pipeline in the bound checker.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_sets, tag_d1, lbuf_ich_above_valid, rc_ich_qp_valid,
                           group_luma_top, above_luma_top, history_luma_top};

endmodule
