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

  udc_pixel_t [HistoryEntries-1:0] history_colour_q;
  logic       [HistoryEntries-1:0] history_valid_q;
  logic                            clear_history;
  logic                            apply_update;

  udc_ich_lookup u_lookup (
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
      .history_colour_q    (history_colour_q),
      .history_valid_q     (history_valid_q),
      .clear_history       (clear_history),
      .apply_update        (apply_update),
      .ich_pred_cand_valid (ich_pred_cand_valid),
      .ich_pred_cand       (ich_pred_cand)
  );

  udc_ich_store u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .pred_ich_rec_valid(pred_ich_rec_valid),
      .pred_ich_rec_tag  (pred_ich_rec_tag),
      .pred_ich_rec_pix  (pred_ich_rec_pix),
      .clear_history     (clear_history),
      .apply_update      (apply_update),
      .history_colour_q  (history_colour_q),
      .history_valid_q   (history_valid_q)
  );

endmodule
