// Assertions on the status unit: sticky bits, interrupt and frame registers.
module udc_stat_chk
  import udc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ife_stat_framing,
    input logic       [NumCores-1:0]       rbuf_stat_underflow,
    input logic       [NumCores-1:0]       rc_stat_overflow,
    input logic                            cfg_stat_done,
    input logic                            cfg_stat_error,
    input logic                            pkt_stat_frame_done,
    input logic                            pkt_stat_frame_set,
    input logic       [        31:0]       pkt_stat_frame_bytes,
    input logic       [NumCores-1:0]       ec_stat_valid,
    input udc_gstat_t [NumCores-1:0]       ec_stat_group,
    input logic                            cfg_stat_irq_enable_we,
    input logic       [         5:0]       cfg_stat_irq_enable_wdata,
    input logic                            cfg_stat_irq_clear_we,
    input logic       [         5:0]       cfg_stat_irq_clear_mask,
    input logic       [         5:0]       stat_cfg_irq_status,
    input logic       [         5:0]       stat_cfg_irq_enable,
    input logic       [        31:0]       stat_cfg_frame_count,
    input logic       [        31:0]       stat_cfg_frame_bytes,
    input logic       [        31:0]       stat_cfg_frame_bits,
    input logic       [        31:0]       stat_cfg_frame_stuff,
    input logic       [   NumQp-1:0][31:0] stat_cfg_qp_hist,
    input logic                            irq,
    input logic       [         5:0]       irq_event,
    input logic                            frame_done_q2
);

  localparam int unsigned NumIrq = 6;
  localparam int unsigned IrqFraming = 0;
  localparam int unsigned IrqUnderflow = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqCfgError = 3;
  localparam int unsigned IrqFrameDone = 4;
  localparam int unsigned IrqCfgDone = 5;
  localparam int unsigned DoneDelay = 3;  // frame done to FRAME_DONE and frame registers

  // RESET SEEN
  // Flops start random, so no property is evaluated before the first reset. The initial
  // value serves simulation only, and nothing in the design relies on it.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  logic [NumIrq-1:0] port_event;

  always_comb begin
    port_event    = irq_event;
    port_event[IrqFraming] = ife_stat_framing;
    port_event[IrqUnderflow] = |rbuf_stat_underflow;
    port_event[IrqOverflow] = |rc_stat_overflow;
    port_event[IrqCfgError] = cfg_stat_error;
    port_event[IrqCfgDone] = cfg_stat_done;
  end

  // STICKY BITS
  logic [NumIrq-1:0] irq_clear;

  assign irq_clear = cfg_stat_irq_clear_we ? cfg_stat_irq_clear_mask : '0;

  for (genvar bit_index = 0; bit_index < NumIrq; bit_index++) begin : gen_bit
    event_sets_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        port_event[bit_index] |=> stat_cfg_irq_status[bit_index])
    else $error("IRQ_STATUS bit %0d not set after its event", bit_index);

    clear_only_by_w1c_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        stat_cfg_irq_status[bit_index] && !irq_clear[bit_index] |=> stat_cfg_irq_status[bit_index])
    else $error("IRQ_STATUS bit %0d cleared without a write of 1", bit_index);

    clear_takes_effect_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        irq_clear[bit_index] && !port_event[bit_index] |=> !stat_cfg_irq_status[bit_index])
    else $error("IRQ_STATUS bit %0d survived its clear", bit_index);

    set_only_by_event_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        !stat_cfg_irq_status[bit_index] && !port_event[bit_index]
        |=> !stat_cfg_irq_status[bit_index])
    else $error("IRQ_STATUS bit %0d set with no event", bit_index);
  end

  frame_done_event_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_stat_frame_done |-> ##(DoneDelay - 1) irq_event[IrqFrameDone])
  else $error("frame done did not reach FRAME_DONE");

  // INTERRUPT AND ENABLE
  irq_consistent_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      irq == |(stat_cfg_irq_status & stat_cfg_irq_enable))
  else $error("irq disagrees with IRQ_STATUS and IRQ_ENABLE");

  irq_low_in_reset_a :
  assert property (@(posedge clk) disable iff (!reset_seen_q) !rst_n |-> !irq)
  else $error("irq high in reset");

  enable_write_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      cfg_stat_irq_enable_we |=> stat_cfg_irq_enable == $past(
      cfg_stat_irq_enable_wdata
  ))
  else $error("IRQ_ENABLE did not take its write");

  enable_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      !cfg_stat_irq_enable_we |=> $stable(
      stat_cfg_irq_enable
  ))
  else $error("IRQ_ENABLE changed without a write");

  // FRAME REGISTERS
  frame_count_step_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      frame_done_q2 |=> stat_cfg_frame_count == $past(
      stat_cfg_frame_count
  ) + 32'd1)
  else $error("FRAME_COUNT did not step on a frame done");

  frame_registers_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !frame_done_q2 |=> $stable(
      {
        stat_cfg_frame_count,
        stat_cfg_frame_bytes,
        stat_cfg_frame_bits,
        stat_cfg_frame_stuff,
        stat_cfg_qp_hist
      }
  ))
  else $error("frame registers changed between frames");

  frame_bytes_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_stat_frame_done |-> ##DoneDelay stat_cfg_frame_bytes == $past(
      pkt_stat_frame_bytes, DoneDelay
  ))
  else $error("FRAME_BYTES is not the packetizer's count");

  // FRAME TOTALS
  // Groups, bits and stuffing are summed per set from the ports, and every
  // frame's totals must match the histogram and bit counts it leaves behind.
  // Events in the cycle of a frame done belong to the frame that ends.
  localparam int unsigned NumSets = 2;

  logic [NumSets-1:0][31:0] total_groups_q;
  logic [NumSets-1:0][31:0] total_bits_q;
  logic [NumSets-1:0][31:0] total_stuff_q;
  logic [NumSets-1:0][31:0] event_groups;
  logic [NumSets-1:0][31:0] event_bits;
  logic [NumSets-1:0][31:0] event_stuff;
  logic [NumSets-1:0][31:0] frame_groups;
  logic [NumSets-1:0][31:0] frame_bits;
  logic [NumSets-1:0][31:0] frame_stuff;
  logic [       31:0]       hist_sum;
  logic [       31:0]       done_groups;
  logic [       31:0]       done_bits;
  logic [       31:0]       done_stuff;

  always_comb begin
    event_groups = '0;
    event_bits   = '0;
    event_stuff  = '0;
    for (int core = 0; core < NumCores; core++) begin
      if (ec_stat_valid[core]) begin
        event_groups[ec_stat_group[core].set_id] += 32'd1;
        event_bits[ec_stat_group[core].set_id] += 32'(ec_stat_group[core].bits);
        event_stuff[ec_stat_group[core].set_id] += 32'(ec_stat_group[core].stuff);
      end
    end
    for (int set = 0; set < NumSets; set++) begin
      frame_groups[set] = total_groups_q[set] + event_groups[set];
      frame_bits[set]   = total_bits_q[set] + event_bits[set];
      frame_stuff[set]  = total_stuff_q[set] + event_stuff[set];
    end
    done_groups = frame_groups[pkt_stat_frame_set];
    done_bits   = frame_bits[pkt_stat_frame_set];
    done_stuff  = frame_stuff[pkt_stat_frame_set];
    hist_sum    = '0;
    for (int qp = 0; qp < NumQp; qp++) begin
      hist_sum += stat_cfg_qp_hist[qp];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_groups_q <= '0;
      total_bits_q   <= '0;
      total_stuff_q  <= '0;
    end else begin
      total_groups_q <= frame_groups;
      total_bits_q   <= frame_bits;
      total_stuff_q  <= frame_stuff;
      if (pkt_stat_frame_done) begin
        total_groups_q[pkt_stat_frame_set] <= '0;
        total_bits_q[pkt_stat_frame_set]   <= '0;
        total_stuff_q[pkt_stat_frame_set]  <= '0;
      end
    end
  end

  frame_groups_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_stat_frame_done |-> ##DoneDelay hist_sum == $past(
      done_groups, DoneDelay
  ))
  else $error("QP_HIST does not add up to the groups of the frame");

  frame_bits_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_stat_frame_done |-> ##DoneDelay stat_cfg_frame_bits == $past(
      done_bits, DoneDelay
  ))
  else $error("FRAME_BITS is not the sum of the frame's group sizes");

  frame_stuff_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_stat_frame_done |-> ##DoneDelay stat_cfg_frame_stuff == $past(
      done_stuff, DoneDelay
  ))
  else $error("FRAME_STUFF is not the sum of the frame's stuffing");

  // GROUP EVENTS
  for (genvar core = 0; core < NumCores; core++) begin : gen_core
    qp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_stat_valid[core] |-> ec_stat_group[core].qp <= QpW'(QpMaxLimit))
    else $error("core %0d: group QP out of range", core);
  end

  // COVERAGE
  clear_and_event_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      cfg_stat_irq_clear_we && |(cfg_stat_irq_clear_mask & port_event));

  four_groups_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) &ec_stat_valid);

endmodule

bind udc_stat udc_stat_chk u_stat_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ife_stat_framing         (ife_stat_framing),
    .rbuf_stat_underflow      (rbuf_stat_underflow),
    .rc_stat_overflow         (rc_stat_overflow),
    .cfg_stat_done            (cfg_stat_done),
    .cfg_stat_error           (cfg_stat_error),
    .pkt_stat_frame_done      (pkt_stat_frame_done),
    .pkt_stat_frame_set       (pkt_stat_frame_set),
    .pkt_stat_frame_bytes     (pkt_stat_frame_bytes),
    .ec_stat_valid            (ec_stat_valid),
    .ec_stat_group            (ec_stat_group),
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
    .irq                      (irq),
    .irq_event                (irq_event),
    .frame_done_q2            (frame_done_q2)
);
