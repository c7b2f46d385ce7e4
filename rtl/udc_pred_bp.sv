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
  localparam int unsigned PixelSadW = SampleW + 2;  // three components
  localparam int unsigned SadW = SampleW + 4;  // nine samples
  localparam int unsigned LaneWidth = 8;
  localparam int unsigned MinLanes = 4;
  localparam int unsigned CostSlots = LaneWidth * MinLanes;
  localparam int unsigned AboveTaps = GroupPix + 1;  // positions i - 1 to i + 2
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
  udc_pixel_t [   HistPix-1:0]                hist_q;
  udc_pixel_t                                 push_d;
  logic       [NumVectors-1:0][PixelSadW-1:0] pixel_sad_d;
  logic       [NumVectors-1:0][     SadW-1:0] acc_q;

  always_comb begin
    push_d = '0;
    for (int j = 0; j < GroupPix; j++) begin
      push_d = push_d | (pix_q1[j] & {(NumComp * SampleW) {phase_q[j]}});
    end
  end

  // Absolute differences are summed as ones' complements plus the sign bits.
  always_comb begin
    for (int v = 0; v < NumVectors; v++) begin
      logic [NumComp-1:0][SampleW-1:0] ones;
      logic [NumComp-1:0]              sign;
      for (int c = 0; c < NumComp; c++) begin
        logic [DiffW-1:0] diff;
        diff    = DiffW'(push_d[c]) - DiffW'(hist_q[v+BpMinVector-1][c]);
        sign[c] = diff[DiffW-1];
        ones[c] = diff[SampleW-1:0] ^ {SampleW{sign[c]}};
      end
      pixel_sad_d[v] = (PixelSadW'(ones[0]) + PixelSadW'(ones[1])) +
          (PixelSadW'(ones[2]) + PixelSadW'(sign[0]) + PixelSadW'(sign[1]) + PixelSadW'(sign[2]));
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q != '0) begin
      hist_q <= {hist_q[HistPix-2:0], push_d};
      for (int v = 0; v < NumVectors; v++) begin
        acc_q[v] <= (phase_q[0] ? '0 : acc_q[v]) + SadW'(pixel_sad_d[v]);
      end
    end
  end

  // MAP COST: LEFT AND LINE ABOVE
  // The left neighbour x(i - 1) is the newest history pixel before pixel 0 is pushed.
  udc_pixel_t                 left_q2;
  udc_pixel_t [AboveTaps-1:0] above_q3;

  always_ff @(posedge clk) begin
    if (phase_q[0]) begin
      left_q2 <= hist_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (lbuf_bp_above_valid) begin
      above_q3 <= lbuf_bp_above[AboveTaps:1];
    end
  end

  // MAP COST: RESIDUALS
  logic [GroupPix-1:0][NumComp-1:0][SampleW-1:0] map_err_d4;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        logic [  TermW-1:0] grad;
        logic [SampleW-1:0] a;
        logic [SampleW-1:0] b;
        logic [SampleW-1:0] lo;
        logic [SampleW-1:0] hi;
        logic [SampleW-1:0] pred;
        a    = left_q2[c];
        b    = above_q3[j+1][c];
        lo   = (a < b) ? a : b;
        hi   = (a < b) ? b : a;
        grad = TermW'(a) + TermW'(b) - TermW'(above_q3[j][c]);
        if (first_line_q1) begin
          pred = a;
        end else if ($signed(grad) < $signed(TermW'(lo))) begin
          pred = lo;
        end else if ($signed(grad) > $signed(TermW'(hi))) begin
          pred = hi;
        end else begin
          pred = grad[SampleW-1:0];
        end
        map_err_d4[j][c] = (pix_q1[j][c] > pred) ? pix_q1[j][c] - pred : pred - pix_q1[j][c];
      end
    end
  end

  logic                                            done_q4;
  logic [  GroupPix-1:0][NumComp-1:0][SampleW-1:0] map_err_q4;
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
      map_err_q4 <= map_err_d4;
      allowed_q4 <= allowed_q1;
      parity_q4  <= parity_q1;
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

  // adder tree over the nine errors
  always_comb begin
    logic [GroupPix-1:0][SadW-1:0] pixel_sum;
    for (int j = 0; j < GroupPix; j++) begin
      pixel_sum[j] = SadW'(map_err_q4[j][0]) + (SadW'(map_err_q4[j][1]) + SadW'(map_err_q4[j][2]));
    end
    map_sad_d5 = pixel_sum[0] + (pixel_sum[1] + pixel_sum[2]);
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
  assign unused_inputs = ^{cfg_d1, lbuf_bp_above[0], lbuf_bp_above[AboveWindow-1:AboveTaps+1]};

endmodule
