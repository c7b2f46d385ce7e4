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
    output logic                            bp_front_dec_valid,
    output udc_bp_dec_t                     bp_front_dec
);

  localparam int unsigned NumVectors = BpMaxVector - BpMinVector + 1;
  localparam int unsigned HistPix = BpMaxVector;
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned SadW = SampleW + 4;  // nine samples
  localparam int unsigned LaneWidth = 8;
  localparam int unsigned MinLanes = 4;
  localparam int unsigned CostSlots = LaneWidth * MinLanes;
  localparam int unsigned TermW = SampleW + 2;

  typedef struct packed {
    logic [SadW-1:0]      sad;
    logic [BpVectorW-1:0] code;
  } cost_t;

  typedef struct packed {
    logic                 use_bp;
    logic [BpVectorW-1:0] code;
  } slot_t;

  // Lower cost wins, and the lower vector on a tie.
  function automatic cost_t cost_min(input cost_t low, input cost_t high);
    return (high.sad < low.sad) ? high : low;
  endfunction

  // carry bits of a 3:2 compressor, given the operands below their top bit
  function automatic logic [SadW-2:0] majority(input logic [SadW-2:0] x, input logic [SadW-2:0] y,
                                               input logic [SadW-2:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // ARRIVAL
  udc_cfg_t                    cfg_d1;
  logic                        considered_d1;
  logic       [NumVectors-1:0] allowed_d1;
  slot_t                       slot_read_d1;

  udc_pixel_t [  GroupPix-1:0] pix_q1;
  logic       [NumVectors-1:0] allowed_q1;
  logic                        first_line_q1;
  logic                        parity_q1;
  logic       [  GroupPix-1:0] phase_q;

  assign cfg_d1 = cfg_sets[ife_bp_group.tag.set_id];
  assign considered_d1 = cfg_d1.bp_en && (cfg_d1.chroma == Chroma444) &&
      (ife_bp_group.tag.group >= GroupW'(2));

  // vector v is allowed for the group at i = 3k when v <= i
  always_comb begin
    for (int v = 0; v < NumVectors; v++) begin
      allowed_d1[v] = (GroupPix * int'(ife_bp_group.tag.group)) >= (v + BpMinVector);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (ife_bp_group_valid || (phase_q != '0)) begin
      phase_q <= ife_bp_group_valid ? GroupPix'(1) : (phase_q << 1);
    end
  end

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid) begin
      pix_q1        <= ife_bp_group.pix;
      allowed_q1    <= allowed_d1;
      first_line_q1 <= ife_bp_group.tag.first_line;
      parity_q1     <= ife_bp_group.tag.group[0];
    end
  end

  // SOURCE HISTORY AND VECTOR COSTS
  // One pixel of the group is pushed per cycle, so hist_q[e] is the source e + 1 places left
  // of the pixel in hand and vector v compares with hist_q[v - 1].
  udc_pixel_t                            push_q;
  udc_pixel_t [   HistPix-1:0]           hist_q;
  logic       [NumVectors-1:0][SadW-1:0] acc_d;
  logic       [NumVectors-1:0][SadW-1:0] acc_q;

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid) begin
      push_q <= ife_bp_group.pix[0];
    end else if (phase_q[0]) begin
      push_q <= pix_q1[1];
    end else if (phase_q[1]) begin
      push_q <= pix_q1[2];
    end
  end

  // Absolute differences enter a carry-save sum as ones' complements, and their sign bits
  // fill the free low carry bits and the carry input of the final adder.
  always_comb begin
    for (int v = 0; v < NumVectors; v++) begin
      logic [NumComp-1:0][SampleW-1:0] ones;
      logic [NumComp-1:0]              sign;
      logic [   SadW-1:0]              base;
      logic [   SadW-1:0]              sum_first;
      logic [   SadW-1:0]              carry_first;
      logic [   SadW-1:0]              sum_second;
      logic [   SadW-1:0]              carry_second;
      for (int c = 0; c < NumComp; c++) begin
        logic [DiffW-1:0] diff;
        diff    = DiffW'(push_q[c]) - DiffW'(hist_q[v+BpMinVector-1][c]);
        sign[c] = diff[DiffW-1];
        ones[c] = diff[SampleW-1:0] ^ {SampleW{sign[c]}};
      end
      base = phase_q[0] ? '0 : acc_q[v];
      sum_first = base ^ SadW'(ones[0]) ^ SadW'(ones[1]);
      carry_first = {majority(base[SadW-2:0], (SadW - 1)'(ones[0]), (SadW - 1)'(ones[1])), sign[0]};
      sum_second = sum_first ^ carry_first ^ SadW'(ones[2]);
      carry_second = {
        majority(sum_first[SadW-2:0], carry_first[SadW-2:0], (SadW - 1)'(ones[2])), sign[1]
      };
      acc_d[v] = sum_second + carry_second + SadW'(sign[2]);
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q != '0) begin
      hist_q <= {hist_q[HistPix-2:0], push_q};
      acc_q  <= acc_d;
    end
  end

  // MAP COST: LEFT AND LINE ABOVE
  // The left neighbour x(i - 1) is the newest history pixel before pixel 0 is pushed. For
  // pixel j, b is window entry j + 2 and cc is entry j + 1.
  udc_pixel_t                                        left_q2;
  udc_pixel_t [GroupPix-1:0]                         above_d3;
  udc_pixel_t [GroupPix-1:0]                         corner_d3;
  udc_pixel_t [GroupPix-1:0]                         above_q3;
  udc_pixel_t [GroupPix-1:0]                         corner_q3;
  logic       [GroupPix-1:0][NumComp-1:0][TermW-1:0] diff_above_q3;
  logic       [GroupPix-1:0][NumComp-1:0][TermW-1:0] diff_grad_q3;
  logic       [GroupPix-1:0][NumComp-1:0]            corner_gt_q3;
  logic       [GroupPix-1:0][NumComp-1:0]            corner_lt_q3;

  always_ff @(posedge clk) begin
    if (phase_q[0]) begin
      left_q2 <= hist_q[0];
    end
  end

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      above_d3[j]  = lbuf_bp_above[j+2];
      corner_d3[j] = lbuf_bp_above[j+1];
    end
  end

  always_ff @(posedge clk) begin
    if (lbuf_bp_above_valid) begin
      above_q3  <= above_d3;
      corner_q3 <= corner_d3;
      for (int j = 0; j < GroupPix; j++) begin
        for (int c = 0; c < NumComp; c++) begin
          diff_above_q3[j][c] <= TermW'(pix_q1[j][c]) - TermW'(above_d3[j][c]);
          diff_grad_q3[j][c]  <= TermW'(pix_q1[j][c]) + TermW'(corner_d3[j][c]) -
              TermW'(above_d3[j][c]);
          corner_gt_q3[j][c] <= corner_d3[j][c] > above_d3[j][c];
          corner_lt_q3[j][c] <= corner_d3[j][c] < above_d3[j][c];
        end
      end
    end
  end

  // MAP COST: RESIDUALS
  // x - P is x - a, x - b or x - b + cc - a, as in the loop, and fits 13 bits and a sign.
  logic [GroupPix-1:0][NumComp-1:0][SampleW-1:0] map_ones_d4;
  logic [GroupPix-1:0][NumComp-1:0]              map_sign_d4;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        logic [SampleW-1:0] a;
        logic [  TermW-1:0] resid;
        logic               a_gt_b;
        logic               a_lt_b;
        logic               pick_left;
        logic               pick_above;
        a = left_q2[c];
        a_gt_b = a > above_q3[j][c];
        a_lt_b = a < above_q3[j][c];
        pick_left = first_line_q1 || (corner_gt_q3[j][c] && !a_gt_b) ||
            (corner_lt_q3[j][c] && !a_lt_b);
        pick_above = ((corner_q3[j][c] > a) && a_gt_b) || ((corner_q3[j][c] < a) && a_lt_b);
        if (pick_left) begin
          resid = TermW'(pix_q1[j][c]) - TermW'(a);
        end else if (pick_above) begin
          resid = diff_above_q3[j][c];
        end else begin
          resid = diff_grad_q3[j][c] - TermW'(a);
        end
        map_sign_d4[j][c] = resid[TermW-1];
        map_ones_d4[j][c] = resid[SampleW-1:0] ^ {SampleW{resid[TermW-1]}};
      end
    end
  end

  logic                                            done_q4;
  logic [  GroupPix-1:0][NumComp-1:0][SampleW-1:0] map_ones_q4;
  logic [  GroupPix-1:0][NumComp-1:0]              map_sign_q4;
  logic [NumVectors-1:0]                           allowed_q4;
  logic                                            parity_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q4 <= 1'b0;
    end else if (phase_q[GroupPix-1] || done_q4) begin
      done_q4 <= phase_q[GroupPix-1];
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q[GroupPix-1]) begin
      map_ones_q4 <= map_ones_d4;
      map_sign_q4 <= map_sign_d4;
      allowed_q4  <= allowed_q1;
      parity_q4   <= parity_q1;
    end
  end

  // FIRST MINIMUM STAGE AND MAP SUM
  // A vector that reaches outside the line costs more than any real SAD.
  cost_t [CostSlots-1:0] cost_d5;
  cost_t [ MinLanes-1:0] lane_d5;
  logic  [     SadW-1:0] map_sad_d5;

  always_comb begin
    for (int v = 0; v < CostSlots; v++) begin
      cost_d5[v].sad  = '1;
      cost_d5[v].code = BpVectorW'(v);
      if (v < NumVectors) begin
        cost_d5[v].sad = allowed_q4[v] ? acc_q[v] : '1;
      end
    end
  end

  // tree of eight in each lane
  always_comb begin
    for (int l = 0; l < MinLanes; l++) begin
      cost_t [3:0] pair;
      cost_t [1:0] quad;
      for (int p = 0; p < 4; p++) begin
        pair[p] = cost_min(cost_d5[LaneWidth*l+2*p], cost_d5[LaneWidth*l+2*p+1]);
      end
      quad[0]    = cost_min(pair[0], pair[1]);
      quad[1]    = cost_min(pair[2], pair[3]);
      lane_d5[l] = cost_min(quad[0], quad[1]);
    end
  end

  // adder tree over the nine errors and their sign bits
  always_comb begin
    logic [GroupPix-1:0][SadW-1:0] pixel_sum;
    logic [  ShiftW-1:0]           sign_count;
    sign_count = '0;
    for (int j = 0; j < GroupPix; j++) begin
      pixel_sum[j] = SadW'(map_ones_q4[j][0]) + SadW'(map_ones_q4[j][1]) + SadW'(map_ones_q4[j][2]);
      for (int c = 0; c < NumComp; c++) begin
        sign_count = sign_count + ShiftW'(map_sign_q4[j][c]);
      end
    end
    map_sad_d5 = (pixel_sum[0] + pixel_sum[1]) + (pixel_sum[2] + SadW'(sign_count));
  end

  logic                 done_q5;
  cost_t [MinLanes-1:0] lane_q5;
  logic  [    SadW-1:0] map_sad_q5;
  logic                 parity_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q5 <= 1'b0;
    end else if (done_q4 || done_q5) begin
      done_q5 <= done_q4;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q4) begin
      lane_q5    <= lane_d5;
      map_sad_q5 <= map_sad_d5;
      parity_q5  <= parity_q4;
    end
  end

  // DECISION
  cost_t best_d6;
  slot_t slot_write_d6;

  assign best_d6 = cost_min(cost_min(lane_q5[0], lane_q5[1]), cost_min(lane_q5[2], lane_q5[3]));
  assign slot_write_d6.use_bp = best_d6.sad < map_sad_q5;
  assign slot_write_d6.code = best_d6.code;

  // Decisions wait by group parity for the group two later in the line.
  slot_t [1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (done_q5) begin
      slot_q[parity_q5] <= slot_write_d6;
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
