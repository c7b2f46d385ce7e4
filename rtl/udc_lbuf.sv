// Line store: the previous reconstructed line of each component of the slice.
module udc_lbuf
  import udc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  udc_cfg_sets_t                   cfg_sets,
    input  logic          [            1:0] cfg_sets_load,
    input  logic                            ife_lbuf_group_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  udc_gtag_t                       ife_lbuf_group_tag,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            lbuf_pred_above_valid,
    output udc_pixel_t    [AboveWindow-1:0] lbuf_pred_above,
    input  logic                            pred_lbuf_wr_valid,
    input  udc_gtag_t                       pred_lbuf_wr_tag,
    input  udc_pixel_t    [   GroupPix-1:0] pred_lbuf_wr_pix,
    input  logic          [    NumComp-1:0] pred_lbuf_wr_comp
);

  localparam int unsigned LinePosW = PosW + 2;
  localparam int unsigned WordPix = 4;
  localparam int unsigned SlotW = $clog2(WordPix);
  localparam int unsigned WordAddrW = $clog2(MaxSliceWidth / WordPix);
  localparam int unsigned WordCountW = WordAddrW + 1;
  localparam int unsigned WindowWords = 3;
  localparam int unsigned WindowPix = WindowWords * WordPix;
  localparam int unsigned WindowBack = 2;
  localparam int unsigned QueueCountW = 3;
  localparam int unsigned UnitW = GroupW - 1;
  localparam int unsigned PositionSets = 2;  // luma, chroma
  localparam int unsigned TailW = 2;

  // SET REGISTERS
  // A set is written CfgSettleCycles or more before its first group arrives. Its fields are
  // copied on its load strobe and the lane geometry is derived in the cycle after, so no path
  // runs from cfg_sets into the group or write-back logic.
  typedef struct packed {
    logic [SliceWidthW-1:0] slice_width;
    udc_chroma_e            chroma;
    logic [GroupW-1:0]      groups;
  } set_copy_t;

  typedef struct packed {
    logic [LinePosW-1:0]   width;        // samples in a line of the lane
    logic [WordCountW-1:0] words;
    logic [GroupW-1:0]     last_unit;
    logic [GroupW-1:0]     penult_unit;
    logic [TailW-1:0]      tail;         // samples of the last unit minus one
    logic                  narrow_tail;  // last unit of one sample
  } lane_set_t;

  typedef struct packed {
    logic                         subsampled;
    logic                         chroma420;
    lane_set_t [PositionSets-1:0] place;
  } set_geometry_t;

  // A subsampled line of W / 2 samples has ceil(G / 2) units.
  function automatic set_geometry_t derive(input set_copy_t copy);
    set_geometry_t geometry;
    geometry.subsampled = copy.chroma != Chroma444;
    geometry.chroma420  = copy.chroma == Chroma420;
    for (int set = 0; set < PositionSets; set++) begin
      logic                subsampled;
      logic [LinePosW-1:0] width;
      logic [  GroupW-1:0] unit_count;
      logic [LinePosW+1:0] tail;
      subsampled = (set != 0) && geometry.subsampled;
      width = subsampled ? LinePosW'(copy.slice_width >> 1) : LinePosW'(copy.slice_width);
      unit_count = subsampled ? GroupW'(((GroupW + 1)'(copy.groups) + 1'b1) >> 1) : copy.groups;
      tail = (LinePosW + 2)'(width) + (LinePosW + 2)'(2) -
          (LinePosW + 2)'(unit_count) * (LinePosW + 2)'(GroupPix);
      geometry.place[set].width = width;
      geometry.place[set].words = WordCountW'((width + LinePosW'(WordPix - 1)) >> SlotW);
      geometry.place[set].last_unit = unit_count - GroupW'(1);
      geometry.place[set].penult_unit = unit_count - GroupW'(2);
      geometry.place[set].tail = TailW'(tail);
      geometry.place[set].narrow_tail = tail == '0;
    end
    return geometry;
  endfunction

  set_copy_t     [1:0] set_copy_q;
  set_geometry_t [1:0] set_geometry_q;

  for (genvar s = 0; s < 2; s++) begin : gen_set
    logic derive_load_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_copy_q[s] <= '0;
      end else if (cfg_sets_load[s]) begin
        set_copy_q[s].slice_width <= cfg_sets[s].slice_width;
        set_copy_q[s].chroma      <= cfg_sets[s].chroma;
        set_copy_q[s].groups      <= cfg_sets[s].groups;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        derive_load_q <= 1'b0;
      end else if (cfg_sets_load[s] || derive_load_q) begin
        derive_load_q <= cfg_sets_load[s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_geometry_q[s] <= '0;
      end else if (derive_load_q) begin
        set_geometry_q[s] <= derive(set_copy_q[s]);
      end
    end
  end

  // WRITE-BACK PLACE
  // Each component has a lane of its own, so a group writes exactly the components it codes
  // although the macros have no write mask. A subsampled chroma lane is indexed by chroma
  // position, and a 4:2:0 lane skips the lines that do not carry its component, so it
  // keeps the nearest earlier line that did.
  typedef struct packed {
    logic [LinePosW-1:0] pos;
    logic                line_first;
    logic                line_last;
    logic                first_line;
    logic [1:0]          last;
  } lane_group_t;

  // Chroma unit u of a subsampled line covers chroma positions 3u to 3u + 2. Cb unit u is
  // coded in group 2u and Cr unit u in group min(2u + 1, G - 1), so group k codes unit
  // k >> 1 of either. A 4:2:0 component first appears on slice line 0 or 1.
  // verilator lint_off UNUSEDSIGNAL
  function automatic lane_group_t lane_group(input set_geometry_t geometry, input udc_gtag_t tag,
                                             input int unsigned comp);
    lane_group_t                lane;
    logic                       subsampled;
    logic        [   UnitW-1:0] unit;
    logic        [LinePosW-1:0] width;
    logic        [LinePosW-1:0] remain;
    subsampled = (comp != 0) && geometry.subsampled;
    unit = UnitW'(tag.group >> 1);
    width = geometry.place[comp!=0].width;
    lane.pos = subsampled ? LinePosW'(unit) * LinePosW'(GroupPix) :
        LinePosW'(tag.group) * LinePosW'(GroupPix);
    remain = width - lane.pos;
    if (!subsampled) begin
      lane.line_first = tag.line_first;
      lane.line_last = tag.line_last;
      lane.first_line = tag.first_line;
      lane.last = tag.last_pix;
    end else begin
      lane.line_first = (unit == '0);
      lane.line_last = (remain <= LinePosW'(GroupPix));
      lane.first_line = tag.first_line || (geometry.chroma420 && (tag.line == LineW'(1)));
      lane.last = lane.line_last ? 2'(remain - LinePosW'(1)) : 2'(GroupPix - 1);
    end
    return lane;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // WINDOW PICK
  // The window starts WindowBack positions before its unit. Units advance three positions
  // over words of four, so the start's slot in the lowest queue word repeats every four
  // units, and only the first and last units of a line clamp. The pick is registered as this
  // code and decoded in the cycle that selects the window, which keeps the logic between the
  // group tag and its first flop short.
  typedef struct packed {
    logic             first;  // unit 0, positions before the line clamp to it
    logic [1:0]       phase;  // unit modulo four
    logic             clamp;  // positions past the line clamp to its last
    logic [TailW-1:0] reach;  // last position of the line past the unit, when clamped
  } pick_code_t;

  function automatic int window_start(input logic first, input logic [1:0] phase);
    if (first) begin
      return -int'(WindowBack);
    end
    return (int'(phase) * GroupPix + WordPix - WindowBack) & (WordPix - 1);
  endfunction

  function automatic logic [AboveWindow-1:0][WindowPix-1:0] pick_decode(input pick_code_t code);
    logic [AboveWindow-1:0][WindowPix-1:0] pick;
    int                                    start;
    int                                    line_end;
    start = window_start(code.first, code.phase);
    line_end = start + int'(WindowBack) + int'(code.reach);
    for (int o = 0; o < AboveWindow; o++) begin
      int slot;
      slot = start + o;
      if (slot < 0) begin
        slot = 0;
      end else if (code.clamp && (slot > line_end)) begin
        slot = line_end;
      end
      pick[o] = WindowPix'(1) << slot;
    end
    return pick;
  endfunction

  // Words leave the queue once no later unit of the line needs them, which is every word
  // before the next unit's window, or the rest of the line after its last unit. A first
  // line has no line above, so it leaves the queue to the next line.
  function automatic logic [QueueCountW-1:0] pick_pop(input logic first, input logic [1:0] phase,
                                                      input logic [TailW-1:0] reach,
                                                      input logic last, input logic first_line);
    int start;
    start = window_start(first, phase);
    if (first_line) begin
      return '0;
    end else if (last) begin
      return QueueCountW'(((start + int'(WindowBack) + int'(reach)) >> SlotW) + 1);
    end
    return QueueCountW'((start + int'(GroupPix)) >> SlotW);
  endfunction

  // GROUP ARRIVAL
  // The two chroma lanes always share their positions, so the window is placed once for
  // luma and once for chroma.
  set_geometry_t                                                    group_geometry;
  set_geometry_t                                                    write_geometry;
  logic                                                             slice_start;
  logic                                                             window_valid_q1;
  logic          [PositionSets-1:0]                                 group_line_first;
  logic          [PositionSets-1:0]                                 group_first_line;
  pick_code_t    [PositionSets-1:0]                                 pick_code_q1;
  logic          [PositionSets-1:0][QueueCountW-1:0]                group_pop_q1;
  logic          [PositionSets-1:0][AboveWindow-1:0][WindowPix-1:0] window_pick_d2;
  lane_group_t   [PositionSets-1:0]                                 write_place;

  assign group_geometry = set_geometry_q[ife_lbuf_group_tag.set_id];
  assign write_geometry = set_geometry_q[pred_lbuf_wr_tag.set_id];
  assign slice_start = ife_lbuf_group_valid && ife_lbuf_group_tag.line_first &&
      ife_lbuf_group_tag.first_line;

  for (genvar set = 0; set < PositionSets; set++) begin : gen_position
    logic                         subsampled;
    logic       [     GroupW-1:0] unit;
    logic       [            1:0] set_last;
    logic       [            1:0] set_penult;
    logic                         last;
    logic                         penult;
    pick_code_t                   pick_code;
    logic       [QueueCountW-1:0] group_pop;

    assign subsampled = (set != 0) && group_geometry.subsampled;
    assign unit = subsampled ? (ife_lbuf_group_tag.group >> 1) : ife_lbuf_group_tag.group;

    always_comb begin
      if (subsampled) begin
        group_line_first[set] = (unit == '0);
        group_first_line[set] = ife_lbuf_group_tag.first_line ||
            (group_geometry.chroma420 && (ife_lbuf_group_tag.line == LineW'(1)));
      end else begin
        group_line_first[set] = ife_lbuf_group_tag.line_first;
        group_first_line[set] = ife_lbuf_group_tag.first_line;
      end
    end

    // Both sets are compared and the group's set is selected after, to keep the set index
    // off the compares. The unit before the last clamps its last position when the last
    // unit has one sample.
    always_comb begin
      for (int s = 0; s < 2; s++) begin
        logic              set_subsampled;
        logic [GroupW-1:0] set_unit;
        set_subsampled = (set != 0) && set_geometry_q[s].subsampled;
        set_unit = set_subsampled ? (ife_lbuf_group_tag.group >> 1) : ife_lbuf_group_tag.group;
        set_last[s] = set_subsampled ? (set_unit == set_geometry_q[s].place[set].last_unit) :
            ife_lbuf_group_tag.line_last;
        set_penult[s] = set_geometry_q[s].place[set].narrow_tail &&
            (set_unit == set_geometry_q[s].place[set].penult_unit);
      end
    end

    assign last   = set_last[ife_lbuf_group_tag.set_id];
    assign penult = set_penult[ife_lbuf_group_tag.set_id];

    always_comb begin
      pick_code.first = group_line_first[set];
      pick_code.phase = unit[1:0];
      pick_code.clamp = last || penult;
      pick_code.reach = last ? group_geometry.place[set].tail : TailW'(GroupPix);
      group_pop =
          pick_pop(pick_code.first, pick_code.phase, pick_code.reach, last, group_first_line[set]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_code_q1[set] <= '0;
        group_pop_q1[set] <= '0;
      end else if (ife_lbuf_group_valid) begin
        pick_code_q1[set] <= pick_code;
        group_pop_q1[set] <= group_pop;
      end
    end

    assign window_pick_d2[set] = pick_decode(pick_code_q1[set]);
    assign write_place[set] = lane_group(write_geometry, pred_lbuf_wr_tag, set);
  end

  // LANES
  // Cb unit u is coded in group 2u and Cr unit u in group min(2u + 1, G - 1).
  logic [NumComp-1:0] group_codes;

  always_comb begin
    group_codes = '1;
    if (group_geometry.subsampled) begin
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
        .group_words     (group_geometry.place[Set].words),
        .group_line_first(group_line_first[Set]),
        .group_first_line(group_first_line[Set]),
        .window_pick_d2  (window_pick_d2[Set]),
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
      early_fetch_q <= group_geometry.subsampled ? 3'b110 : 3'b000;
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
