// Status unit with sticky interrupt bits and per-frame coding statistics.
module udc_stat
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ife_stat_framing,
    input  logic       [NumCores-1:0]       rbuf_stat_underflow,
    input  logic       [NumCores-1:0]       rc_stat_overflow,
    input  logic                            cfg_stat_done,
    input  logic                            cfg_stat_error,
    input  logic                            pkt_stat_frame_done,
    input  logic                            pkt_stat_frame_set,
    input  logic       [        31:0]       pkt_stat_frame_bytes,
    input  logic       [NumCores-1:0]       ec_stat_valid,
    input  udc_gstat_t [NumCores-1:0]       ec_stat_group,
    input  logic                            cfg_stat_irq_enable_we,
    input  logic       [         5:0]       cfg_stat_irq_enable_wdata,
    input  logic                            cfg_stat_irq_clear_we,
    input  logic       [         5:0]       cfg_stat_irq_clear_mask,
    output logic       [         5:0]       stat_cfg_irq_status,
    output logic       [         5:0]       stat_cfg_irq_enable,
    output logic       [        31:0]       stat_cfg_frame_count,
    output logic       [        31:0]       stat_cfg_frame_bytes,
    output logic       [        31:0]       stat_cfg_frame_bits,
    output logic       [        31:0]       stat_cfg_frame_stuff,
    output logic       [   NumQp-1:0][31:0] stat_cfg_qp_hist,
    output logic                            irq
);

  // CONSTANTS
  localparam int unsigned NumIrq = 6;
  localparam int unsigned IrqFraming = 0;
  localparam int unsigned IrqUnderflow = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqCfgError = 3;
  localparam int unsigned IrqFrameDone = 4;
  localparam int unsigned IrqCfgDone = 5;
  localparam int unsigned NumSets = 2;
  localparam int unsigned StatW = 32;
  localparam int unsigned HistW = 27;  // a frame has at most 89,651,880 groups
  localparam int unsigned BitsSumW = SizeW + $clog2(NumCores);
  localparam int unsigned StuffSumW = StuffW + $clog2(NumCores);
  localparam int unsigned QpCountW = $clog2(NumCores + 1);

  // BIN INCREMENT
  // The count is added with a ripple carry. The adder map would build a
  // Kogge-Stone tree for each of the 46 bins, and the ripple fits the period.
  function automatic logic [HistW-1:0] add_count(input logic [HistW-1:0] base,
                                                 input logic [QpCountW-1:0] count);
    logic [HistW-1:0] addend;
    logic [HistW-1:0] sum;
    logic             carry;

    addend = HistW'(count);
    carry  = 1'b0;
    for (int unsigned i = 0; i < HistW; i++) begin
      sum[i] = base[i] ^ addend[i] ^ carry;
      carry  = (base[i] & addend[i]) | (carry & (base[i] ^ addend[i]));
    end
    return sum;
  endfunction

  // EVENT REGISTERS
  logic       [NumCores-1:0] group_valid_q1;
  udc_gstat_t [NumCores-1:0] group_q1;
  logic                      frame_done_q1;
  logic                      frame_set_q1;
  logic       [   StatW-1:0] frame_bytes_q1;

  for (genvar core = 0; core < NumCores; core++) begin : gen_group_q1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_q1[core] <= 1'b0;
      end else if (ec_stat_valid[core] || group_valid_q1[core]) begin
        group_valid_q1[core] <= ec_stat_valid[core];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_q1[core] <= '0;
      end else if (ec_stat_valid[core]) begin
        group_q1[core] <= ec_stat_group[core];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_q1 <= 1'b0;
    end else if (pkt_stat_frame_done || frame_done_q1) begin
      frame_done_q1 <= pkt_stat_frame_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_set_q1   <= 1'b0;
      frame_bytes_q1 <= '0;
    end else if (pkt_stat_frame_done) begin
      frame_set_q1   <= pkt_stat_frame_set;
      frame_bytes_q1 <= pkt_stat_frame_bytes;
    end
  end

  // PER-SET SUMS
  // All four cores can report in one cycle, so each set gets an adder tree
  // and a count per QP bin.
  logic [NumSets-1:0][ BitsSumW-1:0]               bits_sum;
  logic [NumSets-1:0][StuffSumW-1:0]               stuff_sum;
  logic [NumSets-1:0][    NumQp-1:0][QpCountW-1:0] qp_count;
  logic [NumSets-1:0]                              set_event;
  logic                                            frame_done_q2;
  logic                                            frame_set_q2;
  logic [  StatW-1:0]                              frame_bytes_q2;

  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      logic [NumCores-1:0] hit;
      for (int unsigned core = 0; core < NumCores; core++) begin
        hit[core] = group_valid_q1[core] && (group_q1[core].set_id == 1'(set));
      end
      bits_sum[set]  = '0;
      stuff_sum[set] = '0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        bits_sum[set]  = bits_sum[set] + (hit[core] ? BitsSumW'(group_q1[core].bits) : '0);
        stuff_sum[set] = stuff_sum[set] + (hit[core] ? StuffSumW'(group_q1[core].stuff) : '0);
      end
      for (int unsigned qp = 0; qp < NumQp; qp++) begin
        qp_count[set][qp] = '0;
        for (int unsigned core = 0; core < NumCores; core++) begin
          qp_count[set][qp] = qp_count[set][qp] +
              QpCountW'(hit[core] && (group_q1[core].qp == QpW'(qp)));
        end
      end
      set_event[set] = |hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_q2 <= 1'b0;
    end else if (frame_done_q1 || frame_done_q2) begin
      frame_done_q2 <= frame_done_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_set_q2   <= 1'b0;
      frame_bytes_q2 <= '0;
    end else if (frame_done_q1) begin
      frame_set_q2   <= frame_set_q1;
      frame_bytes_q2 <= frame_bytes_q1;
    end
  end

  // ACCUMULATORS
  // Events of the cycle before a frame done are already in the accumulators
  // when it reaches stage 2, so the frame registers copy them unchanged.
  // Events in the cycle of the copy start the set's next frame.
  logic [NumSets-1:0][StatW-1:0]            acc_bits_q;
  logic [NumSets-1:0][StatW-1:0]            acc_stuff_q;
  logic [NumSets-1:0][NumQp-1:0][HistW-1:0] acc_hist_q;
  logic [NumSets-1:0]                       set_done;

  for (genvar set = 0; set < NumSets; set++) begin : gen_set
    logic [StatW-1:0] bits_base;
    logic [StatW-1:0] stuff_base;

    assign set_done[set] = frame_done_q2 && (frame_set_q2 == 1'(set));
    assign bits_base     = set_done[set] ? '0 : acc_bits_q[set];
    assign stuff_base    = set_done[set] ? '0 : acc_stuff_q[set];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_bits_q[set]  <= '0;
        acc_stuff_q[set] <= '0;
      end else if (set_done[set] || set_event[set]) begin
        acc_bits_q[set]  <= bits_base + StatW'(bits_sum[set]);
        acc_stuff_q[set] <= stuff_base + StatW'(stuff_sum[set]);
      end
    end

    for (genvar qp = 0; qp < NumQp; qp++) begin : gen_bin
      logic [HistW-1:0] hist_base;
      logic [HistW-1:0] hist_next;
      logic             hist_en;

      assign hist_base = set_done[set] ? '0 : acc_hist_q[set][qp];
      assign hist_next = add_count(hist_base, qp_count[set][qp]);
      assign hist_en   = set_done[set] || (qp_count[set][qp] != '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_hist_q[set][qp] <= '0;
        end else if (hist_en) begin
          acc_hist_q[set][qp] <= hist_next;
        end
      end
    end
  end

  // FRAME REGISTERS
  logic [StatW-1:0]            frame_count_q;
  logic [StatW-1:0]            frame_bytes_q;
  logic [StatW-1:0]            frame_bits_q;
  logic [StatW-1:0]            frame_stuff_q;
  logic [NumQp-1:0][HistW-1:0] qp_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
      frame_bytes_q <= '0;
      frame_bits_q  <= '0;
      frame_stuff_q <= '0;
      qp_hist_q     <= '0;
    end else if (frame_done_q2) begin
      frame_count_q <= frame_count_q + StatW'(1);
      frame_bytes_q <= frame_bytes_q2;
      frame_bits_q  <= acc_bits_q[frame_set_q2];
      frame_stuff_q <= acc_stuff_q[frame_set_q2];
      qp_hist_q     <= acc_hist_q[frame_set_q2];
    end
  end

  assign stat_cfg_frame_count = frame_count_q;
  assign stat_cfg_frame_bytes = frame_bytes_q;
  assign stat_cfg_frame_bits  = frame_bits_q;
  assign stat_cfg_frame_stuff = frame_stuff_q;

  always_comb begin
    for (int unsigned qp = 0; qp < NumQp; qp++) begin
      stat_cfg_qp_hist[qp] = StatW'(qp_hist_q[qp]);
    end
  end

  // STICKY BITS
  // FRAME_DONE is set with the frame registers, so a read after the
  // interrupt sees the new values. A new event wins over a clear.
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_status_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_enable_d;
  logic              irq_update;
  logic              irq_q;

  always_comb begin
    irq_event               = '0;
    irq_event[IrqFraming]   = ife_stat_framing;
    irq_event[IrqUnderflow] = |rbuf_stat_underflow;
    irq_event[IrqOverflow]  = |rc_stat_overflow;
    irq_event[IrqCfgError]  = cfg_stat_error;
    irq_event[IrqFrameDone] = frame_done_q2;
    irq_event[IrqCfgDone]   = cfg_stat_done;
  end

  assign irq_clear = cfg_stat_irq_clear_we ? cfg_stat_irq_clear_mask : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = cfg_stat_irq_enable_we ? cfg_stat_irq_enable_wdata : irq_enable_q;
  assign irq_update = cfg_stat_irq_clear_we || cfg_stat_irq_enable_we || (|irq_event);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else if (irq_update) begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign stat_cfg_irq_status = irq_status_q;
  assign stat_cfg_irq_enable = irq_enable_q;
  assign irq                 = irq_q;

endmodule
