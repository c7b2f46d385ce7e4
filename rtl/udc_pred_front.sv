// Predictor stages ahead of the reconstruction loop.
module udc_pred_front
  import udc_pkg::*;
#(
    localparam int unsigned TermW     = SampleW + 2,
    localparam int unsigned ShiftHotW = 13,
    localparam int unsigned WidthMax  = 12,
    localparam int unsigned LeftSelW  = BpMaxVector + 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  udc_cfg_sets_t                                             cfg_sets,
    input  logic          [            1:0]                           cfg_sets_load,
    input  logic                                                      ife_pred_group_valid,
    input  udc_sgroup_t                                               ife_pred_group,
    input  logic                                                      lbuf_pred_above_valid,
    input  udc_pixel_t    [AboveWindow-1:0]                           lbuf_pred_above,
    output logic                                                      pred_rc_qp_req_valid,
    output udc_gtag_t                                                 pred_rc_qp_req_tag,
    output logic                                                      pred_rc_qp_req_flat,
    input  logic                                                      rc_pred_qp_valid,
    input  logic          [        QpW-1:0]                           rc_pred_qp,
    input  logic                                                      bp_front_dec_valid,
    input  udc_bp_dec_t                                               bp_front_dec,
    output logic                                                      front_loop_valid,
    output udc_gtag_t                                                 front_loop_tag,
    output logic                                                      front_loop_flat,
    output logic          [        QpW-1:0]                           front_loop_qp,
    output logic          [    NumComp-1:0]                           front_loop_unit_present,
    output logic                                                      front_loop_subsampled,
    output logic                                                      front_loop_bp_use,
    output logic          [  BpVectorW-1:0]                           front_loop_bp_code,
    output logic          [   GroupPix-1:0][ LeftSelW-1:0]            front_loop_left_sel,
    output logic          [    NumComp-1:0]                           front_loop_left_first,
    output logic          [    NumComp-1:0]                           front_loop_left_only,
    output udc_pixel_t                                                front_loop_left_start,
    output logic          [   GroupPix-1:0][  NumComp-1:0][TermW-1:0] front_loop_term_left,
    output logic          [   GroupPix-1:0][  NumComp-1:0][TermW-1:0] front_loop_term_above,
    output logic          [   GroupPix-1:0][  NumComp-1:0][TermW-1:0] front_loop_term_grad,
    output udc_pixel_t    [   GroupPix-1:0]                           front_loop_above,
    output udc_pixel_t    [   GroupPix-1:0]                           front_loop_corner,
    output logic          [   GroupPix-1:0][  NumComp-1:0]            front_loop_corner_gt,
    output logic          [   GroupPix-1:0][  NumComp-1:0]            front_loop_corner_lt,
    output udc_pixel_t    [   GroupPix-1:0]                           front_loop_mid_rec,
    output udc_pixel_t    [   GroupPix-1:0]                           front_loop_mid_value,
    output logic          [    NumComp-1:0][   ShiftW-1:0]            front_loop_shift,
    output logic          [    NumComp-1:0][ShiftHotW-1:0]            front_loop_shift_hot,
    output logic          [    NumComp-1:0][   WidthW-1:0]            front_loop_mid_width,
    output logic          [    NumComp-1:0][ WidthMax-1:0]            front_loop_mid_therm,
    output udc_pixel_t                                                front_loop_sample_max,
    output logic          [      SizeW-1:0]                           front_loop_mid_size
);

  localparam int unsigned ThreshW = SampleW + 1;
  localparam int unsigned MinBpc = 8;
  localparam int unsigned FlagBits = 1;
  localparam int unsigned MidFieldBits = 3;
  localparam int unsigned ExceedW = ThreshW + 2;

  // Whether x > y + t, read from the sign of x - y - t - 1. One carry-save level takes the
  // three operands, so only one carry chain lies on the arrival path of the flatness flag.
  function automatic logic exceeds(input logic [SampleW-1:0] x, input logic [SampleW-1:0] y,
                                   input logic [ThreshW-1:0] t);
    logic [ExceedW-1:0] minuend;
    logic [ExceedW-1:0] neg_y;
    logic [ExceedW-1:0] neg_t;
    logic [ExceedW-1:0] sum;
    logic [ExceedW-1:0] carry;
    logic [ExceedW-1:0] total;
    minuend = ExceedW'(x);
    neg_y = ~ExceedW'(y);
    neg_t = ~ExceedW'(t);
    sum = minuend ^ neg_y ^ neg_t;
    carry = {
      (minuend[ExceedW-2:0] & neg_y[ExceedW-2:0]) | (minuend[ExceedW-2:0] & neg_t[ExceedW-2:0]) |
          (neg_y[ExceedW-2:0] & neg_t[ExceedW-2:0]),
      1'b1
    };
    total = sum + carry;
    return !total[ExceedW-1];
  endfunction

  // SET REGISTERS
  // A set is written CfgSettleCycles or more before its first group arrives, so what the
  // arrival stage derives from it is registered and no path runs from cfg_sets into flatness.
  // The registers load on the set's load strobe.
  logic [1:0][NumComp-1:0][ThreshW-1:0] set_thresh_d;
  logic [1:0][NumComp-1:0][ThreshW-1:0] set_thresh_q;
  logic [1:0]                           set_is444_d;
  logic [1:0]                           set_is444_q;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      set_is444_d[set] = (cfg_sets[set].chroma == Chroma444);
      for (int c = 0; c < NumComp; c++) begin
        logic [BpcW-1:0] depth;
        depth = cfg_sets[set].bpc + BpcW'((c != 0) && !cfg_sets[set].ycbcr);
        set_thresh_d[set][c] = ThreshW'(cfg_sets[set].flat_threshold) << (depth - BpcW'(MinBpc));
      end
    end
  end

  for (genvar set = 0; set < 2; set++) begin : gen_set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_thresh_q[set] <= '0;
        set_is444_q[set]  <= 1'b0;
      end else if (cfg_sets_load[set]) begin
        set_thresh_q[set] <= set_thresh_d[set];
        set_is444_q[set]  <= set_is444_d[set];
      end
    end
  end

  // STAGE 0: ARRIVAL
  udc_cfg_t                               cfg_d1;
  udc_gtag_t                              tag_d1;
  udc_pixel_t [GroupPix-1:0]              pix_d1;
  logic       [ NumComp-1:0]              wide_d1;
  logic       [ NumComp-1:0]              carried_d1;
  logic       [ NumComp-1:0]              present_d1;
  logic       [ NumComp-1:0]              first_line_d1;
  logic       [ NumComp-1:0]              left_first_d1;
  logic                                   is444_d1;
  logic       [ NumComp-1:0][ThreshW-1:0] thresh_d1;
  logic       [ NumComp-1:0]              comp_flat_d1;
  logic                                   flat_d1;
  logic       [ NumComp-1:0]              seen_q;

  assign cfg_d1 = cfg_sets[ife_pred_group.tag.set_id];
  assign tag_d1 = ife_pred_group.tag;
  assign is444_d1 = set_is444_q[tag_d1.set_id];
  assign thresh_d1 = set_thresh_q[tag_d1.set_id];

  // Padding repeats the last real pixel. Subsampled chroma arrives padded already.
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        pix_d1[j][c] = ife_pred_group.pix[j][c];
        if ((c == 0 || is444_d1) && (j > int'(tag_d1.last_pix))) begin
          pix_d1[j][c] = ife_pred_group.pix[tag_d1.last_pix][c];
        end
      end
    end
  end

  // Co and Cg are one bit wider than the input
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      wide_d1[c] = (c != 0) && !cfg_d1.ycbcr;
    end
  end

  // unit placement
  assign carried_d1 = {
    tag_d1.chroma_lines[1] || is444_d1, tag_d1.chroma_lines[0] || is444_d1, 1'b1
  };
  assign present_d1[0] = 1'b1;
  assign present_d1[1] = is444_d1 || (tag_d1.chroma_lines[0] && !tag_d1.group[0]);
  assign present_d1[2] = is444_d1 ||
      (tag_d1.chroma_lines[1] && (tag_d1.group[0] || tag_d1.line_last));

  // A 4:2:0 component has no line above until a line of the slice has carried it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (ife_pred_group_valid && tag_d1.line_last) begin
      seen_q <= (tag_d1.first_line ? '0 : seen_q) | carried_d1;
    end
  end

  assign first_line_d1 = {NumComp{tag_d1.first_line}} | ~seen_q;

  // The first Cr unit of a subsampled line sits in group 1.
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      left_first_d1[c] = tag_d1.line_first;
    end
    left_first_d1[2] = tag_d1.line_first || (!is444_d1 && (tag_d1.group == GroupW'(1)));
  end

  // Flatness compares every pair of real samples. Padded luma and 4:4:4 pixels repeat a real
  // one, so their pairs are masked instead of muxing the padding into the comparison.
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      comp_flat_d1[c] = 1'b1;
      for (int j = 0; j < GroupPix; j++) begin
        for (int k = j + 1; k < GroupPix; k++) begin
          logic real_pair;
          logic spread;
          real_pair = (k <= int'(tag_d1.last_pix)) || (c != 0 && !is444_d1);
          spread = exceeds(ife_pred_group.pix[j][c], ife_pred_group.pix[k][c], thresh_d1[c]) ||
              exceeds(ife_pred_group.pix[k][c], ife_pred_group.pix[j][c], thresh_d1[c]);
          if (real_pair && spread) begin
            comp_flat_d1[c] = 1'b0;
          end
        end
      end
    end
  end

  assign flat_d1 = &(comp_flat_d1 | ~present_d1);

  // STAGE 1 REGISTERS
  logic                       valid_q1;
  udc_gtag_t                  tag_q1;
  udc_pixel_t [ GroupPix-1:0] pix_q1;
  logic       [  NumComp-1:0] wide_q1;
  logic       [  NumComp-1:0] present_q1;
  logic       [  NumComp-1:0] first_line_q1;
  logic       [  NumComp-1:0] left_first_q1;
  logic       [     BpcW-1:0] bpc_q1;
  logic                       is444_q1;
  logic                       flat_q1;
  logic                       bp_use_q1;
  logic       [BpVectorW-1:0] bp_code_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else if (ife_pred_group_valid || valid_q1) begin
      valid_q1 <= ife_pred_group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_pred_group_valid) begin
      tag_q1        <= tag_d1;
      pix_q1        <= pix_d1;
      wide_q1       <= wide_d1;
      present_q1    <= present_d1;
      first_line_q1 <= first_line_d1;
      left_first_q1 <= left_first_d1;
      bpc_q1        <= cfg_d1.bpc;
      is444_q1      <= is444_d1;
      flat_q1       <= flat_d1;
    end
  end

  // The BP unit registers its decision in this cycle and gates it by tool and format.
  assign bp_use_q1 = bp_front_dec_valid && bp_front_dec.use_bp;
  assign bp_code_q1 = bp_front_dec.vector_code;

  // QP REQUEST
  assign pred_rc_qp_req_valid = valid_q1;
  assign pred_rc_qp_req_tag = tag_q1;
  assign pred_rc_qp_req_flat = flat_q1;

  // STAGE 1: DEPTH AND LEFT SOURCE
  logic       [ NumComp-1:0][    BpcW-1:0] depth_d2;
  udc_pixel_t                              half_range_d2;
  udc_pixel_t                              sample_max_d2;
  logic       [GroupPix-1:0][LeftSelW-1:0] left_sel_d2;
  logic       [ NumComp-1:0]               left_only_d2;

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      depth_d2[c] = bpc_q1 + BpcW'(wide_q1[c]);
      half_range_d2[c] = SampleW'(1) << (depth_d2[c] - BpcW'(1));
      sample_max_d2[c] = (SampleW'(1) << depth_d2[c]) - SampleW'(1);
    end
  end

  // Select 0 is the line-start value, select 1 + e is the pixel e + 1 places to the left.
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      left_sel_d2[j] = '0;
      if (tag_q1.line_first) begin
        left_sel_d2[j][0] = 1'b1;
      end else if (bp_use_q1) begin
        left_sel_d2[j] = LeftSelW'(1) << (int'(bp_code_q1) + BpMinVector - j);
      end else begin
        left_sel_d2[j][1] = 1'b1;
      end
    end
  end

  // BP and a first line of the component predict from the left alone
  assign left_only_d2 = first_line_q1 | {NumComp{bp_use_q1}};

  // STAGE 2 REGISTERS
  logic                                     valid_q2;
  udc_gtag_t                                tag_q2;
  udc_pixel_t [ GroupPix-1:0]               pix_q2;
  logic       [  NumComp-1:0][    BpcW-1:0] depth_q2;
  logic       [  NumComp-1:0]               wide_q2;
  logic       [  NumComp-1:0]               present_q2;
  logic       [  NumComp-1:0]               first_line_q2;
  logic       [  NumComp-1:0]               left_first_q2;
  logic       [  NumComp-1:0]               left_only_q2;
  logic                                     is444_q2;
  logic                                     flat_q2;
  logic                                     bp_use_q2;
  logic       [BpVectorW-1:0]               bp_code_q2;
  udc_pixel_t                               half_range_q2;
  udc_pixel_t                               sample_max_q2;
  logic       [ GroupPix-1:0][LeftSelW-1:0] left_sel_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else if (valid_q1 || valid_q2) begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      tag_q2        <= tag_q1;
      pix_q2        <= pix_q1;
      depth_q2      <= depth_d2;
      wide_q2       <= wide_q1;
      present_q2    <= present_q1;
      first_line_q2 <= first_line_q1;
      left_first_q2 <= left_first_q1;
      left_only_q2  <= left_only_d2;
      is444_q2      <= is444_q1;
      flat_q2       <= flat_q1;
      bp_use_q2     <= bp_use_q1;
      bp_code_q2    <= bp_code_q1;
      half_range_q2 <= half_range_d2;
      sample_max_q2 <= sample_max_d2;
      left_sel_q2   <= left_sel_d2;
    end
  end

  // STAGE 2: LINE ABOVE
  // For pixel j, b is window entry j + 2 (position i + j) and c is entry j + 1.
  udc_pixel_t [GroupPix-1:0]                         above_d3;
  udc_pixel_t [GroupPix-1:0]                         corner_d3;
  logic       [GroupPix-1:0][NumComp-1:0][TermW-1:0] diff_above_d3;
  logic       [GroupPix-1:0][NumComp-1:0][TermW-1:0] diff_grad_d3;
  logic       [GroupPix-1:0][NumComp-1:0]            corner_gt_d3;
  logic       [GroupPix-1:0][NumComp-1:0]            corner_lt_d3;
  udc_pixel_t                                        left_start_d3;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      above_d3[j]  = lbuf_pred_above[j+2];
      corner_d3[j] = lbuf_pred_above[j+1];
      for (int c = 0; c < NumComp; c++) begin
        diff_above_d3[j][c] = TermW'(pix_q2[j][c]) - TermW'(above_d3[j][c]);
        diff_grad_d3[j][c] = TermW'(pix_q2[j][c]) + TermW'(corner_d3[j][c]) -
            TermW'(above_d3[j][c]);
        corner_gt_d3[j][c] = corner_d3[j][c] > above_d3[j][c];
        corner_lt_d3[j][c] = corner_d3[j][c] < above_d3[j][c];
      end
    end
  end

  // first unit of a line: above(0), or the midpoint on a first line of the component
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      left_start_d3[c] = first_line_q2[c] ? half_range_q2[c] : lbuf_pred_above[2][c];
    end
  end

  // STAGE 3 REGISTERS
  logic                                                valid_q3;
  udc_gtag_t                                           tag_q3;
  udc_pixel_t [ GroupPix-1:0]                          pix_q3;
  logic       [  NumComp-1:0][    BpcW-1:0]            depth_q3;
  logic       [  NumComp-1:0]                          wide_q3;
  logic       [  NumComp-1:0]                          present_q3;
  logic       [  NumComp-1:0]                          left_first_q3;
  logic       [  NumComp-1:0]                          left_only_q3;
  logic                                                is444_q3;
  logic                                                flat_q3;
  logic                                                bp_use_q3;
  logic       [BpVectorW-1:0]                          bp_code_q3;
  udc_pixel_t                                          sample_max_q3;
  logic       [ GroupPix-1:0][LeftSelW-1:0]            left_sel_q3;
  udc_pixel_t [ GroupPix-1:0]                          above_q3;
  udc_pixel_t [ GroupPix-1:0]                          corner_q3;
  logic       [ GroupPix-1:0][ NumComp-1:0][TermW-1:0] diff_above_q3;
  logic       [ GroupPix-1:0][ NumComp-1:0][TermW-1:0] diff_grad_q3;
  logic       [ GroupPix-1:0][ NumComp-1:0]            corner_gt_q3;
  logic       [ GroupPix-1:0][ NumComp-1:0]            corner_lt_q3;
  udc_pixel_t                                          left_start_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else if (valid_q2 || valid_q3) begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      tag_q3        <= tag_q2;
      pix_q3        <= pix_q2;
      depth_q3      <= depth_q2;
      wide_q3       <= wide_q2;
      present_q3    <= present_q2;
      left_first_q3 <= left_first_q2;
      left_only_q3  <= left_only_q2;
      is444_q3      <= is444_q2;
      flat_q3       <= flat_q2;
      bp_use_q3     <= bp_use_q2;
      bp_code_q3    <= bp_code_q2;
      sample_max_q3 <= sample_max_q2;
      left_sel_q3   <= left_sel_q2;
      above_q3      <= above_d3;
      corner_q3     <= corner_d3;
      diff_above_q3 <= diff_above_d3;
      diff_grad_q3  <= diff_grad_d3;
      corner_gt_q3  <= corner_gt_d3;
      corner_lt_q3  <= corner_lt_d3;
      left_start_q3 <= left_start_d3;
    end
  end

  // STAGE 3: QP TERMS
  // The rounding offset h is added here, so the loop only subtracts the left neighbour.
  logic       [ NumComp-1:0][   ShiftW-1:0]            shift_d4;
  logic       [ NumComp-1:0][ShiftHotW-1:0]            shift_hot_d4;
  logic       [ NumComp-1:0][  SampleW-1:0]            round_d4;
  logic       [ NumComp-1:0][  SampleW-1:0]            step_mask_d4;
  logic       [ NumComp-1:0][   WidthW-1:0]            mid_width_d4;
  logic       [ NumComp-1:0][ WidthMax-1:0]            mid_therm_d4;
  logic       [GroupPix-1:0][  NumComp-1:0][TermW-1:0] term_left_d4;
  logic       [GroupPix-1:0][  NumComp-1:0][TermW-1:0] term_above_d4;
  logic       [GroupPix-1:0][  NumComp-1:0][TermW-1:0] term_grad_d4;
  udc_pixel_t [GroupPix-1:0]                           mid_rec_d4;
  udc_pixel_t [GroupPix-1:0]                           mid_value_d4;
  logic       [ NumComp-1:0][   SsLenW-1:0]            mid_len_d4;
  logic       [   SizeW-1:0]                           mid_size_d4;

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      shift_d4[c] = udc_shift(rc_pred_qp, c, wide_q3[c]);
      shift_hot_d4[c] = ShiftHotW'(1) << shift_d4[c];
      round_d4[c] = SampleW'(shift_hot_d4[c] >> 1);
      step_mask_d4[c] = SampleW'(shift_hot_d4[c] - ShiftHotW'(1));
      mid_width_d4[c] = WidthW'(depth_q3[c]) - WidthW'(shift_d4[c]);
      for (int w = 0; w < WidthMax; w++) begin
        mid_therm_d4[c][w] = WidthW'(w) < mid_width_d4[c];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        term_left_d4[j][c]  = TermW'(pix_q3[j][c]) + TermW'(round_d4[c]);
        term_above_d4[j][c] = diff_above_q3[j][c] + TermW'(round_d4[c]);
        term_grad_d4[j][c]  = diff_grad_q3[j][c] + TermW'(round_d4[c]);
        mid_rec_d4[j][c]    = (pix_q3[j][c] & ~step_mask_d4[c]) | round_d4[c];
        mid_value_d4[j][c]  = pix_q3[j][c] >> shift_d4[c];
      end
    end
  end

  // midpoint size: flag and mode field in substream 0, every unit padded
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      logic [SsLenW-1:0] raw;
      logic [SsLenW-1:0] floor_len;
      raw = SsLenW'(GroupPix) * SsLenW'(mid_width_d4[c]);
      if (c == 0) begin
        raw = raw + SsLenW'(FlagBits + MidFieldBits);
      end
      floor_len = (c != 0 && !is444_q3) ? SsLenW'(MinSubUnitBits) : SsLenW'(MinUnitBits);
      mid_len_d4[c] = !present_q3[c] ? '0 : (raw < floor_len) ? floor_len : raw;
    end
    mid_size_d4 = SizeW'(mid_len_d4[0]) + SizeW'(mid_len_d4[1]) + SizeW'(mid_len_d4[2]);
  end

  // LOOP ENTRY REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_loop_valid <= 1'b0;
    end else if (valid_q3 || front_loop_valid) begin
      front_loop_valid <= valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      front_loop_tag          <= tag_q3;
      front_loop_flat         <= flat_q3;
      front_loop_qp           <= rc_pred_qp;
      front_loop_unit_present <= present_q3;
      front_loop_subsampled   <= !is444_q3;
      front_loop_bp_use       <= bp_use_q3;
      front_loop_bp_code      <= bp_code_q3;
      front_loop_left_sel     <= left_sel_q3;
      front_loop_left_first   <= left_first_q3;
      front_loop_left_only    <= left_only_q3;
      front_loop_left_start   <= left_start_q3;
      front_loop_term_left    <= term_left_d4;
      front_loop_term_above   <= term_above_d4;
      front_loop_term_grad    <= term_grad_d4;
      front_loop_above        <= above_q3;
      front_loop_corner       <= corner_q3;
      front_loop_corner_gt    <= corner_gt_q3;
      front_loop_corner_lt    <= corner_lt_q3;
      front_loop_mid_rec      <= mid_rec_d4;
      front_loop_mid_value    <= mid_value_d4;
      front_loop_shift        <= shift_d4;
      front_loop_shift_hot    <= shift_hot_d4;
      front_loop_mid_width    <= mid_width_d4;
      front_loop_mid_therm    <= mid_therm_d4;
      front_loop_sample_max   <= sample_max_q3;
      front_loop_mid_size     <= mid_size_d4;
    end
  end

  // UNUSED INPUTS
  // The window and QP valids are checked against the pipeline in the bound checker.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_d1, lbuf_pred_above_valid, rc_pred_qp_valid, lbuf_pred_above[0],
                           lbuf_pred_above[AboveWindow-2], lbuf_pred_above[AboveWindow-1],
                           bp_front_dec.repeat_vector};

endmodule
