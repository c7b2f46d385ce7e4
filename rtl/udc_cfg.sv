// Configuration unit: registers, derivation, ready set and the two active sets.
module udc_cfg
  import udc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // APB4
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic          [        11:0]       paddr,
    input  logic          [        31:0]       pwdata,
    input  logic          [         3:0]       pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [         2:0]       pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [        31:0]       prdata,
    output logic                               pready,
    output logic                               pslverr,
    // active sets
    output udc_cfg_sets_t                      cfg_sets,
    output logic          [         1:0]       cfg_sets_load,
    output logic                               cfg_ife_start_ok,
    output logic                               cfg_ife_start_drop,
    output logic                               cfg_ife_set_id,
    output logic          [LatencyW-1:0]       cfg_ife_start_latency,
    input  logic                               ife_cfg_start,
    output logic                               cfg_pkt_frame_valid,
    output logic                               cfg_pkt_frame_set,
    input  logic                               pkt_cfg_frame_done,
    input  logic                               pkt_cfg_frame_set,
    // status unit
    output logic                               cfg_stat_done,
    output logic                               cfg_stat_error,
    output logic                               cfg_stat_irq_enable_we,
    output logic          [         5:0]       cfg_stat_irq_enable_wdata,
    output logic                               cfg_stat_irq_clear_we,
    output logic          [         5:0]       cfg_stat_irq_clear_mask,
    input  logic          [         5:0]       stat_cfg_irq_status,
    input  logic          [         5:0]       stat_cfg_irq_enable,
    input  logic          [        31:0]       stat_cfg_frame_count,
    input  logic          [        31:0]       stat_cfg_frame_bytes,
    input  logic          [        31:0]       stat_cfg_frame_bits,
    input  logic          [        31:0]       stat_cfg_frame_stuff,
    input  logic          [   NumQp-1:0][31:0] stat_cfg_qp_hist
);

  udc_cfg_t             regs_snapshot;
  logic                 regs_commit;
  udc_cfg_t             derive_result;
  logic                 derive_done;
  udc_status_e          derive_code;
  udc_cfg_state_e       state_q;
  udc_status_e          code_q;
  logic                 ready_valid_q;
  udc_cfg_t             ready_q;
  udc_cfg_sets_t        sets_q;
  logic           [1:0] set_busy_q;
  logic                 next_set_q;
  logic                 frame_valid_q;
  logic                 frame_set_q;
  logic                 publish;
  logic                 publish_valid;

  // REGISTER FILE
  udc_cfg_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .pstrb                    (pstrb),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .regs_snapshot            (regs_snapshot),
      .regs_commit              (regs_commit),
      .top_regs_cfg_state       (state_q),
      .top_regs_code            (code_q),
      .top_regs_ready           (ready_valid_q),
      .top_regs_set_busy        (set_busy_q),
      .top_regs_publish         (publish),
      .derive_result            (derive_result),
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

  // DERIVATION ENGINE
  udc_cfg_derive u_derive (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_commit  (regs_commit),
      .regs_snapshot(regs_snapshot),
      .derive_result(derive_result),
      .derive_done  (derive_done),
      .derive_code  (derive_code)
  );

  // DERIVATION STATUS
  // A commit takes effect in the cycle after regs_commit. One whose
  // regs_commit falls in the cycle before derive_done restarts the engine, so
  // that derivation never ends. One whose regs_commit meets derive_done leaves
  // the ending derivation published and CFG_STATE busy with the new one.
  assign publish = derive_done;
  assign publish_valid = derive_done && (derive_code == StatusOk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CfgNone;
    end else if (regs_commit || publish) begin
      if (regs_commit) state_q <= CfgBusy;
      else state_q <= publish_valid ? CfgValid : CfgError;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= StatusOk;
    end else if (publish) begin
      code_q <= derive_code;
    end
  end

  // The events leave with the status update, so STATUS, IRQ_STATUS and irq
  // change in the same cycle.
  assign cfg_stat_done  = publish_valid;
  assign cfg_stat_error = publish && !publish_valid;

  // READY SET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_valid_q <= 1'b0;
      ready_q <= '0;
    end else if (publish_valid) begin
      ready_valid_q <= 1'b1;
      ready_q <= derive_result;
    end
  end

  // FRAME BINDING
  // Both sets free: alternate. One free: take it.
  logic start_ok;
  logic start_set;
  logic bind_frame;

  assign start_ok   = ready_valid_q && ready_q.enable && !(&set_busy_q);
  assign start_set  = set_busy_q[0] ? 1'b1 : (set_busy_q[1] ? 1'b0 : next_set_q);
  assign bind_frame = ife_cfg_start && start_ok;

  for (genvar s = 0; s < 2; s++) begin : g_set
    logic bind_here;
    logic free_here;

    assign bind_here = bind_frame && (start_set == 1'(s));
    assign free_here = pkt_cfg_frame_done && (pkt_cfg_frame_set == 1'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sets_q[s] <= '0;
      end else if (bind_here) begin
        sets_q[s] <= ready_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_busy_q[s] <= 1'b0;
      end else if (bind_here || free_here) begin
        set_busy_q[s] <= bind_here;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_set_q <= 1'b0;
    end else if (bind_frame) begin
      next_set_q <= !start_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q <= 1'b0;
      frame_set_q   <= 1'b0;
    end else if (bind_frame || frame_valid_q) begin
      frame_valid_q <= bind_frame;
      if (bind_frame) frame_set_q <= start_set;
    end
  end

  assign cfg_sets = sets_q;
  assign cfg_ife_start_ok = start_ok;
  assign cfg_ife_start_drop = !ready_valid_q || !ready_q.enable;
  assign cfg_ife_set_id = start_set;
  assign cfg_ife_start_latency = ready_q.latency;
  assign cfg_pkt_frame_valid = frame_valid_q;
  assign cfg_pkt_frame_set = frame_set_q;

  // SET LOAD STROBE
  // Bit s is high in the cycle after set s is written, when cfg_sets[s] already holds it.
  for (genvar s = 0; s < 2; s++) begin : g_load
    assign cfg_sets_load[s] = frame_valid_q && (frame_set_q == 1'(s));
  end

endmodule
