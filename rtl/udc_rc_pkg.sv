// Types and sizing functions shared by the rate controller and its set registers.
package udc_rc_pkg;
  import udc_pkg::*;

  // WIDTHS AND TYPES
  // Headroom terms are compared after adding three steps of E(n), one of which can start a
  // line, and subtracting two group sizes. Saturating them to SatW bits, past the largest step
  // sum, and summing in HeadW bits changes no comparison.
  localparam int unsigned SatW = 15;
  localparam int unsigned HeadW = 16;
  localparam int unsigned SmaxW = 7;  // midpoint group, up to 118 bits
  localparam int unsigned IncW = 14;  // E(n) - E(n - 1), up to a chunk and a group
  localparam int unsigned ChromaSets = 4;  // chroma_lines values
  localparam int unsigned LumaMidBits = 4;  // flag, '10' and '0'

  typedef logic signed [RcW-1:0] rc_bits_t;
  typedef logic signed [HeadW-1:0] rc_head_t;
  typedef logic [NumQp-1:0][SmaxW-1:0] smax_row_t;

  typedef enum logic [1:0] {
    UnitsFull   = 2'd0,  // luma and two 4:4:4 chroma units
    UnitsLuma   = 2'd1,
    UnitsOneSub = 2'd2,  // luma and one subsampled chroma unit
    UnitsTwoSub = 2'd3
  } units_e;

  // Cycles from a set's load strobe to the first cycle in which its derived values are current.
  // The strobe comes a cycle after the write, so this must stay below CfgSettleCycles.
  localparam int unsigned SetLoadCycles = 2;

  localparam rc_head_t SatMax = rc_head_t'((1 << (SatW - 1)) - 1);
  localparam rc_head_t SatMin = -rc_head_t'(1 << (SatW - 1));

  // Values formed from a set on its load strobe: the floors and budgets that take only
  // compares, shifts and adds of its fields.
  typedef struct packed {
    logic [QpTableEntries-1:0][QpW-1:0] table_norm;
    logic [NumThresholds-1:0]           start_flags;
    logic                               multi_col;
    logic                               odd_last_row;
    logic                               single_row;
    rc_bits_t                           room_base;
    logic [SliceGroupW+4:0]             slice_floor;
    logic [GroupW+4:0]                  unit_floor;
    rc_bits_t                           line_room;
  } rc_formed_t;

  // A set as the controller reads it, the port copy's fields beside the formed values.
  typedef struct packed {
    logic [QpTableEntries-1:0][QpW-1:0]    table_norm;         // min(qp_table, QPmax)
    logic signed [QpW-1:0]                 first_line_offset;
    logic [QpW-1:0]                        qp_max;
    logic [QpW-1:0]                        flat_qp;
    logic [NumThresholds-1:0][BufferW-1:0] thresh;
    logic [NumThresholds-1:0]              start_flags;        // 0 >= T(i)
    logic                                  multi_col;
    logic                                  odd_last_row;       // odd 4:2:0 picture, one column
    logic                                  single_row;
    logic [BpcW-1:0]                       bpc;
    udc_chroma_e                           chroma;
    logic [PicHeightW-1:0]                 pic_height;
    logic [SliceHeightW-1:0]               slice_height;
    logic [GroupW-1:0]                     groups;
    rc_bits_t                              room_base;          // SB - X, or -X with columns
    logic [SliceGroupW+4:0]                slice_floor;        // Z(-1)
    logic [GroupW+4:0]                     unit_floor;         // chroma units of a line at QPmax
    rc_bits_t                              line_room;          // B less the line's luma floor
    logic [DelayW-1:0]                     removal_delay;
    logic [CreditW-1:0]                    credit;             // J
    logic [RateQW-1:0]                     rate_q;
    logic [GroupW-1:0]                     rate_r;
  } rc_set_t;

  // Values derived from the set one cycle after the formed values. With one column
  // E(n) = SB - X - Z(n) over the slice. With more, E(n) ends every line l at (l + 1) x B - X,
  // so a line start steps E by B - Z(line) plus its first group, from E(-1) = -X.
  typedef struct packed {
    logic [QpTableEntries-1:0][QpW-1:0] table_first;  // with the first-line offset
    rc_bits_t room_start;  // E(-1)
    rc_bits_t room_start_last;  // last slice row of an odd 4:2:0 picture, one column
    rc_head_t room_start_sat;
    rc_head_t room_start_last_sat;
    logic [ChromaSets-1:0][IncW-1:0] line_step;  // first group of a line, by its components
    rc_head_t rate_start;  // J x rq
    rc_bits_t rate_first;  // R(0) + J x rq
  } rc_derived_t;

  // FUNCTIONS
  function automatic rc_head_t saturate(input rc_bits_t value);
    if (value > rc_bits_t'(SatMax)) begin
      return SatMax;
    end else if (value < rc_bits_t'(SatMin)) begin
      return SatMin;
    end
    return rc_head_t'(value);
  endfunction

  function automatic rc_head_t head_min(input rc_head_t first, input rc_head_t second);
    return (first < second) ? first : second;
  endfunction

  // Midpoint size of a group at every QP, for one bit depth and unit set.
  function automatic smax_row_t smax_row(input int depth, input units_e unit_set);
    smax_row_t row;
    int        luma_width;
    int        chroma_width;
    int        luma_bits;
    int        unit_full;
    int        unit_sub;
    for (int qp = 0; qp < NumQp; qp++) begin
      luma_width   = depth - qp / 2;
      chroma_width = depth - (qp + 1) / 2;
      luma_bits    = LumaMidBits + 3 * luma_width;
      unit_full    = (3 * chroma_width > MinUnitBits) ? 3 * chroma_width : MinUnitBits;
      unit_sub     = (3 * chroma_width > MinSubUnitBits) ? 3 * chroma_width : MinSubUnitBits;
      if (chroma_width < 1) begin
        row[qp] = '0;
      end else begin
        case (unit_set)
          UnitsFull:   row[qp] = SmaxW'(luma_bits + 2 * unit_full);
          UnitsLuma:   row[qp] = SmaxW'(luma_bits);
          UnitsOneSub: row[qp] = SmaxW'(luma_bits + unit_sub);
          default:     row[qp] = SmaxW'(luma_bits + 2 * unit_sub);
        endcase
      end
    end
    return row;
  endfunction

  localparam smax_row_t SmaxFull8 = smax_row(8, UnitsFull);
  localparam smax_row_t SmaxLuma8 = smax_row(8, UnitsLuma);
  localparam smax_row_t SmaxOne8 = smax_row(8, UnitsOneSub);
  localparam smax_row_t SmaxTwo8 = smax_row(8, UnitsTwoSub);
  localparam smax_row_t SmaxFull10 = smax_row(10, UnitsFull);
  localparam smax_row_t SmaxLuma10 = smax_row(10, UnitsLuma);
  localparam smax_row_t SmaxOne10 = smax_row(10, UnitsOneSub);
  localparam smax_row_t SmaxTwo10 = smax_row(10, UnitsTwoSub);
  localparam smax_row_t SmaxFull12 = smax_row(12, UnitsFull);
  localparam smax_row_t SmaxLuma12 = smax_row(12, UnitsLuma);
  localparam smax_row_t SmaxOne12 = smax_row(12, UnitsOneSub);
  localparam smax_row_t SmaxTwo12 = smax_row(12, UnitsTwoSub);

  function automatic smax_row_t smax_lookup(input logic [BpcW-1:0] bpc, input units_e unit_set);
    case (bpc)
      BpcW'(8): begin
        case (unit_set)
          UnitsFull:   return SmaxFull8;
          UnitsLuma:   return SmaxLuma8;
          UnitsOneSub: return SmaxOne8;
          default:     return SmaxTwo8;
        endcase
      end
      BpcW'(10): begin
        case (unit_set)
          UnitsFull:   return SmaxFull10;
          UnitsLuma:   return SmaxLuma10;
          UnitsOneSub: return SmaxOne10;
          default:     return SmaxTwo10;
        endcase
      end
      default: begin
        case (unit_set)
          UnitsFull:   return SmaxFull12;
          UnitsLuma:   return SmaxLuma12;
          UnitsOneSub: return SmaxOne12;
          default:     return SmaxTwo12;
        endcase
      end
    endcase
  endfunction

  // Midpoint size at QPmax, where every sample takes one bit.
  function automatic logic [SmaxW-1:0] smax_at_qpmax(input units_e unit_set);
    case (unit_set)
      UnitsFull:   return SmaxW'(LumaMidBits + 3 + 2 * MinUnitBits);
      UnitsLuma:   return SmaxW'(LumaMidBits + 3);
      UnitsOneSub: return SmaxW'(LumaMidBits + 3 + MinSubUnitBits);
      default:     return SmaxW'(LumaMidBits + 3 + 2 * MinSubUnitBits);
    endcase
  endfunction

  // Chroma units a group codes, from its position and the components of its line.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic units_e units_of(input udc_chroma_e chroma, input udc_gtag_t tag);
    logic cb_unit;
    logic cr_unit;
    cb_unit = tag.chroma_lines[0] && !tag.group[0];
    cr_unit = tag.chroma_lines[1] && (tag.group[0] || tag.line_last);
    if (chroma == Chroma444) begin
      return UnitsFull;
    end else if (cb_unit && cr_unit) begin
      return UnitsTwoSub;
    end else if (cb_unit || cr_unit) begin
      return UnitsOneSub;
    end
    return UnitsLuma;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
