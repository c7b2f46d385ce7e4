// Rate buffer storage: word rows in SRAM, the slice fill and the byte window of the packetizer.
module udc_rbuf_store
  import udc_pkg::*;
#(
    parameter  int RecDepth     = 32,
    parameter  int WindowBytes  = 64,
    localparam int RecPtrW      = $clog2(RecDepth) + 1,
    localparam int WindowCountW = $clog2(WindowBytes + 1),
    localparam int BytePtrW     = $clog2(RbufBits / 8) + 1,
    localparam int FillW        = SliceBitsW - 3
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [             2:0]               smux_rbuf_count,
    input  logic [             3:0][MuxWordW-1:0] smux_rbuf_words,
    input  logic                                  smux_rbuf_slice_last,
    input  logic [     RecPtrW-1:0]               rec_tail,
    input  logic                                  write_set_id,
    input  logic [             1:0][   FillW-1:0] set_slice_bytes,
    output logic [     RecPtrW-1:0]               rec_write,
    output logic [     RecPtrW-1:0]               rec_fetch,
    input  logic [             3:0]               pkt_rbuf_take,
    output logic [      OfferW-1:0]               rbuf_pkt_data,
    output logic [WindowCountW-1:0]               window_count,
    output logic [WindowCountW-1:0]               window_base,
    output logic [       FillW-1:0]               write_rest,
    output logic [    BytePtrW-1:0]               stored_bytes
);

  localparam int RecIndexW = RecPtrW - 1;
  localparam int RowWords = 4;
  localparam int RowBytes = OutBytes;
  localparam int RowW = 8 * RowBytes;
  localparam int WordW = $clog2(RowWords);
  localparam int ByteW = $clog2(RowBytes);
  localparam int Banks = 2;  // even and odd rows
  localparam int BankRows = RbufBits / RowW / Banks;
  localparam int BankAddrW = $clog2(BankRows);
  localparam int RowAddrW = BankAddrW + 1;
  localparam int WordPtrW = BytePtrW - 1;
  localparam int SliceWordW = SliceBitsW - 4;
  localparam int SegW = ByteW + 1;  // 0 to 8 bytes
  localparam int PairBytes = 2 * RowBytes;
  localparam int PairW = $clog2(PairBytes);

  typedef logic [RowWords-1:0][MuxWordW-1:0] row_words_t;

  // Stream bytes of a row in address order; the earliest byte of a word is its high byte.
  function automatic logic [RowW-1:0] row_bytes(input row_words_t words);
    logic [RowW-1:0] bytes;
    for (int word = 0; word < RowWords; word++) begin
      bytes[16*word+:16] = {words[word][7:0], words[word][15:8]};
    end
    return bytes;
  endfunction

  // SLICE RECORDS, WRITE SIDE
  logic [BytePtrW-1:0] rec_end_q[RecDepth];  // SRAM byte position after the slice's words
  logic [FillW-1:0] rec_fill_q[RecDepth];  // zero bytes up to the slice size
  logic [RecDepth-1:0] rec_done_q;  // every word of the slice is written

  // ROW ASSEMBLY
  // Each cycle writes the open row with the words it already holds, so a
  // word can be read back in the next cycle. Words that spill into the next
  // row go to the other bank in the same cycle.
  logic [WordPtrW-1:0] wr_word_q;
  row_words_t row_q;
  logic [SliceWordW-1:0] slice_words_q;
  logic [RecPtrW-1:0] write_rec_q;
  logic [WordW-1:0] word_offset;
  logic [WordW+1:0] word_span;
  logic [RowAddrW-1:0] write_row;
  logic [BankAddrW-1:0] spill_addr;
  row_words_t merged;
  row_words_t spill;
  logic row_full;
  logic row_spill;
  logic write_any;
  logic [SliceWordW-1:0] slice_words_total;
  logic [FillW-1:0] slice_bytes;
  logic [FillW-1:0] slice_fill;
  logic [FillW-1:0] slice_rest;
  logic [BytePtrW-1:0] write_end;
  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][BankAddrW-1:0] bank_waddr;
  logic [Banks-1:0][RowW-1:0] bank_wdata;
  logic [Banks-1:0] bank_re;
  logic [Banks-1:0][BankAddrW-1:0] bank_raddr;
  logic [Banks-1:0][RowW-1:0] bank_rdata;

  assign word_offset = wr_word_q[WordW-1:0];
  assign word_span   = (WordW + 2)'(word_offset) + (WordW + 2)'(smux_rbuf_count);
  assign row_full    = word_span >= (WordW + 2)'(RowWords);
  assign row_spill   = word_span > (WordW + 2)'(RowWords);
  assign write_any   = smux_rbuf_count != '0;
  assign write_row   = wr_word_q[WordPtrW-2:WordW];
  assign spill_addr  = BankAddrW'((write_row + RowAddrW'(1)) >> 1);

  always_comb begin
    for (int word = 0; word < RowWords; word++) begin
      logic [WordW-1:0] lane;
      logic [WordW-1:0] spill_lane;

      lane = WordW'(word) - word_offset;
      spill_lane = WordW'(word + RowWords) - word_offset;
      if ((WordW'(word) >= word_offset) && ((WordW + 1)'(lane) < smux_rbuf_count)) begin
        merged[word] = smux_rbuf_words[lane];
      end else begin
        merged[word] = row_q[word];
      end
      spill[word] = smux_rbuf_words[spill_lane];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_write
    always_comb begin
      if (write_row[0] == 1'(bank)) begin
        bank_we[bank]    = write_any;
        bank_waddr[bank] = write_row[RowAddrW-1:1];
        bank_wdata[bank] = row_bytes(merged);
      end else begin
        bank_we[bank]    = write_any && row_spill;
        bank_waddr[bank] = spill_addr;
        bank_wdata[bank] = row_bytes(spill);
      end
    end
  end

  assign slice_words_total = slice_words_q + SliceWordW'(smux_rbuf_count);
  assign slice_bytes = set_slice_bytes[write_set_id];
  assign slice_fill = slice_bytes - FillW'({slice_words_total, 1'b0});
  assign write_end = {wr_word_q + WordPtrW'(smux_rbuf_count), 1'b0};
  assign slice_rest = slice_bytes - FillW'({slice_words_q, 1'b0});
  assign write_rest = slice_rest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_word_q     <= '0;
      row_q         <= '0;
      slice_words_q <= '0;
      write_rec_q   <= '0;
    end else if (write_any) begin
      wr_word_q <= wr_word_q + WordPtrW'(smux_rbuf_count);
      row_q     <= row_full ? spill : merged;
      if (smux_rbuf_slice_last) begin
        slice_words_q <= '0;
        write_rec_q   <= write_rec_q + RecPtrW'(1);
      end else begin
        slice_words_q <= slice_words_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_any && smux_rbuf_slice_last) begin
      rec_end_q[write_rec_q[RecIndexW-1:0]]  <= write_end;
      rec_fill_q[write_rec_q[RecIndexW-1:0]] <= slice_fill;
    end
  end

  assign rec_write = write_rec_q;

  // SRAM
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    udc_ram_1r1w #(
        .Depth(BankRows),
        .Width(RowW)
    ) u_ram (
        .clk  (clk),
        .re   (bank_re[bank]),
        .raddr(bank_raddr[bank]),
        .rdata(bank_rdata[bank]),
        .we   (bank_we[bank]),
        .waddr(bank_waddr[bank]),
        .wdata(bank_wdata[bank])
    );
  end

  // FETCH
  // Each fetch makes up to 8 stream bytes from two adjacent rows: the rest of
  // a slice's words, its zero fill and the first words of the next slice.
  logic [     RecPtrW-1:0]      fetch_rec_q;
  logic [    RecDepth-1:0]      fetch_sel_q;  // one-hot record index of the fetch
  logic [    RecDepth-1:0]      next_sel;
  logic                         cur_done;
  logic                         next_done;
  logic [       FillW-1:0]      cur_fill;
  logic [    BytePtrW-1:0]      fetch_pos_q;
  logic                         fetch_fill_q;
  logic [       FillW-1:0]      fill_left_q;
  logic [    BytePtrW-1:0]      stored_q;  // written bytes not yet fetched
  logic [    BytePtrW-1:0]      cur_end_left;
  logic [    BytePtrW-1:0]      next_end_left;
  logic [    BytePtrW-1:0]      fetch_step;
  logic [   RecIndexW-1:0]      cur_index;
  logic                         cur_exists;
  logic                         next_exists;
  logic [    BytePtrW-1:0]      cur_left;
  logic [    BytePtrW-1:0]      next_reach;  // next slice's words from the fetch position
  logic [        SegW-1:0]      row_left;  // room after the fill, counted from the row start
  logic [        SegW-1:0]      span;  // word bytes of this fetch, both slices
  logic [       FillW-1:0]      fill_rem;
  logic [        SegW-1:0]      seg_words;
  logic [        SegW-1:0]      seg_fill;
  logic [        SegW-1:0]      seg_next;
  logic [        SegW-1:0]      room_after_words;
  logic [        SegW-1:0]      fetch_total;
  logic                         reach_end;
  logic                         slice_done;
  logic [WindowCountW-1:0]      credit;
  logic                         credit_ok;
  logic                         fetch_go;
  logic                         fetch_read;
  logic [    RowAddrW-1:0]      fetch_row;
  logic                         f1_valid_q;
  logic [       ByteW-1:0]      f1_offset_q;
  logic                         f1_swap_q;
  logic [        SegW-1:0]      f1_words_q;
  logic [        SegW-1:0]      f1_fill_q;
  logic [        SegW-1:0]      f1_next_q;
  logic [        SegW-1:0]      f1_total;
  logic                         f2_valid_q;
  logic [        SegW-1:0]      f2_count_q;
  logic [    RowBytes-1:0][7:0] f2_vec_q;
  logic [   PairBytes-1:0][7:0] pair;
  logic [    RowBytes-1:0][7:0] fetch_vec;

  assign cur_index   = fetch_rec_q[RecIndexW-1:0];
  assign cur_exists  = fetch_rec_q != rec_tail;
  assign next_exists = (fetch_rec_q + RecPtrW'(1)) != rec_tail;

  // RECORD REGISTERS
  // The fields of the current and the next record are kept in flops, so the
  // segment sizes do not start behind the record muxes. Each cycle they take
  // the records the fetch will name next, after this cycle's record write.
  // The record after those two is picked with a one-hot copy of the index.
  // A slice end is kept as its distance from the fetch position, which the
  // flops update by the bytes of each fetch, so the segment sizes start
  // from flops without a subtract.
  logic [ RecDepth-1:0] third_sel;
  logic                 third_done;
  logic [ BytePtrW-1:0] third_end;
  logic [    FillW-1:0] third_fill;
  logic                 rec_write_en;
  logic [RecIndexW-1:0] rec_write_index;
  logic                 cur_done_q;
  logic [ BytePtrW-1:0] cur_left_q;  // slice end less the fetch position
  logic [    FillW-1:0] cur_fill_q;
  logic                 next_done_q;
  logic [ BytePtrW-1:0] next_left_q;
  logic [    FillW-1:0] next_fill_q;
  logic [ BytePtrW-1:0] write_left;
  logic [ BytePtrW-1:0] third_left;
  logic                 cur_done_d;
  logic [ BytePtrW-1:0] cur_base;  // slice end less the present position
  logic [    FillW-1:0] cur_fill_d;
  logic                 next_done_d;
  logic [ BytePtrW-1:0] next_base;
  logic [    FillW-1:0] next_fill_d;
  logic                 advance;
  logic                 records_en;

  assign next_sel = {fetch_sel_q[RecDepth-2:0], fetch_sel_q[RecDepth-1]};
  assign third_sel = {fetch_sel_q[RecDepth-3:0], fetch_sel_q[RecDepth-1:RecDepth-2]};
  assign rec_write_en = write_any && smux_rbuf_slice_last;
  assign rec_write_index = write_rec_q[RecIndexW-1:0];
  assign advance = fetch_go && slice_done;
  assign records_en = fetch_go || rec_write_en;
  assign fetch_step = fetch_go ? BytePtrW'(span) : '0;
  assign write_left = write_end - fetch_pos_q;
  assign third_left = third_end - fetch_pos_q;

  always_comb begin
    third_done = 1'b0;
    third_end  = '0;
    third_fill = '0;
    for (int rec = 0; rec < RecDepth; rec++) begin
      third_done = third_done | (third_sel[rec] & rec_done_q[rec]);
      third_end  = third_end | (rec_end_q[rec] & {BytePtrW{third_sel[rec]}});
      third_fill = third_fill | (rec_fill_q[rec] & {FillW{third_sel[rec]}});
    end
  end

  always_comb begin
    cur_done_d  = cur_done_q;
    cur_base    = cur_left_q;
    cur_fill_d  = cur_fill_q;
    next_done_d = next_done_q;
    next_base   = next_left_q;
    next_fill_d = next_fill_q;
    if (advance) begin
      if (rec_write_en && (rec_write_index == cur_index + RecIndexW'(1))) begin
        cur_done_d = 1'b1;
        cur_base   = write_left;
        cur_fill_d = slice_fill;
      end else begin
        cur_done_d = next_done_q;
        cur_base   = next_left_q;
        cur_fill_d = next_fill_q;
      end
      if (rec_write_en && (rec_write_index == cur_index + RecIndexW'(2))) begin
        next_done_d = 1'b1;
        next_base   = write_left;
        next_fill_d = slice_fill;
      end else begin
        next_done_d = third_done;
        next_base   = third_left;
        next_fill_d = third_fill;
      end
    end else begin
      if (rec_write_en && (rec_write_index == cur_index)) begin
        cur_done_d = 1'b1;
        cur_base   = write_left;
        cur_fill_d = slice_fill;
      end
      if (rec_write_en && (rec_write_index == cur_index + RecIndexW'(1))) begin
        next_done_d = 1'b1;
        next_base   = write_left;
        next_fill_d = slice_fill;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_done_q  <= 1'b0;
      cur_left_q  <= '0;
      cur_fill_q  <= '0;
      next_done_q <= 1'b0;
      next_left_q <= '0;
      next_fill_q <= '0;
    end else if (records_en) begin
      cur_done_q  <= cur_done_d;
      cur_left_q  <= cur_base - fetch_step;
      cur_fill_q  <= cur_fill_d;
      next_done_q <= next_done_d;
      next_left_q <= next_base - fetch_step;
      next_fill_q <= next_fill_d;
    end
  end

  assign cur_done      = cur_done_q;
  assign next_done     = next_done_q;
  assign cur_end_left  = cur_left_q;
  assign next_end_left = next_left_q;
  assign cur_fill      = cur_fill_q;

  always_comb begin
    if (fetch_fill_q) begin
      cur_left = '0;
    end else if (cur_done) begin
      cur_left = cur_end_left;
    end else begin
      cur_left = stored_q;
    end
  end

  assign seg_words = (cur_left > BytePtrW'(RowBytes)) ? SegW'(RowBytes) : SegW'(cur_left);
  assign reach_end = fetch_fill_q || (cur_done && (cur_left <= BytePtrW'(RowBytes)));
  assign fill_rem = fetch_fill_q ? fill_left_q : cur_fill;
  assign room_after_words = SegW'(RowBytes) - seg_words;
  assign seg_fill = !reach_end ? '0 :
      (fill_rem > FillW'(room_after_words)) ? room_after_words : SegW'(fill_rem);
  assign slice_done = reach_end && (fill_rem <= FillW'(room_after_words));

  // The next slice's words fill the row up to its end, so the word bytes of
  // a fetch are compared with the room left by the fill alone, and seg_next
  // comes out as a difference of small numbers.
  assign next_reach = next_done ? next_end_left : stored_q;
  assign row_left = SegW'(RowBytes) - seg_fill;

  always_comb begin
    if (!slice_done || !next_exists) begin
      span = seg_words;
    end else if (next_reach > BytePtrW'(row_left)) begin
      span = row_left;
    end else begin
      span = SegW'(next_reach);
    end
  end

  assign seg_next = span - seg_words;
  assign fetch_total = seg_words + seg_fill + seg_next;

  assign credit = window_count + WindowCountW'(f1_total) + WindowCountW'(f2_count_q);
  assign credit_ok = credit <= WindowCountW'(WindowBytes - RowBytes);
  assign fetch_go = cur_exists && credit_ok && ((fetch_total != '0) || slice_done);
  assign fetch_read = fetch_go && ((seg_words != '0) || (seg_next != '0));
  assign fetch_row = fetch_pos_q[BytePtrW-2:ByteW];

  // Row r and row r + 1 always sit in different banks.
  assign bank_re = {Banks{fetch_read}};
  assign bank_raddr[1] = fetch_row[RowAddrW-1:1];
  assign bank_raddr[0] = fetch_row[RowAddrW-1:1] + BankAddrW'(fetch_row[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_rec_q  <= '0;
      fetch_sel_q  <= RecDepth'(1);
      fetch_pos_q  <= '0;
      fetch_fill_q <= 1'b0;
      fill_left_q  <= '0;
    end else if (fetch_go) begin
      fetch_pos_q <= fetch_pos_q + fetch_step;
      if (slice_done) begin
        fetch_rec_q  <= fetch_rec_q + RecPtrW'(1);
        fetch_sel_q  <= next_sel;
        fetch_fill_q <= 1'b0;
      end else if (reach_end) begin
        fetch_fill_q <= 1'b1;
        fill_left_q  <= fill_rem - FillW'(seg_fill);
      end
    end
  end

  // stored byte count
  logic [BytePtrW-1:0] stored_add;
  logic [BytePtrW-1:0] stored_sub;
  logic                stored_en;

  assign stored_add = write_any ? BytePtrW'({smux_rbuf_count, 1'b0}) : '0;
  assign stored_sub = fetch_step;
  assign stored_en  = write_any || fetch_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (stored_en) begin
      stored_q <= stored_q + stored_add - stored_sub;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_done_q <= '0;
    end else if ((fetch_go && slice_done) || (write_any && smux_rbuf_slice_last)) begin
      if (fetch_go && slice_done) begin
        rec_done_q[cur_index] <= 1'b0;
      end
      if (write_any && smux_rbuf_slice_last) begin
        rec_done_q[write_rec_q[RecIndexW-1:0]] <= 1'b1;
      end
    end
  end

  assign rec_fetch    = fetch_rec_q;
  assign stored_bytes = stored_q;

  // FETCH DATA
  // The fetched rows arrive in the next cycle and the bytes are lined up one
  // cycle later, ahead of the window.
  assign f1_total = f1_valid_q ? (f1_words_q + f1_fill_q + f1_next_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q  <= 1'b0;
      f1_offset_q <= '0;
      f1_swap_q   <= 1'b0;
      f1_words_q  <= '0;
      f1_fill_q   <= '0;
      f1_next_q   <= '0;
    end else if (fetch_go || f1_valid_q) begin
      f1_valid_q  <= fetch_go && (fetch_total != '0);
      f1_offset_q <= fetch_pos_q[ByteW-1:0];
      f1_swap_q   <= fetch_row[0];
      f1_words_q  <= seg_words;
      f1_fill_q   <= seg_fill;
      f1_next_q   <= seg_next;
    end
  end

  assign pair = f1_swap_q ? {bank_rdata[0], bank_rdata[1]} : {bank_rdata[1], bank_rdata[0]};

  always_comb begin
    for (int index = 0; index < RowBytes; index++) begin
      logic [PairW-1:0] near;
      logic [PairW-1:0] far;

      near = PairW'(f1_offset_q) + PairW'(index);
      far  = near - PairW'(f1_fill_q);
      if (SegW'(index) < f1_words_q) begin
        fetch_vec[index] = pair[near];
      end else if (SegW'(index) < f1_words_q + f1_fill_q) begin
        fetch_vec[index] = '0;
      end else begin
        fetch_vec[index] = pair[far];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_count_q <= '0;
      f2_vec_q   <= '0;
    end else if (f1_valid_q || f2_valid_q) begin
      f2_valid_q <= f1_valid_q;
      f2_count_q <= f1_total;
      f2_vec_q   <= fetch_vec;
    end
  end

  // BYTE WINDOW
  // A ring of whole rows: fetched bytes are rotated to their lanes and written
  // in place, and no byte moves once it is written. Bytes past the count hold
  // stale data, which the packetizer masks. A pointer is a row and a lane, so
  // it wraps at the ring size.
  localparam int WindowRows = WindowBytes / RowBytes;
  localparam int WindowRowW = $clog2(WindowRows);
  localparam int WindowPtrW = WindowRowW + ByteW;
  localparam int ReachBytes = OfferBytes + OutBytes;  // the offer start moves by up to a beat
  localparam int ReachRows = ReachBytes / RowBytes + 1;
  localparam int TakeSteps = OutBytes + 1;

  logic [  WindowRows-1:0][RowBytes-1:0][7:0] window_q;
  logic [  WindowRows-1:0][RowBytes-1:0][7:0] window_d;
  logic [  WindowPtrW-1:0]                    read_ptr_q;
  logic [  WindowPtrW-1:0]                    write_ptr_q;
  logic [WindowCountW-1:0]                    window_count_q;
  logic [    RowBytes-1:0][         7:0]      append_vec;
  logic [  WindowRows-1:0][RowBytes-1:0]      append_en;
  logic [   TakeSteps-1:0]                    take_hot;
  logic                                       count_en;

  function automatic logic [WindowPtrW-1:0] ring_add(input logic [WindowPtrW-1:0] pointer,
                                                     input logic [SegW-1:0] bytes);
    logic [WindowPtrW:0] sum;
    sum = (WindowPtrW + 1)'(pointer) + (WindowPtrW + 1)'(bytes);
    if (sum >= (WindowPtrW + 1)'(WindowBytes)) begin
      sum = sum - (WindowPtrW + 1)'(WindowBytes);
    end
    return WindowPtrW'(sum);
  endfunction

  function automatic logic [WindowRowW-1:0] row_add(input logic [WindowRowW-1:0] row,
                                                    input logic [WindowRowW-1:0] rows);
    logic [WindowRowW:0] sum;
    sum = (WindowRowW + 1)'(row) + (WindowRowW + 1)'(rows);
    if (sum >= (WindowRowW + 1)'(WindowRows)) begin
      sum = sum - (WindowRowW + 1)'(WindowRows);
    end
    return WindowRowW'(sum);
  endfunction

  // The take comes straight from a packetizer flop in another part of the
  // chip, so every value it picks is formed ahead of it and the take only
  // selects one, as a one-hot AND-OR.
  always_comb begin
    for (int step = 0; step < TakeSteps; step++) begin
      take_hot[step] = pkt_rbuf_take == 4'(step);
    end
  end

  // append
  always_comb begin
    for (int lane = 0; lane < RowBytes; lane++) begin
      append_vec[lane] = f2_vec_q[ByteW'(lane)-write_ptr_q[ByteW-1:0]];
    end
  end

  always_comb begin
    for (int row = 0; row < WindowRows; row++) begin
      for (int lane = 0; lane < RowBytes; lane++) begin
        logic [WindowPtrW-1:0] position;
        logic [  WindowPtrW:0] offset;

        position = WindowPtrW'(row * RowBytes + lane);
        if (position >= write_ptr_q) begin
          offset = (WindowPtrW + 1)'(position - write_ptr_q);
        end else begin
          offset = (WindowPtrW + 1)'(position) + (WindowPtrW + 1)'(WindowBytes) -
              (WindowPtrW + 1)'(write_ptr_q);
        end
        append_en[row][lane] = f2_valid_q && (offset < (WindowPtrW + 1)'(f2_count_q));
        window_d[row][lane]  = append_en[row][lane] ? append_vec[lane] : window_q[row][lane];
      end
    end
  end

  for (genvar row = 0; row < WindowRows; row++) begin : gen_window_row
    for (genvar lane = 0; lane < RowBytes; lane++) begin : gen_window_byte
      always_ff @(posedge clk) begin
        if (append_en[row][lane]) begin
          window_q[row][lane] <= window_d[row][lane];
        end
      end
    end
  end

  // pointers and count
  logic [   TakeSteps-1:0][  WindowPtrW-1:0] read_step;
  logic [   TakeSteps-1:0][WindowCountW-1:0] count_step;
  logic [  WindowPtrW-1:0]                   read_ptr_d;
  logic [WindowCountW-1:0]                   count_d;
  logic [WindowCountW-1:0]                   count_base;

  assign count_base = window_count_q + (f2_valid_q ? WindowCountW'(f2_count_q) : '0);

  always_comb begin
    read_ptr_d = '0;
    count_d    = '0;
    for (int step = 0; step < TakeSteps; step++) begin
      read_step[step]  = ring_add(read_ptr_q, SegW'(step));
      count_step[step] = count_base - WindowCountW'(step);
      read_ptr_d       = read_ptr_d | (read_step[step] & {WindowPtrW{take_hot[step]}});
      count_d          = count_d | (count_step[step] & {WindowCountW{take_hot[step]}});
    end
  end

  assign count_en = (pkt_rbuf_take != '0) || f2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q     <= '0;
      write_ptr_q    <= '0;
      window_count_q <= '0;
    end else if (count_en) begin
      read_ptr_q     <= read_ptr_d;
      write_ptr_q    <= ring_add(write_ptr_q, f2_valid_q ? f2_count_q : '0);
      window_count_q <= count_d;
    end
  end

  // OFFER
  // The offer register takes the bytes from the next read pointer out of the
  // ring's next state, so it shows the bytes of this cycle's fetch and take
  // one cycle later, as a read of the ring would.
  localparam int ReachIndexW = $clog2(ReachRows * RowBytes);

  logic [         ReachRows-1:0][  RowBytes-1:0][7:0] reach_rows;
  logic [ReachRows*RowBytes-1:0][           7:0]      reach_bytes;
  logic [        ReachBytes-1:0][           7:0]      reach;
  logic [         TakeSteps-1:0][OfferBytes-1:0][7:0] offer_step;
  logic [        OfferBytes-1:0][           7:0]      offer_d;
  logic [        OfferBytes-1:0][           7:0]      offer_q;
  logic                                               offer_en;

  always_comb begin
    for (int row = 0; row < ReachRows; row++) begin
      reach_rows[row] = window_d[row_add(read_ptr_q[WindowPtrW-1:ByteW], WindowRowW'(row))];
    end
    reach_bytes = reach_rows;
    for (int index = 0; index < ReachBytes; index++) begin
      reach[index] = reach_bytes[ReachIndexW'(index)+ReachIndexW'(read_ptr_q[ByteW-1:0])];
    end
  end

  always_comb begin
    offer_d = '0;
    for (int step = 0; step < TakeSteps; step++) begin
      for (int index = 0; index < OfferBytes; index++) begin
        offer_step[step][index] = reach[step+index];
      end
      offer_d = offer_d | (offer_step[step] & {(8 * OfferBytes) {take_hot[step]}});
    end
  end

  assign offer_en = count_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= '0;
    end else if (offer_en) begin
      offer_q <= offer_d;
    end
  end

  assign window_count  = window_count_q;
  assign window_base   = count_base;
  assign rbuf_pkt_data = offer_q;

endmodule
