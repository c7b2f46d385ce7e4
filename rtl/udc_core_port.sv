// Port registers of one slice core.
module udc_core_port
  import udc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  udc_cfg_sets_t       cfg_sets,
    input  logic          [1:0] cfg_sets_load,
    input  logic                ife_core_group_valid,
    input  udc_sgroup_t         ife_core_group,
    output udc_cfg_sets_t       cfg_sets_q,
    output logic          [1:0] cfg_sets_load_q,
    output logic                ife_core_group_valid_q,
    output udc_sgroup_t         ife_core_group_q,
    input  logic                rbuf_ife_stop,
    input  logic                rbuf_stat_underflow,
    input  logic                rc_stat_overflow,
    output logic                core_ife_stop_q,
    output logic                core_stat_underflow_q,
    output logic                core_stat_overflow_q
);

  // INPUT REGISTERS
  // Every unit reads the group and the sets from these flops, so no path runs from the front
  // end or the configuration unit into a unit's logic. A set copy loads on its strobe, and the
  // strobe is delayed with it, so the units still load their own copies in the first cycle the
  // new set shows here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ife_core_group_valid_q <= 1'b0;
    end else if (ife_core_group_valid || ife_core_group_valid_q) begin
      ife_core_group_valid_q <= ife_core_group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_core_group_valid) begin
      ife_core_group_q <= ife_core_group;
    end
  end

  for (genvar set = 0; set < 2; set++) begin : g_set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_sets_q[set] <= '0;
      end else if (cfg_sets_load[set]) begin
        cfg_sets_q[set] <= cfg_sets[set];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sets_load_q <= '0;
    end else if ((cfg_sets_load != '0) || (cfg_sets_load_q != '0)) begin
      cfg_sets_load_q <= cfg_sets_load;
    end
  end

  // OUTPUT REGISTERS
  // The stop and the two sticky events already leave the rate buffer and the rate controller
  // from flops. They are registered once more here because they reach adders and OR trees at
  // the front end and the status unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ife_stop_q <= 1'b0;
    end else if (rbuf_ife_stop || core_ife_stop_q) begin
      core_ife_stop_q <= rbuf_ife_stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_stat_underflow_q <= 1'b0;
    end else if (rbuf_stat_underflow || core_stat_underflow_q) begin
      core_stat_underflow_q <= rbuf_stat_underflow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_stat_overflow_q <= 1'b0;
    end else if (rc_stat_overflow || core_stat_overflow_q) begin
      core_stat_overflow_q <= rc_stat_overflow;
    end
  end

endmodule
