// Block prediction search of the group two back down to its two best vectors.
module udc_pred_bp_search
  import udc_pkg::*;
  import udc_pred_bp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  udc_cfg_sets_t                  cfg_sets,
    input  logic                           ife_bp_group_valid,
    input  udc_sgroup_t                    ife_bp_group,
    output cost_t         [Candidates-1:0] search_decide_cand_q3,
    output udc_pixel_t    [  GroupPix-1:0] search_decide_pix_q1,
    output udc_pixel_t                     search_decide_hist_left_q,
    output logic                           search_decide_any_allowed_q1,
    output logic                           search_decide_first_line_q1,
    output logic                           search_decide_ycbcr_q1,
    output logic                           search_decide_parity_q1,
    output logic                           search_decide_last_step_q,
    output logic                           search_decide_last_min_step_q
);

  localparam int unsigned HistPix = BpMaxVector;
  localparam int unsigned DiffW = SampleW + 1;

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
  logic       [NumVectors-1:0] allowed_d1;

  udc_pixel_t [  GroupPix-1:0] pix_q1;
  logic       [NumVectors-1:0] allowed_q1;
  logic                        first_line_q1;
  logic                        ycbcr_q1;
  logic                        parity_q1;

  assign cfg_d1 = cfg_sets[ife_bp_group.tag.set_id];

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

  // CUT TO THE DECISION
  assign search_decide_cand_q3 = cand_q3;
  assign search_decide_pix_q1 = pix_q1;
  assign search_decide_hist_left_q = hist_q[2];
  assign search_decide_any_allowed_q1 = allowed_q1[0];
  assign search_decide_first_line_q1 = first_line_q1;
  assign search_decide_ycbcr_q1 = ycbcr_q1;
  assign search_decide_parity_q1 = parity_q1;
  assign search_decide_last_step_q = step_q[GroupPix-1];
  assign search_decide_last_min_step_q = min_step_q[GroupPix-1];

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{cfg_d1, ife_bp_group};

endmodule
