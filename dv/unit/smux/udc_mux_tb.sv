// Unit testbench top of the substream multiplexer followed by the rate buffer, wired as in the slice core.
module udc_mux_tb
  import udc_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  udc_cfg_sets_t                                                 cfg_sets,
    input  logic          [NumSubstreams-1:0][         2:0]               ec_smux_count,
    input  logic          [NumSubstreams-1:0][         3:0][MuxWordW-1:0] ec_smux_words,
    input  logic          [NumSubstreams-1:0]                             ec_smux_word_last,
    input  logic                                                          ec_smux_len_valid,
    input  udc_glen_t                                                     ec_smux_len,
    input  logic                                                          pred_rbuf_slot_valid,
    input  udc_gtag_t                                                     pred_rbuf_slot_tag,
    input  logic          [              3:0]                             pkt_rbuf_take,
    output logic          [              2:0]                             smux_rbuf_count,
    output logic          [              3:0][MuxWordW-1:0]               smux_rbuf_words,
    output logic                                                          smux_rbuf_slice_last,
    output logic          [       OfferW-1:0]                             rbuf_pkt_data,
    output logic          [  OfferCountW-1:0]                             rbuf_pkt_count,
    output logic                                                          rbuf_ife_stop,
    output logic                                                          rbuf_stat_underflow,
    output logic          [             15:0]                             tb_cfg_bits,
    output logic          [             15:0]                             tb_tag_bits,
    output logic          [             15:0]                             tb_glen_bits
);

  assign tb_cfg_bits  = 16'($bits(udc_cfg_t));
  assign tb_tag_bits  = 16'($bits(udc_gtag_t));
  assign tb_glen_bits = 16'($bits(udc_glen_t));

  // SET LOAD STROBE
  logic [1:0] cfg_sets_load;

  udc_unit_sets_load u_sets_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_sets     (cfg_sets),
      .cfg_sets_load(cfg_sets_load)
  );

  udc_smux u_smux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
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
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
      .smux_rbuf_count     (smux_rbuf_count),
      .smux_rbuf_words     (smux_rbuf_words),
      .smux_rbuf_slice_last(smux_rbuf_slice_last),
      .pred_rbuf_slot_valid(pred_rbuf_slot_valid),
      .pred_rbuf_slot_tag  (pred_rbuf_slot_tag),
      .rbuf_pkt_data       (rbuf_pkt_data),
      .rbuf_pkt_count      (rbuf_pkt_count),
      .pkt_rbuf_take       (pkt_rbuf_take),
      .rbuf_ife_stop       (rbuf_ife_stop),
      .rbuf_stat_underflow (rbuf_stat_underflow)
  );

endmodule
