// Block prediction unit before and after its timing change, compared from reset.
module udc_pred_bp_equiv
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
    input logic          [        QpW-1:0] rc_bp_qp
);

  localparam int unsigned StepVectors = (BpMaxVector - BpMinVector + 1) / GroupPix;
  localparam int unsigned Candidates = 2;
  localparam int unsigned RoundW = SampleW + 1;

  logic        old_valid;
  udc_bp_dec_t old_dec;
  logic        new_valid;
  udc_bp_dec_t new_dec;

  udc_pred_bp_old old_u (
      .clk,
      .rst_n,
      .cfg_sets,
      .ife_bp_group_valid,
      .ife_bp_group,
      .lbuf_bp_above_valid,
      .lbuf_bp_above,
      .rc_bp_qp_valid,
      .rc_bp_qp,
      .bp_front_dec_valid(old_valid),
      .bp_front_dec      (old_dec)
  );

  udc_pred_bp new_u (
      .clk,
      .rst_n,
      .cfg_sets,
      .ife_bp_group_valid,
      .ife_bp_group,
      .lbuf_bp_above_valid,
      .lbuf_bp_above,
      .rc_bp_qp_valid,
      .rc_bp_qp,
      .bp_front_dec_valid(new_valid),
      .bp_front_dec      (new_dec)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // POWER-UP STATE
  // Registers without a reset that both versions keep start with the same value, and the
  // registers that moved start free.
  always_comb begin
    if (!started_q) begin
      assume (old_u.pix_q1 == new_u.pix_q1);
      assume (old_u.allowed_q1 == new_u.allowed_q1);
      assume (old_u.first_line_q1 == new_u.first_line_q1);
      assume (old_u.ycbcr_q1 == new_u.ycbcr_q1);
      assume (old_u.parity_q1 == new_u.parity_q1);
      assume (old_u.hist_q == new_u.hist_q);
      assume (old_u.step_allowed_q2 == new_u.step_allowed_q2);
      assume (old_u.sum_q2 == new_u.sum_q2);
      assume (old_u.cand_q3 == new_u.cand_q3);
      assume (old_u.window_q3 == new_u.window_q3);
      assume (old_u.any_allowed_q4 == new_u.any_allowed_q4);
      assume (old_u.parity_q4 == new_u.parity_q4);
      assume (old_u.map_est_q4 == new_u.map_est_q4);
      assume (old_u.new_est_q4 == new_u.new_est_q4);
      assume (old_u.run_est_q4 == new_u.run_est_q4);
      assume (old_u.chroma_est_q4 == new_u.chroma_est_q4);
      assume (old_u.map_bits_q5 == new_u.map_bits_q5);
      assume (old_dec == new_dec);
    end
  end

  // QP BEFORE THE FIRST MAP ESTIMATE
  // Until a QP arrives, the MAP estimate terms hold power-up values, which the two versions
  // read differently. The first QP is assumed to arrive before the first group's last step,
  // as the QP of every group does.
  logic                           qp_seen_q = 1'b0;
  logic [NumComp-1:0][ShiftW-1:0] shift_q;

  always_ff @(posedge clk) begin
    if (rc_bp_qp_valid) begin
      qp_seen_q <= 1'b1;
      for (int c = 0; c < NumComp; c++) begin
        shift_q[c] <= udc_shift(rc_bp_qp, c, (c != 0) && !new_u.ycbcr_q1);
      end
    end
  end

  always_comb begin
    assume (qp_seen_q || !new_u.min_step_q[GroupPix-1]);
  end

  // OUTPUTS
  always_comb begin
    assert (old_valid == new_valid);
    assert (old_dec == new_dec);
  end

  // STATE CORRESPONDENCE
  always_comb begin
    assert (old_u.step_q == new_u.step_q);
    assert (old_u.min_step_q == new_u.min_step_q);
    assert (old_u.done_q5 == new_u.done_q5);
    assert (old_u.won_q == new_u.won_q);
    assert (old_u.on_q == new_u.on_q);
    assert (old_u.won_code_q == new_u.won_code_q);
    assert (old_u.slot_q == new_u.slot_q);

    assert (old_u.pix_q1 == new_u.pix_q1);
    assert (old_u.allowed_q1 == new_u.allowed_q1);
    assert (old_u.first_line_q1 == new_u.first_line_q1);
    assert (old_u.ycbcr_q1 == new_u.ycbcr_q1);
    assert (old_u.parity_q1 == new_u.parity_q1);
    assert (old_u.hist_q == new_u.hist_q);
    assert (old_u.step_allowed_q2 == new_u.step_allowed_q2);
    assert (old_u.sum_q2 == new_u.sum_q2);
    assert (old_u.cand_q3 == new_u.cand_q3);
    assert (old_u.window_q3 == new_u.window_q3);
    assert (old_u.any_allowed_q4 == new_u.any_allowed_q4);
    assert (old_u.parity_q4 == new_u.parity_q4);
    assert (old_u.map_est_q4 == new_u.map_est_q4);
    assert (old_u.new_est_q4 == new_u.new_est_q4);
    assert (old_u.run_est_q4 == new_u.run_est_q4);
    assert (old_u.chroma_est_q4 == new_u.chroma_est_q4);
    assert (old_u.map_bits_q5 == new_u.map_bits_q5);
  end

  // Once a group has started, the early differences are those the old version forms from
  // the same pixels and history.
  always_comb begin
    if (new_u.step_q != '0) begin
      assert (new_u.diff_q1 == old_u.diff_d2);
    end
  end

  always_comb begin
    if (new_u.min_step_q != '0) begin
      for (int m = 0; m < StepVectors; m++) begin
        assert (new_u.largest_q2[m] == old_u.cost_d3[Candidates+m].largest);
      end
    end
  end

`ifdef COVER
  // REACH
  always_comb begin
    cover (qp_seen_q && new_u.min_step_q[GroupPix-1]);
    cover (new_valid && new_dec.use_bp);
  end
`endif

  // MAP terms are those of the last QP.
  always_comb begin
    if (qp_seen_q) begin
      for (int c = 0; c < NumComp; c++) begin
        assert (old_u.map_est_q4[c].half ==
                ((shift_q[c] == '0) ? RoundW'(0) : RoundW'(1) << (shift_q[c] - ShiftW'(1))));
        assert (old_u.map_est_q4[c].upper == ({RoundW{1'b1}} << shift_q[c]));
      end
    end
  end

endmodule
