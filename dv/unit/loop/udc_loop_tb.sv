// Unit testbench top of the predictor, history and line store, wired as in the slice core.
module udc_loop_tb
  import udc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  udc_cfg_sets_t                cfg_sets,
    input  logic                         ife_core_group_valid,
    input  udc_sgroup_t                  ife_core_group,
    output logic                         pred_rc_qp_req_valid,
    output udc_gtag_t                    pred_rc_qp_req_tag,
    output logic                         pred_rc_qp_req_flat,
    input  logic                         rc_pred_qp_valid,
    input  logic          [     QpW-1:0] rc_pred_qp,
    output logic                         pred_rc_size_valid,
    output logic          [   SizeW-1:0] pred_rc_size,
    output udc_gtag_t                    pred_rc_size_tag,
    output logic                         pred_ec_group_valid,
    output udc_cgroup_t                  pred_ec_group,
    output logic                         pred_lbuf_wr_valid,
    output udc_gtag_t                    pred_lbuf_wr_tag,
    output udc_pixel_t    [GroupPix-1:0] pred_lbuf_wr_pix,
    output logic          [ NumComp-1:0] pred_lbuf_wr_comp,
    output logic          [        15:0] tb_cfg_bits,
    output logic          [        15:0] tb_tag_bits,
    output logic          [        15:0] tb_sgroup_bits,
    output logic          [        15:0] tb_cgroup_bits
);

  assign tb_cfg_bits    = 16'($bits(udc_cfg_t));
  assign tb_tag_bits    = 16'($bits(udc_gtag_t));
  assign tb_sgroup_bits = 16'($bits(udc_sgroup_t));
  assign tb_cgroup_bits = 16'($bits(udc_cgroup_t));

  // SET LOAD STROBE
  logic [1:0] cfg_sets_load;

  udc_unit_sets_load u_sets_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_sets     (cfg_sets),
      .cfg_sets_load(cfg_sets_load)
  );

  logic                            lbuf_pred_above_valid;
  udc_pixel_t    [AboveWindow-1:0] lbuf_pred_above;
  logic                            ich_pred_cand_valid;
  udc_ich_cand_t                   ich_pred_cand;

  udc_lbuf u_lbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_sets             (cfg_sets),
      .cfg_sets_load        (cfg_sets_load),
      .ife_lbuf_group_valid (ife_core_group_valid),
      .ife_lbuf_group_tag   (ife_core_group.tag),
      .lbuf_pred_above_valid(lbuf_pred_above_valid),
      .lbuf_pred_above      (lbuf_pred_above),
      .pred_lbuf_wr_valid   (pred_lbuf_wr_valid),
      .pred_lbuf_wr_tag     (pred_lbuf_wr_tag),
      .pred_lbuf_wr_pix     (pred_lbuf_wr_pix),
      .pred_lbuf_wr_comp    (pred_lbuf_wr_comp)
  );

  udc_ich u_ich (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
      .ife_ich_group_valid (ife_core_group_valid),
      .ife_ich_group       (ife_core_group),
      .lbuf_ich_above_valid(lbuf_pred_above_valid),
      .lbuf_ich_above      (lbuf_pred_above),
      .rc_ich_qp_valid     (rc_pred_qp_valid),
      .rc_ich_qp           (rc_pred_qp),
      .pred_ich_rec_valid  (pred_lbuf_wr_valid),
      .pred_ich_rec_tag    (pred_lbuf_wr_tag),
      .pred_ich_rec_pix    (pred_lbuf_wr_pix),
      .ich_pred_cand_valid (ich_pred_cand_valid),
      .ich_pred_cand       (ich_pred_cand)
  );

  udc_pred u_pred (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_sets             (cfg_sets),
      .cfg_sets_load        (cfg_sets_load),
      .ife_pred_group_valid (ife_core_group_valid),
      .ife_pred_group       (ife_core_group),
      .lbuf_pred_above_valid(lbuf_pred_above_valid),
      .lbuf_pred_above      (lbuf_pred_above),
      .pred_rc_qp_req_valid (pred_rc_qp_req_valid),
      .pred_rc_qp_req_tag   (pred_rc_qp_req_tag),
      .pred_rc_qp_req_flat  (pred_rc_qp_req_flat),
      .rc_pred_qp_valid     (rc_pred_qp_valid),
      .rc_pred_qp           (rc_pred_qp),
      .ich_pred_cand_valid  (ich_pred_cand_valid),
      .ich_pred_cand        (ich_pred_cand),
      .pred_rc_size_valid   (pred_rc_size_valid),
      .pred_rc_size         (pred_rc_size),
      .pred_rc_size_tag     (pred_rc_size_tag),
      .pred_ec_group_valid  (pred_ec_group_valid),
      .pred_ec_group        (pred_ec_group),
      .pred_lbuf_wr_valid   (pred_lbuf_wr_valid),
      .pred_lbuf_wr_tag     (pred_lbuf_wr_tag),
      .pred_lbuf_wr_pix     (pred_lbuf_wr_pix),
      .pred_lbuf_wr_comp    (pred_lbuf_wr_comp)
  );

endmodule
