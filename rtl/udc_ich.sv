// Index colour history of one slice core and the history candidate of every group.
module udc_ich
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic          [            1:0] cfg_sets_load,
    input  logic                            ife_ich_group_valid,
    input  udc_sgroup_t                     ife_ich_group,
    input  logic                            lbuf_ich_above_valid,
    input  udc_pixel_t    [AboveWindow-1:0] lbuf_ich_above,
    input  logic                            rc_ich_qp_valid,
    input  logic          [        QpW-1:0] rc_ich_qp,
    input  logic                            pred_ich_rec_valid,
    input  udc_gtag_t                       pred_ich_rec_tag,
    input  udc_pixel_t    [   GroupPix-1:0] pred_ich_rec_pix,
    output logic                            ich_pred_cand_valid,
    output udc_ich_cand_t                   ich_pred_cand
);

  // HISTORY
  udc_pixel_t [HistoryHistEntries-1:0]                                  store_match_colour_q;
  logic       [HistoryHistEntries-1:0]                                  store_match_valid_q;
  udc_pixel_t [       AboveWindow-1:0]                                  store_window_colour_q;
  logic       [       AboveWindow-1:0]                                  store_window_valid_q;
  logic                                                                 match_store_clear_d;
  logic                                                                 match_store_apply_d;

  // GROUP PIPELINE
  logic       [                   1:0][           NumComp-1:0]          match_window_set_wide_q;
  logic                                                                 match_window_valid_q1;
  logic       [                   1:0]                                  match_window_last_pix_q1;
  logic                                                                 match_window_valid_q2;
  logic                                                                 match_window_above_q;
  logic       [                   1:0]                                  match_window_last_pix_q2;
  logic       [           NumComp-1:0]                                  match_window_wide_q2;
  udc_pixel_t [          GroupPix-1:0]                                  match_window_pix_q2;
  logic                                                                 match_window_staged_q;
  udc_pixel_t                                                           match_window_staged_pix_q;
  logic       [           NumComp-1:0]                                  match_window_staged_wide_q;

  // RESULT SLOTS
  logic                                                                 match_select_valid_q3;
  logic                                                                 match_select_enable_q3;
  logic       [                   1:0]                                  match_select_last_pix_q3;
  logic       [          GroupPix-1:0][HistoryHistEntries-1:0][QpW-1:0] match_select_least_q3;
  udc_pixel_t [HistoryHistEntries-1:0]                                  match_select_colour_q3;
  logic       [          GroupPix-1:0][       AboveWindow-1:0][QpW-1:0] window_select_least_q3;
  udc_pixel_t [       AboveWindow-1:0]                                  window_select_colour_q3;

  udc_ich_match u_match (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg_sets                  (cfg_sets),
      .cfg_sets_load             (cfg_sets_load),
      .ife_ich_group_valid       (ife_ich_group_valid),
      .ife_ich_group             (ife_ich_group),
      .store_match_colour_q      (store_match_colour_q),
      .store_match_valid_q       (store_match_valid_q),
      .match_store_clear_d       (match_store_clear_d),
      .match_store_apply_d       (match_store_apply_d),
      .match_window_set_wide_q   (match_window_set_wide_q),
      .match_window_valid_q1     (match_window_valid_q1),
      .match_window_last_pix_q1  (match_window_last_pix_q1),
      .match_window_valid_q2     (match_window_valid_q2),
      .match_window_above_q      (match_window_above_q),
      .match_window_last_pix_q2  (match_window_last_pix_q2),
      .match_window_wide_q2      (match_window_wide_q2),
      .match_window_pix_q2       (match_window_pix_q2),
      .match_window_staged_q     (match_window_staged_q),
      .match_window_staged_pix_q (match_window_staged_pix_q),
      .match_window_staged_wide_q(match_window_staged_wide_q),
      .match_select_valid_q3     (match_select_valid_q3),
      .match_select_enable_q3    (match_select_enable_q3),
      .match_select_last_pix_q3  (match_select_last_pix_q3),
      .match_select_least_q3     (match_select_least_q3),
      .match_select_colour_q3    (match_select_colour_q3)
  );

  udc_ich_window u_window (
      .clk                       (clk),
      .ife_ich_group_valid       (ife_ich_group_valid),
      .ife_ich_group             (ife_ich_group),
      .lbuf_ich_above            (lbuf_ich_above),
      .store_window_colour_q     (store_window_colour_q),
      .store_window_valid_q      (store_window_valid_q),
      .match_window_set_wide_q   (match_window_set_wide_q),
      .match_window_valid_q1     (match_window_valid_q1),
      .match_window_last_pix_q1  (match_window_last_pix_q1),
      .match_window_valid_q2     (match_window_valid_q2),
      .match_window_above_q      (match_window_above_q),
      .match_window_last_pix_q2  (match_window_last_pix_q2),
      .match_window_wide_q2      (match_window_wide_q2),
      .match_window_pix_q2       (match_window_pix_q2),
      .match_window_staged_q     (match_window_staged_q),
      .match_window_staged_pix_q (match_window_staged_pix_q),
      .match_window_staged_wide_q(match_window_staged_wide_q),
      .window_select_least_q3    (window_select_least_q3),
      .window_select_colour_q3   (window_select_colour_q3)
  );

  udc_ich_select u_select (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rc_ich_qp               (rc_ich_qp),
      .match_select_valid_q3   (match_select_valid_q3),
      .match_select_enable_q3  (match_select_enable_q3),
      .match_select_last_pix_q3(match_select_last_pix_q3),
      .match_select_least_q3   (match_select_least_q3),
      .match_select_colour_q3  (match_select_colour_q3),
      .window_select_least_q3  (window_select_least_q3),
      .window_select_colour_q3 (window_select_colour_q3),
      .ich_pred_cand_valid     (ich_pred_cand_valid),
      .ich_pred_cand           (ich_pred_cand)
  );

  udc_ich_store u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pred_ich_rec_valid   (pred_ich_rec_valid),
      .pred_ich_rec_tag     (pred_ich_rec_tag),
      .pred_ich_rec_pix     (pred_ich_rec_pix),
      .match_store_clear_d  (match_store_clear_d),
      .match_store_apply_d  (match_store_apply_d),
      .store_match_colour_q (store_match_colour_q),
      .store_match_valid_q  (store_match_valid_q),
      .store_window_colour_q(store_window_colour_q),
      .store_window_valid_q (store_window_valid_q)
  );

  // UNUSED INPUTS
  // The window and QP valids are checked against the pipeline in the bound checker.
  logic unused_inputs;
  assign unused_inputs = ^{lbuf_ich_above_valid, rc_ich_qp_valid};

endmodule
