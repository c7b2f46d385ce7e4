// Uyuni-DCE encoder top: registers, input front end, four slice cores, packetizer and status.
module udc_top
  import udc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // register bus
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [        11:0] paddr,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,
    // pixel input
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    input  logic [ InBeatW-1:0] s_axis_tdata,
    input  logic                s_axis_tuser,
    input  logic                s_axis_tlast,
    // compressed output
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [OutDataW-1:0] m_axis_tdata,
    output logic [OutBytes-1:0] m_axis_tkeep,
    output logic                m_axis_tlast,
    output logic                m_axis_tuser,
    // interrupt
    output logic                irq
);

  logic                                          rst_sync_n;
  logic                                          rst_ife_run;

  // CONFIGURATION
  udc_cfg_sets_t                                 cfg_sets;
  logic          [         1:0]                  cfg_sets_load;
  logic                                          cfg_ife_start_ok;
  logic                                          cfg_ife_start_drop;
  logic                                          cfg_ife_set_id;
  logic          [LatencyW-1:0]                  cfg_ife_start_latency;
  logic                                          ife_cfg_start;
  logic                                          cfg_pkt_frame_valid;
  logic                                          cfg_pkt_frame_set;
  logic                                          pkt_cfg_frame_done;
  logic                                          pkt_cfg_frame_set;

  // STATUS
  logic                                          cfg_stat_done;
  logic                                          cfg_stat_error;
  logic                                          cfg_stat_irq_enable_we;
  logic          [         5:0]                  cfg_stat_irq_enable_wdata;
  logic                                          cfg_stat_irq_clear_we;
  logic          [         5:0]                  cfg_stat_irq_clear_mask;
  logic          [         5:0]                  stat_cfg_irq_status;
  logic          [         5:0]                  stat_cfg_irq_enable;
  logic          [        31:0]                  stat_cfg_frame_count;
  logic          [        31:0]                  stat_cfg_frame_bytes;
  logic          [        31:0]                  stat_cfg_frame_bits;
  logic          [        31:0]                  stat_cfg_frame_stuff;
  logic          [   NumQp-1:0][           31:0] stat_cfg_qp_hist;
  logic                                          ife_stat_framing;
  logic                                          pkt_stat_frame_done;
  logic                                          pkt_stat_frame_set;
  logic          [        31:0]                  pkt_stat_frame_bytes;

  // CORES
  logic          [NumCores-1:0]                  ife_core_group_valid;
  udc_sgroup_t   [NumCores-1:0]                  ife_core_group;
  logic          [NumCores-1:0]                  core_ife_stop;
  logic          [NumCores-1:0][     OfferW-1:0] core_pkt_data;
  logic          [NumCores-1:0][OfferCountW-1:0] core_pkt_count;
  logic          [NumCores-1:0][            3:0] pkt_core_take;
  logic          [NumCores-1:0]                  core_stat_underflow;
  logic          [NumCores-1:0]                  core_stat_overflow;
  logic          [NumCores-1:0]                  core_stat_group_valid;
  udc_gstat_t    [NumCores-1:0]                  core_stat_group;

  udc_rst_sync u_rst_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (rst_sync_n),
      .rst_sync_run(rst_ife_run)
  );

  udc_cfg u_cfg (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .pstrb                    (pstrb),
      .pprot                    (pprot),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .cfg_sets                 (cfg_sets),
      .cfg_sets_load            (cfg_sets_load),
      .cfg_ife_start_ok         (cfg_ife_start_ok),
      .cfg_ife_start_drop       (cfg_ife_start_drop),
      .cfg_ife_set_id           (cfg_ife_set_id),
      .cfg_ife_start_latency    (cfg_ife_start_latency),
      .ife_cfg_start            (ife_cfg_start),
      .cfg_pkt_frame_valid      (cfg_pkt_frame_valid),
      .cfg_pkt_frame_set        (cfg_pkt_frame_set),
      .pkt_cfg_frame_done       (pkt_cfg_frame_done),
      .pkt_cfg_frame_set        (pkt_cfg_frame_set),
      .cfg_stat_done            (cfg_stat_done),
      .cfg_stat_error           (cfg_stat_error),
      .cfg_stat_irq_enable_we   (cfg_stat_irq_enable_we),
      .cfg_stat_irq_enable_wdata(cfg_stat_irq_enable_wdata),
      .cfg_stat_irq_clear_we    (cfg_stat_irq_clear_we),
      .cfg_stat_irq_clear_mask  (cfg_stat_irq_clear_mask),
      .stat_cfg_irq_status      (stat_cfg_irq_status),
      .stat_cfg_irq_enable      (stat_cfg_irq_enable),
      .stat_cfg_frame_count     (stat_cfg_frame_count),
      .stat_cfg_frame_bytes     (stat_cfg_frame_bytes),
      .stat_cfg_frame_bits      (stat_cfg_frame_bits),
      .stat_cfg_frame_stuff     (stat_cfg_frame_stuff),
      .stat_cfg_qp_hist         (stat_cfg_qp_hist)
  );

  udc_ife u_ife (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .rst_ife_run          (rst_ife_run),
      .cfg_sets             (cfg_sets),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tuser         (s_axis_tuser),
      .s_axis_tlast         (s_axis_tlast),
      .cfg_ife_start_ok     (cfg_ife_start_ok),
      .cfg_ife_start_drop   (cfg_ife_start_drop),
      .cfg_ife_set_id       (cfg_ife_set_id),
      .cfg_ife_start_latency(cfg_ife_start_latency),
      .ife_cfg_start        (ife_cfg_start),
      .ife_core_group_valid (ife_core_group_valid),
      .ife_core_group       (ife_core_group),
      .rbuf_ife_stop        (core_ife_stop),
      .ife_stat_framing     (ife_stat_framing)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    udc_slice_core u_core (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .cfg_sets             (cfg_sets),
        .cfg_sets_load        (cfg_sets_load),
        .ife_core_group_valid (ife_core_group_valid[c]),
        .ife_core_group       (ife_core_group[c]),
        .core_ife_stop        (core_ife_stop[c]),
        .core_pkt_data        (core_pkt_data[c]),
        .core_pkt_count       (core_pkt_count[c]),
        .pkt_core_take        (pkt_core_take[c]),
        .core_stat_underflow  (core_stat_underflow[c]),
        .core_stat_overflow   (core_stat_overflow[c]),
        .core_stat_group_valid(core_stat_group_valid[c]),
        .core_stat_group      (core_stat_group[c])
    );
  end

  udc_pkt u_pkt (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_sets            (cfg_sets),
      .cfg_pkt_frame_valid (cfg_pkt_frame_valid),
      .cfg_pkt_frame_set   (cfg_pkt_frame_set),
      .pkt_cfg_frame_done  (pkt_cfg_frame_done),
      .pkt_cfg_frame_set   (pkt_cfg_frame_set),
      .rbuf_pkt_data       (core_pkt_data),
      .rbuf_pkt_count      (core_pkt_count),
      .pkt_rbuf_take       (pkt_core_take),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tkeep        (m_axis_tkeep),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tuser        (m_axis_tuser),
      .pkt_stat_frame_done (pkt_stat_frame_done),
      .pkt_stat_frame_set  (pkt_stat_frame_set),
      .pkt_stat_frame_bytes(pkt_stat_frame_bytes)
  );

  udc_stat u_stat (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ife_stat_framing         (ife_stat_framing),
      .rbuf_stat_underflow      (core_stat_underflow),
      .rc_stat_overflow         (core_stat_overflow),
      .cfg_stat_done            (cfg_stat_done),
      .cfg_stat_error           (cfg_stat_error),
      .pkt_stat_frame_done      (pkt_stat_frame_done),
      .pkt_stat_frame_set       (pkt_stat_frame_set),
      .pkt_stat_frame_bytes     (pkt_stat_frame_bytes),
      .ec_stat_valid            (core_stat_group_valid),
      .ec_stat_group            (core_stat_group),
      .cfg_stat_irq_enable_we   (cfg_stat_irq_enable_we),
      .cfg_stat_irq_enable_wdata(cfg_stat_irq_enable_wdata),
      .cfg_stat_irq_clear_we    (cfg_stat_irq_clear_we),
      .cfg_stat_irq_clear_mask  (cfg_stat_irq_clear_mask),
      .stat_cfg_irq_status      (stat_cfg_irq_status),
      .stat_cfg_irq_enable      (stat_cfg_irq_enable),
      .stat_cfg_frame_count     (stat_cfg_frame_count),
      .stat_cfg_frame_bytes     (stat_cfg_frame_bytes),
      .stat_cfg_frame_bits      (stat_cfg_frame_bits),
      .stat_cfg_frame_stuff     (stat_cfg_frame_stuff),
      .stat_cfg_qp_hist         (stat_cfg_qp_hist),
      .irq                      (irq)
  );

endmodule
