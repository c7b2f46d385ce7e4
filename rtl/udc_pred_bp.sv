// Block prediction decision from the source and the line above of the group two back.
module udc_pred_bp
  import udc_pkg::*;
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
    output logic                            bp_front_dec_valid,
    output udc_bp_dec_t                     bp_front_dec
);

  localparam int unsigned NumVectors = BpMaxVector - BpMinVector + 1;
  localparam int unsigned HistPix = BpMaxVector;
  localparam int unsigned StepVectors = NumVectors / GroupPix;
  localparam int unsigned GroupSamples = GroupPix * NumComp;
  localparam int unsigned DiffW = SampleW + 1;
  // Component 0 is Y and has at most 12 bits, so the nine errors of a group stay below 2^16
  // and an all-ones cost is above every real one.
  localparam int unsigned LumaW = InSampleW;
  localparam int unsigned SadW = SampleW + 3;
  localparam int unsigned TermW = SampleW + 2;
  localparam int unsigned RoundW = SampleW + 1;
  localparam int unsigned UnitW = 7;  // estimated bits of one unit, up to 69
  localparam int unsigned EstW = 8;  // estimated bits of a group, up to 183
  localparam int unsigned MapModeBits = 2;  // flag and MAP prefix
  localparam int unsigned NewModeBits = 12;  // flag, 10 110, vector and prefix
  localparam int unsigned RunModeBits = 7;  // flag, 10 111 and prefix
  localparam int unsigned RunMargin = 2;  // bits a running vector may lose to MAP
  localparam int unsigned ChromaModeBits = 1;  // chroma prefix

  // A largest difference D kept as the ones' complement of a difference and its sign, so that
  // D = ones + sign. Comparing the pair orders by D, and an equal D either way gives the same D.
  typedef struct packed {
    logic [SampleW-1:0] ones;
    logic               sign;
  } largest_t;

  typedef struct packed {
    logic [SadW-1:0]      sad;
    logic [BpVectorW-1:0] code;
  } rank_t;

  typedef struct packed {
    rank_t                  rank;
    largest_t [NumComp-1:0] largest;
  } cost_t;

  // Bit estimate terms of a component at the QP of the group
  typedef struct packed {
    logic [RoundW-1:0] half;        // h(c)
    logic [RoundW-1:0] upper;       // bits at and above s(c)
    logic [UnitW-1:0]  offset;      // bits of a nonzero unit less 3 or 4 times the leading one
    logic [UnitW-1:0]  floor_bits;
  } estimate_t;

  typedef struct packed {
    logic [SadW-1:0] sum;
    logic [SadW-1:0] carry;
  } redundant_t;

  typedef struct packed {
    logic                 use_bp;
    logic [BpVectorW-1:0] code;
  } slot_t;

  // Lower cost wins, and the lower vector on a tie.
  function automatic cost_t cost_min(input cost_t x, input cost_t y);
    return (y.rank < x.rank) ? y : x;
  endfunction

  // largest of three, by three compares side by side and an AND-OR select
  function automatic largest_t largest_of(input largest_t [GroupPix-1:0] diff);
    logic                    first_ge_second;
    logic                    first_ge_third;
    logic                    second_ge_third;
    logic     [GroupPix-1:0] pick;
    largest_t                largest;
    first_ge_second = diff[0] >= diff[1];
    first_ge_third = diff[0] >= diff[2];
    second_ge_third = diff[1] >= diff[2];
    pick[0] = first_ge_second && first_ge_third;
    pick[1] = !first_ge_second && second_ge_third;
    pick[2] = !pick[0] && !pick[1];
    largest = '0;
    for (int j = 0; j < GroupPix; j++) begin
      largest = largest | (pick[j] ? diff[j] : '0);
    end
    return largest;
  endfunction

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

  // 3:2 compressor whose carry word takes a spare bit at its bottom
  function automatic redundant_t compress(input logic [SadW-1:0] x, input logic [SadW-1:0] y,
                                          input logic [SadW-1:0] z, input logic spare);
    redundant_t out;
    out.sum = x ^ y ^ z;
    out.carry = {
      (x[SadW-2:0] & y[SadW-2:0]) | (x[SadW-2:0] & z[SadW-2:0]) | (y[SadW-2:0] & z[SadW-2:0]), spare
    };
    return out;
  endfunction

  // Absolute differences enter as ones' complements, and their sign bits fill the spare
  // carry bits, so the nine-term sum needs a single carry-propagate adder.
  function automatic logic [SadW-1:0] abs_sum(input logic [GroupSamples-1:0][SampleW-1:0] ones,
                                              input logic [GroupSamples-1:0] sign);
    redundant_t first_a;
    redundant_t first_b;
    redundant_t first_c;
    redundant_t second_a;
    redundant_t second_b;
    redundant_t third;
    redundant_t fourth;
    redundant_t fifth;
    first_a = compress(SadW'(ones[0]), SadW'(ones[1]), SadW'(ones[2]), sign[0]);
    first_b = compress(SadW'(ones[3]), SadW'(ones[4]), SadW'(ones[5]), sign[1]);
    first_c = compress(SadW'(ones[6]), SadW'(ones[7]), SadW'(ones[8]), sign[2]);
    second_a = compress(first_a.sum, first_a.carry, first_b.sum, sign[3]);
    second_b = compress(first_b.carry, first_c.sum, first_c.carry, sign[4]);
    third = compress(second_a.sum, second_a.carry, second_b.sum, sign[5]);
    fourth = compress(third.sum, third.carry, second_b.carry, sign[6]);
    fifth = compress(fourth.sum, fourth.carry, SadW'(sign[7]), sign[8]);
    return fifth.sum + fifth.carry;
  endfunction

  // ARRIVAL
  udc_cfg_t                    cfg_d1;
  logic                        considered_d1;
  logic       [NumVectors-1:0] allowed_d1;
  slot_t                       slot_read_d1;

  udc_pixel_t [  GroupPix-1:0] pix_q1;
  logic       [NumVectors-1:0] allowed_q1;
  logic                        first_line_q1;
  logic                        ycbcr_q1;
  logic                        parity_q1;

  assign cfg_d1 = cfg_sets[ife_bp_group.tag.set_id];
  assign considered_d1 = cfg_d1.bp_en && (cfg_d1.chroma == Chroma444) &&
      (ife_bp_group.tag.group >= GroupW'(2));

  // vector v is allowed for the group at i = 3k when v <= i
  always_comb begin
    for (int v = 0; v < NumVectors; v++) begin
      allowed_d1[v] = (GroupPix * int'(ife_bp_group.tag.group)) >= (v + BpMinVector);
    end
  end

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid) begin
      pix_q1        <= ife_bp_group.pix;
      allowed_q1    <= allowed_d1;
      first_line_q1 <= ife_bp_group.tag.first_line;
      ycbcr_q1      <= cfg_d1.ycbcr;
      parity_q1     <= ife_bp_group.tag.group[0];
    end
  end

  // STEP CONTROL
  // A group takes three steps of ten vectors each. A group that arrives early, which only
  // happens after the short last group of a line, restarts the steps, because the costs of
  // a last group are never used.
  logic [GroupPix-1:0] step_q;
  logic [GroupPix-1:0] min_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (ife_bp_group_valid || (step_q != '0)) begin
      step_q <= ife_bp_group_valid ? GroupPix'(1) : (step_q << 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_step_q <= '0;
    end else if ((step_q != '0) || (min_step_q != '0)) begin
      min_step_q <= step_q;
    end
  end

  // SOURCE HISTORY
  // One pixel of the group is pushed per step, so at step s hist_q[e] is the source e + 1 - s
  // places left of the group.
  udc_pixel_t               push_d1;
  udc_pixel_t [HistPix-1:0] hist_d1;
  udc_pixel_t [HistPix-1:0] hist_q;

  always_comb begin
    push_d1 = '0;
    for (int s = 0; s < GroupPix; s++) begin
      if (step_q[s]) begin
        push_d1 = push_d1 | pix_q1[s];
      end
    end
  end

  assign hist_d1 = (step_q != '0) ? {hist_q[HistPix-2:0], push_d1} : hist_q;

  always_ff @(posedge clk) begin
    if (step_q != '0) begin
      hist_q <= hist_d1;
    end
  end

  // VECTOR DIFFERENCES
  // Slot m takes vector 5 + 3m - s at step s, so that pixel j always compares with
  // hist_q[4 + 3m - j] and the history needs no select. The differences are formed a cycle
  // early from the next pix_q1 and hist_q, under the enables of both, so diff_q1 always
  // matches the two registers. This takes the subtractors off the SAD adder path.
  udc_pixel_t [   GroupPix-1:0]                            pix_d1;
  largest_t   [StepVectors-1:0][NumComp-1:0][GroupPix-1:0] diff_d1;
  largest_t   [StepVectors-1:0][NumComp-1:0][GroupPix-1:0] diff_q1;

  assign pix_d1 = ife_bp_group_valid ? ife_bp_group.pix : pix_q1;

  always_comb begin
    for (int m = 0; m < StepVectors; m++) begin
      for (int j = 0; j < GroupPix; j++) begin
        udc_pixel_t           reference;
        logic       [LumaW:0] luma_diff;
        reference = hist_d1[GroupPix*m+BpMinVector+GroupPix-2-j];
        luma_diff = {1'b0, pix_d1[j][0][LumaW-1:0]} - {1'b0, reference[0][LumaW-1:0]};
        diff_d1[m][0][j].sign = luma_diff[LumaW];
        diff_d1[m][0][j].ones = SampleW'(luma_diff[LumaW-1:0] ^ {LumaW{luma_diff[LumaW]}});
        for (int c = 1; c < NumComp; c++) begin
          logic [DiffW-1:0] diff;
          diff = DiffW'(pix_d1[j][c]) - DiffW'(reference[c]);
          diff_d1[m][c][j].sign = diff[DiffW-1];
          diff_d1[m][c][j].ones = diff[SampleW-1:0] ^ {SampleW{diff[DiffW-1]}};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid || (step_q != '0)) begin
      diff_q1 <= diff_d1;
    end
  end

  // VECTOR COSTS
  logic     [StepVectors-1:0]              step_allowed_d2;
  logic     [StepVectors-1:0][   SadW-1:0] sum_d2;
  largest_t [StepVectors-1:0][NumComp-1:0] largest_d2;
  logic     [StepVectors-1:0]              step_allowed_q2;
  logic     [StepVectors-1:0][   SadW-1:0] sum_q2;
  largest_t [StepVectors-1:0][NumComp-1:0] largest_q2;

  always_comb begin
    step_allowed_d2 = '0;
    for (int m = 0; m < StepVectors; m++) begin
      for (int s = 0; s < GroupPix; s++) begin
        if (step_q[s]) begin
          step_allowed_d2[m] = allowed_q1[GroupPix*m+GroupPix-1-s];
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < StepVectors; m++) begin
      logic [GroupSamples-1:0][SampleW-1:0] ones;
      logic [GroupSamples-1:0]              sign;
      for (int j = 0; j < GroupPix; j++) begin
        for (int c = 0; c < NumComp; c++) begin
          ones[NumComp*j+c] = diff_q1[m][c][j].ones;
          sign[NumComp*j+c] = diff_q1[m][c][j].sign;
        end
      end
      sum_d2[m] = abs_sum(ones, sign);
      for (int c = 0; c < NumComp; c++) begin
        largest_d2[m][c] = largest_of(diff_q1[m][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_q != '0) begin
      step_allowed_q2 <= step_allowed_d2;
      sum_q2          <= sum_d2;
      largest_q2      <= largest_d2;
    end
  end

  // RUNNING MINIMUM
  // Steps interleave the vectors, so costs are ordered by cost and then by vector. Two
  // candidates are kept instead of one, which saves a comparator level per step, and the
  // decision picks between them. The largest differences ride along with each cost.
  localparam int unsigned Candidates = 2;
  localparam int unsigned TreeCosts = StepVectors + Candidates;

  cost_t [ TreeCosts-1:0] cost_d3;
  cost_t [Candidates-1:0] cand_d3;
  cost_t [Candidates-1:0] cand_q3;

  // A vector that reaches outside the line costs more than any real SAD.
  always_comb begin
    for (int k = 0; k < Candidates; k++) begin
      cost_d3[k] = min_step_q[0] ? '1 : cand_q3[k];
    end
    for (int m = 0; m < StepVectors; m++) begin
      cost_d3[Candidates+m].rank.sad  = sum_q2[m] | {SadW{!step_allowed_q2[m]}};
      cost_d3[Candidates+m].rank.code = '0;
      cost_d3[Candidates+m].largest   = largest_q2[m];
      for (int s = 0; s < GroupPix; s++) begin
        if (min_step_q[s]) begin
          cost_d3[Candidates+m].rank.code = BpVectorW'(GroupPix * m + GroupPix - 1 - s);
        end
      end
    end
  end

  // tree of twelve down to two
  always_comb begin
    cost_t [TreeCosts/2-1:0] pair;
    cost_t [TreeCosts/4-1:0] quad;
    for (int p = 0; p < TreeCosts / 2; p++) begin
      pair[p] = cost_min(cost_d3[2*p], cost_d3[2*p+1]);
    end
    quad[0]    = cost_min(pair[0], pair[1]);
    quad[1]    = cost_min(pair[2], pair[3]);
    quad[2]    = cost_min(pair[4], pair[5]);
    cand_d3[0] = cost_min(quad[0], quad[1]);
    cand_d3[1] = quad[2];
  end

  always_ff @(posedge clk) begin
    if (min_step_q != '0) begin
      cand_q3 <= cand_d3;
    end
  end

  // MAP COST
  // The window is registered as it arrives and used at the last step, when the left neighbour
  // x(i - 1) is hist_q[2]. For pixel j, b is window entry j + 2 and cc is entry j + 1. x - P is
  // x - a, x - b or x - b + cc - a, as in the loop, and fits 13 bits and a sign.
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
        x = pix_q1[j][c];
        a = hist_q[2][c];
        b = window_q3[j+1][c];
        corner = window_q3[j][c];

        // x + cc - b - a in carry-save form, the two ones of the negations in spare bits
        grad_first = compress(SadW'(x), SadW'(corner), ~SadW'(b), 1'b1);
        grad_second = compress(grad_first.sum, grad_first.carry, ~SadW'(a), 1'b1);
        grad = TermW'(grad_second.sum) + TermW'(grad_second.carry);

        a_gt_b = a > b;
        a_lt_b = a < b;
        pick_left = first_line_q1 || ((corner > b) && !a_gt_b) || ((corner < b) && !a_lt_b);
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
    if (step_q[GroupPix-1]) begin
      map_diff_q4    <= map_diff_d4;
      any_allowed_q4 <= allowed_q1[0];
      parity_q4      <= parity_q1;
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
          rc_bp_qp, c, (c != 0) && !ycbcr_q1
        ),
        (c == 0) ? MapModeBits : ChromaModeBits,
        1'b0,
        c == 0
      );
    end
    for (int c = 1; c < NumComp; c++) begin
      chroma_est_d4[c] =
          estimate_terms(udc_shift(rc_bp_qp, c, !ycbcr_q1), ChromaModeBits, 1'b1, 1'b0);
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
    if (min_step_q[GroupPix-1]) begin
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
    end else if (min_step_q[GroupPix-1] || done_q5) begin
      done_q5 <= min_step_q[GroupPix-1];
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
      chroma_bits = EstW'(unit_bits(cand_q3[k].largest[1], chroma_est_q4[1], 1'b1)) +
          EstW'(unit_bits(cand_q3[k].largest[2], chroma_est_q4[2], 1'b1));
      run_bits = EstW'(unit_bits(cand_q3[k].largest[0], run_est_q4, 1'b1)) + chroma_bits;
      new_bits = EstW'(unit_bits(cand_q3[k].largest[0], new_est_q4, 1'b1)) + chroma_bits;
      same = cand_q3[k].rank.code == won_code_q;
      run = on_q && same;
      cand_won_d6[k] = run ? (run_bits <= map_bits_q5) : (new_bits <= map_bits_q5);
      cand_use_d6[k] = cand_won_d6[k] && (on_q || (won_q && same));
    end
  end

  assign pick_d6 = cand_q3[1].rank < cand_q3[0].rank;
  assign best_code_d6 = pick_d6 ? cand_q3[1].rank.code : cand_q3[0].rank.code;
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
  assign unused_inputs = ^{cfg_d1, lbuf_bp_above[0], lbuf_bp_above[AboveWindow-1:GroupPix+2]};

endmodule
