// Block prediction decision from the source and the line above of the group two back.
module udc_pred_bp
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
    output logic                            bp_front_dec_valid,
    output udc_bp_dec_t                     bp_front_dec
);

  // CUT
  // Every signal from the search to the decision leaves a flop of the search.
  cost_t      [Candidates-1:0] search_decide_cand_q3;
  udc_pixel_t [  GroupPix-1:0] search_decide_pix_q1;
  udc_pixel_t                  search_decide_hist_left_q;
  logic                        search_decide_any_allowed_q1;
  logic                        search_decide_first_line_q1;
  logic                        search_decide_ycbcr_q1;
  logic                        search_decide_parity_q1;
  logic                        search_decide_last_step_q;
  logic                        search_decide_last_min_step_q;

  // SEARCH
  udc_pred_bp_search u_search (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg_sets                     (cfg_sets),
      .ife_bp_group_valid           (ife_bp_group_valid),
      .ife_bp_group                 (ife_bp_group),
      .search_decide_cand_q3        (search_decide_cand_q3),
      .search_decide_pix_q1         (search_decide_pix_q1),
      .search_decide_hist_left_q    (search_decide_hist_left_q),
      .search_decide_any_allowed_q1 (search_decide_any_allowed_q1),
      .search_decide_first_line_q1  (search_decide_first_line_q1),
      .search_decide_ycbcr_q1       (search_decide_ycbcr_q1),
      .search_decide_parity_q1      (search_decide_parity_q1),
      .search_decide_last_step_q    (search_decide_last_step_q),
      .search_decide_last_min_step_q(search_decide_last_min_step_q)
  );

  // DECISION
  udc_pred_bp_decide u_decide (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg_sets                     (cfg_sets),
      .ife_bp_group_valid           (ife_bp_group_valid),
      .ife_bp_group                 (ife_bp_group),
      .lbuf_bp_above_valid          (lbuf_bp_above_valid),
      .lbuf_bp_above                (lbuf_bp_above),
      .rc_bp_qp_valid               (rc_bp_qp_valid),
      .rc_bp_qp                     (rc_bp_qp),
      .search_decide_cand_q3        (search_decide_cand_q3),
      .search_decide_pix_q1         (search_decide_pix_q1),
      .search_decide_hist_left_q    (search_decide_hist_left_q),
      .search_decide_any_allowed_q1 (search_decide_any_allowed_q1),
      .search_decide_first_line_q1  (search_decide_first_line_q1),
      .search_decide_ycbcr_q1       (search_decide_ycbcr_q1),
      .search_decide_parity_q1      (search_decide_parity_q1),
      .search_decide_last_step_q    (search_decide_last_step_q),
      .search_decide_last_min_step_q(search_decide_last_min_step_q),
      .bp_front_dec_valid           (bp_front_dec_valid),
      .bp_front_dec                 (bp_front_dec)
  );

endmodule
