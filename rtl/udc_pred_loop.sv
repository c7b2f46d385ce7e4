// Three-cycle reconstruction loop: residual, quantization, reconstruction, size and mode choice.
module udc_pred_loop
  import udc_pkg::*;
#(
    localparam int unsigned TermW     = SampleW + 2,
    localparam int unsigned ShiftHotW = 13,
    localparam int unsigned WidthMax  = 12,
    localparam int unsigned LeftSelW  = BpMaxVector + 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      front_loop_valid,
    input  udc_gtag_t                                                 front_loop_tag,
    input  logic                                                      front_loop_flat,
    input  logic        [      QpW-1:0]                               front_loop_qp,
    input  logic                                                      rc_loop_qp_valid,
    input  logic        [      QpW-1:0]                               rc_loop_qp,
    input  logic        [  NumComp-1:0]                               front_loop_unit_present,
    input  logic                                                      front_loop_subsampled,
    input  logic                                                      front_loop_bp_use,
    input  logic        [BpVectorW-1:0]                               front_loop_bp_code,
    input  logic                                                      front_loop_ich_valid,
    input  logic                                                      front_loop_ich_hit,
    input  logic        [ GroupPix-1:0][HistoryIndexW-1:0]            front_loop_ich_index,
    input  udc_pixel_t  [ GroupPix-1:0]                               front_loop_ich_colour,
    input  logic        [ GroupPix-1:0][     LeftSelW-1:0]            front_loop_left_sel,
    input  logic        [  NumComp-1:0]                               front_loop_left_first,
    input  logic        [  NumComp-1:0]                               front_loop_left_only,
    input  udc_pixel_t                                                front_loop_left_start,
    input  logic        [ GroupPix-1:0][      NumComp-1:0][TermW-1:0] front_loop_term_left,
    input  logic        [ GroupPix-1:0][      NumComp-1:0][TermW-1:0] front_loop_term_above,
    input  logic        [ GroupPix-1:0][      NumComp-1:0][TermW-1:0] front_loop_term_grad,
    input  udc_pixel_t  [ GroupPix-1:0]                               front_loop_above,
    input  udc_pixel_t  [ GroupPix-1:0]                               front_loop_corner,
    input  logic        [ GroupPix-1:0][      NumComp-1:0]            front_loop_corner_gt,
    input  logic        [ GroupPix-1:0][      NumComp-1:0]            front_loop_corner_lt,
    input  udc_pixel_t  [ GroupPix-1:0]                               front_loop_mid_rec,
    input  udc_pixel_t  [ GroupPix-1:0]                               front_loop_mid_value,
    input  logic        [  NumComp-1:0][       ShiftW-1:0]            front_loop_shift,
    input  logic        [  NumComp-1:0][    ShiftHotW-1:0]            front_loop_shift_hot,
    input  logic        [  NumComp-1:0][       WidthW-1:0]            front_loop_mid_width,
    input  logic        [  NumComp-1:0][     WidthMax-1:0]            front_loop_mid_therm,
    input  udc_pixel_t                                                front_loop_sample_max,
    input  logic        [    SizeW-1:0]                               front_loop_mid_size,
    output logic                                                      pred_rc_size_valid,
    output logic        [    SizeW-1:0]                               pred_rc_size,
    output udc_gtag_t                                                 pred_rc_size_tag,
    output logic                                                      pred_ec_group_valid,
    output udc_cgroup_t                                               pred_ec_group,
    output logic                                                      pred_lbuf_wr_valid,
    output udc_gtag_t                                                 pred_lbuf_wr_tag,
    output udc_pixel_t  [ GroupPix-1:0]                               pred_lbuf_wr_pix,
    output logic        [  NumComp-1:0]                               pred_lbuf_wr_comp
);

  localparam int unsigned MagW = SampleW + 1;
  localparam int unsigned HistPix = BpMaxVector - GroupPix;  // older than the previous group
  localparam int unsigned FlagBits = 1;
  localparam int unsigned BpNewFieldBits = 10;  // 10 110 and the vector
  localparam int unsigned BpRepeatFieldBits = 5;  // 10 111
  localparam int unsigned IchFieldBits = 4;  // 10 10
  localparam int unsigned IchSize = FlagBits + IchFieldBits + GroupPix * HistoryIndexW;
  localparam int unsigned WidthWeight = GroupPix + 1;  // 3w residual bits and w - pse prefix bits

  // Highest set bit of a thermometer code, plus one.
  function automatic logic [WidthW-1:0] therm_count(input logic [WidthMax-1:0] therm);
    logic [WidthW-1:0] count;
    count = '0;
    for (int k = 0; k < WidthMax; k++) begin
      logic top;
      top   = (k == WidthMax - 1) ? therm[k] : (therm[k] && !therm[k+1]);
      count = count | (top ? WidthW'(k + 1) : '0);
    end
    return count;
  endfunction

  // LOOP STATE
  // The exit register holds the previous group; the history holds the 29 pixels before it.
  udc_pixel_t [ GroupPix-1:0]                          rec_q7;
  udc_pixel_t [  HistPix-1:0]                          hist_q;
  logic       [  NumComp-1:0][WidthMax-1:0]            ps_therm_q;
  logic                                                bp_seen_q;
  logic       [BpVectorW-1:0]                          bp_last_q;

  // STAGE L1: LEFT NEIGHBOUR, RESIDUAL SELECT
  udc_pixel_t [ LeftSelW-1:0]                          left_cand_d5;
  udc_pixel_t [ GroupPix-1:0]                          left_d5;
  logic       [ GroupPix-1:0][ NumComp-1:0][TermW-1:0] resid_d5;
  logic       [  NumComp-1:0][WidthMax-1:0]            pse_therm_d5;
  logic       [  NumComp-1:0][  WidthW-1:0]            pse_d5;
  logic                                                bp_use_d5;
  logic                                                bp_drop_d5;
  logic       [  NumComp-1:0]                          left_only_d5;
  logic                                                bp_repeat_d5;
  logic                                                ich_hit_d5;
  logic       [  NumComp-1:0][  SsLenW-1:0]            len_offset_d5;
  logic       [  NumComp-1:0][ SampleW-1:0]            step_mask_d5;

  always_comb begin
    left_cand_d5[0] = front_loop_left_start;
    for (int j = 0; j < GroupPix; j++) begin
      left_cand_d5[1+j] = rec_q7[GroupPix-1-j];
    end
    for (int e = 0; e < HistPix; e++) begin
      left_cand_d5[1+GroupPix+e] = hist_q[e];
    end
  end

  // BP QP GATE
  // Below BpMinQp a BP decision is coded as MAP, so the MAP left neighbour and P = a flag
  // replace those the front end set up for BP. The compare is registered beside the entry
  // registers to keep it off the left select. BP is 4:4:4 only, so the first line of every
  // component is the slice's and the line-start value is never needed.
  logic bp_qp_ok_q4;

  always_ff @(posedge clk) begin
    if (rc_loop_qp_valid) begin
      bp_qp_ok_q4 <= rc_loop_qp >= QpW'(BpMinQp);
    end
  end

  assign bp_use_d5 = front_loop_bp_use && bp_qp_ok_q4;
  assign bp_drop_d5 = front_loop_bp_use && !bp_qp_ok_q4;
  assign left_only_d5 = bp_drop_d5 ? {NumComp{front_loop_tag.first_line}} : front_loop_left_only;

  // One-hot AND-OR select of the left source per pixel. A component at its first unit of
  // the line takes the line-start value, which only Cr in group 1 of a subsampled line needs.
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        left_d5[j][c] = '0;
        for (int k = 0; k < LeftSelW; k++) begin
          logic pick;
          pick = (k == 0) ? (front_loop_left_sel[j][k] || front_loop_left_first[c]) :
              (front_loop_left_sel[j][k] && !front_loop_left_first[c]);
          left_d5[j][c] = left_d5[j][c] | (left_cand_d5[k][c] & {SampleW{pick}});
        end
        if (bp_drop_d5) begin
          left_d5[j][c] = left_cand_d5[1][c];
        end
      end
    end
  end

  // MAP picks x - a, x - b or x - b + c - a; BP and first lines take x - a.
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        logic [TermW-1:0] resid_left;
        logic [TermW-1:0] resid_grad;
        logic             a_gt_b;
        logic             a_lt_b;
        logic             c_gt_a;
        logic             c_lt_a;
        logic             pick_left;
        logic             pick_above;
        resid_left = front_loop_term_left[j][c] - TermW'(left_d5[j][c]);
        resid_grad = front_loop_term_grad[j][c] - TermW'(left_d5[j][c]);
        a_gt_b = left_d5[j][c] > front_loop_above[j][c];
        a_lt_b = left_d5[j][c] < front_loop_above[j][c];
        c_gt_a = front_loop_corner[j][c] > left_d5[j][c];
        c_lt_a = front_loop_corner[j][c] < left_d5[j][c];
        pick_left = left_only_d5[c] || (front_loop_corner_gt[j][c] && !a_gt_b) ||
            (front_loop_corner_lt[j][c] && !a_lt_b);
        pick_above = (c_gt_a && a_gt_b) || (c_lt_a && a_lt_b);
        resid_d5[j][c] = pick_left ? resid_left :
            pick_above ? front_loop_term_above[j][c] : resid_grad;
      end
    end
  end

  // Size prediction restarts at every line, and a BP unit is coded against a predicted size of 0.
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      pse_therm_d5[c] = (front_loop_tag.line_first || bp_use_d5) ? '0 :
          (ps_therm_q[c] & front_loop_mid_therm[c]);
      pse_d5[c] = therm_count(pse_therm_d5[c]);
      step_mask_d5[c] = SampleW'(front_loop_shift_hot[c] - ShiftHotW'(1));
    end
  end

  assign bp_repeat_d5 = !front_loop_tag.line_first && bp_seen_q &&
      (bp_last_q == front_loop_bp_code);

  assign ich_hit_d5 = front_loop_ich_valid && front_loop_ich_hit;

  // Unit length is 4w + offset, because 3w + p = 4w - pse.
  always_comb begin
    logic [SsLenW-1:0] field;
    field = !bp_use_d5 ? '0 : bp_repeat_d5 ? SsLenW'(BpRepeatFieldBits) : SsLenW'(BpNewFieldBits);
    len_offset_d5[0] = field + SsLenW'(FlagBits) - SsLenW'(pse_d5[0]);
    for (int c = 1; c < NumComp; c++) begin
      len_offset_d5[c] = SsLenW'(1) - SsLenW'(pse_d5[c]);
    end
  end

  // STAGE L2 REGISTERS
  logic                                                     valid_q5;
  udc_gtag_t                                                tag_q5;
  logic                                                     flat_q5;
  logic       [      QpW-1:0]                               qp_q5;
  logic       [  NumComp-1:0]                               present_q5;
  logic                                                     subsampled_q5;
  logic                                                     bp_use_q5;
  logic       [BpVectorW-1:0]                               bp_code_q5;
  logic                                                     bp_repeat_q5;
  logic                                                     ich_hit_q5;
  logic       [ GroupPix-1:0][HistoryIndexW-1:0]            ich_index_q5;
  udc_pixel_t [ GroupPix-1:0]                               ich_colour_q5;
  logic       [ GroupPix-1:0][      NumComp-1:0][TermW-1:0] resid_q5;
  logic       [ GroupPix-1:0][      NumComp-1:0][TermW-1:0] term_left_q5;
  udc_pixel_t                                               left_q5;
  logic       [  NumComp-1:0][     WidthMax-1:0]            pse_therm_q5;
  logic       [  NumComp-1:0][       WidthW-1:0]            pse_q5;
  logic       [  NumComp-1:0][       SsLenW-1:0]            len_offset_q5;
  logic       [  NumComp-1:0][      SampleW-1:0]            step_mask_q5;
  logic       [  NumComp-1:0][       ShiftW-1:0]            shift_q5;
  logic       [  NumComp-1:0][    ShiftHotW-1:0]            shift_hot_q5;
  udc_pixel_t [ GroupPix-1:0]                               mid_rec_q5;
  udc_pixel_t [ GroupPix-1:0]                               mid_value_q5;
  logic       [  NumComp-1:0][       WidthW-1:0]            mid_width_q5;
  logic       [  NumComp-1:0][     WidthMax-1:0]            mid_therm_q5;
  udc_pixel_t                                               sample_max_q5;
  logic       [    SizeW-1:0]                               mid_size_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q5 <= 1'b0;
    end else if (front_loop_valid || valid_q5) begin
      valid_q5 <= front_loop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (front_loop_valid) begin
      tag_q5        <= front_loop_tag;
      flat_q5       <= front_loop_flat;
      qp_q5         <= front_loop_qp;
      present_q5    <= front_loop_unit_present;
      subsampled_q5 <= front_loop_subsampled;
      bp_use_q5     <= bp_use_d5;
      bp_code_q5    <= front_loop_bp_code;
      bp_repeat_q5  <= bp_repeat_d5;
      ich_hit_q5    <= ich_hit_d5;
      ich_index_q5  <= front_loop_ich_index;
      ich_colour_q5 <= front_loop_ich_colour;
      resid_q5      <= resid_d5;
      term_left_q5  <= front_loop_term_left;
      left_q5       <= left_d5[0];
      pse_therm_q5  <= pse_therm_d5;
      pse_q5        <= pse_d5;
      len_offset_q5 <= len_offset_d5;
      step_mask_q5  <= step_mask_d5;
      shift_q5      <= front_loop_shift;
      shift_hot_q5  <= front_loop_shift_hot;
      mid_rec_q5    <= front_loop_mid_rec;
      mid_value_q5  <= front_loop_mid_value;
      mid_width_q5  <= front_loop_mid_width;
      mid_therm_q5  <= front_loop_mid_therm;
      sample_max_q5 <= front_loop_sample_max;
      mid_size_q5   <= front_loop_mid_size;
    end
  end

  // STAGE L2: SIZE, RECONSTRUCTION, QUANTIZED VALUES
  // With f = e + h: q = f >> s, rec = x + h - (f mod 2^s), and q fits in w bits when the
  // magnitude bits of f above s + w - 1 are clear.
  logic       [ NumComp-1:0][    MagW-1:0]                mag_d6;
  logic       [ NumComp-1:0][    MagW-1:0]                mag_therm_d6;
  logic       [ NumComp-1:0][WidthMax-1:0]                rsize_therm_d6;
  logic       [ NumComp-1:0]                              allowed_d6;
  logic       [ NumComp-1:0][  WidthW-1:0]                width_d6;
  logic       [ NumComp-1:0][  WidthW-1:0]                prefix_d6;
  logic       [ NumComp-1:0][  SsLenW-1:0]                len_d6;
  udc_pixel_t [GroupPix-1:0]                              rec_d6;
  udc_pixel_t [GroupPix-1:0]                              mid_rec_d6;
  logic       [GroupPix-1:0][ NumComp-1:0][ResidualW-1:0] value_d6;

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      logic                negative;
      logic [    MagW-1:0] shifted;
      logic [WidthMax-1:0] width_therm;
      logic                prefix_zero;
      logic [  SsLenW-1:0] floor_len;
      logic [  SsLenW-1:0] raw;
      mag_d6[c] = '0;
      negative  = 1'b0;
      for (int j = 0; j < GroupPix; j++) begin
        mag_d6[c] = mag_d6[c] | (resid_q5[j][c][MagW-1:0] ^ {MagW{resid_q5[j][c][TermW-1]}});
        negative  = negative | resid_q5[j][c][TermW-1];
      end
      for (int k = 0; k < MagW; k++) begin
        mag_therm_d6[c][k] = |(mag_d6[c] >> k);
      end
      shifted = '0;
      for (int t = 0; t < ShiftHotW; t++) begin
        shifted = shifted | ((mag_therm_d6[c] >> t) & {MagW{shift_hot_q5[c][t]}});
      end
      rsize_therm_d6[c] = {shifted[WidthMax-2:0], negative || shifted[0]};
      allowed_d6[c] = (mag_d6[c] & ~MagW'(sample_max_q5[c] >> 1)) == '0;
      width_therm = rsize_therm_d6[c] | pse_therm_q5[c];
      width_d6[c] = therm_count(width_therm);
      prefix_zero = (rsize_therm_d6[c] & ~pse_therm_q5[c]) == '0;
      prefix_d6[c] = width_d6[c] - pse_q5[c];
      raw = SsLenW'(WidthWeight) * SsLenW'(width_d6[c]) + len_offset_q5[c];
      if (c == 0) begin
        raw = raw + (prefix_zero ? SsLenW'(1) : SsLenW'(2));
      end
      floor_len = (c != 0 && subsampled_q5) ? SsLenW'(MinSubUnitBits) : SsLenW'(MinUnitBits);
      len_d6[c] = !present_q5[c] ? '0 : (raw < floor_len) ? floor_len : raw;
    end
  end

  // A component the group does not code carries its left neighbour to the next unit.
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        logic [TermW-1:0] raw;
        raw = term_left_q5[j][c] - TermW'(resid_q5[j][c][SampleW-1:0] & step_mask_q5[c]);
        if (!present_q5[c]) begin
          rec_d6[j][c] = left_q5[c];
        end else if (raw[TermW-1]) begin
          rec_d6[j][c] = '0;
        end else if ((raw[MagW-1:0] & ~MagW'(sample_max_q5[c])) != '0) begin
          rec_d6[j][c] = sample_max_q5[c];
        end else begin
          rec_d6[j][c] = raw[SampleW-1:0];
        end
        value_d6[j][c]   = ResidualW'($signed(resid_q5[j][c]) >>> shift_q5[c]);
        mid_rec_d6[j][c] = present_q5[c] ? mid_rec_q5[j][c] : left_q5[c];
      end
    end
  end

  // STAGE L3 REGISTERS
  logic                                                         valid_q6;
  udc_gtag_t                                                    tag_q6;
  logic                                                         flat_q6;
  logic       [      QpW-1:0]                                   qp_q6;
  logic       [  NumComp-1:0]                                   present_q6;
  logic                                                         bp_use_q6;
  logic       [BpVectorW-1:0]                                   bp_code_q6;
  logic                                                         bp_repeat_q6;
  logic                                                         ich_hit_q6;
  logic       [ GroupPix-1:0][HistoryIndexW-1:0]                ich_index_q6;
  udc_pixel_t [ GroupPix-1:0]                                   ich_colour_q6;
  logic       [  NumComp-1:0][     WidthMax-1:0]                rsize_therm_q6;
  logic       [  NumComp-1:0]                                   allowed_q6;
  logic       [  NumComp-1:0][       WidthW-1:0]                width_q6;
  logic       [  NumComp-1:0][       WidthW-1:0]                prefix_q6;
  logic       [  NumComp-1:0][       SsLenW-1:0]                len_q6;
  udc_pixel_t [ GroupPix-1:0]                                   rec_q6;
  logic       [ GroupPix-1:0][      NumComp-1:0][ResidualW-1:0] value_q6;
  udc_pixel_t [ GroupPix-1:0]                                   mid_rec_q6;
  udc_pixel_t [ GroupPix-1:0]                                   mid_value_q6;
  logic       [  NumComp-1:0][       WidthW-1:0]                mid_width_q6;
  logic       [  NumComp-1:0][     WidthMax-1:0]                mid_therm_q6;
  logic       [    SizeW-1:0]                                   mid_size_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q6 <= 1'b0;
    end else if (valid_q5 || valid_q6) begin
      valid_q6 <= valid_q5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q5) begin
      tag_q6         <= tag_q5;
      flat_q6        <= flat_q5;
      qp_q6          <= qp_q5;
      present_q6     <= present_q5;
      bp_use_q6      <= bp_use_q5;
      bp_code_q6     <= bp_code_q5;
      bp_repeat_q6   <= bp_repeat_q5;
      ich_hit_q6     <= ich_hit_q5;
      ich_index_q6   <= ich_index_q5;
      ich_colour_q6  <= ich_colour_q5;
      rsize_therm_q6 <= rsize_therm_d6;
      allowed_q6     <= allowed_d6;
      width_q6       <= width_d6;
      prefix_q6      <= prefix_d6;
      len_q6         <= len_d6;
      rec_q6         <= rec_d6;
      value_q6       <= value_d6;
      mid_rec_q6     <= mid_rec_d6;
      mid_value_q6   <= mid_value_q5;
      mid_width_q6   <= mid_width_q5;
      mid_therm_q6   <= mid_therm_q5;
      mid_size_q6    <= mid_size_q5;
    end
  end

  // STAGE L3: MODE CHOICE
  logic        [    SizeW-1:0]               p_size_d7;
  logic                                      p_take_d7;
  logic                                      ich_take_d7;
  udc_mode_e                                 mode_d7;
  logic        [    SizeW-1:0]               size_d7;
  udc_pixel_t  [ GroupPix-1:0]               rec_d7;
  logic        [  NumComp-1:0][WidthMax-1:0] ps_therm_d7;
  logic                                      bp_seen_d7;
  logic        [BpVectorW-1:0]               bp_last_d7;
  udc_cgroup_t                               group_d7;
  logic        [  NumComp-1:0]               wr_comp_d7;

  assign p_size_d7 = SizeW'(len_q6[0]) + SizeW'(len_q6[1]) + SizeW'(len_q6[2]);
  assign p_take_d7 = (&(allowed_q6 | ~present_q6)) && (p_size_d7 <= mid_size_q6);
  assign ich_take_d7 = ich_hit_q6 &&
      (p_take_d7 ? (p_size_d7 > SizeW'(IchSize)) : (mid_size_q6 > SizeW'(IchSize)));

  always_comb begin
    if (ich_take_d7) begin
      mode_d7 = ModeIch;
      size_d7 = SizeW'(IchSize);
      rec_d7  = ich_colour_q6;
    end else if (p_take_d7) begin
      mode_d7 = bp_use_q6 ? ModeBp : ModeMap;
      size_d7 = p_size_d7;
      rec_d7  = rec_q6;
    end else begin
      mode_d7 = ModeMid;
      size_d7 = mid_size_q6;
      rec_d7  = mid_rec_q6;
    end
  end

  // size prediction and BP vector state for the next group of the line
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      logic [WidthMax-1:0] ps_now;
      ps_now = tag_q6.line_first ? '0 : ps_therm_q[c];
      if (!present_q6[c] || ich_take_d7) begin
        ps_therm_d7[c] = ps_now;
      end else if (p_take_d7) begin
        ps_therm_d7[c] = rsize_therm_q6[c];
      end else begin
        ps_therm_d7[c] = mid_therm_q6[c];
      end
    end
  end

  assign bp_seen_d7 = (!tag_q6.line_first && bp_seen_q) || (mode_d7 == ModeBp);
  assign bp_last_d7 = (mode_d7 == ModeBp) ? bp_code_q6 : bp_last_q;

  // coded group
  always_comb begin
    group_d7                  = '0;
    group_d7.tag              = tag_q6;
    group_d7.mode             = mode_d7;
    group_d7.flat             = flat_q6;
    group_d7.qp               = qp_q6;
    group_d7.bp.use_bp        = (mode_d7 == ModeBp);
    group_d7.bp.repeat_vector = (mode_d7 == ModeBp) && bp_repeat_q6;
    group_d7.bp.vector_code   = (mode_d7 == ModeBp) ? bp_code_q6 : '0;
    group_d7.ich_index        = ich_index_q6;
    group_d7.unit_present     = present_q6;
    group_d7.size             = size_d7;
    for (int c = 0; c < NumComp; c++) begin
      if (mode_d7 == ModeMid) begin
        group_d7.width[c] = mid_width_q6[c];
      end else if (mode_d7 != ModeIch) begin
        group_d7.width[c]  = width_q6[c];
        group_d7.prefix[c] = prefix_q6[c];
      end
      for (int j = 0; j < GroupPix; j++) begin
        if (mode_d7 == ModeMid) begin
          group_d7.value[c][j] = ResidualW'(mid_value_q6[j][c]);
        end else if (mode_d7 != ModeIch) begin
          group_d7.value[c][j] = value_q6[j][c];
        end
      end
    end
  end

  // line store components of the group
  assign wr_comp_d7 = present_q6;

  // LOOP EXIT REGISTERS
  logic                      valid_q7;
  udc_gtag_t                 tag_q7;
  udc_cgroup_t               group_q7;
  logic        [NumComp-1:0] wr_comp_q7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q7 <= 1'b0;
    end else if (valid_q6 || valid_q7) begin
      valid_q7 <= valid_q6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_therm_q <= '0;
      bp_seen_q  <= 1'b0;
      bp_last_q  <= '0;
    end else if (valid_q6) begin
      ps_therm_q <= ps_therm_d7;
      bp_seen_q  <= bp_seen_d7;
      bp_last_q  <= bp_last_d7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q6) begin
      tag_q7     <= tag_q6;
      group_q7   <= group_d7;
      wr_comp_q7 <= wr_comp_d7;
      rec_q7     <= rec_d7;
      for (int j = 0; j < GroupPix; j++) begin
        hist_q[j] <= rec_q7[GroupPix-1-j];
      end
      for (int e = GroupPix; e < HistPix; e++) begin
        hist_q[e] <= hist_q[e-GroupPix];
      end
    end
  end

  // OUTPUTS
  assign pred_rc_size_valid  = valid_q7;
  assign pred_rc_size        = group_q7.size;
  assign pred_rc_size_tag    = tag_q7;
  assign pred_ec_group_valid = valid_q7;
  assign pred_ec_group       = group_q7;
  assign pred_lbuf_wr_valid  = valid_q7;
  assign pred_lbuf_wr_tag    = tag_q7;
  assign pred_lbuf_wr_pix    = rec_q7;
  assign pred_lbuf_wr_comp   = wr_comp_q7;

endmodule
