// Unit testbench top of the block prediction decision.
module udc_bp_tb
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
    output udc_bp_dec_t                     bp_front_dec,
    output logic          [           15:0] tb_cfg_bits,
    output logic          [           15:0] tb_tag_bits,
    output logic          [           15:0] tb_dec_bits
);

  assign tb_cfg_bits = 16'($bits(udc_cfg_t));
  assign tb_tag_bits = 16'($bits(udc_gtag_t));
  assign tb_dec_bits = 16'($bits(udc_bp_dec_t));

  udc_pred_bp u_bp (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_sets           (cfg_sets),
      .ife_bp_group_valid (ife_bp_group_valid),
      .ife_bp_group       (ife_bp_group),
      .lbuf_bp_above_valid(lbuf_bp_above_valid),
      .lbuf_bp_above      (lbuf_bp_above),
      .rc_bp_qp_valid     (rc_bp_qp_valid),
      .rc_bp_qp           (rc_bp_qp),
      .bp_front_dec_valid (bp_front_dec_valid),
      .bp_front_dec       (bp_front_dec)
  );

endmodule
