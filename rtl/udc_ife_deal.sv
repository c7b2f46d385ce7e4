// Deal buffer of one slice column and the group former that issues its groups.
module udc_ife_deal
  import udc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  udc_cfg_sets_t               cfg_sets,
    input  logic                        ife_deal_frame_valid,
    input  logic                        ife_deal_frame_set,
    input  logic                        ife_deal_wr_valid,
    input  udc_pixel_t    [BeatPix-1:0] ife_deal_wr_pix,
    input  logic                        rbuf_deal_stop,
    output logic                        deal_ife_group_valid,
    output udc_sgroup_t                 deal_ife_group
);

  localparam int unsigned DealWords = DealPixels / BeatPix;
  localparam int unsigned WordAddrW = $clog2(DealWords);
  localparam int unsigned WordPtrW = WordAddrW + 1;  // wrap bit
  localparam int unsigned WordW = BeatPix * NumComp * SampleW;
  localparam int unsigned SlotW = $clog2(BeatPix);
  localparam int unsigned GroupSlots = 2;  // formed groups, join stage included
  localparam int unsigned GroupSlotW = $clog2(GroupSlots + 1);
  localparam int unsigned FrameSlots = 2;  // frame in hand and the next one
  localparam int unsigned FrameSlotW = $clog2(FrameSlots + 1);
  localparam int unsigned RemainW = SliceWidthW;
  localparam int unsigned LineWordW = PosW - SlotW + 1;  // words of a line read so far
  localparam int unsigned ChromaPosW = PosW;  // holds 3u + 2 past the line end
  localparam logic [1:0] FullLastPix = 2'(GroupPix - 1);

  typedef udc_pixel_t [BeatPix-1:0] word_t;

  typedef struct packed {
    logic [SliceWidthW-1:0] width;
    logic [ChromaPosW-1:0]  chroma_last;
    logic                   subsampled;
    logic                   shared;           // 4:2:0
    logic [LineW-1:0]       slice_line_last;
    logic [PicHeightW-1:0]  pic_line_last;
    logic                   odd_height;
  } geometry_t;

  // FRAME QUEUE
  logic        [FrameSlots-1:0]                         frame_set_q;
  logic                                                 frame_head_q;
  logic        [FrameSlotW-1:0]                         frame_count_q;
  logic                                                 frame_tail;
  logic                                                 frame_valid;
  logic                                                 frame_set;
  logic                                                 frame_pop;
  logic                                                 frame_full;

  // FRAME GEOMETRY
  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t                                             bind_cfg;
  // verilator lint_on UNUSEDSIGNAL
  geometry_t                                            bind_geometry;
  geometry_t                                            head_geometry_q;
  geometry_t                                            next_geometry_q;
  logic                                                 head_from_bind;
  logic                                                 head_load;
  logic                                                 next_load;

  // DEAL RAM
  logic        [  WordPtrW-1:0]                         wr_ptr_q;
  logic        [  WordPtrW-1:0]                         rd_ptr_q;
  logic        [     WordW-1:0]                         ram_rdata;
  word_t                                                ram_word;

  // READ STAGE
  logic        [      PosW-1:0]                         pos_q;
  logic        [    GroupW-1:0]                         group_q;
  logic        [     LineW-1:0]                         line_q;
  logic        [PicHeightW-1:0]                         pic_line_q;
  logic        [   RemainW-1:0]                         read_remain;
  logic                                                 read_line_last;
  logic        [           1:0]                         read_last_pix;
  logic                                                 read_need_word;
  logic                                                 read_word_ready;
  logic                                                 read_slot_free;
  logic                                                 read_go;
  logic                                                 read_word;
  logic                                                 read_slice_last;
  logic                                                 read_frame_last;
  logic        [           1:0]                         read_chroma_lines;
  udc_gtag_t                                            read_tag;
  logic        [ LineWordW-1:0]                         line_words_q;
  logic        [ LineWordW-1:0]                         read_luma_top;
  logic        [ LineWordW-1:0]                         read_chroma_top;
  logic        [ LineWordW-1:0]                         read_top;
  logic                                                 read_two_words;
  logic                                                 read_fetch;
  logic                                                 read_subsampled;
  logic        [   NumComp-1:1]                         read_codes;
  logic        [ChromaPosW-1:0]                         read_unit_pos;
  logic        [ChromaPosW-1:0]                         read_chroma_last;
  logic        [  GroupPix-1:0]                         read_from_new;
  logic        [  GroupPix-1:0][  SlotW-1:0]            read_slot;
  logic        [  GroupPix-1:0][NumComp-1:1]            read_chroma_new;
  logic        [  GroupPix-1:0][NumComp-1:1][SlotW-1:0] read_chroma_slot;

  // JOIN STAGE
  logic                                                 join_valid_q;
  logic                                                 join_word_q;
  udc_gtag_t                                            join_tag_q;
  logic        [  GroupPix-1:0]                         join_from_new_q;
  logic        [  GroupPix-1:0][  SlotW-1:0]            join_slot_q;
  logic        [  GroupPix-1:0][NumComp-1:1]            join_chroma_new_q;
  logic        [  GroupPix-1:0][NumComp-1:1][SlotW-1:0] join_chroma_slot_q;
  logic        [   NumComp-1:1]                         join_codes_q;
  word_t                                                held_word_q;
  udc_sample_t [           1:0][NumComp-1:1]            older_chroma_q;  // even slots
  udc_sample_t                                          older_luma_q;  // last slot
  word_t                                                join_newest;
  udc_sgroup_t                                          join_group;

  // GROUP QUEUE AND ISSUE
  udc_sgroup_t [GroupSlots-1:0]                         slot_group_q;
  logic                                                 slot_wr_q;
  logic                                                 slot_rd_q;
  logic        [GroupSlotW-1:0]                         slot_count_q;
  logic        [           1:0]                         wait_q;
  logic                                                 issue;

  // FRAME QUEUE
  // Frames of this column are taken in order. At most two are bound at a
  // time, so two entries cannot overflow.
  assign frame_valid = (frame_count_q != '0);
  assign frame_full  = (frame_count_q == FrameSlotW'(FrameSlots));
  assign frame_tail  = frame_head_q ^ frame_valid;
  assign frame_set   = frame_set_q[frame_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_set_q   <= '0;
      frame_head_q  <= 1'b0;
      frame_count_q <= '0;
    end else if (ife_deal_frame_valid || frame_pop) begin
      if (ife_deal_frame_valid) begin
        frame_set_q[frame_tail] <= ife_deal_frame_set;
      end
      if (frame_pop) begin
        frame_head_q <= !frame_head_q;
      end
      frame_count_q <= frame_count_q + FrameSlotW'(ife_deal_frame_valid) - FrameSlotW'(frame_pop);
    end
  end

  // DEAL RAM
  // One word holds four pixels of a line, so a beat is one write and a
  // group needs at most one new word.
  udc_ram_1r1w #(
      .Depth(DealWords),
      .Width(WordW)
  ) u_ram (
      .clk  (clk),
      .re   (read_word),
      .raddr(rd_ptr_q[WordAddrW-1:0]),
      .rdata(ram_rdata),
      .we   (ife_deal_wr_valid),
      .waddr(wr_ptr_q[WordAddrW-1:0]),
      .wdata(WordW'(ife_deal_wr_pix))
  );

  assign ram_word = word_t'(ram_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (ife_deal_wr_valid) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (read_word) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  // FRAME GEOMETRY
  // The head frame's geometry is held in a register of its own, so the read stage starts at a
  // flop and not at a set select. It loads when the frame becomes the head, at its bind or at
  // the pop of the frame ahead, so a frame keeps the geometry it was bound with.
  assign bind_cfg = cfg_sets[ife_deal_frame_set];

  always_comb begin
    bind_geometry.width           = bind_cfg.slice_width;
    bind_geometry.chroma_last     = ChromaPosW'(bind_cfg.slice_width >> 1) - 1'b1;
    bind_geometry.subsampled      = (bind_cfg.chroma != Chroma444);
    bind_geometry.shared          = (bind_cfg.chroma == Chroma420);
    bind_geometry.slice_line_last = LineW'(bind_cfg.slice_height - 1'b1);
    bind_geometry.pic_line_last   = bind_cfg.pic_height - 1'b1;
    bind_geometry.odd_height      = bind_cfg.pic_height[0];
  end

  assign head_from_bind = ife_deal_frame_valid && (frame_count_q == FrameSlotW'(frame_pop));
  assign head_load = head_from_bind || (frame_pop && frame_full);
  assign next_load = ife_deal_frame_valid && !head_from_bind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_geometry_q <= '0;
    end else if (head_load) begin
      head_geometry_q <= frame_full ? next_geometry_q : bind_geometry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_geometry_q <= '0;
    end else if (next_load) begin
      next_geometry_q <= bind_geometry;
    end
  end

  // READ STAGE
  assign read_remain = head_geometry_q.width - RemainW'(pos_q);
  assign read_line_last = (read_remain <= RemainW'(GroupPix));
  assign read_last_pix = read_line_last ? 2'(read_remain - 1'b1) : FullLastPix;

  // CHROMA UNITS
  // In 4:2:2 and 4:2:0 chroma sample t of a line sits in the even slot 2t of the beats. Cb
  // unit u is coded in group 2u and Cr unit u in group min(2u + 1, G - 1), so group k codes
  // unit k >> 1 of either, and its samples are 3u to 3u + 2, the last real one repeated.
  assign read_subsampled = head_geometry_q.subsampled;
  assign read_unit_pos = ChromaPosW'(pos_q >> 1) - ChromaPosW'(group_q[0]);  // 3u
  assign read_chroma_last = head_geometry_q.chroma_last;
  assign read_codes[1] = !read_subsampled || (read_chroma_lines[0] && !group_q[0]);
  assign read_codes[2] = !read_subsampled ||
      (read_chroma_lines[1] && (group_q[0] || read_line_last));

  // WORDS OF THE GROUP
  // Lines start on a word. A group needs every word up to the one holding its last pixel,
  // and a Cb unit also the one holding its last chroma sample, up to a word past its own
  // pixels. When both are still to be read, the first is read alone in a cycle before.
  always_comb begin
    logic [ChromaPosW-1:0] chroma_top;
    chroma_top = read_unit_pos + ChromaPosW'(GroupPix - 1);
    if (chroma_top > read_chroma_last) begin
      chroma_top = read_chroma_last;
    end
    read_chroma_top = (read_subsampled && (read_codes != '0)) ? LineWordW'(chroma_top >> 1) : '0;
  end

  assign read_luma_top = LineWordW'((pos_q + PosW'(read_last_pix)) >> SlotW);
  assign read_top = (read_chroma_top > read_luma_top) ? read_chroma_top : read_luma_top;
  assign read_need_word = (read_top >= line_words_q);
  assign read_two_words = (read_top > line_words_q);
  assign read_word_ready = (wr_ptr_q != rd_ptr_q);
  assign read_slot_free = (GroupSlotW'(join_valid_q) + slot_count_q) < GroupSlotW'(GroupSlots);
  assign read_go = frame_valid && read_slot_free && !read_two_words &&
      (!read_need_word || read_word_ready);
  assign read_fetch = frame_valid && read_two_words && read_word_ready;
  assign read_word = read_go ? read_need_word : read_fetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_words_q <= '0;
    end else if (read_word || (read_go && read_line_last)) begin
      line_words_q <= (read_go && read_line_last) ? '0 : line_words_q + 1'b1;
    end
  end

  assign read_slice_last = read_line_last && (line_q == head_geometry_q.slice_line_last);
  assign read_frame_last = read_line_last && (pic_line_q == head_geometry_q.pic_line_last);
  assign frame_pop = read_go && read_frame_last;

  // In 4:2:0 even picture lines carry Cb and odd lines Cr, and the last
  // line of an odd-height picture carries both.
  always_comb begin
    if (!head_geometry_q.shared) begin
      read_chroma_lines = 2'b11;
    end else if ((pic_line_q == head_geometry_q.pic_line_last) && head_geometry_q.odd_height) begin
      read_chroma_lines = 2'b11;
    end else begin
      read_chroma_lines = pic_line_q[0] ? 2'b10 : 2'b01;
    end
  end

  always_comb begin
    read_tag              = '0;
    read_tag.set_id       = frame_set;
    read_tag.frame_first  = (group_q == '0) && (pic_line_q == '0);
    read_tag.frame_last   = read_frame_last;
    read_tag.slice_first  = (group_q == '0) && (line_q == '0);
    read_tag.slice_last   = read_slice_last;
    read_tag.line_first   = (group_q == '0);
    read_tag.line_last    = read_line_last;
    read_tag.first_line   = (line_q == '0);
    read_tag.chroma_lines = read_chroma_lines;
    read_tag.group        = group_q;
    read_tag.line         = line_q;
    read_tag.last_pix     = read_last_pix;
  end

  // Pixel j of the group is position min(j, last_pix) of the group. A sample
  // comes from the newest word read or the one before it.
  always_comb begin
    for (int unsigned pix = 0; pix < GroupPix; pix++) begin
      logic [PosW-1:0] place;

      place = pos_q + PosW'((2'(pix) > read_last_pix) ? read_last_pix : 2'(pix));
      read_from_new[pix] = (LineWordW'(place >> SlotW) == read_top);
      read_slot[pix] = place[SlotW-1:0];
    end
  end

  always_comb begin
    for (int unsigned pix = 0; pix < GroupPix; pix++) begin
      logic [ChromaPosW-1:0] sample;

      sample = read_unit_pos + ChromaPosW'(pix);
      if (sample > read_chroma_last) begin
        sample = read_chroma_last;
      end
      for (int unsigned comp = 1; comp < NumComp; comp++) begin
        if (read_subsampled) begin
          read_chroma_new[pix][comp]  = (LineWordW'(sample >> 1) == read_top);
          read_chroma_slot[pix][comp] = {sample[0], 1'b0};
        end else begin
          read_chroma_new[pix][comp]  = read_from_new[pix];
          read_chroma_slot[pix][comp] = read_slot[pix];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q      <= '0;
      group_q    <= '0;
      line_q     <= '0;
      pic_line_q <= '0;
    end else if (read_go) begin
      if (!read_line_last) begin
        pos_q   <= pos_q + PosW'(GroupPix);
        group_q <= group_q + 1'b1;
      end else begin
        pos_q      <= '0;
        group_q    <= '0;
        line_q     <= read_slice_last ? '0 : line_q + 1'b1;
        pic_line_q <= read_frame_last ? '0 : pic_line_q + 1'b1;
      end
    end
  end

  // JOIN STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= 1'b0;
      join_word_q  <= 1'b0;
    end else if (read_go || read_word || join_valid_q || join_word_q) begin
      join_valid_q <= read_go;
      join_word_q  <= read_word;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      join_tag_q         <= read_tag;
      join_from_new_q    <= read_from_new;
      join_slot_q        <= read_slot;
      join_chroma_new_q  <= read_chroma_new;
      join_chroma_slot_q <= read_chroma_slot;
      join_codes_q       <= read_codes;
    end
  end

  // A component a subsampled group does not code is zero.
  assign join_newest = join_word_q ? ram_word : held_word_q;

  always_comb begin
    join_group.tag = join_tag_q;
    for (int unsigned pix = 0; pix < GroupPix; pix++) begin
      if (join_from_new_q[pix]) begin
        join_group.pix[pix][0] = join_newest[join_slot_q[pix]][0];
      end else if (join_word_q) begin
        join_group.pix[pix][0] = held_word_q[join_slot_q[pix]][0];
      end else begin
        join_group.pix[pix][0] = older_luma_q;
      end
      for (int unsigned comp = 1; comp < NumComp; comp++) begin
        if (join_chroma_new_q[pix][comp]) begin
          join_group.pix[pix][comp] = join_newest[join_chroma_slot_q[pix][comp]][comp];
        end else if (join_word_q) begin
          join_group.pix[pix][comp] = held_word_q[join_chroma_slot_q[pix][comp]][comp];
        end else begin
          join_group.pix[pix][comp] = older_chroma_q[join_chroma_slot_q[pix][comp][1]][comp];
        end
        if (!join_codes_q[comp]) begin
          join_group.pix[pix][comp] = '0;
        end
      end
    end
  end

  // The RAM output is copied, because a later read replaces it while the
  // next group may still take pixels from this word. After a Cb unit has
  // read a word ahead, the next group reaches back one word further, for
  // the chroma slots and the last pixel of that word.
  always_ff @(posedge clk) begin
    if (join_word_q) begin
      held_word_q  <= ram_word;
      older_luma_q <= held_word_q[BeatPix-1][0];
      for (int unsigned comp = 1; comp < NumComp; comp++) begin
        older_chroma_q[0][comp] <= held_word_q[0][comp];
        older_chroma_q[1][comp] <= held_word_q[2][comp];
      end
    end
  end

  // GROUP QUEUE
  always_ff @(posedge clk) begin
    if (join_valid_q) begin
      slot_group_q[slot_wr_q] <= join_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr_q    <= 1'b0;
      slot_rd_q    <= 1'b0;
      slot_count_q <= '0;
    end else if (join_valid_q || issue) begin
      if (join_valid_q) begin
        slot_wr_q <= !slot_wr_q;
      end
      if (issue) begin
        slot_rd_q <= !slot_rd_q;
      end
      slot_count_q <= slot_count_q + GroupSlotW'(join_valid_q) - GroupSlotW'(issue);
    end
  end

  // ISSUE
  // A group with last_pix + 1 real pixels keeps the next one last_pix cycles
  // back. The stop from the core gates the issue in its own cycle.
  assign deal_ife_group = slot_group_q[slot_rd_q];
  assign issue = (slot_count_q != '0) && (wait_q == '0) && !rbuf_deal_stop;
  assign deal_ife_group_valid = issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (issue || (wait_q != '0)) begin
      wait_q <= issue ? deal_ife_group.tag.last_pix : wait_q - 1'b1;
    end
  end

endmodule
