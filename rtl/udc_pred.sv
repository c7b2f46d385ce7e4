// Predictor and quantizer of one slice core.
module udc_pred
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic          [            1:0] cfg_sets_load,
    input  logic                            ife_pred_group_valid,
    input  udc_sgroup_t                     ife_pred_group,
    input  logic                            lbuf_pred_above_valid,
    input  udc_pixel_t    [AboveWindow-1:0] lbuf_pred_above,
    output logic                            pred_rc_qp_req_valid,
    output udc_gtag_t                       pred_rc_qp_req_tag,
    output logic                            pred_rc_qp_req_flat,
    input  logic                            rc_pred_qp_valid,
    input  logic          [        QpW-1:0] rc_pred_qp,
    input  logic                            ich_pred_cand_valid,
    input  udc_ich_cand_t                   ich_pred_cand,
    output logic                            pred_rc_size_valid,
    output logic          [      SizeW-1:0] pred_rc_size,
    output udc_gtag_t                       pred_rc_size_tag,
    output logic                            pred_ec_group_valid,
    output udc_cgroup_t                     pred_ec_group,
    output logic                            pred_lbuf_wr_valid,
    output udc_gtag_t                       pred_lbuf_wr_tag,
    output udc_pixel_t    [   GroupPix-1:0] pred_lbuf_wr_pix,
    output logic          [    NumComp-1:0] pred_lbuf_wr_comp
);

  localparam int unsigned TermW = SampleW + 2;
  localparam int unsigned ShiftHotW = 13;
  localparam int unsigned WidthMax = 12;
  localparam int unsigned LeftSelW = BpMaxVector + 1;

  // LOOP ENTRY
  logic                                                  front_loop_valid;
  udc_gtag_t                                             front_loop_tag;
  logic                                                  front_loop_flat;
  logic        [      QpW-1:0]                           front_loop_qp;
  logic        [  NumComp-1:0]                           front_loop_unit_present;
  logic                                                  front_loop_subsampled;
  logic                                                  front_loop_bp_use;
  logic        [BpVectorW-1:0]                           front_loop_bp_code;
  logic        [ GroupPix-1:0][ LeftSelW-1:0]            front_loop_left_sel;
  logic        [  NumComp-1:0]                           front_loop_left_first;
  logic        [  NumComp-1:0]                           front_loop_left_only;
  udc_pixel_t                                            front_loop_left_start;
  logic        [ GroupPix-1:0][  NumComp-1:0][TermW-1:0] front_loop_term_left;
  logic        [ GroupPix-1:0][  NumComp-1:0][TermW-1:0] front_loop_term_above;
  logic        [ GroupPix-1:0][  NumComp-1:0][TermW-1:0] front_loop_term_grad;
  udc_pixel_t  [ GroupPix-1:0]                           front_loop_above;
  udc_pixel_t  [ GroupPix-1:0]                           front_loop_corner;
  logic        [ GroupPix-1:0][  NumComp-1:0]            front_loop_corner_gt;
  logic        [ GroupPix-1:0][  NumComp-1:0]            front_loop_corner_lt;
  udc_pixel_t  [ GroupPix-1:0]                           front_loop_mid_rec;
  udc_pixel_t  [ GroupPix-1:0]                           front_loop_mid_value;
  logic        [  NumComp-1:0][   ShiftW-1:0]            front_loop_shift;
  logic        [  NumComp-1:0][ShiftHotW-1:0]            front_loop_shift_hot;
  logic        [  NumComp-1:0][   WidthW-1:0]            front_loop_mid_width;
  logic        [  NumComp-1:0][ WidthMax-1:0]            front_loop_mid_therm;
  udc_pixel_t                                            front_loop_sample_max;
  logic        [    SizeW-1:0]                           front_loop_mid_size;

  // BLOCK PREDICTION DECISION
  logic                                                  bp_front_dec_valid;
  udc_bp_dec_t                                           bp_front_dec;

  udc_pred_bp u_bp (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_sets           (cfg_sets),
      .ife_bp_group_valid (ife_pred_group_valid),
      .ife_bp_group       (ife_pred_group),
      .lbuf_bp_above_valid(lbuf_pred_above_valid),
      .lbuf_bp_above      (lbuf_pred_above),
      .rc_bp_qp_valid     (rc_pred_qp_valid),
      .rc_bp_qp           (rc_pred_qp),
      .bp_front_dec_valid (bp_front_dec_valid),
      .bp_front_dec       (bp_front_dec)
  );

  // FRONT END
  udc_pred_front u_front (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_sets               (cfg_sets),
      .cfg_sets_load          (cfg_sets_load),
      .ife_pred_group_valid   (ife_pred_group_valid),
      .ife_pred_group         (ife_pred_group),
      .lbuf_pred_above_valid  (lbuf_pred_above_valid),
      .lbuf_pred_above        (lbuf_pred_above),
      .pred_rc_qp_req_valid   (pred_rc_qp_req_valid),
      .pred_rc_qp_req_tag     (pred_rc_qp_req_tag),
      .pred_rc_qp_req_flat    (pred_rc_qp_req_flat),
      .rc_pred_qp_valid       (rc_pred_qp_valid),
      .rc_pred_qp             (rc_pred_qp),
      .bp_front_dec_valid     (bp_front_dec_valid),
      .bp_front_dec           (bp_front_dec),
      .front_loop_valid       (front_loop_valid),
      .front_loop_tag         (front_loop_tag),
      .front_loop_flat        (front_loop_flat),
      .front_loop_qp          (front_loop_qp),
      .front_loop_unit_present(front_loop_unit_present),
      .front_loop_subsampled  (front_loop_subsampled),
      .front_loop_bp_use      (front_loop_bp_use),
      .front_loop_bp_code     (front_loop_bp_code),
      .front_loop_left_sel    (front_loop_left_sel),
      .front_loop_left_first  (front_loop_left_first),
      .front_loop_left_only   (front_loop_left_only),
      .front_loop_left_start  (front_loop_left_start),
      .front_loop_term_left   (front_loop_term_left),
      .front_loop_term_above  (front_loop_term_above),
      .front_loop_term_grad   (front_loop_term_grad),
      .front_loop_above       (front_loop_above),
      .front_loop_corner      (front_loop_corner),
      .front_loop_corner_gt   (front_loop_corner_gt),
      .front_loop_corner_lt   (front_loop_corner_lt),
      .front_loop_mid_rec     (front_loop_mid_rec),
      .front_loop_mid_value   (front_loop_mid_value),
      .front_loop_shift       (front_loop_shift),
      .front_loop_shift_hot   (front_loop_shift_hot),
      .front_loop_mid_width   (front_loop_mid_width),
      .front_loop_mid_therm   (front_loop_mid_therm),
      .front_loop_sample_max  (front_loop_sample_max),
      .front_loop_mid_size    (front_loop_mid_size)
  );

  // RECONSTRUCTION LOOP
  // The history candidate arrives in the cycle of the group's loop entry.
  udc_pred_loop u_loop (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_loop_valid       (front_loop_valid),
      .front_loop_tag         (front_loop_tag),
      .front_loop_flat        (front_loop_flat),
      .front_loop_qp          (front_loop_qp),
      .rc_loop_qp_valid       (rc_pred_qp_valid),
      .rc_loop_qp             (rc_pred_qp),
      .front_loop_unit_present(front_loop_unit_present),
      .front_loop_subsampled  (front_loop_subsampled),
      .front_loop_bp_use      (front_loop_bp_use),
      .front_loop_bp_code     (front_loop_bp_code),
      .front_loop_ich_valid   (ich_pred_cand_valid),
      .front_loop_ich_hit     (ich_pred_cand.hit),
      .front_loop_ich_index   (ich_pred_cand.index),
      .front_loop_ich_colour  (ich_pred_cand.colour),
      .front_loop_left_sel    (front_loop_left_sel),
      .front_loop_left_first  (front_loop_left_first),
      .front_loop_left_only   (front_loop_left_only),
      .front_loop_left_start  (front_loop_left_start),
      .front_loop_term_left   (front_loop_term_left),
      .front_loop_term_above  (front_loop_term_above),
      .front_loop_term_grad   (front_loop_term_grad),
      .front_loop_above       (front_loop_above),
      .front_loop_corner      (front_loop_corner),
      .front_loop_corner_gt   (front_loop_corner_gt),
      .front_loop_corner_lt   (front_loop_corner_lt),
      .front_loop_mid_rec     (front_loop_mid_rec),
      .front_loop_mid_value   (front_loop_mid_value),
      .front_loop_shift       (front_loop_shift),
      .front_loop_shift_hot   (front_loop_shift_hot),
      .front_loop_mid_width   (front_loop_mid_width),
      .front_loop_mid_therm   (front_loop_mid_therm),
      .front_loop_sample_max  (front_loop_sample_max),
      .front_loop_mid_size    (front_loop_mid_size),
      .pred_rc_size_valid     (pred_rc_size_valid),
      .pred_rc_size           (pred_rc_size),
      .pred_rc_size_tag       (pred_rc_size_tag),
      .pred_ec_group_valid    (pred_ec_group_valid),
      .pred_ec_group          (pred_ec_group),
      .pred_lbuf_wr_valid     (pred_lbuf_wr_valid),
      .pred_lbuf_wr_tag       (pred_lbuf_wr_tag),
      .pred_lbuf_wr_pix       (pred_lbuf_wr_pix),
      .pred_lbuf_wr_comp      (pred_lbuf_wr_comp)
  );

endmodule
