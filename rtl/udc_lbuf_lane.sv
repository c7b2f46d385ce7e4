// One component of the line store, read ahead in words of four samples.
module udc_lbuf_lane
  import udc_pkg::*;
#(
    localparam int unsigned LinePosW = PosW + 2,
    localparam int unsigned WordCountW = $clog2(MaxSliceWidth / 4) + 1,
    localparam int unsigned WindowPix = 12,  // three words
    localparam int unsigned QueueCountW = 3
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         slice_start,
    input  logic                                         early_fetch,
    input  logic                                         group_valid,
    input  logic        [ WordCountW-1:0]                group_words,
    input  logic                                         group_line_first,
    input  logic                                         group_first_line,
    input  logic        [AboveWindow-1:0][WindowPix-1:0] window_pick_d2,
    input  logic        [QueueCountW-1:0]                group_pop_q1,
    output udc_sample_t [AboveWindow-1:0]                window,
    input  logic                                         wr_valid,
    input  logic        [   LinePosW-1:0]                wr_pos,
    input  logic        [            1:0]                wr_last,
    input  logic                                         wr_line_first,
    input  logic                                         wr_line_last,
    input  logic                                         wr_first_line,
    input  udc_sample_t [   GroupPix-1:0]                wr_samples
);

  localparam int unsigned WordPix = 4;
  localparam int unsigned SlotW = $clog2(WordPix);
  localparam int unsigned Words = MaxSliceWidth / WordPix;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned WordW = WordPix * SampleW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned LineSeqW = 2;

  typedef udc_sample_t [WordPix-1:0] word_t;

  // The queue holds the words of the line above from the lowest word the current group
  // needs, followed by words of the line being coded, fetched for the line after it.
  word_t       [ QueueDepth-1:0] queue_q;
  logic        [QueueCountW-1:0] queue_count_q;
  logic        [QueueCountW-1:0] queue_count_d;
  logic        [QueueCountW-1:0] queue_pop;
  logic                          queue_push;
  word_t                         queue_push_data;

  // CONSUMER STAGE 1
  // The line store decodes the window positions once for the lanes that share them.
  logic                          window_valid_q1;
  udc_sample_t [AboveWindow-1:0] window_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q1 <= 1'b0;
    end else if (group_valid || window_valid_q1) begin
      window_valid_q1 <= group_valid;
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
        window_d2[o] = window_d2[o] | (window_src_d2[p] & {SampleW{window_pick_d2[o][p]}});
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
  // Words hold four line positions, and a group finishes at most one word inside a line. A
  // luma line always ends on a word, but the last unit of a chroma line of 12n + 6 samples
  // starts in the last slot of a word and spills into the next, which it also ends.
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
  logic                   write_spill_d;
  logic                   spill_start_d;
  logic                   spill_q1;
  logic                   spill_q2;
  logic                   spill_go_d;
  logic                   wb_spill_q;

  assign write_offset_d = wr_pos[SlotW-1:0];
  assign write_word_d   = WordAddrW'(wr_pos >> SlotW);
  assign write_spill_d  = (int'(write_offset_d) + int'(wr_last)) >= WordPix;
  assign write_done_d   = wr_line_last || ((int'(write_offset_d) + int'(wr_last)) >= WordPix - 1);
  assign writer_line_d  = wr_line_first ? writer_line_q + LineSeqW'(1) : writer_line_q;
  assign spill_start_d  = wr_valid && wr_line_last && write_spill_d;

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
    end else if (wr_valid || wb_spill_q) begin
      if (wr_valid) begin
        writer_line_q <= writer_line_d;
      end
      if (wr_valid && write_done_d) begin
        writer_done_q <= WordCountW'(write_word_d) + WordCountW'(1);
      end else if (wr_valid && wr_line_first) begin
        writer_done_q <= '0;
      end else if (!wr_valid) begin
        writer_done_q <= writer_done_q + WordCountW'(1);
      end
    end
  end

  // SPILLED WORD
  // The spilled word waits in the assembly register and is written two cycles after the
  // word before it, because write-backs must not come in consecutive cycles. Within a slice
  // the next write to the lane is at least four cycles away. A write that comes earlier
  // starts a new slice, which never reads this line, so the spilled word is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q1 <= 1'b0;
      spill_q2 <= 1'b0;
    end else if (spill_start_d || spill_q1 || spill_q2) begin
      spill_q1 <= spill_start_d;
      spill_q2 <= spill_q1 && !wr_valid;
    end
  end

  assign spill_go_d = spill_q2 && !wr_valid;

  // WRITE-BACK
  // A finished word is written in the next cycle, and it takes the port before a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_spill_q <= 1'b0;
    end else if (wr_valid || wb_valid_q || spill_go_d) begin
      wb_valid_q <= (wr_valid && write_done_d) || spill_go_d;
      wb_spill_q <= spill_go_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && write_done_d) begin
      wb_data_q <= merged_d;
    end else if (spill_go_d) begin
      wb_data_q <= assembly_q;
    end
  end

  // The word and line steer the RAM address and the reader's forward compare, so they are
  // reset although wb_valid_q masks them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_word_q <= '0;
      wb_line_q <= '0;
    end else if ((wr_valid && write_done_d) || spill_go_d) begin
      if (wr_valid && write_done_d) begin
        wb_word_q <= write_word_d;
        wb_line_q <= writer_line_d;
      end else begin
        wb_word_q <= wb_word_q + WordAddrW'(1);
      end
    end
  end

  // READER
  // Words of a line are fetched in order once finished, from the write-back register in its
  // write cycle, else from the RAM.
  logic  [  LineSeqW-1:0] reader_line_q;
  logic  [ WordAddrW-1:0] reader_word_q;
  logic  [WordCountW-1:0] reader_words_q;
  logic  [  LineSeqW-1:0] reader_lag_d;
  logic                   reader_ready_d;
  logic                   reader_in_wb_d;
  logic                   reader_space_d;
  logic                   fetch_forward_d;
  logic                   fetch_ram_d;
  logic                   fetch_partial_d;
  logic                   fetch_q;
  logic                   fetch_forward_q;
  logic                   fetch_partial_q;
  logic                   partial_q;
  logic  [ WordAddrW-1:0] partial_word_q;
  logic                   partial_write;
  logic                   partial_done;
  logic                   snoop_tail;
  word_t                  partial_data;
  logic  [     WordW-1:0] ram_rdata;

  assign reader_lag_d = writer_line_q - reader_line_q;
  assign reader_ready_d = (reader_lag_d == LineSeqW'(1)) ||
      ((reader_lag_d == '0) && (writer_done_q > WordCountW'(reader_word_q)));
  assign reader_in_wb_d = wb_valid_q && (wb_line_q == reader_line_q) &&
      (wb_word_q == reader_word_q);
  assign reader_space_d = queue_count_d < QueueCountW'(QueueDepth);
  assign fetch_forward_d = !slice_start && reader_space_d && reader_in_wb_d;
  assign fetch_ram_d = !slice_start && reader_space_d && reader_ready_d && !reader_in_wb_d &&
      !wb_valid_q;

  // EARLY FETCH
  // A subsampled chroma lane fetches the word being assembled as soon as the writer is on it,
  // and every later write to that word also updates its queue entry. A chroma window reaches
  // a word further past its own unit than a luma window does, so waiting for the word to be
  // finished would miss the write-back deadline of short lines. A spilled word is never
  // taken early, because no later write of its line would complete the queue entry.
  assign fetch_partial_d = early_fetch && !slice_start && reader_space_d && !partial_q &&
      !spill_q1 && !spill_q2 && !wb_spill_q &&
      (reader_lag_d == '0) && (writer_done_q == WordCountW'(reader_word_q)) &&
      (writer_done_q < reader_words_q);
  assign partial_write = wr_valid && (partial_q || fetch_partial_q) &&
      (write_word_d == partial_word_q);
  assign partial_done = partial_write && write_done_d;
  assign snoop_tail = partial_write && !fetch_partial_q;

  // A partial word finished in the fetch cycle lands from the write-back register.
  always_comb begin
    if (wb_valid_q && (wb_word_q == partial_word_q)) begin
      partial_data = wb_data_q;
    end else if (partial_write) begin
      partial_data = merged_d;
    end else begin
      partial_data = assembly_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q      <= 1'b0;
      partial_word_q <= '0;
    end else if (slice_start || fetch_partial_d || partial_done) begin
      partial_q      <= !slice_start && fetch_partial_d &&
          !(wr_valid && write_done_d && (write_word_d == reader_word_q));
      partial_word_q <= reader_word_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_line_q  <= '0;
      reader_word_q  <= '0;
      reader_words_q <= '0;
    end else if (slice_start) begin
      reader_line_q  <= consumer_line_q + LineSeqW'(1);
      reader_word_q  <= '0;
      reader_words_q <= group_words;
    end else if (fetch_forward_d || fetch_ram_d || fetch_partial_d) begin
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
      fetch_partial_q <= 1'b0;
    end else if (fetch_q || fetch_forward_d || fetch_ram_d || fetch_partial_d) begin
      fetch_q         <= fetch_forward_d || fetch_ram_d || fetch_partial_d;
      fetch_forward_q <= fetch_forward_d;
      fetch_partial_q <= fetch_partial_d;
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
  always_comb begin
    if (fetch_partial_q) begin
      queue_push_data = partial_data;
    end else if (fetch_forward_q) begin
      queue_push_data = wb_data_q;
    end else begin
      queue_push_data = word_t'(ram_rdata);
    end
  end

  assign queue_count_d = slice_start ? '0 : queue_count_q - queue_pop + QueueCountW'(queue_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (slice_start || queue_push || (queue_pop != '0)) begin
      queue_count_q <= queue_count_d;
    end
  end

  // The queue is reset because the window of a slice's first line reads entries that no fetch
  // has written. The predictor ignores them there, but unwritten flops would carry unknown
  // values into its arithmetic in a netlist started from X.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else if (queue_push || (queue_pop != '0) || snoop_tail) begin
      for (int e = 0; e < QueueDepth; e++) begin
        if (queue_push && (QueueCountW'(e) == queue_count_q - queue_pop)) begin
          queue_q[e] <= queue_push_data;
        end else if (snoop_tail && (QueueCountW'(e) + queue_pop == queue_count_q - 1'b1)) begin
          queue_q[e] <= merged_d;
        end else if (e + int'(queue_pop) < QueueDepth) begin
          queue_q[e] <= queue_q[e+int'(queue_pop)];
        end
      end
    end
  end

  // UNUSED INPUTS
  // Only the checker reads the first-line flags.
  logic unused_inputs;
  assign unused_inputs = ^{wr_first_line, group_first_line};

endmodule
