// Line store: the previous reconstructed line of each component of the slice.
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

  localparam int unsigned LinePosW = PosW + 2;  // signed, covers p - 2 to p + 4
  localparam int unsigned WordPix = 4;
  localparam int unsigned SlotW = $clog2(WordPix);
  localparam int unsigned WordAddrW = $clog2(MaxSliceWidth / WordPix);
  localparam int unsigned WordCountW = WordAddrW + 1;
  localparam int unsigned WindowWords = 3;
  localparam int unsigned EntryW = $clog2(WindowWords);
  localparam int unsigned WindowPix = WindowWords * WordPix;
  localparam int unsigned WindowBack = 2;
  localparam int unsigned QueueCountW = 3;
  localparam int unsigned UnitW = GroupW - 1;
  localparam int unsigned PositionSets = 2;  // luma, chroma

  // Each component has a lane of its own, so a group writes exactly the components it codes
  // although the macros have no write mask. A subsampled chroma lane is indexed by chroma
  // position, and a 4:2:0 lane skips the lines that do not carry its component, so it
  // keeps the nearest earlier line that did.
  typedef struct packed {
    logic [LinePosW-1:0]   pos;
    logic [LinePosW-1:0]   last_pos;
    logic [WordCountW-1:0] words;
    logic                  line_first;
    logic                  line_last;
    logic                  first_line;
    logic [1:0]            last;
  } lane_group_t;

  // LANE GEOMETRY
  // Chroma unit u of a subsampled line covers chroma positions 3u to 3u + 2. Cb unit u is
  // coded in group 2u and Cr unit u in group min(2u + 1, G - 1), so group k codes unit
  // k >> 1 of either. A 4:2:0 component first appears on slice line 0 or 1.
  // verilator lint_off UNUSEDSIGNAL
  function automatic lane_group_t lane_group(input udc_cfg_t cfg, input udc_gtag_t tag,
                                             input int unsigned comp);
    lane_group_t                lane;
    logic                       subsampled;
    logic        [   UnitW-1:0] unit;
    logic        [LinePosW-1:0] width;
    logic        [LinePosW-1:0] remain;
    subsampled = (comp != 0) && (cfg.chroma != Chroma444);
    unit = UnitW'(tag.group >> 1);
    width = subsampled ? LinePosW'(cfg.slice_width >> 1) : LinePosW'(cfg.slice_width);
    lane.pos = subsampled ? LinePosW'(unit) * LinePosW'(GroupPix) :
        LinePosW'(tag.group) * LinePosW'(GroupPix);
    lane.last_pos = width - LinePosW'(1);
    lane.words = WordCountW'((width + LinePosW'(3)) >> 2);
    remain = width - lane.pos;
    if (!subsampled) begin
      lane.line_first = tag.line_first;
      lane.line_last = tag.line_last;
      lane.first_line = tag.first_line;
      lane.last = tag.last_pix;
    end else begin
      lane.line_first = (unit == '0);
      lane.line_last = (remain <= LinePosW'(GroupPix));
      lane.first_line = tag.first_line || ((cfg.chroma == Chroma420) && (tag.line == LineW'(1)));
      lane.last = lane.line_last ? 2'(remain - LinePosW'(1)) : 2'(GroupPix - 1);
    end
    return lane;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // POSITION SETS
  // The two chroma lanes always share their positions, so the window is decoded once for
  // luma and once for chroma.
  udc_cfg_t                                                       group_cfg;
  udc_cfg_t                                                       write_cfg;
  logic                                                           slice_start;
  logic                                                           window_valid_q1;
  lane_group_t [PositionSets-1:0]                                 group_place;
  lane_group_t [PositionSets-1:0]                                 write_place;
  logic        [PositionSets-1:0][AboveWindow-1:0][WindowPix-1:0] window_pick_q1;
  logic        [PositionSets-1:0][QueueCountW-1:0]                group_pop_q1;

  assign group_cfg = cfg_sets[ife_lbuf_group_tag.set_id];
  assign write_cfg = cfg_sets[pred_lbuf_wr_tag.set_id];
  assign slice_start = ife_lbuf_group_valid && ife_lbuf_group_tag.line_first &&
      ife_lbuf_group_tag.first_line;

  for (genvar set = 0; set < PositionSets; set++) begin : gen_position
    logic [  WordAddrW-1:0]                low_word;
    logic [  WordAddrW-1:0]                next_low;
    logic [AboveWindow-1:0][WindowPix-1:0] window_pick;
    logic [QueueCountW-1:0]                group_pop;

    assign group_place[set] = lane_group(group_cfg, ife_lbuf_group_tag, set);
    assign write_place[set] = lane_group(write_cfg, pred_lbuf_wr_tag, set);

    assign low_word = (group_place[set].pos < LinePosW'(WindowBack)) ? '0 :
        WordAddrW'((group_place[set].pos - LinePosW'(WindowBack)) >> SlotW);
    assign next_low = WordAddrW'((group_place[set].pos + LinePosW'(GroupPix - WindowBack)) >> SlotW);

    always_comb begin
      for (int o = 0; o < AboveWindow; o++) begin
        logic [LinePosW-1:0] pos;
        logic [  EntryW-1:0] entry;
        pos = group_place[set].pos + LinePosW'(o) - LinePosW'(WindowBack);
        if (pos[LinePosW-1]) begin
          pos = '0;
        end else if (pos > group_place[set].last_pos) begin
          pos = group_place[set].last_pos;
        end
        entry = EntryW'(WordAddrW'(pos >> SlotW) - low_word);
        window_pick[o] = WindowPix'(1) << (int'(entry) * WordPix + int'(pos[SlotW-1:0]));
      end
    end

    // Words leave the queue once no later group of the line needs them. A first line has
    // no line above, so it leaves the queue to the next line.
    always_comb begin
      if (group_place[set].first_line) begin
        group_pop = '0;
      end else if (group_place[set].line_last) begin
        group_pop = QueueCountW'(group_place[set].words - WordCountW'(low_word));
      end else begin
        group_pop = QueueCountW'(next_low - low_word);
      end
    end

    always_ff @(posedge clk) begin
      if (ife_lbuf_group_valid) begin
        window_pick_q1[set] <= window_pick;
        group_pop_q1[set]   <= group_pop;
      end
    end
  end

  // LANES
  // Cb unit u is coded in group 2u and Cr unit u in group min(2u + 1, G - 1).
  logic [NumComp-1:0] group_codes;

  always_comb begin
    group_codes = '1;
    if (group_cfg.chroma != Chroma444) begin
      group_codes[1] = ife_lbuf_group_tag.chroma_lines[0] && !ife_lbuf_group_tag.group[0];
      group_codes[2] = ife_lbuf_group_tag.chroma_lines[1] &&
          (ife_lbuf_group_tag.group[0] || ife_lbuf_group_tag.line_last);
    end
  end

  for (genvar c = 0; c < NumComp; c++) begin : gen_lane
    localparam int unsigned Set = (c == 0) ? 0 : 1;

    udc_sample_t [   GroupPix-1:0] write_samples;
    udc_sample_t [AboveWindow-1:0] lane_window;

    for (genvar j = 0; j < GroupPix; j++) begin : gen_sample
      assign write_samples[j] = pred_lbuf_wr_pix[j][c];
    end

    udc_lbuf_lane u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .slice_start     (slice_start),
        .early_fetch     (early_fetch_q[c]),
        .group_valid     (ife_lbuf_group_valid && group_codes[c]),
        .group_words     (group_place[Set].words),
        .group_line_first(group_place[Set].line_first),
        .group_first_line(group_place[Set].first_line),
        .window_pick_q1  (window_pick_q1[Set]),
        .group_pop_q1    (group_pop_q1[Set]),
        .window          (lane_window),
        .wr_valid        (pred_lbuf_wr_valid && pred_lbuf_wr_comp[c]),
        .wr_pos          (write_place[Set].pos),
        .wr_last         (write_place[Set].last),
        .wr_line_first   (write_place[Set].line_first),
        .wr_line_last    (write_place[Set].line_last),
        .wr_first_line   (write_place[Set].first_line),
        .wr_samples      (write_samples)
    );

    for (genvar o = 0; o < AboveWindow; o++) begin : gen_window
      assign lbuf_pred_above[o][c] = lane_window[o];
    end
  end

  // EARLY FETCH
  // The lanes of subsampled chroma take partial words. The mode follows the group stream.
  logic [NumComp-1:0] early_fetch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_fetch_q <= '0;
    end else if (ife_lbuf_group_valid) begin
      early_fetch_q <= (group_cfg.chroma != Chroma444) ? 3'b110 : 3'b000;
    end
  end

  // WINDOW VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q1 <= 1'b0;
    end else if (ife_lbuf_group_valid || window_valid_q1) begin
      window_valid_q1 <= ife_lbuf_group_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_pred_above_valid <= 1'b0;
    end else if (window_valid_q1 || lbuf_pred_above_valid) begin
      lbuf_pred_above_valid <= window_valid_q1;
    end
  end

endmodule
