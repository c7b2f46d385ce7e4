// Line store: the previous reconstructed line of the slice, read ahead in words of four pixels.
module udc_lbuf
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic                            ife_lbuf_group_valid,
    input  udc_gtag_t                       ife_lbuf_group_tag,
    output logic                            lbuf_pred_above_valid,
    output udc_pixel_t    [AboveWindow-1:0] lbuf_pred_above,
    input  logic                            pred_lbuf_wr_valid,
    input  udc_gtag_t                       pred_lbuf_wr_tag,
    input  udc_pixel_t    [   GroupPix-1:0] pred_lbuf_wr_pix,
    input  logic          [    NumComp-1:0] pred_lbuf_wr_comp
);

  localparam int unsigned WordPix = 4;
  localparam int unsigned SlotW = $clog2(WordPix);
  localparam int unsigned Words = MaxSliceWidth / WordPix;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned WordCountW = WordAddrW + 1;
  localparam int unsigned WordW = WordPix * NumComp * SampleW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned WindowWords = 3;
  localparam int unsigned EntryW = $clog2(WindowWords);
  localparam int unsigned WindowPix = WindowWords * WordPix;
  localparam int unsigned LineSeqW = 2;
  localparam int unsigned LinePosW = PosW + 2;  // signed, covers i - 2 to i + 4
  localparam int unsigned WindowBack = 2;

  typedef udc_pixel_t [WordPix-1:0] word_t;

  // The queue holds the words of the line above from the lowest word the current group
  // needs, followed by words of the line being coded, fetched for the line after it.
  word_t    [ QueueDepth-1:0]                queue_q;
  logic     [QueueCountW-1:0]                queue_count_q;
  logic     [QueueCountW-1:0]                queue_count_d;
  logic     [QueueCountW-1:0]                queue_pop;
  logic                                      queue_push;
  word_t                                     queue_push_data;

  // CONSUMER: WINDOW POSITIONS
  udc_cfg_t                                  group_cfg_d1;
  logic     [   LinePosW-1:0]                group_pos_d1;
  logic     [   LinePosW-1:0]                group_last_d1;
  logic     [  WordAddrW-1:0]                group_low_word_d1;
  logic     [  WordAddrW-1:0]                group_next_low_d1;
  logic     [ WordCountW-1:0]                group_words_d1;
  logic     [AboveWindow-1:0][   EntryW-1:0] window_entry_d1;
  logic     [AboveWindow-1:0][WindowPix-1:0] window_pick_d1;
  logic     [QueueCountW-1:0]                group_pop_d1;
  logic                                      slice_start_d1;

  assign group_cfg_d1 = cfg_sets[ife_lbuf_group_tag.set_id];
  assign group_pos_d1 = LinePosW'(ife_lbuf_group_tag.group) * LinePosW'(GroupPix);
  assign group_last_d1 = LinePosW'(group_cfg_d1.slice_width) - LinePosW'(1);
  assign group_words_d1 = WordCountW'(group_cfg_d1.slice_width >> SlotW);
  assign group_low_word_d1 = (group_pos_d1 < LinePosW'(WindowBack)) ? '0 :
      WordAddrW'((group_pos_d1 - LinePosW'(WindowBack)) >> SlotW);
  assign group_next_low_d1 = WordAddrW'((group_pos_d1 + LinePosW'(GroupPix - WindowBack)) >> SlotW);
  assign slice_start_d1 = ife_lbuf_group_valid && ife_lbuf_group_tag.line_first &&
      ife_lbuf_group_tag.first_line;

  always_comb begin
    for (int o = 0; o < AboveWindow; o++) begin
      logic [LinePosW-1:0] pos;
      pos = group_pos_d1 + LinePosW'(o) - LinePosW'(WindowBack);
      if (pos[LinePosW-1]) begin
        pos = '0;
      end else if (pos > group_last_d1) begin
        pos = group_last_d1;
      end
      window_entry_d1[o] = EntryW'(WordAddrW'(pos >> SlotW) - group_low_word_d1);
      window_pick_d1[o] = WindowPix'(1) <<
          (int'(window_entry_d1[o]) * WordPix + int'(pos[SlotW-1:0]));
    end
  end

  // Words leave the queue once no later group of the line needs them. A first line has
  // no line above, so it leaves the queue to the next line.
  always_comb begin
    if (ife_lbuf_group_tag.first_line) begin
      group_pop_d1 = '0;
    end else if (ife_lbuf_group_tag.line_last) begin
      group_pop_d1 = QueueCountW'(group_words_d1 - WordCountW'(group_low_word_d1));
    end else begin
      group_pop_d1 = QueueCountW'(group_next_low_d1 - group_low_word_d1);
    end
  end

  // CONSUMER STAGE 1
  logic                                        window_valid_q1;
  logic       [AboveWindow-1:0][WindowPix-1:0] window_pick_q1;
  logic       [QueueCountW-1:0]                group_pop_q1;
  udc_pixel_t [AboveWindow-1:0]                window_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q1 <= 1'b0;
    end else if (ife_lbuf_group_valid || window_valid_q1) begin
      window_valid_q1 <= ife_lbuf_group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_lbuf_group_valid) begin
      window_pick_q1 <= window_pick_d1;
      group_pop_q1   <= group_pop_d1;
    end
  end

  // one-hot select over the first three queue words
  udc_pixel_t [WindowPix-1:0] window_src_d2;

  always_comb begin
    for (int p = 0; p < WindowPix; p++) begin
      window_src_d2[p] = queue_q[p/WordPix][p%WordPix];
    end
    for (int o = 0; o < AboveWindow; o++) begin
      window_d2[o] = '0;
      for (int p = 0; p < WindowPix; p++) begin
        window_d2[o] = window_d2[o] |
            (window_src_d2[p] & {(NumComp * SampleW) {window_pick_q1[o][p]}});
      end
    end
  end

  assign queue_pop = window_valid_q1 ? group_pop_q1 : '0;

  // WINDOW OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_pred_above_valid <= 1'b0;
    end else if (window_valid_q1 || lbuf_pred_above_valid) begin
      lbuf_pred_above_valid <= window_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid_q1) begin
      lbuf_pred_above <= window_d2;
    end
  end

  // LINE COUNTERS
  logic [LineSeqW-1:0] consumer_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_line_q <= '0;
    end else if (ife_lbuf_group_valid && ife_lbuf_group_tag.line_first) begin
      consumer_line_q <= consumer_line_q + LineSeqW'(1);
    end
  end

  // WRITER: WORD ASSEMBLY
  // Words hold four line positions. A group ends at most one word, and L is a multiple
  // of four, so the last group of a line always ends the last word.
  word_t                  assembly_q;
  word_t                  assembly_d;
  word_t                  merged_d;
  logic  [  LinePosW-1:0] write_pos_d;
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

  assign write_pos_d = LinePosW'(pred_lbuf_wr_tag.group) * LinePosW'(GroupPix);
  assign write_offset_d = write_pos_d[SlotW-1:0];
  assign write_word_d = WordAddrW'(write_pos_d >> SlotW);
  assign write_done_d = (int'(write_offset_d) + int'(pred_lbuf_wr_tag.last_pix)) >= WordPix - 1;
  assign writer_line_d = pred_lbuf_wr_tag.line_first ? writer_line_q + LineSeqW'(1) : writer_line_q;

  // real pixels only
  always_comb begin
    for (int s = 0; s < WordPix; s++) begin
      int first;
      int next;
      first = s - int'(write_offset_d);
      next = s + WordPix - int'(write_offset_d);
      merged_d[s] = assembly_q[s];
      assembly_d[s] = assembly_q[s];
      if (s >= int'(write_offset_d) && first <= int'(pred_lbuf_wr_tag.last_pix)) begin
        merged_d[s] = pred_lbuf_wr_pix[first];
      end
      if (next <= int'(pred_lbuf_wr_tag.last_pix)) begin
        assembly_d[s] = pred_lbuf_wr_pix[next];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pred_lbuf_wr_valid) begin
      assembly_q <= write_done_d ? assembly_d : merged_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_line_q <= '0;
      writer_done_q <= '0;
    end else if (pred_lbuf_wr_valid) begin
      writer_line_q <= writer_line_d;
      if (write_done_d) begin
        writer_done_q <= WordCountW'(write_word_d) + WordCountW'(1);
      end else if (pred_lbuf_wr_tag.line_first) begin
        writer_done_q <= '0;
      end
    end
  end

  // WRITE-BACK
  // A finished word is written in the next cycle, and it takes the port before a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else if (pred_lbuf_wr_valid || wb_valid_q) begin
      wb_valid_q <= pred_lbuf_wr_valid && write_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (pred_lbuf_wr_valid && write_done_d) begin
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
  assign fetch_forward_d = !slice_start_d1 && reader_space_d && reader_in_wb_d;
  assign fetch_ram_d = !slice_start_d1 && reader_space_d && reader_ready_d && !reader_in_wb_d &&
      !wb_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_line_q  <= '0;
      reader_word_q  <= '0;
      reader_words_q <= '0;
    end else if (slice_start_d1) begin
      reader_line_q  <= consumer_line_q + LineSeqW'(1);
      reader_word_q  <= '0;
      reader_words_q <= group_words_d1;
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
  assign queue_push = fetch_q && !slice_start_d1;
  assign queue_push_data = fetch_forward_q ? wb_data_q : word_t'(ram_rdata);
  assign queue_count_d = slice_start_d1 ? '0 : queue_count_q - queue_pop + QueueCountW'(queue_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (slice_start_d1 || queue_push || (queue_pop != '0)) begin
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
  // Only whole pixels are stored: the per-component write mask is all ones in 4:4:4.
  logic unused_inputs;
  assign unused_inputs = ^{group_cfg_d1, ife_lbuf_group_tag, pred_lbuf_wr_comp, pred_lbuf_wr_tag};

endmodule
