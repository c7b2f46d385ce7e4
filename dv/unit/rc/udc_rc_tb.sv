// Unit testbench top of the rate controller.
module udc_rc_tb
  import udc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  udc_cfg_sets_t              cfg_sets,
    input  logic                       pred_rc_qp_req_valid,
    input  udc_gtag_t                  pred_rc_qp_req_tag,
    input  logic                       pred_rc_qp_req_flat,
    output logic                       rc_pred_qp_valid,
    output logic          [   QpW-1:0] rc_pred_qp,
    input  logic                       pred_rc_size_valid,
    input  logic          [ SizeW-1:0] pred_rc_size,
    input  udc_gtag_t                  pred_rc_size_tag,
    output logic                       rc_ec_stuff_valid,
    output logic          [StuffW-1:0] rc_ec_stuff,
    output logic                       rc_stat_overflow,
    output logic          [      15:0] tb_cfg_bits,
    output logic          [      15:0] tb_tag_bits
);

  assign tb_cfg_bits = 16'($bits(udc_cfg_t));
  assign tb_tag_bits = 16'($bits(udc_gtag_t));

  // SET LOAD STROBE
  logic [1:0] cfg_sets_load;

  udc_unit_sets_load u_sets_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_sets     (cfg_sets),
      .cfg_sets_load(cfg_sets_load)
  );

  udc_rc u_rc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
      .pred_rc_qp_req_valid(pred_rc_qp_req_valid),
      .pred_rc_qp_req_tag  (pred_rc_qp_req_tag),
      .pred_rc_qp_req_flat (pred_rc_qp_req_flat),
      .rc_pred_qp_valid    (rc_pred_qp_valid),
      .rc_pred_qp          (rc_pred_qp),
      .pred_rc_size_valid  (pred_rc_size_valid),
      .pred_rc_size        (pred_rc_size),
      .pred_rc_size_tag    (pred_rc_size_tag),
      .rc_ec_stuff_valid   (rc_ec_stuff_valid),
      .rc_ec_stuff         (rc_ec_stuff),
      .rc_stat_overflow    (rc_stat_overflow)
  );

endmodule
