// Unit testbench top of the index colour history.
module udc_ich_tb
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
    output udc_ich_cand_t                   ich_pred_cand,
    output logic          [           15:0] tb_cfg_bits,
    output logic          [           15:0] tb_tag_bits,
    output logic          [           15:0] tb_cand_bits
);

  assign tb_cfg_bits  = 16'($bits(udc_cfg_t));
  assign tb_tag_bits  = 16'($bits(udc_gtag_t));
  assign tb_cand_bits = 16'($bits(udc_ich_cand_t));

  udc_ich u_ich (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
      .ife_ich_group_valid (ife_ich_group_valid),
      .ife_ich_group       (ife_ich_group),
      .lbuf_ich_above_valid(lbuf_ich_above_valid),
      .lbuf_ich_above      (lbuf_ich_above),
      .rc_ich_qp_valid     (rc_ich_qp_valid),
      .rc_ich_qp           (rc_ich_qp),
      .pred_ich_rec_valid  (pred_ich_rec_valid),
      .pred_ich_rec_tag    (pred_ich_rec_tag),
      .pred_ich_rec_pix    (pred_ich_rec_pix),
      .ich_pred_cand_valid (ich_pred_cand_valid),
      .ich_pred_cand       (ich_pred_cand)
  );

endmodule
