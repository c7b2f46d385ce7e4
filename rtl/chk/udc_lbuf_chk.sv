// Bound checker of udc_lbuf: window timing and the components a group writes.
module udc_lbuf_chk
  import udc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input udc_cfg_sets_t               cfg_sets,
    input logic                        ife_lbuf_group_valid,
    input logic                        lbuf_pred_above_valid,
    input logic                        pred_lbuf_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    input udc_gtag_t                   pred_lbuf_wr_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [NumComp-1:0] pred_lbuf_wr_comp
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

  // COVERAGE
  chroma_write_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    pred_lbuf_wr_valid && write_comp == 3'b101);

endmodule

bind udc_lbuf udc_lbuf_chk u_lbuf_chk (.*);
