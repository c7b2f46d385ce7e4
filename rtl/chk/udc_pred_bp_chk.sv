// Bound checker of udc_pred_bp: decision timing, vector range and a reference decision.
module udc_pred_bp_chk
  import udc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input udc_cfg_sets_t                   cfg_sets,
    input logic                            ife_bp_group_valid,
    input udc_sgroup_t                     ife_bp_group,
    input logic                            lbuf_bp_above_valid,
    input udc_pixel_t    [AboveWindow-1:0] lbuf_bp_above,
    input logic                            rc_bp_qp_valid,
    input logic          [        QpW-1:0] rc_bp_qp,
    input logic                            bp_front_dec_valid,
    input udc_bp_dec_t                     bp_front_dec
);

  localparam int unsigned MaxGroups = (MaxSliceWidth + GroupPix - 1) / GroupPix;
  localparam int unsigned MaxBpCode = BpMaxVector - BpMinVector;
  localparam int unsigned WindowLeft = 2;  // window entry of position i
  localparam int unsigned QpLatency = 1 + RcQpLatency;  // group to its QP
  localparam int unsigned MapModeBits = 2;  // flag and MAP prefix
  localparam int unsigned RunModeBits = 7;  // flag, 10 111 and prefix
  localparam int unsigned RunMargin = 2;  // bits a running vector may lose to MAP
  localparam int unsigned NewModeBits = 12;  // flag, 10 110, vector and prefix

  // RESET SEEN
  // Flops start random, so no property is evaluated before the first reset. The initial
  // value serves simulation only, and nothing in the design relies on it.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  udc_cfg_t in_cfg;

  assign in_cfg = cfg_sets[ife_bp_group.tag.set_id];

  // Only some fields of the configuration and tags are checked here.
  logic unused_fields;
  assign unused_fields = ^{in_cfg, ife_bp_group};

  // SOURCE, WINDOWS AND QPS OF THE LINE
  // The reference keeps the real source pixels by position and every group's window and QP
  // by group number, and decides from them with the costs written out as sums.
  udc_pixel_t                               source_q            [MaxSliceWidth];
  udc_pixel_t [AboveWindow-1:0]             window_q            [    MaxGroups];
  logic       [LbufLatency-1:0][GroupW-1:0] window_group_q;
  logic       [LbufLatency-1:0]             window_first_line_q;
  logic       [        QpW-1:0]             qp_q                [    MaxGroups];
  logic       [  QpLatency-1:0][GroupW-1:0] qp_group_q;

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid) begin
      for (int j = 0; j < GroupPix; j++) begin
        if (j <= int'(ife_bp_group.tag.last_pix)) begin
          source_q[GroupPix*int'(ife_bp_group.tag.group)+j] <= ife_bp_group.pix[j];
        end
      end
    end
    window_group_q <= {window_group_q[LbufLatency-2:0], ife_bp_group.tag.group};
    window_first_line_q <= {window_first_line_q[LbufLatency-2:0], ife_bp_group.tag.first_line};
    if (lbuf_bp_above_valid) begin
      window_q[window_group_q[LbufLatency-1]] <= lbuf_bp_above;
    end
    qp_group_q <= {qp_group_q[QpLatency-2:0], ife_bp_group.tag.group};
    if (rc_bp_qp_valid) begin
      qp_q[qp_group_q[QpLatency-1]] <= rc_bp_qp;
    end
  end

  function automatic int abs_diff(input int x, input int y);
    return (x > y) ? x - y : y - x;
  endfunction

  // Estimated residual size z of a largest difference at step s, as a positive quantized residual
  function automatic int est_size(input int largest, input int shift);
    int half;
    int quant;
    int size;
    half  = (shift > 0) ? (1 << (shift - 1)) : 0;
    quant = (largest + half) >> shift;
    if (quant == 0) return 0;
    size = 2;
    while ((quant >> (size - 1)) != 0) size++;
    return size;
  endfunction

  // Three units of three residuals and a prefix, each padded to 5 bits. A MAP unit's prefix
  // is one bit, and a BP unit's is coded against a predicted size of 0, so it takes z more bits,
  // and one more in luma.
  function automatic int est_bits(input int largest[NumComp], input int shift[NumComp],
                                  input int mode_bits, input logic block);
    int total;
    total = 0;
    for (int c = 0; c < NumComp; c++) begin
      int size;
      int unit;
      size = est_size(largest[c], shift[c]);
      unit = ((c == 0) ? mode_bits : 1) + 3 * size;
      if (block) unit += size + ((c == 0 && size > 0) ? 1 : 0);
      total += (unit < MinUnitBits) ? MinUnitBits : unit;
    end
    return total;
  endfunction

  // Outcome of group k - 2: whether it wins, its smallest-SAD vector, and whether group k
  // uses BP
  typedef struct packed {
    logic                 won;
    logic [BpVectorW-1:0] code;
    logic                 on;
  } outcome_t;

  typedef struct {
    logic allowed;
    int   code;
    int   run_bits;
    int   new_bits;
    int   map_bits;
  } estimate_t;

  function automatic estimate_t reference_estimate(input int k, input logic first_line,
                                                   input logic ycbcr);
    estimate_t est;
    int i2;
    int best_sad;
    int best_vector;
    int largest_bp[NumComp];
    int largest_map[NumComp];
    int shift[NumComp];
    est = '{default: 0};
    if (k < 2) return est;
    i2 = GroupPix * (k - 2);
    best_sad = -1;
    best_vector = 0;
    largest_bp = '{default: 0};
    for (int v = BpMinVector; v <= BpMaxVector; v++) begin
      if (i2 - v >= 0) begin
        int sad;
        int largest[NumComp];
        sad = 0;
        largest = '{default: 0};
        for (int j = 0; j < GroupPix; j++) begin
          for (int c = 0; c < NumComp; c++) begin
            int d;
            d = abs_diff(int'(source_q[i2+j][c]), int'(source_q[i2+j-v][c]));
            sad += d;
            if (d > largest[c]) largest[c] = d;
          end
        end
        if (best_sad < 0 || sad < best_sad) begin
          best_sad = sad;
          best_vector = v;
          largest_bp = largest;
        end
      end
    end
    if (best_vector == 0) return est;
    largest_map = '{default: 0};
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        int a;
        int b;
        int cc;
        int pred;
        int d;
        a = int'(source_q[i2-1][c]);
        b = int'(window_q[k-2][WindowLeft+j][c]);
        cc = int'(window_q[k-2][WindowLeft+j-1][c]);
        pred = a + b - cc;
        if (pred < ((a < b) ? a : b)) pred = (a < b) ? a : b;
        if (pred > ((a < b) ? b : a)) pred = (a < b) ? b : a;
        if (first_line) pred = a;
        d = abs_diff(int'(source_q[i2+j][c]), pred);
        if (d > largest_map[c]) largest_map[c] = d;
      end
    end
    for (int c = 0; c < NumComp; c++) begin
      int qp;
      qp = int'(qp_q[k-2]);
      shift[c] = (c == 0) ? qp / 2 : (qp + 1) / 2 + ((ycbcr) ? 0 : 1);
    end
    est.allowed = 1'b1;
    est.code = best_vector - BpMinVector;
    est.run_bits = est_bits(largest_bp, shift, RunModeBits, 1'b1);
    est.new_bits = est_bits(largest_bp, shift, NewModeBits, 1'b1);
    est.map_bits = est_bits(largest_map, shift, MapModeBits, 1'b0);
    return est;
  endfunction

  // A run continues when the decision gave BP to group k - 1 with the same vector. BP is
  // entered after two wins in a row with one vector and left at the first loss.
  estimate_t                estimate_d;
  outcome_t                 outcome_d;
  logic                     run_d;
  logic                     enter_d;
  udc_bp_dec_t              reference_d;
  udc_bp_dec_t              reference_q;
  logic                     considered_q;
  logic        [GroupW-1:0] group_q;
  outcome_t                 ref_last_q;

  always_comb begin
    estimate_d =
        reference_estimate(int'(ife_bp_group.tag.group), ife_bp_group.tag.first_line, in_cfg.ycbcr);
    run_d = ref_last_q.on && int'(ref_last_q.code) == estimate_d.code;
    outcome_d.code = BpVectorW'(estimate_d.code);
    outcome_d.won = estimate_d.allowed && (run_d ?
        estimate_d.run_bits <= estimate_d.map_bits + RunMargin :
        estimate_d.new_bits <= estimate_d.map_bits);
    enter_d = ref_last_q.won && int'(ref_last_q.code) == estimate_d.code;
    outcome_d.on = outcome_d.won && (ref_last_q.on || enter_d);
    reference_d = '0;
    if (ife_bp_group_valid && outcome_d.on) begin
      reference_d.use_bp = 1'b1;
      reference_d.vector_code = outcome_d.code;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_last_q <= '0;
    end else if (ife_bp_group_valid) begin
      ref_last_q <= outcome_d;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_bp_group_valid) begin
      reference_q  <= reference_d;
      considered_q <= in_cfg.bp_en && in_cfg.chroma == Chroma444;
      group_q      <= ife_bp_group.tag.group;
    end
  end

  // TIMING
  dec_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) bp_front_dec_valid == $past(
      ife_bp_group_valid, BpDecLatency
  ))
  else $error("BP decision not one cycle after its group");

  qp_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_bp_qp_valid == $past(
      ife_bp_group_valid, QpLatency
  ))
  else $error("QP not three cycles after its group");

  qp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    rc_bp_qp_valid |-> int'(rc_bp_qp) <= 2 * (InSampleW - 1))
  else $error("QP %0d above the largest QPmax", rc_bp_qp);

  window_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    lbuf_bp_above_valid == $past(
      ife_bp_group_valid, LbufLatency
  ))
  else $error("line-above window not two cycles after its group");

  line_cadence_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_bp_group_valid && !ife_bp_group.tag.line_last |=> !ife_bp_group_valid [* 2])
  else $error("two groups of one line less than three cycles apart");

  // SAMPLE RANGE
  // The unit sums costs in 16 bits, which is exact only while component 0 has at most 12 bits.
  // The window of a first line is not used.
  logic source_luma_fits;
  logic window_luma_fits;

  always_comb begin
    source_luma_fits = 1'b1;
    for (int j = 0; j < GroupPix; j++) begin
      source_luma_fits &= ife_bp_group.pix[j][0][SampleW-1:InSampleW] == '0;
    end
    window_luma_fits = 1'b1;
    for (int d = 0; d < AboveWindow; d++) begin
      window_luma_fits &= lbuf_bp_above[d][0][SampleW-1:InSampleW] == '0;
    end
  end

  source_luma_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_bp_group_valid |-> source_luma_fits)
  else $error("source component 0 wider than %0d bits", InSampleW);

  window_luma_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    lbuf_bp_above_valid && !window_first_line_q[LbufLatency-1] |-> window_luma_fits)
  else $error("line-above component 0 wider than %0d bits", InSampleW);

  // DECISION
  vector_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid && bp_front_dec.use_bp |->
    considered_q && int'(bp_front_dec.vector_code) <= MaxBpCode &&
    int'(bp_front_dec.vector_code) + BpMinVector <= GroupPix * (int'(group_q) - 2))
  else $error("BP vector outside the line, before group 2 or with the tool off");

  repeat_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid |-> !bp_front_dec.repeat_vector)
  else $error("BP unit set the repeat flag");

  reference_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid && considered_q |-> bp_front_dec == reference_q)
  else
    $error(
        "BP decision of group %0d is %0d code %0d, the reference costs give %0d code %0d",
        group_q,
        bp_front_dec.use_bp,
        bp_front_dec.vector_code,
        reference_q.use_bp,
        reference_q.vector_code
    );

  off_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid && !considered_q |-> !bp_front_dec.use_bp)
  else $error("BP used while disabled or in a subsampled format");

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !$isunknown(
      bp_front_dec_valid
  ))
  else $error("BP decision valid unknown out of reset");

  // COVERAGE
  use_bp_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid && bp_front_dec.use_bp);

  longest_vector_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid && bp_front_dec.use_bp && int'(bp_front_dec.vector_code) == MaxBpCode);

  shortest_vector_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    bp_front_dec_valid && bp_front_dec.use_bp && bp_front_dec.vector_code == '0);

endmodule

bind udc_pred_bp udc_pred_bp_chk u_pred_bp_chk (.*);
