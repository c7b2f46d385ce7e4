// Bound checker of one line store lane: queue bounds and line RAM read and write order.
module udc_lbuf_lane_chk
  import udc_pkg::*;
#(
    localparam int unsigned WordPix = 4,
    localparam int unsigned Words = MaxSliceWidth / WordPix,
    localparam int unsigned WordAddrW = $clog2(Words),
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned WindowWords = 3,
    localparam int unsigned WindowPix = WindowWords * WordPix,
    localparam int unsigned LineSeqW = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  group_valid,
    input logic                                  group_first_line,
    input logic                                  wr_valid,
    input logic                                  wr_first_line,
    input logic                                  wr_line_first,
    input logic                                  spill_q1,
    input logic                                  spill_q2,
    input logic                                  window_valid_q1,
    input logic [AboveWindow-1:0][WindowPix-1:0] window_pick_d2,
    input logic [QueueCountW-1:0]                queue_count_q,
    input logic [QueueCountW-1:0]                queue_pop,
    input logic                                  queue_push,
    input logic                                  slice_start,
    input logic [   LineSeqW-1:0]                reader_line_q,
    input logic [  WordAddrW-1:0]                reader_word_q,
    input logic [   LineSeqW-1:0]                reader_lag_d,
    input logic                                  fetch_forward_d,
    input logic                                  fetch_ram_d,
    input logic                                  fetch_partial_d,
    input logic                                  wb_valid_q,
    input logic [  WordAddrW-1:0]                wb_word_q,
    input logic [   LineSeqW-1:0]                wb_line_q
);

  localparam int unsigned MaxPop = 2;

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

  // QUEUE
  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    queue_count_q <= QueueCountW'(QueueDepth))
  else $error("line-above queue over its depth");

  queue_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    queue_pop <= queue_count_q && queue_pop <= QueueCountW'(MaxPop))
  else $error("line-above queue popped below empty");

  queue_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    queue_push && !slice_start |-> queue_count_q - queue_pop < QueueCountW'(QueueDepth))
  else $error("line-above queue pushed when full");

  // Off a first line the words of the window are present when it is formed. Entries grow
  // with the window position, so the last one decides.
  logic first_line_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_line_q1 <= 1'b0;
    end else if (group_valid) begin
      first_line_q1 <= group_first_line;
    end
  end

  window_words_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    window_valid_q1 && !first_line_q1 |-> window_pick_d2[AboveWindow-1] != '0 &&
    (window_pick_d2[AboveWindow-1] >> (int'(queue_count_q) * WordPix)) == '0)
  else $error("line-above word not yet fetched when the window is formed");

  // READER
  reader_lag_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    reader_lag_d != LineSeqW'(2))
  else $error("reader two lines behind the writer");

  one_fetch_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $onehot0(
      {fetch_forward_d, fetch_ram_d, fetch_partial_d}
  ))
  else $error("forward and RAM fetch in one cycle");

  port_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    !(fetch_ram_d && wb_valid_q))
  else $error("RAM read and write in one cycle");

  // WRITER
  write_back_once_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) wb_valid_q |=> !wb_valid_q)
  else $error("two words finished in consecutive cycles");

  // A spilled word is dropped only for a new slice, which never reads the line it ends.
  spill_drop_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    (spill_q1 || spill_q2) && wr_valid |-> wr_line_first && wr_first_line)
  else $error("write inside a slice before the spilled word of the line above was stored");

  // LINE RAM ORDER
  // Each RAM word records the line that wrote it and whether that content has been
  // fetched. A read must find the line it fetches, and a write may replace a word only
  // after its content was fetched for the line being written, unless that line is a
  // first line.
  logic [Words-1:0][LineSeqW-1:0] written_line_q;
  logic [Words-1:0]               fetched_q;
  logic [Words-1:0]               early_q;
  logic                           wb_first_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_first_line_q <= 1'b0;
    end else if (wr_valid) begin
      wb_first_line_q <= wr_first_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_line_q <= '0;
      fetched_q      <= '1;
      early_q        <= '0;
    end else begin
      if (wb_valid_q) begin
        written_line_q[wb_word_q] <= wb_line_q;
        fetched_q[wb_word_q]      <= early_q[wb_word_q];
        early_q[wb_word_q]        <= 1'b0;
      end
      if (fetch_forward_d || fetch_ram_d) begin
        fetched_q[reader_word_q] <= 1'b1;
      end
      if (fetch_partial_d) begin
        early_q[reader_word_q] <= 1'b1;
      end
    end
  end

  read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    fetch_ram_d |-> written_line_q[reader_word_q] == reader_line_q)
  else $error("line RAM word read before the line it belongs to wrote it");

  write_after_read_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    wb_valid_q && !wb_first_line_q |-> fetched_q[wb_word_q])
  else $error("line RAM word overwritten before the line below fetched it");

  forward_match_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    fetch_forward_d |-> wb_valid_q && wb_word_q == reader_word_q && wb_line_q == reader_line_q)
  else $error("forwarded word is not the one being written");

  // COVERAGE
  early_fetch_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) fetch_partial_d);

  forward_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) fetch_forward_d);

  spill_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) spill_q2);

  full_queue_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    queue_count_q == QueueCountW'(QueueDepth));

endmodule

bind udc_lbuf_lane udc_lbuf_lane_chk u_lane_chk (.*);
