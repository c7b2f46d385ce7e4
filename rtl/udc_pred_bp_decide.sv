// Block prediction decision between the two best vectors and MAP for the group two back.
module udc_pred_bp_decide
  import udc_pkg::*;
  import udc_pred_bp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic                            ife_bp_group_valid,
    input  udc_sgroup_t                     ife_bp_group,
    input  logic                            lbuf_bp_above_valid,
    input  udc_pixel_t    [AboveWindow-1:0] lbuf_bp_above,
    input  logic                            rc_bp_qp_valid,
    input  logic          [        QpW-1:0] rc_bp_qp,
    input  cost_t         [ Candidates-1:0] search_decide_cand_q3,
    input  udc_pixel_t    [   GroupPix-1:0] search_decide_pix_q1,
    input  udc_pixel_t                      search_decide_hist_left_q,
    input  logic                            search_decide_any_allowed_q1,
    input  logic                            search_decide_first_line_q1,
    input  logic                            search_decide_ycbcr_q1,
    input  logic                            search_decide_parity_q1,
    input  logic                            search_decide_last_step_q,
    input  logic                            search_decide_last_min_step_q,
    output logic                            bp_front_dec_valid,
    output udc_bp_dec_t                     bp_front_dec
);

  localparam int unsigned TermW = SampleW + 2;
  localparam int unsigned RoundW = SampleW + 1;
  localparam int unsigned UnitW = 7;  // estimated bits of one unit, up to 69
  localparam int unsigned EstW = 8;  // estimated bits of a group, up to 183
  localparam int unsigned MapModeBits = 2;  // flag and MAP prefix
  localparam int unsigned NewModeBits = 12;  // flag, 10 110, vector and prefix
  localparam int unsigned RunModeBits = 7;  // flag, 10 111 and prefix
  localparam int unsigned RunMargin = 2;  // bits a running vector may lose to MAP
  localparam int unsigned ChromaModeBits = 1;  // chroma prefix

  // Bit estimate terms of a component at the QP of the group
  typedef struct packed {
    logic [RoundW-1:0] half;        // h(c)
    logic [RoundW-1:0] upper;       // bits at and above s(c)
    logic [UnitW-1:0]  offset;      // bits of a nonzero unit less 3 or 4 times the leading one
    logic [UnitW-1:0]  floor_bits;
  } estimate_t;

  typedef struct packed {
    logic                 use_bp;
    logic [BpVectorW-1:0] code;
  } slot_t;

  // Estimated unit bits from the leading one of D + h without a shifter, since
  // z = lead - s + 2 whenever D + h reaches 2^s. A MAP unit takes max(5, m + 3z) and a BP
  // unit, whose prefix is coded against a predicted size of 0, max(5, m + 4z + 1) in luma and
  // max(5, 1 + 4z) in chroma, so block units scale the leading one by 4.
  function automatic logic [UnitW-1:0] lead_bits(
      input logic [RoundW-1:0] rounded, input logic [RoundW-1:0] upper,
      input logic [UnitW-1:0] offset, input logic [UnitW-1:0] floor_bits, input logic block);
    logic [UnitW-1:0] scaled;
    scaled = '0;
    for (int k = 0; k < RoundW; k++) begin
      if (rounded[k] && ((rounded >> (k + 1)) == '0)) begin
        scaled = scaled | (block ? UnitW'(4 * k) : UnitW'(3 * k));
      end
    end
    return ((rounded & upper) != '0) ? scaled + offset : floor_bits;
  endfunction

  function automatic logic [UnitW-1:0] unit_bits(input largest_t largest, input estimate_t est,
                                                 input logic block);
    logic [RoundW-1:0] rounded;
    rounded = RoundW'(largest.ones) + est.half + RoundW'(largest.sign);
    return lead_bits(rounded, est.upper, est.offset, est.floor_bits, block);
  endfunction

  // A MAP unit does not pick its largest difference. D + h stays below 2^14 for every shift,
  // so the OR of the three values of D + h has the leading one and the threshold test of the
  // largest, and the compares drop out.
  function automatic logic [UnitW-1:0] map_unit_bits(input largest_t [GroupPix-1:0] diff,
                                                     input estimate_t est);
    logic [RoundW-1:0] merged;
    merged = '0;
    for (int j = 0; j < GroupPix; j++) begin
      merged = merged | (RoundW'(diff[j].ones) + est.half + RoundW'(diff[j].sign));
    end
    return lead_bits(merged, est.upper, est.offset, est.floor_bits, 1'b0);
  endfunction

  function automatic estimate_t estimate_terms(input logic [ShiftW-1:0] shift,
                                               input int unsigned mode_bits, input logic block,
                                               input logic luma);
    estimate_t est;
    est.half  = (shift == '0) ? '0 : RoundW'(1) << (shift - ShiftW'(1));
    est.upper = {RoundW{1'b1}} << shift;
    if (block) begin
      est.offset = UnitW'(mode_bits + 8) + UnitW'(luma) - UnitW'(4) * UnitW'(shift);
    end else begin
      est.offset = UnitW'(mode_bits + 6) - UnitW'(3) * UnitW'(shift);
    end
    est.floor_bits = (mode_bits > MinUnitBits) ? UnitW'(mode_bits) : UnitW'(MinUnitBits);
    return est;
  endfunction

  // ARRIVAL
  udc_cfg_t cfg_d1;
  logic     considered_d1;
  slot_t    slot_read_d1;

  assign cfg_d1 = cfg_sets[ife_bp_group.tag.set_id];
  assign considered_d1 = cfg_d1.bp_en && (cfg_d1.chroma == Chroma444) &&
      (ife_bp_group.tag.group >= GroupW'(2));

  // MAP COST
  // The window is registered as it arrives and used at the last step, when the left neighbour
  // x(i - 1) is entry 2 of the source history. For pixel j, b is window entry j + 2 and cc is
  // entry j + 1. x - P is x - a, x - b or x - b + cc - a, as in the loop, and fits 13 bits and
  // a sign.
  udc_pixel_t [ GroupPix:0]               window_q3;
  largest_t   [NumComp-1:0][GroupPix-1:0] map_diff_d4;
  largest_t   [NumComp-1:0][GroupPix-1:0] map_diff_q4;
  logic                                   any_allowed_q4;
  logic                                   parity_q4;

  always_ff @(posedge clk) begin
    if (lbuf_bp_above_valid) begin
      window_q3 <= lbuf_bp_above[GroupPix+1:1];
    end
  end

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      for (int j = 0; j < GroupPix; j++) begin
        logic       [SampleW-1:0] x;
        logic       [SampleW-1:0] a;
        logic       [SampleW-1:0] b;
        logic       [SampleW-1:0] corner;
        logic       [  TermW-1:0] resid;
        redundant_t               grad_first;
        redundant_t               grad_second;
        logic       [  TermW-1:0] grad;
        logic                     a_gt_b;
        logic                     a_lt_b;
        logic                     pick_left;
        logic                     pick_above;
        x = search_decide_pix_q1[j][c];
        a = search_decide_hist_left_q[c];
        b = window_q3[j+1][c];
        corner = window_q3[j][c];

        // x + cc - b - a in carry-save form, the two ones of the negations in spare bits
        grad_first = compress(SadW'(x), SadW'(corner), ~SadW'(b), 1'b1);
        grad_second = compress(grad_first.sum, grad_first.carry, ~SadW'(a), 1'b1);
        grad = TermW'(grad_second.sum) + TermW'(grad_second.carry);

        a_gt_b = a > b;
        a_lt_b = a < b;
        pick_left = search_decide_first_line_q1 || ((corner > b) && !a_gt_b) ||
            ((corner < b) && !a_lt_b);
        pick_above = ((corner > a) && a_gt_b) || ((corner < a) && a_lt_b);
        if (pick_left) begin
          resid = TermW'(x) - TermW'(a);
        end else if (pick_above) begin
          resid = TermW'(x) - TermW'(b);
        end else begin
          resid = grad;
        end
        map_diff_d4[c][j].sign = resid[TermW-1];
        map_diff_d4[c][j].ones = resid[SampleW-1:0] ^ {SampleW{resid[TermW-1]}};
      end
    end
  end

  // A group at k = 0 has no allowed vector and never wins.
  always_ff @(posedge clk) begin
    if (search_decide_last_step_q) begin
      map_diff_q4    <= map_diff_d4;
      any_allowed_q4 <= search_decide_any_allowed_q1;
      parity_q4      <= search_decide_parity_q1;
    end
  end

  // ESTIMATE TERMS
  // The QP of the group arrives three cycles after it, before its last step, and its terms
  // hold until the decision because the next group of the line is three cycles behind.
  estimate_t [NumComp-1:0] map_est_d4;
  estimate_t [NumComp-1:0] map_est_q4;
  estimate_t               new_est_d4;
  estimate_t               new_est_q4;
  estimate_t               run_est_d4;
  estimate_t               run_est_q4;
  estimate_t [NumComp-1:1] chroma_est_d4;
  estimate_t [NumComp-1:1] chroma_est_q4;

  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      map_est_d4[c] = estimate_terms(
        udc_shift(
          rc_bp_qp, c, (c != 0) && !search_decide_ycbcr_q1
        ),
        (c == 0) ? MapModeBits : ChromaModeBits,
        1'b0,
        c == 0
      );
    end
    for (int c = 1; c < NumComp; c++) begin
      chroma_est_d4[c] = estimate_terms(udc_shift(rc_bp_qp, c, !search_decide_ycbcr_q1),
                                        ChromaModeBits, 1'b1, 1'b0);
    end
    new_est_d4 = estimate_terms(udc_shift(rc_bp_qp, 0, 1'b0), NewModeBits, 1'b1, 1'b1);
    run_est_d4 = estimate_terms(udc_shift(rc_bp_qp, 0, 1'b0), RunModeBits - RunMargin, 1'b1, 1'b1);
  end

  always_ff @(posedge clk) begin
    if (rc_bp_qp_valid) begin
      map_est_q4 <= map_est_d4;
      new_est_q4 <= new_est_d4;
      run_est_q4 <= run_est_d4;
      chroma_est_q4 <= chroma_est_d4;
    end
  end

  // MAP ESTIMATE
  logic [EstW-1:0] map_bits_q5;

  always_ff @(posedge clk) begin
    if (search_decide_last_min_step_q) begin
      map_bits_q5 <= EstW'(map_unit_bits(map_diff_q4[0], map_est_q4[0])) +
          EstW'(map_unit_bits(map_diff_q4[1], map_est_q4[1])) +
          EstW'(map_unit_bits(map_diff_q4[2], map_est_q4[2]));
    end
  end

  // DECISION
  // Both candidates are estimated before the better one is known, to keep the SAD compare
  // off the estimate path.
  logic                   done_q5;
  logic                   pick_d6;
  logic  [ BpVectorW-1:0] best_code_d6;
  logic  [Candidates-1:0] cand_won_d6;
  logic  [Candidates-1:0] cand_use_d6;
  logic                   won_d6;
  logic                   use_d6;
  slot_t                  slot_write_d6;
  logic                   won_q;
  logic                   on_q;
  logic  [ BpVectorW-1:0] won_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q5 <= 1'b0;
    end else if (search_decide_last_min_step_q || done_q5) begin
      done_q5 <= search_decide_last_min_step_q;
    end
  end

  // A run continues the vector the previous decision gave BP to, and is entered after two
  // wins in a row with one vector. The run test E(Dbp, 7) <= Emap + 2 is taken as
  // E(Dbp, 5) <= Emap, because a luma unit of 7 mode bits never falls to the 5-bit minimum.
  // Group 0 of every line has no vector and loses, which clears the win and on at the line
  // start.
  always_comb begin
    for (int k = 0; k < Candidates; k++) begin
      logic [EstW-1:0] chroma_bits;
      logic [EstW-1:0] run_bits;
      logic [EstW-1:0] new_bits;
      logic            same;
      logic            run;
      chroma_bits = EstW'(unit_bits(search_decide_cand_q3[k].largest[1], chroma_est_q4[1], 1'b1)) +
          EstW'(unit_bits(search_decide_cand_q3[k].largest[2], chroma_est_q4[2], 1'b1));
      run_bits = EstW'(unit_bits(search_decide_cand_q3[k].largest[0], run_est_q4, 1'b1)) +
          chroma_bits;
      new_bits = EstW'(unit_bits(search_decide_cand_q3[k].largest[0], new_est_q4, 1'b1)) +
          chroma_bits;
      same = search_decide_cand_q3[k].rank.code == won_code_q;
      run = on_q && same;
      cand_won_d6[k] = run ? (run_bits <= map_bits_q5) : (new_bits <= map_bits_q5);
      cand_use_d6[k] = cand_won_d6[k] && (on_q || (won_q && same));
    end
  end

  assign pick_d6 = search_decide_cand_q3[1].rank < search_decide_cand_q3[0].rank;
  assign best_code_d6 = pick_d6 ? search_decide_cand_q3[1].rank.code :
      search_decide_cand_q3[0].rank.code;
  assign won_d6 = any_allowed_q4 && cand_won_d6[pick_d6];
  assign use_d6 = any_allowed_q4 && cand_use_d6[pick_d6];
  assign slot_write_d6.use_bp = use_d6;
  assign slot_write_d6.code = best_code_d6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      won_q      <= 1'b0;
      on_q       <= 1'b0;
      won_code_q <= '0;
    end else if (done_q5) begin
      won_q      <= won_d6;
      on_q       <= use_d6;
      won_code_q <= best_code_d6;
    end
  end

  // Decisions wait by group parity for the group two later in the line.
  slot_t [1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (done_q5) begin
      slot_q[parity_q4] <= slot_write_d6;
    end
  end

  // OUTPUT
  assign slot_read_d1 = slot_q[ife_bp_group.tag.group[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_front_dec_valid <= 1'b0;
    end else if (ife_bp_group_valid || bp_front_dec_valid) begin
      bp_front_dec_valid <= ife_bp_group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid) begin
      bp_front_dec.use_bp        <= considered_d1 && slot_read_d1.use_bp;
      bp_front_dec.repeat_vector <= 1'b0;
      bp_front_dec.vector_code   <= (considered_d1 && slot_read_d1.use_bp) ? slot_read_d1.code : '0;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{cfg_d1, ife_bp_group, lbuf_bp_above[0],
      lbuf_bp_above[AboveWindow-1:GroupPix+2]};

endmodule
