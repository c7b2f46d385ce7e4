// One component of the line store, read ahead in words of four samples.
module udc_lbuf_lane
  import udc_pkg::*;
#(
    localparam int unsigned LinePosW = PosW + 2,  // signed, covers p - 2 to p + 4
    localparam int unsigned WordCountW = $clog2(MaxSliceWidth / 4) + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          slice_start,
    input  logic                          group_valid,
    input  logic        [   LinePosW-1:0] group_pos,
    input  logic        [   LinePosW-1:0] group_last_pos,
    input  logic        [ WordCountW-1:0] group_words,
    input  logic                          group_line_first,
    input  logic                          group_line_last,
    input  logic                          group_first_line,
    output udc_sample_t [AboveWindow-1:0] window,
    input  logic                          wr_valid,
    input  logic        [   LinePosW-1:0] wr_pos,
    input  logic        [            1:0] wr_last,
    input  logic                          wr_line_first,
    input  logic                          wr_line_last,
    input  logic                          wr_first_line,
    input  udc_sample_t [   GroupPix-1:0] wr_samples
);

  localparam int unsigned WordPix = 4;
  localparam int unsigned SlotW = $clog2(WordPix);
  localparam int unsigned Words = MaxSliceWidth / WordPix;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned WordW = WordPix * SampleW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned WindowWords = 3;
  localparam int unsigned EntryW = $clog2(WindowWords);
  localparam int unsigned WindowPix = WindowWords * WordPix;
  localparam int unsigned LineSeqW = 2;
  localparam int unsigned WindowBack = 2;

  typedef udc_sample_t [WordPix-1:0] word_t;

  // The queue holds the words of the line above from the lowest word the current group
  // needs, followed by words of the line being coded, fetched for the line after it.
  word_t [ QueueDepth-1:0]                queue_q;
  logic  [QueueCountW-1:0]                queue_count_q;
  logic  [QueueCountW-1:0]                queue_count_d;
  logic  [QueueCountW-1:0]                queue_pop;
  logic                                   queue_push;
  word_t                                  queue_push_data;

  // CONSUMER: WINDOW POSITIONS
  logic  [  WordAddrW-1:0]                group_low_word_d1;
  logic  [  WordAddrW-1:0]                group_next_low_d1;
  logic  [AboveWindow-1:0][   EntryW-1:0] window_entry_d1;
  logic  [AboveWindow-1:0][WindowPix-1:0] window_pick_d1;
  logic  [QueueCountW-1:0]                group_pop_d1;

  assign group_low_word_d1 = (group_pos < LinePosW'(WindowBack)) ? '0 :
      WordAddrW'((group_pos - LinePosW'(WindowBack)) >> SlotW);
  assign group_next_low_d1 = WordAddrW'((group_pos + LinePosW'(GroupPix - WindowBack)) >> SlotW);

  always_comb begin
    for (int o = 0; o < AboveWindow; o++) begin
      logic [LinePosW-1:0] pos;
      pos = group_pos + LinePosW'(o) - LinePosW'(WindowBack);
      if (pos[LinePosW-1]) begin
        pos = '0;
      end else if (pos > group_last_pos) begin
        pos = group_last_pos;
      end
      window_entry_d1[o] = EntryW'(WordAddrW'(pos >> SlotW) - group_low_word_d1);
      window_pick_d1[o] = WindowPix'(1) <<
          (int'(window_entry_d1[o]) * WordPix + int'(pos[SlotW-1:0]));
    end
  end

  // Words leave the queue once no later group of the line needs them. A first line has
  // no line above, so it leaves the queue to the next line.
  always_comb begin
    if (group_first_line) begin
      group_pop_d1 = '0;
    end else if (group_line_last) begin
      group_pop_d1 = QueueCountW'(group_words - WordCountW'(group_low_word_d1));
    end else begin
      group_pop_d1 = QueueCountW'(group_next_low_d1 - group_low_word_d1);
    end
  end

  // CONSUMER STAGE 1
  logic                                         window_valid_q1;
  logic        [AboveWindow-1:0][WindowPix-1:0] window_pick_q1;
  logic        [QueueCountW-1:0]                group_pop_q1;
  udc_sample_t [AboveWindow-1:0]                window_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q1 <= 1'b0;
    end else if (group_valid || window_valid_q1) begin
      window_valid_q1 <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      window_pick_q1 <= window_pick_d1;
      group_pop_q1   <= group_pop_d1;
    end
  end

  // one-hot select over the first three queue words
  udc_sample_t [WindowPix-1:0] window_src_d2;

  always_comb begin
    for (int p = 0; p < WindowPix; p++) begin
      window_src_d2[p] = queue_q[p/WordPix][p%WordPix];
    end
    for (int o = 0; o < AboveWindow; o++) begin
      window_d2[o] = '0;
      for (int p = 0; p < WindowPix; p++) begin
        window_d2[o] = window_d2[o] | (window_src_d2[p] & {SampleW{window_pick_q1[o][p]}});
      end
    end
  end

  assign queue_pop = window_valid_q1 ? group_pop_q1 : '0;

  // WINDOW OUTPUT
  always_ff @(posedge clk) begin
    if (window_valid_q1) begin
      window <= window_d2;
    end
  end

  // LINE COUNTERS
  logic [LineSeqW-1:0] consumer_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_line_q <= '0;
    end else if (group_valid && group_line_first) begin
      consumer_line_q <= consumer_line_q + LineSeqW'(1);
    end
  end

  // WRITER: WORD ASSEMBLY
  // Words hold four line positions. A group ends at most one word. A luma line always ends
  // on a word, and the last unit of a chroma line closes its word.
  word_t                  assembly_q;
  word_t                  assembly_d;
  word_t                  merged_d;
  logic  [     SlotW-1:0] write_offset_d;
  logic  [ WordAddrW-1:0] write_word_d;
  logic                   write_done_d;
  logic  [  LineSeqW-1:0] writer_line_q;
  logic  [  LineSeqW-1:0] writer_line_d;
  logic  [WordCountW-1:0] writer_done_q;
  logic                   wb_valid_q;
  word_t                  wb_data_q;
  logic  [ WordAddrW-1:0] wb_word_q;
  logic  [  LineSeqW-1:0] wb_line_q;

  assign write_offset_d = wr_pos[SlotW-1:0];
  assign write_word_d   = WordAddrW'(wr_pos >> SlotW);
  assign write_done_d   = wr_line_last || ((int'(write_offset_d) + int'(wr_last)) >= WordPix - 1);
  assign writer_line_d  = wr_line_first ? writer_line_q + LineSeqW'(1) : writer_line_q;

  // real samples only
  always_comb begin
    for (int s = 0; s < WordPix; s++) begin
      int first;
      int next;
      first = s - int'(write_offset_d);
      next = s + WordPix - int'(write_offset_d);
      merged_d[s] = assembly_q[s];
      assembly_d[s] = assembly_q[s];
      if (s >= int'(write_offset_d) && first <= int'(wr_last)) begin
        merged_d[s] = wr_samples[first];
      end
      if (next <= int'(wr_last)) begin
        assembly_d[s] = wr_samples[next];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      assembly_q <= write_done_d ? assembly_d : merged_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_line_q <= '0;
      writer_done_q <= '0;
    end else if (wr_valid) begin
      writer_line_q <= writer_line_d;
      if (write_done_d) begin
        writer_done_q <= WordCountW'(write_word_d) + WordCountW'(1);
      end else if (wr_line_first) begin
        writer_done_q <= '0;
      end
    end
  end

  // WRITE-BACK
  // A finished word is written in the next cycle, and it takes the port before a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else if (wr_valid || wb_valid_q) begin
      wb_valid_q <= wr_valid && write_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && write_done_d) begin
      wb_data_q <= merged_d;
      wb_word_q <= write_word_d;
      wb_line_q <= writer_line_d;
    end
  end

  // READER
  // Words of a line are fetched in order once finished, from the write-back register in its
  // write cycle, else from the RAM.
  logic [  LineSeqW-1:0] reader_line_q;
  logic [ WordAddrW-1:0] reader_word_q;
  logic [WordCountW-1:0] reader_words_q;
  logic [  LineSeqW-1:0] reader_lag_d;
  logic                  reader_ready_d;
  logic                  reader_in_wb_d;
  logic                  reader_space_d;
  logic                  fetch_forward_d;
  logic                  fetch_ram_d;
  logic                  fetch_q;
  logic                  fetch_forward_q;
  logic [     WordW-1:0] ram_rdata;

  assign reader_lag_d = writer_line_q - reader_line_q;
  assign reader_ready_d = (reader_lag_d == LineSeqW'(1)) ||
      ((reader_lag_d == '0) && (writer_done_q > WordCountW'(reader_word_q)));
  assign reader_in_wb_d = wb_valid_q && (wb_line_q == reader_line_q) &&
      (wb_word_q == reader_word_q);
  assign reader_space_d = queue_count_d < QueueCountW'(QueueDepth);
  assign fetch_forward_d = !slice_start && reader_space_d && reader_in_wb_d;
  assign fetch_ram_d = !slice_start && reader_space_d && reader_ready_d && !reader_in_wb_d &&
      !wb_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_line_q  <= '0;
      reader_word_q  <= '0;
      reader_words_q <= '0;
    end else if (slice_start) begin
      reader_line_q  <= consumer_line_q + LineSeqW'(1);
      reader_word_q  <= '0;
      reader_words_q <= group_words;
    end else if (fetch_forward_d || fetch_ram_d) begin
      if (WordCountW'(reader_word_q) == reader_words_q - WordCountW'(1)) begin
        reader_line_q <= reader_line_q + LineSeqW'(1);
        reader_word_q <= '0;
      end else begin
        reader_word_q <= reader_word_q + WordAddrW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q         <= 1'b0;
      fetch_forward_q <= 1'b0;
    end else if (fetch_q || fetch_forward_d || fetch_ram_d) begin
      fetch_q         <= fetch_forward_d || fetch_ram_d;
      fetch_forward_q <= fetch_forward_d;
    end
  end

  // LINE RAM
  udc_ram_sp #(
      .Depth(Words),
      .Width(WordW)
  ) u_ram (
      .clk  (clk),
      .en   (wb_valid_q || fetch_ram_d),
      .we   (wb_valid_q),
      .addr (wb_valid_q ? wb_word_q : reader_word_q),
      .wdata(wb_data_q),
      .rdata(ram_rdata)
  );

  // QUEUE
  // A fetch lands one cycle after it is issued; the write-back data is still held then.
  assign queue_push = fetch_q && !slice_start;
  assign queue_push_data = fetch_forward_q ? wb_data_q : word_t'(ram_rdata);
  assign queue_count_d = slice_start ? '0 : queue_count_q - queue_pop + QueueCountW'(queue_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (slice_start || queue_push || (queue_pop != '0)) begin
      queue_count_q <= queue_count_d;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push || (queue_pop != '0)) begin
      for (int e = 0; e < QueueDepth; e++) begin
        if (queue_push && (QueueCountW'(e) == queue_count_q - queue_pop)) begin
          queue_q[e] <= queue_push_data;
        end else if (e + int'(queue_pop) < QueueDepth) begin
          queue_q[e] <= queue_q[e+int'(queue_pop)];
        end
      end
    end
  end

  // UNUSED INPUTS
  // Only the checker reads the first-line flag of a write.
  logic unused_inputs;
  assign unused_inputs = wr_first_line;

endmodule
