// One slice core: line store, predictor, rate controller, entropy coder, mux and rate buffer.
module udc_slice_core
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic          [            1:0] cfg_sets_load,
    // group stream
    input  logic                            ife_core_group_valid,
    input  udc_sgroup_t                     ife_core_group,
    output logic                            core_ife_stop,
    // column byte stream
    output logic          [     OfferW-1:0] core_pkt_data,
    output logic          [OfferCountW-1:0] core_pkt_count,
    input  logic          [            3:0] pkt_core_take,
    // status events
    output logic                            core_stat_underflow,
    output logic                            core_stat_overflow,
    output logic                            core_stat_group_valid,
    output udc_gstat_t                      core_stat_group
);

  // PORT REGISTERS
  logic                ife_core_group_valid_q;
  udc_sgroup_t         ife_core_group_q;
  udc_cfg_sets_t       cfg_sets_q;
  logic          [1:0] cfg_sets_load_q;
  logic                rbuf_ife_stop;
  logic                rbuf_stat_underflow;
  logic                rc_stat_overflow;

  udc_core_port u_port (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_sets              (cfg_sets),
      .cfg_sets_load         (cfg_sets_load),
      .ife_core_group_valid  (ife_core_group_valid),
      .ife_core_group        (ife_core_group),
      .cfg_sets_q            (cfg_sets_q),
      .cfg_sets_load_q       (cfg_sets_load_q),
      .ife_core_group_valid_q(ife_core_group_valid_q),
      .ife_core_group_q      (ife_core_group_q),
      .rbuf_ife_stop         (rbuf_ife_stop),
      .rbuf_stat_underflow   (rbuf_stat_underflow),
      .rc_stat_overflow      (rc_stat_overflow),
      .core_ife_stop_q       (core_ife_stop),
      .core_stat_underflow_q (core_stat_underflow),
      .core_stat_overflow_q  (core_stat_overflow)
  );

  // LINE STORE AND PREDICTOR
  logic                                                          lbuf_pred_above_valid;
  udc_pixel_t    [  AboveWindow-1:0]                             lbuf_pred_above;
  logic                                                          pred_rc_qp_req_valid;
  udc_gtag_t                                                     pred_rc_qp_req_tag;
  logic                                                          pred_rc_qp_req_flat;
  logic                                                          rc_pred_qp_valid;
  logic          [          QpW-1:0]                             rc_pred_qp;
  logic                                                          pred_rc_size_valid;
  logic          [        SizeW-1:0]                             pred_rc_size;
  udc_gtag_t                                                     pred_rc_size_tag;
  logic                                                          pred_ec_group_valid;
  udc_cgroup_t                                                   pred_ec_group;
  logic                                                          pred_lbuf_wr_valid;
  udc_gtag_t                                                     pred_lbuf_wr_tag;
  udc_pixel_t    [     GroupPix-1:0]                             pred_lbuf_wr_pix;
  logic          [      NumComp-1:0]                             pred_lbuf_wr_comp;

  // RATE CONTROL AND CODING
  logic                                                          rc_ec_stuff_valid;
  logic          [       StuffW-1:0]                             rc_ec_stuff;
  logic          [NumSubstreams-1:0][         2:0]               ec_smux_count;
  logic          [NumSubstreams-1:0][         3:0][MuxWordW-1:0] ec_smux_words;
  logic          [NumSubstreams-1:0]                             ec_smux_word_last;
  logic                                                          ec_smux_len_valid;
  udc_glen_t                                                     ec_smux_len;
  logic          [              2:0]                             smux_rbuf_count;
  logic          [              3:0][MuxWordW-1:0]               smux_rbuf_words;
  logic                                                          smux_rbuf_slice_last;

  // INDEX COLOUR HISTORY
  logic                                                          ich_pred_cand_valid;
  udc_ich_cand_t                                                 ich_pred_cand;

  udc_lbuf u_lbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_sets             (cfg_sets_q),
      .cfg_sets_load        (cfg_sets_load_q),
      .ife_lbuf_group_valid (ife_core_group_valid_q),
      .ife_lbuf_group_tag   (ife_core_group_q.tag),
      .lbuf_pred_above_valid(lbuf_pred_above_valid),
      .lbuf_pred_above      (lbuf_pred_above),
      .pred_lbuf_wr_valid   (pred_lbuf_wr_valid),
      .pred_lbuf_wr_tag     (pred_lbuf_wr_tag),
      .pred_lbuf_wr_pix     (pred_lbuf_wr_pix),
      .pred_lbuf_wr_comp    (pred_lbuf_wr_comp)
  );

  // The history's set registers load on the configuration's per-set load strobe.
  udc_ich u_ich (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets_q),
      .cfg_sets_load       (cfg_sets_load_q),
      .ife_ich_group_valid (ife_core_group_valid_q),
      .ife_ich_group       (ife_core_group_q),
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
      .cfg_sets             (cfg_sets_q),
      .cfg_sets_load        (cfg_sets_load_q),
      .ife_pred_group_valid (ife_core_group_valid_q),
      .ife_pred_group       (ife_core_group_q),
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

  udc_rc u_rc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets_q),
      .cfg_sets_load       (cfg_sets_load_q),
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

  udc_ec u_ec (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_sets           (cfg_sets_q),
      .pred_ec_group_valid(pred_ec_group_valid),
      .pred_ec_group      (pred_ec_group),
      .rc_ec_stuff_valid  (rc_ec_stuff_valid),
      .rc_ec_stuff        (rc_ec_stuff),
      .ec_smux_count      (ec_smux_count),
      .ec_smux_words      (ec_smux_words),
      .ec_smux_word_last  (ec_smux_word_last),
      .ec_smux_len_valid  (ec_smux_len_valid),
      .ec_smux_len        (ec_smux_len),
      .ec_stat_valid      (core_stat_group_valid),
      .ec_stat_group      (core_stat_group)
  );

  // MUX AND RATE BUFFER
  udc_smux u_smux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets_q),
      .cfg_sets_load       (cfg_sets_load_q),
      .ec_smux_count       (ec_smux_count),
      .ec_smux_words       (ec_smux_words),
      .ec_smux_word_last   (ec_smux_word_last),
      .ec_smux_len_valid   (ec_smux_len_valid),
      .ec_smux_len         (ec_smux_len),
      .smux_rbuf_count     (smux_rbuf_count),
      .smux_rbuf_words     (smux_rbuf_words),
      .smux_rbuf_slice_last(smux_rbuf_slice_last)
  );

  udc_rbuf u_rbuf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets_q),
      .cfg_sets_load       (cfg_sets_load_q),
      .smux_rbuf_count     (smux_rbuf_count),
      .smux_rbuf_words     (smux_rbuf_words),
      .smux_rbuf_slice_last(smux_rbuf_slice_last),
      .pred_rbuf_slot_valid(pred_ec_group_valid),
      .pred_rbuf_slot_tag  (pred_ec_group.tag),
      .rbuf_pkt_data       (core_pkt_data),
      .rbuf_pkt_count      (core_pkt_count),
      .pkt_rbuf_take       (pkt_core_take),
      .rbuf_ife_stop       (rbuf_ife_stop),
      .rbuf_stat_underflow (rbuf_stat_underflow)
  );

endmodule
