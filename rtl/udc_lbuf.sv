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

  localparam int unsigned LinePosW = PosW + 2;
  localparam int unsigned WordCountW = $clog2(MaxSliceWidth / 4) + 1;
  localparam int unsigned UnitW = GroupW - 1;

  // Each component has a lane of its own, so a group writes exactly the components it codes
  // although the macros have no write mask. A subsampled chroma lane is indexed by chroma
  // position, and a 4:2:0 lane skips the lines that do not carry its component, so it
  // keeps the nearest earlier line that did.
  typedef struct packed {
    logic                  active;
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
      lane.active = 1'b1;
      lane.line_first = tag.line_first;
      lane.line_last = tag.line_last;
      lane.first_line = tag.first_line;
      lane.last = tag.last_pix;
    end else begin
      lane.active = (comp == 1) ? tag.chroma_lines[0] && !tag.group[0] :
          tag.chroma_lines[1] && (tag.group[0] || tag.line_last);
      lane.line_first = (unit == '0);
      lane.line_last = (remain <= LinePosW'(GroupPix));
      lane.first_line = tag.first_line || ((cfg.chroma == Chroma420) && (tag.line == LineW'(1)));
      lane.last = lane.line_last ? 2'(remain - LinePosW'(1)) : 2'(GroupPix - 1);
    end
    return lane;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // LANES
  udc_cfg_t group_cfg;
  udc_cfg_t write_cfg;
  logic     slice_start;
  logic     window_valid_q1;

  assign group_cfg = cfg_sets[ife_lbuf_group_tag.set_id];
  assign write_cfg = cfg_sets[pred_lbuf_wr_tag.set_id];
  assign slice_start = ife_lbuf_group_valid && ife_lbuf_group_tag.line_first &&
      ife_lbuf_group_tag.first_line;

  for (genvar c = 0; c < NumComp; c++) begin : gen_lane
    // A group reads and a write sets different fields of its lane.
    // verilator lint_off UNUSEDSIGNAL
    lane_group_t                   group_lane;
    lane_group_t                   write_lane;
    // verilator lint_on UNUSEDSIGNAL
    udc_sample_t [   GroupPix-1:0] write_samples;
    udc_sample_t [AboveWindow-1:0] lane_window;

    assign group_lane = lane_group(group_cfg, ife_lbuf_group_tag, c);
    assign write_lane = lane_group(write_cfg, pred_lbuf_wr_tag, c);

    for (genvar j = 0; j < GroupPix; j++) begin : gen_sample
      assign write_samples[j] = pred_lbuf_wr_pix[j][c];
    end

    udc_lbuf_lane u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .slice_start     (slice_start),
        .group_valid     (ife_lbuf_group_valid && group_lane.active),
        .group_pos       (group_lane.pos),
        .group_last_pos  (group_lane.last_pos),
        .group_words     (group_lane.words),
        .group_line_first(group_lane.line_first),
        .group_line_last (group_lane.line_last),
        .group_first_line(group_lane.first_line),
        .window          (lane_window),
        .wr_valid        (pred_lbuf_wr_valid && pred_lbuf_wr_comp[c]),
        .wr_pos          (write_lane.pos),
        .wr_last         (write_lane.last),
        .wr_line_first   (write_lane.line_first),
        .wr_line_last    (write_lane.line_last),
        .wr_first_line   (write_lane.first_line),
        .wr_samples      (write_samples)
    );

    for (genvar o = 0; o < AboveWindow; o++) begin : gen_window
      assign lbuf_pred_above[o][c] = lane_window[o];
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
