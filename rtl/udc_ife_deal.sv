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
  localparam logic [1:0] FullLastPix = 2'(GroupPix - 1);

  typedef udc_pixel_t [BeatPix-1:0] word_t;

  // FRAME QUEUE
  logic        [FrameSlots-1:0]            frame_set_q;
  logic                                    frame_head_q;
  logic        [FrameSlotW-1:0]            frame_count_q;
  logic                                    frame_tail;
  logic                                    frame_valid;
  logic                                    frame_set;
  logic                                    frame_pop;

  // DEAL RAM
  logic        [  WordPtrW-1:0]            wr_ptr_q;
  logic        [  WordPtrW-1:0]            rd_ptr_q;
  logic        [     WordW-1:0]            ram_rdata;
  word_t                                   ram_word;

  // READ STAGE
  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t                                cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      PosW-1:0]            pos_q;
  logic        [    GroupW-1:0]            group_q;
  logic        [     LineW-1:0]            line_q;
  logic        [PicHeightW-1:0]            pic_line_q;
  logic        [   RemainW-1:0]            read_remain;
  logic                                    read_line_last;
  logic        [           1:0]            read_last_pix;
  logic        [     SlotW-1:0]            read_offset;
  logic                                    read_need_word;
  logic                                    read_word_ready;
  logic                                    read_slot_free;
  logic                                    read_go;
  logic                                    read_word;
  logic                                    read_slice_last;
  logic                                    read_frame_last;
  logic        [           1:0]            read_chroma_lines;
  udc_gtag_t                               read_tag;
  logic        [  GroupPix-1:0]            read_from_new;
  logic        [  GroupPix-1:0][SlotW-1:0] read_slot;

  // JOIN STAGE
  logic                                    join_valid_q;
  logic                                    join_word_q;
  udc_gtag_t                               join_tag_q;
  logic        [  GroupPix-1:0]            join_from_new_q;
  logic        [  GroupPix-1:0][SlotW-1:0] join_slot_q;
  word_t                                   held_word_q;
  udc_sgroup_t                             join_group;

  // GROUP QUEUE AND ISSUE
  udc_sgroup_t [GroupSlots-1:0]            slot_group_q;
  logic                                    slot_wr_q;
  logic                                    slot_rd_q;
  logic        [GroupSlotW-1:0]            slot_count_q;
  logic        [           1:0]            wait_q;
  logic                                    issue;

  // FRAME QUEUE
  // Frames of this column are taken in order. At most two are bound at a
  // time, so two entries cannot overflow.
  assign frame_valid = (frame_count_q != '0);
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

  // READ STAGE
  assign cfg = cfg_sets[frame_set];
  assign read_remain = cfg.slice_width - RemainW'(pos_q);
  assign read_line_last = (read_remain <= RemainW'(GroupPix));
  assign read_last_pix = read_line_last ? 2'(read_remain - 1'b1) : FullLastPix;
  assign read_offset = pos_q[SlotW-1:0];

  // Lines start on a word, so a group needs a new word when it starts one
  // or runs past the word it shares with the previous group.
  assign read_need_word = (read_offset == '0) ||
      (((SlotW + 1)'(read_offset) + (SlotW + 1)'(read_last_pix)) >= (SlotW + 1)'(BeatPix));
  assign read_word_ready = (wr_ptr_q != rd_ptr_q);
  assign read_slot_free = (GroupSlotW'(join_valid_q) + slot_count_q) < GroupSlotW'(GroupSlots);
  assign read_go = frame_valid && read_slot_free && (!read_need_word || read_word_ready);
  assign read_word = read_go && read_need_word;

  assign read_slice_last = read_line_last && (line_q == LineW'(cfg.slice_height - 1'b1));
  assign read_frame_last = read_line_last && (pic_line_q == cfg.pic_height - 1'b1);
  assign frame_pop = read_go && read_frame_last;

  // In 4:2:0 even picture lines carry Cb and odd lines Cr, and the last
  // line of an odd-height picture carries both.
  always_comb begin
    if (cfg.chroma != Chroma420) begin
      read_chroma_lines = 2'b11;
    end else if (read_frame_last && cfg.pic_height[0]) begin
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

  // Pixel j of the group is position min(j, last_pix) of the group. Positions
  // past the word held from the previous group come from the new word.
  always_comb begin
    for (int unsigned pix = 0; pix < GroupPix; pix++) begin
      logic [SlotW:0] place;

      place = (SlotW + 1)'(read_offset) +
          (SlotW + 1)'((2'(pix) > read_last_pix) ? read_last_pix : 2'(pix));
      read_from_new[pix] = (read_offset == '0) || place[SlotW];
      read_slot[pix] = place[SlotW-1:0];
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
    end else if (read_go || join_valid_q) begin
      join_valid_q <= read_go;
      join_word_q  <= read_word;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      join_tag_q      <= read_tag;
      join_from_new_q <= read_from_new;
      join_slot_q     <= read_slot;
    end
  end

  always_comb begin
    join_group.tag = join_tag_q;
    for (int unsigned pix = 0; pix < GroupPix; pix++) begin
      join_group.pix[pix] = join_from_new_q[pix] ? ram_word[join_slot_q[pix]] :
          held_word_q[join_slot_q[pix]];
    end
  end

  // The RAM output is copied, because a later read replaces it while the
  // next group may still take pixels from this word.
  always_ff @(posedge clk) begin
    if (join_valid_q && join_word_q) begin
      held_word_q <= ram_word;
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
