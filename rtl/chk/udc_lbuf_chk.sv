// Bound checker of udc_lbuf: window pick and timing, write-back deadline and components.
module udc_lbuf_chk
  import udc_pkg::*;
#(
    localparam int unsigned PositionSets = 2,
    localparam int unsigned WindowPix = 12,
    localparam int unsigned QueueCountW = 3
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input udc_cfg_sets_t                                                    cfg_sets,
    input logic                                                             ife_lbuf_group_valid,
    // verilator lint_off UNUSEDSIGNAL
    input udc_gtag_t                                                        ife_lbuf_group_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                             window_valid_q1,
    input logic          [PositionSets-1:0][AboveWindow-1:0][WindowPix-1:0] window_pick_d2,
    input logic          [PositionSets-1:0][QueueCountW-1:0]                group_pop_q1,
    input logic                                                             lbuf_pred_above_valid,
    input logic                                                             pred_lbuf_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    input udc_gtag_t                                                        pred_lbuf_wr_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [     NumComp-1:0]                                 pred_lbuf_wr_comp
);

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

  // Only some fields of the configuration are checked here.
  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t               write_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic     [NumComp-1:0] write_comp;
  logic     [   PosW+1:0] write_end;
  logic     [   PosW+1:0] write_width;

  assign write_cfg = cfg_sets[pred_lbuf_wr_tag.set_id];

  // Components a group codes: Cb unit u in group 2u, Cr unit u in group min(2u + 1, G - 1),
  // on the lines that carry them.
  always_comb begin
    write_comp = '1;
    write_end = (PosW + 2)'(pred_lbuf_wr_tag.group) * (PosW + 2)'(GroupPix) +
        (PosW + 2)'(pred_lbuf_wr_tag.last_pix);
    write_width = (PosW + 2)'(write_cfg.slice_width);
    if (write_cfg.chroma != Chroma444) begin
      write_comp[1] = pred_lbuf_wr_tag.chroma_lines[0] && !pred_lbuf_wr_tag.group[0];
      write_comp[2] = pred_lbuf_wr_tag.chroma_lines[1] &&
          (pred_lbuf_wr_tag.group[0] || pred_lbuf_wr_tag.line_last);
    end
  end

  // WINDOW PICK
  // The pick and pop are recomputed here from the clamped window positions and the set in
  // cfg_sets, which the line store itself reads only through its set registers.
  localparam int unsigned WordPix = 4;

  logic     [PositionSets-1:0][AboveWindow-1:0][WindowPix-1:0] ref_pick_d;
  logic     [PositionSets-1:0][AboveWindow-1:0][WindowPix-1:0] ref_pick_q1;
  logic     [PositionSets-1:0][QueueCountW-1:0]                ref_pop_d;
  logic     [PositionSets-1:0][QueueCountW-1:0]                ref_pop_q1;
  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t                                                    group_cfg;
  // verilator lint_on UNUSEDSIGNAL

  assign group_cfg = cfg_sets[ife_lbuf_group_tag.set_id];

  always_comb begin
    for (int set = 0; set < PositionSets; set++) begin
      logic subsampled;
      int   width;
      int   pos;
      int   low;
      int   line_last;
      int   first_line;
      subsampled = (set != 0) && (group_cfg.chroma != Chroma444);
      width = subsampled ? int'(group_cfg.slice_width) >> 1 : int'(group_cfg.slice_width);
      pos = subsampled ? (int'(ife_lbuf_group_tag.group) >> 1) * 3 :
          int'(ife_lbuf_group_tag.group) * 3;
      low = (pos < 2) ? 0 : (pos - 2) >> 2;
      line_last = subsampled ? int'(width - pos <= 3) : int'(ife_lbuf_group_tag.line_last);
      first_line = int'(ife_lbuf_group_tag.first_line || (subsampled &&
          (group_cfg.chroma == Chroma420) && (ife_lbuf_group_tag.line == LineW'(1))));
      for (int o = 0; o < AboveWindow; o++) begin
        int at;
        at = pos + o - 2;
        if (at < 0) at = 0;
        if (at > width - 1) at = width - 1;
        ref_pick_d[set][o] = WindowPix'(1) << (((at >> 2) - low) * WordPix + (at & 3));
      end
      if (first_line != 0) begin
        ref_pop_d[set] = '0;
      end else if (line_last != 0) begin
        ref_pop_d[set] = QueueCountW'(((width + 3) >> 2) - low);
      end else begin
        ref_pop_d[set] = QueueCountW'(((pos + 1) >> 2) - low);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ife_lbuf_group_valid) begin
      ref_pick_q1 <= ref_pick_d;
      ref_pop_q1  <= ref_pop_d;
    end
  end

  window_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    window_valid_q1 |-> window_pick_d2 == ref_pick_q1)
  else $error("line-above window positions differ from the clamped window");

  window_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    window_valid_q1 |-> group_pop_q1 == ref_pop_q1)
  else $error("line-above queue pop differs from the words the line still needs");

  // WINDOW TIMING
  window_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ife_lbuf_group_valid |-> ##LbufLatency lbuf_pred_above_valid)
  else $error("line-above window not two cycles after the group");

  window_only_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    lbuf_pred_above_valid |-> $past(
      ife_lbuf_group_valid, LbufLatency
  ))
  else $error("line-above window without a group");

  // WRITER
  write_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid |-> pred_lbuf_wr_comp == write_comp)
  else $error("write-back components differ from the units the group codes");

  write_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid |-> write_end < write_width)
  else $error("write beyond the slice width");

  // WRITE-BACK DEADLINE
  // Groups in flight are queued with their arrival cycle and slice width, and every write-back
  // must be the oldest of them. It comes at the loop exit, and no later than L - 8 cycles
  // after the issue, which is CoreInLatency before the group reaches the line store.
  localparam int unsigned WriteBackLatency = PredEntryLatency + PredLoopCycles;
  localparam int unsigned WriteBackMargin = 8;
  localparam int unsigned PendingDepth = 8;
  localparam int unsigned PendingW = $clog2(PendingDepth);
  localparam int unsigned CycleW = 32;

  typedef struct packed {
    udc_gtag_t              tag;
    logic [CycleW-1:0]      arrival;
    logic [SliceWidthW-1:0] width;
  } pending_t;

  pending_t [PendingDepth-1:0] pending_q;
  logic     [    PendingW-1:0] pending_head_q;
  logic     [    PendingW-1:0] pending_tail_q;
  logic     [      PendingW:0] pending_count_q;
  logic     [      CycleW-1:0] cycle_q;
  logic                        pending_pop;
  pending_t                    head;
  logic     [      CycleW-1:0] head_age;
  logic     [      CycleW-1:0] head_deadline;  // cycles after arrival

  assign pending_pop = pred_lbuf_wr_valid && (pending_count_q != '0);
  assign head = pending_q[pending_head_q];
  assign head_age = cycle_q - head.arrival;
  assign head_deadline = CycleW'(head.width) - CycleW'(WriteBackMargin + CoreInLatency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q         <= '0;
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else begin
      cycle_q <= cycle_q + CycleW'(1);
      if (ife_lbuf_group_valid) begin
        pending_tail_q <= pending_tail_q + PendingW'(1);
      end
      if (pending_pop) begin
        pending_head_q <= pending_head_q + PendingW'(1);
      end
      if (ife_lbuf_group_valid || pending_pop) begin
        pending_count_q <= pending_count_q + (PendingW + 1)'(ife_lbuf_group_valid) -
            (PendingW + 1)'(pending_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ife_lbuf_group_valid) begin
      pending_q[pending_tail_q].tag     <= ife_lbuf_group_tag;
      pending_q[pending_tail_q].arrival <= cycle_q;
      pending_q[pending_tail_q].width   <= group_cfg.slice_width;
    end
  end

  pending_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pending_count_q <= (PendingW + 1)'(PendingDepth))
  else $error("more groups in flight to the write-back than the loop holds");

  write_back_order_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid |-> pending_count_q != '0 && pred_lbuf_wr_tag == head.tag)
  else $error("write-back is not of the oldest group in flight");

  write_back_exit_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid |-> head_age == CycleW'(WriteBackLatency))
  else
    $error(
        "write-back %0d cycles after its group, the loop exit is %0d", head_age, WriteBackLatency
    );

  write_back_deadline_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pending_count_q != '0 |-> head_age + CycleW'(!pred_lbuf_wr_valid) <= head_deadline)
  else
    $error(
        "no write-back of line %0d group %0d by its deadline, L - 8 cycles after issue",
        head.tag.line,
        head.tag.group
    );

  // COVERAGE
  write_back_at_deadline_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pending_pop && head_age == head_deadline);

  chroma_write_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid && write_comp == 3'b101);

endmodule

bind udc_lbuf udc_lbuf_chk u_lbuf_chk (.*);
