// Functions shared by the index colour history's lookup parts.
package udc_ich_pkg;
  import udc_pkg::*;

  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned NeedW = SampleW + 1;
  localparam logic [QpW-1:0] QpNever = '1;  // above every QP
  localparam int unsigned PixIndexW = $clog2(GroupPix);

  // Needed shift n of one sample as a thermometer, bit b set when n > b, where n is the
  // smallest s with |x - h| <= eb(s). The difference is formed minus one, so that with
  // x > h it is |x - h| - 1 and otherwise inverts to |x - h|.
  function automatic logic [NeedW-1:0] need_therm(input udc_sample_t x, input udc_sample_t h);
    logic [  DiffW-1:0] short_diff;
    logic               negative;
    logic [SampleW-1:0] size;
    logic [SampleW-1:0] high;  // size >= 2^b
    logic [SampleW-1:0] low;  // size mod 2^(b + 1) != 0
    logic [  NeedW-1:0] therm;
    short_diff      = DiffW'(x) + ~DiffW'(h);
    negative        = short_diff[DiffW-1];
    size            = short_diff[SampleW-1:0] ^ {SampleW{negative}};
    high[SampleW-1] = size[SampleW-1];
    for (int b = SampleW - 2; b >= 0; b--) begin
      high[b] = high[b+1] || size[b];
    end
    low[0] = size[0];
    for (int b = 1; b < SampleW; b++) begin
      low[b] = low[b-1] || size[b];
    end
    therm[0] = !negative || high[0];
    for (int b = 1; b < NeedW; b++) begin
      if (!negative) begin
        therm[b] = high[b-1];
      end else begin
        therm[b] = ((b < SampleW) && high[b]) || (size[b-1] && (b >= 2) && low[b-2]);
      end
    end
    return therm;
  endfunction

  // QPs at which an entry is not accepted, a run from QP 0. An entry is accepted at a QP
  // when no component needs more shift than udc_shift gives.
  function automatic logic [NumQp-1:0] fail_run(input logic [NumComp-1:0][NeedW-1:0] need,
                                                input logic [NumComp-1:0] wide);
    logic [NumQp-1:0] fail;
    for (int q = 0; q < NumQp; q++) begin
      fail[q] = 1'b0;
      for (int c = 0; c < NumComp; c++) begin
        fail[q] = fail[q] || need[c][udc_shift(QpW'(q), c, wide[c])];
      end
    end
    return fail;
  endfunction

  // Smallest QP that keeps every component within its bound. It is the length of the
  // failing run, and bit b of it is set where the run ends in the upper half of a block
  // of 2^(b + 1) QPs.
  function automatic logic [QpW-1:0] least_qp(input logic [NumQp-1:0] fail);
    logic [QpW-1:0] least;
    least = '0;
    for (int b = 0; b < QpW; b++) begin
      for (int q = (1 << b) - 1; q < NumQp; q += 1 << (b + 1)) begin
        if (q + (1 << b) < NumQp) begin
          least[b] = least[b] || (fail[q] && !fail[q+(1<<b)]);
        end else begin
          least[b] = least[b] || fail[q];
        end
      end
    end
    return fail[NumQp-1] ? QpNever : least;
  endfunction

  // Smallest QP that accepts colour h for pixel x, or QpNever for an absent entry
  function automatic logic [QpW-1:0] entry_least(input udc_pixel_t x, input udc_pixel_t h,
                                                 input logic [NumComp-1:0] wide,
                                                 input logic present);
    logic [NumComp-1:0][NeedW-1:0] need;
    for (int c = 0; c < NumComp; c++) begin
      need[c] = need_therm(x[c], h[c]);
    end
    return present ? least_qp(fail_run(need, wide)) : QpNever;
  endfunction

  // Luma never passes InSampleW bits, so its top bit is dropped wherever a colour enters
  // and the history, comparators and select carry it as a constant.
  function automatic udc_pixel_t luma_trim(input udc_pixel_t pixel);
    udc_pixel_t trimmed;
    trimmed = pixel;
    trimmed[0][SampleW-1:InSampleW] = '0;
    return trimmed;
  endfunction

  // STAGE CONTROL
  // Fields of a group's stage register that steer the lookup, the store strobes and the
  // select. They are reset, and the pixels beside them are not.
  typedef struct packed {
    logic                 slice_first;
    logic                 first_line;
    logic [PixIndexW-1:0] last_pix;
    logic                 enable;       // ich_en and 4:4:4
    logic [NumComp-1:0]   wide;
  } udc_ich_stage_t;

  // no history, no line above, one real pixel, no hit
  localparam udc_ich_stage_t StageIdle = '{
      slice_first: 1'b1,
      first_line: 1'b1,
      last_pix: '0,
      enable: 1'b0,
      wide: '0
  };

  // LOOKUP ORDER
  typedef struct packed {
    logic                 serve_first;   // pixel 0 of the arriving group
    logic                 serve_second;  // pixel 1 of the group at stage 1
    logic                 serve_third;   // pixel 2 of the group at stage 2
    logic                 last;          // last real pixel of its group
    logic [PixIndexW-1:0] pixel;         // also the stage of its group
    logic [GroupPix-1:0]  write;         // result slot
  } udc_ich_lookup_t;

  // Lookup of one cycle and the result slot it writes, from the group port and the stage
  // registers. Both lookup parts decode it here, so they write the same slot.
  function automatic udc_ich_lookup_t lookup_decode(
      input logic group_valid, input logic [PixIndexW-1:0] group_last_pix, input logic valid_q1,
      input logic [PixIndexW-1:0] last_pix_q1, input logic valid_q2,
      input logic [PixIndexW-1:0] last_pix_q2);
    udc_ich_lookup_t lookup;
    lookup.serve_first  = group_valid;
    lookup.serve_second = valid_q1 && (last_pix_q1 != 2'd0);
    lookup.serve_third  = valid_q2 && (last_pix_q2 == 2'd2);
    lookup.write        = '0;

    // the last real pixel in slot 2
    if (lookup.serve_third) begin
      lookup.pixel    = 2'd2;
      lookup.last     = 1'b1;
      lookup.write[2] = 1'b1;
    end else if (lookup.serve_second) begin
      lookup.pixel = 2'd1;
      lookup.last  = (last_pix_q1 == 2'd1);
      if (lookup.last) begin
        lookup.write[2] = 1'b1;
      end else begin
        lookup.write[1] = 1'b1;
      end
    end else begin
      lookup.pixel = 2'd0;
      lookup.last  = group_valid && (group_last_pix == 2'd0);
      if (group_valid) begin
        case (group_last_pix)
          2'd0:    lookup.write[2] = 1'b1;
          2'd1:    lookup.write[1] = 1'b1;
          default: lookup.write[0] = 1'b1;
        endcase
      end
    end

    return lookup;
  endfunction

endpackage
