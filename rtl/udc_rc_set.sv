// Rate controller set registers: the values formed and derived from each set.
module udc_rc_set
  import udc_pkg::*;
  import udc_rc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // A set carries fields for every unit, and this unit reads only its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input  udc_cfg_sets_t       cfg_sets,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [1:0] cfg_sets_load,
    output rc_set_t       [1:0] set_q,
    output rc_derived_t   [1:0] derived_q
);

  localparam int unsigned SingleCol = 1;

  // FUNCTIONS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rc_formed_t form(input udc_cfg_t cfg);
    rc_formed_t                   result;
    logic       [SliceGroupW+4:0] groups_total;
    logic       [SliceGroupW+4:0] odd_lines;
    logic       [       GroupW:0] sub_units;
    logic       [     GroupW+4:0] extra_units;
    for (int i = 0; i < QpTableEntries; i++) begin
      result.table_norm[i] = (cfg.qp_table[i] > cfg.qp_max) ? cfg.qp_max : cfg.qp_table[i];
    end
    for (int i = 0; i < NumThresholds; i++) begin
      result.start_flags[i] = (cfg.thresh[i] == '0);
    end
    result.multi_col    = (cfg.slice_cols != 3'(SingleCol));
    result.odd_last_row = !result.multi_col && cfg.chroma == Chroma420 && cfg.pic_height[0];
    result.single_row   = (cfg.pic_height == PicHeightW'(cfg.slice_height));

    // Z(-1), the QPmax midpoint bits of the whole slice: 7 per group and 10 per chroma
    // unit pair or subsampled unit, written as shifts and adds.
    groups_total        = (SliceGroupW + 5)'(cfg.slice_groups);
    odd_lines           = cfg.groups[0] ? (SliceGroupW + 5)'(cfg.slice_height) : '0;
    case (cfg.chroma)
      Chroma422:
      result.slice_floor = (groups_total << 4) + groups_total + (odd_lines << 3) + (odd_lines << 1);
      Chroma420:
      result.slice_floor = (groups_total << 3) + (groups_total << 2) + (odd_lines << 2) + odd_lines;
      default: result.slice_floor = (groups_total << 4) + groups_total;
    endcase
    sub_units = (GroupW + 1)'(cfg.groups) + (GroupW + 1)'(1);
    extra_units = (GroupW + 5)'(sub_units >> 1);
    result.unit_floor = (extra_units << 3) + (extra_units << 1);

    // Budgets before the floors
    if (result.multi_col) begin
      result.room_base = -rc_bits_t'(cfg.mux_reserve);
    end else begin
      result.room_base = rc_bits_t'(cfg.slice_bits) - rc_bits_t'(cfg.mux_reserve);
    end
    if (cfg.chroma == Chroma444) begin
      result.line_room = (rc_bits_t'(cfg.chunk_size) << 3) - (rc_bits_t'(cfg.groups) << 4) -
          rc_bits_t'(cfg.groups);
    end else begin
      result.line_room = (rc_bits_t'(cfg.chunk_size) << 3) - (rc_bits_t'(cfg.groups) << 3) +
          rc_bits_t'(cfg.groups);
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rc_set_t view(input udc_cfg_t cfg, input rc_formed_t formed);
    rc_set_t result;
    result.table_norm        = formed.table_norm;
    result.first_line_offset = cfg.first_line_offset;
    result.qp_max            = cfg.qp_max;
    result.flat_qp           = cfg.flat_qp;
    result.thresh            = cfg.thresh;
    result.start_flags       = formed.start_flags;
    result.multi_col         = formed.multi_col;
    result.odd_last_row      = formed.odd_last_row;
    result.single_row        = formed.single_row;
    result.bpc               = cfg.bpc;
    result.chroma            = cfg.chroma;
    result.pic_height        = cfg.pic_height;
    result.slice_height      = cfg.slice_height;
    result.groups            = cfg.groups;
    result.room_base         = formed.room_base;
    result.slice_floor       = formed.slice_floor;
    result.unit_floor        = formed.unit_floor;
    result.line_room         = formed.line_room;
    result.removal_delay     = cfg.removal_delay;
    result.credit            = cfg.credit;
    result.rate_q            = cfg.rate_q;
    result.rate_r            = cfg.rate_r;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rc_derived_t derive(input rc_set_t set);
    rc_derived_t           result;
    logic signed [QpW+1:0] shifted;
    rc_bits_t              line_floor;
    rc_bits_t              first_size;
    udc_gtag_t             first_tag;
    rc_head_t              credit_bits;
    for (int i = 0; i < QpTableEntries; i++) begin
      shifted = (QpW + 2)'(signed'({1'b0, set.table_norm[i]})) + (QpW + 2)'(set.first_line_offset);
      if (shifted < 0) begin
        result.table_first[i] = '0;
      end else if (shifted > (QpW + 2)'(signed'({1'b0, set.qp_max}))) begin
        result.table_first[i] = set.qp_max;
      end else begin
        result.table_first[i] = QpW'(shifted);
      end
    end

    // E(-1)
    if (set.multi_col) begin
      result.room_start = set.room_base;
    end else begin
      result.room_start = set.room_base - rc_bits_t'(set.slice_floor);
    end
    if (set.odd_last_row) begin
      result.room_start_last = result.room_start - rc_bits_t'(set.unit_floor);
    end else begin
      result.room_start_last = result.room_start;
    end
    result.room_start_sat = saturate(result.room_start);
    result.room_start_last_sat = saturate(result.room_start_last);

    // Steps of E at the first group of a line. With several columns that is B - Z(line) and the
    // group, and validation keeps B - Z(line) at X or more, so the step is positive and within a
    // chunk and a group. With one column it is the group alone.
    for (int comps = 0; comps < ChromaSets; comps++) begin
      first_tag              = '0;
      first_tag.line_first   = 1'b1;
      first_tag.line_last    = (set.groups == GroupW'(1));
      first_tag.chroma_lines = 2'(comps);
      first_size             = rc_bits_t'(smax_at_qpmax(units_of(set.chroma, first_tag)));
      if (set.chroma == Chroma444) begin
        line_floor = '0;
      end else begin
        line_floor = (comps[0] ? rc_bits_t'(set.unit_floor) : '0) +
            (comps[1] ? rc_bits_t'(set.unit_floor) : '0);
      end
      if (set.multi_col) begin
        result.line_step[comps] = IncW'(set.line_room - line_floor + first_size);
      end else begin
        result.line_step[comps] = IncW'(first_size);
      end
    end

    // Slice-start credit
    // The rate bound is R(n) + J x rq for every group, so the slack before the first group
    // starts at J x rq rather than 0.
    credit_bits = (set.credit[2] ? rc_head_t'(set.rate_q) << 2 : '0) +
        (set.credit[1] ? rc_head_t'(set.rate_q) << 1 : '0) +
        (set.credit[0] ? rc_head_t'(set.rate_q) : '0);
    result.rate_start = credit_bits;
    result.rate_first = rc_bits_t'(set.rate_q) + rc_bits_t'(credit_bits);
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SET REGISTERS
  // The slice core's port copy of each set holds from its load strobe to the next, so the
  // fields are read from it directly. The formed values load on the strobe and the derived
  // values a cycle later on the strobe delayed in a flop.
  rc_formed_t  [1:0] formed_d;
  rc_formed_t  [1:0] formed_q;
  rc_derived_t [1:0] derived_d;

  if (SetLoadCycles >= CfgSettleCycles) begin : gen_settle_check
    $error("the rate controller's set registers are not current at a set's first request");
  end

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      formed_d[set]  = form(cfg_sets[set]);
      set_q[set]     = view(cfg_sets[set], formed_q[set]);
      derived_d[set] = derive(set_q[set]);
    end
  end

  for (genvar set = 0; set < 2; set++) begin : gen_set
    logic derive_load_q;

    // Formed values
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        formed_q[set] <= '0;
      end else if (cfg_sets_load[set]) begin
        formed_q[set] <= formed_d[set];
      end
    end

    // Derived values
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        derive_load_q <= 1'b0;
      end else if (cfg_sets_load[set] || derive_load_q) begin
        derive_load_q <= cfg_sets_load[set];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        derived_q[set] <= '0;
      end else if (derive_load_q) begin
        derived_q[set] <= derived_d[set];
      end
    end
  end

endmodule
