// Types, widths and constants shared by the Uyuni-DCE units.
package udc_pkg;

  // GEOMETRY
  localparam int unsigned NumCores = 4;
  localparam int unsigned NumComp = 3;
  localparam int unsigned GroupPix = 3;
  localparam int unsigned BeatPix = 4;
  localparam int unsigned NumSubstreams = 3;
  localparam int unsigned MaxSliceWidth = 1024;
  localparam int unsigned MinSliceWidth = 16;
  localparam int unsigned MaxSliceHeight = 64;
  localparam int unsigned MinSliceHeight = 8;

  localparam int unsigned PicWidthW = 13;  // up to 4,096
  localparam int unsigned PicHeightW = 16;
  localparam int unsigned SliceWidthW = 11;  // up to 1,024
  localparam int unsigned SliceHeightW = 7;  // up to 64
  localparam int unsigned PosW = 10;  // pixel position in a slice line
  localparam int unsigned GroupW = 9;  // group in a line, up to 342
  localparam int unsigned LineW = 6;  // line in a slice, up to 63
  localparam int unsigned SliceGroupW = 15;  // group in a slice, up to 21,888
  localparam int unsigned ColW = 2;

  // SAMPLES
  localparam int unsigned InSampleW = 12;
  localparam int unsigned SampleW = 13;  // coded space, Co and Cg one bit wider
  localparam int unsigned InPixelW = NumComp * InSampleW;
  localparam int unsigned InBeatW = BeatPix * InPixelW;
  localparam int unsigned BpcW = 4;

  typedef logic [SampleW-1:0] udc_sample_t;
  typedef udc_sample_t [NumComp-1:0] udc_pixel_t;
  typedef logic [InSampleW-1:0] udc_in_sample_t;
  typedef udc_in_sample_t [NumComp-1:0] udc_in_pixel_t;

  // QUANTIZATION AND CODING
  localparam int unsigned QpW = 5;
  localparam int unsigned QpMaxLimit = 22;  // 2 x (12 - 1)
  localparam int unsigned NumQp = QpMaxLimit + 1;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned WidthW = 4;  // unit width, up to 12
  localparam int unsigned ResidualW = 14;  // quantized residual before the size check
  localparam int unsigned HistoryEntries = 32;
  localparam int unsigned HistoryIndexW = 5;
  localparam int unsigned HistoryLag = 4;
  localparam int unsigned HistoryHistEntries = 25;  // history entries off the first line
  localparam int unsigned AboveWindow = 7;  // positions i-2 to i+4
  localparam int unsigned BpVectorW = 5;
  localparam int unsigned BpMinVector = 3;
  localparam int unsigned BpMaxVector = 32;
  localparam int unsigned BpMinQp = 6;  // a BP luma unit fits 4 bpc + 3 bits from here
  localparam int unsigned QpTableEntries = 16;
  localparam int unsigned NumThresholds = 15;
  localparam int unsigned FracW = 8;

  // BITSTREAM
  localparam int unsigned MuxWordW = 16;
  localparam int unsigned MinUnitBits = 5;
  localparam int unsigned MinSubUnitBits = 10;
  localparam int unsigned SizeW = 8;  // group size, up to 159 bits
  localparam int unsigned SsLenW = 7;  // bits of one substream in one group
  localparam int unsigned StuffW = 6;  // up to 37 bits
  localparam int unsigned MaxSeW = 7;
  localparam int unsigned ReserveW = 9;
  localparam int unsigned MuxDelayW = 5;
  localparam int unsigned HeaderBytes = 64;
  localparam int unsigned OutBytes = 8;
  localparam int unsigned OutDataW = 8 * OutBytes;
  localparam int unsigned OfferBytes = 2 * OutBytes;  // column bytes offered to the packetizer
  localparam int unsigned OfferW = 8 * OfferBytes;
  localparam int unsigned OfferCountW = $clog2(OfferBytes + OutBytes + 1);

  // RATE CONTROL AND SCHEDULE
  localparam int unsigned RateQW = 6;  // up to 37
  localparam int unsigned ChunkW = 11;  // up to 1,536 bytes
  localparam int unsigned SliceBitsW = 20;  // up to 786,432
  localparam int unsigned RcW = 22;  // signed bit counts of the rate controller
  localparam int unsigned DelayW = 10;  // Drb and K, slots and groups
  localparam int unsigned CreditW = 3;  // J, groups
  localparam int unsigned CreditMax = 4;
  localparam int unsigned BufferW = 16;  // BS
  localparam int unsigned LatencyW = 12;  // D, up to 2,176
  localparam int unsigned LagW = 17;  // signed
  localparam int unsigned DealLimitW = 10;
  localparam int unsigned GapW = 16;
  localparam int unsigned PipeCycles = 56;  // Cpipe
  localparam int unsigned RbufBits = 32768;  // Rphys
  localparam int unsigned DealPixels = 1024;
  localparam int unsigned DealMargin = 8;

  // UNIT TIMING CONTRACTS
  localparam int unsigned CoreInLatency = 1;  // group port to the units of a slice core
  localparam int unsigned RbufStopLatency = 2;  // stop decision to the first issue it holds
  localparam int unsigned LbufLatency = 2;  // group valid to above window
  localparam int unsigned RcQpLatency = 2;  // QP request to QP
  localparam int unsigned RcStuffLatency = 1;  // group size to stuffing count
  localparam int unsigned RbufSlotDelay = 16;  // loop exit to drain slot
  localparam int unsigned PredEntryLatency = 4;  // group valid to loop entry and history candidate
  localparam int unsigned BpDecLatency = 1;  // group valid to its BP decision
  localparam int unsigned CfgSettleCycles = 4;  // set write to its first read by a slice core
  localparam int unsigned PredLoopCycles = 3;  // loop entry to loop exit
  localparam int unsigned EcLenLatency = 3;  // loop exit to group lengths
  localparam int unsigned EcCarryCycles = 1;  // added when words wait in a carry, or behind one
  localparam int unsigned MuxStepLatency = 4;  // lengths to words at the rate buffer

  // RATE BUFFER FLIGHT
  // A group can still write after a stop decision when it is issued in the window that ends
  // RbufStopLatency cycles after the decision. A group that waits behind a carry takes one more
  // cycle and has a window one cycle longer. A short line-end group holds the next one
  // back a cycle, a full group GroupPix cycles, and a line has at least MinSliceWidth pixels,
  // so short gaps are at least FlightFullGaps full gaps apart.
  localparam int unsigned FlightWindow = RbufStopLatency + CoreInLatency + PredEntryLatency +
      PredLoopCycles + EcLenLatency + EcCarryCycles + MuxStepLatency + 1;
  localparam int unsigned FlightWaitWindow = FlightWindow + EcCarryCycles;
  localparam int unsigned FlightFullGaps = MinSliceWidth / GroupPix;

  // Most issues in a window of the given length. The gaps are packed from the shortest
  // pattern on, a short gap first and then FlightFullGaps full ones.
  function automatic int unsigned udc_flight_issues(input int unsigned window);
    int unsigned span;
    int unsigned gap;
    int unsigned issues;
    span   = 1;
    issues = 1;
    for (int unsigned step = 0; step < window; step++) begin
      gap = (step % (FlightFullGaps + 1) == 0) ? 1 : GroupPix;
      if (span + gap > window) break;
      span   = span + gap;
      issues = issues + 1;
    end
    return issues;
  endfunction

  localparam int unsigned FlightIssued = udc_flight_issues(FlightWaitWindow);

  // STATUS CODES
  typedef enum logic [3:0] {
    StatusOk          = 4'd0,
    StatusSliceWidth  = 4'd1,
    StatusPicWidth    = 4'd2,
    StatusSliceHeight = 4'd3,
    StatusPicHeight   = 4'd4,
    StatusBpc         = 4'd5,
    StatusFormat      = 4'd6,
    StatusBpp         = 4'd7,
    StatusForcedSize  = 4'd8,
    StatusLatency     = 4'd9,
    StatusRateBuffer  = 4'd10
  } udc_status_e;

  typedef enum logic [1:0] {
    CfgNone  = 2'd0,
    CfgBusy  = 2'd1,
    CfgValid = 2'd2,
    CfgError = 2'd3
  } udc_cfg_state_e;

  typedef enum logic [1:0] {
    Chroma444 = 2'd0,
    Chroma422 = 2'd1,
    Chroma420 = 2'd2
  } udc_chroma_e;

  typedef enum logic [1:0] {
    ModeMap = 2'd0,
    ModeBp  = 2'd1,
    ModeMid = 2'd2,
    ModeIch = 2'd3
  } udc_mode_e;

  // CONFIGURATION SET
  typedef struct packed {
    // programmed
    logic                                  enable;
    logic                                  ich_en;
    logic                                  bp_en;
    logic [PicWidthW-1:0]                  pic_width;
    logic [PicHeightW-1:0]                 pic_height;
    logic [SliceWidthW-1:0]                slice_width;
    logic [SliceHeightW-1:0]               slice_height;
    logic [BpcW-1:0]                       bpc;
    udc_chroma_e                           chroma;
    logic                                  ycbcr;
    logic [7:0]                            bpp16;
    logic [GapW-1:0]                       gap;
    logic [QpW-1:0]                        flat_qp;
    logic signed [QpW-1:0]                 first_line_offset;
    logic [7:0]                            flat_threshold;
    logic [QpTableEntries-1:0][QpW-1:0]    qp_table;
    logic [NumThresholds-1:0][FracW-1:0]   thresh_frac;
    // derived
    logic [2:0]                            slice_cols;         // m
    logic [GroupW-1:0]                     groups;             // G
    logic [ChunkW-1:0]                     chunk_size;
    logic [RateQW-1:0]                     rate_q;             // rq
    logic [GroupW-1:0]                     rate_r;             // rr
    logic [SliceGroupW-1:0]                slice_groups;       // Ns
    logic [SliceBitsW-1:0]                 slice_bits;         // SB
    logic [QpW-1:0]                        qp_max;
    logic [1:0]                            active_substreams;  // A
    logic [MaxSeW-1:0]                     max_se;
    logic [ReserveW-1:0]                   mux_reserve;        // X
    logic [MuxDelayW-1:0]                  mux_delay;          // M
    logic [DelayW-1:0]                     drain_delay;        // Drb
    logic [CreditW-1:0]                    credit;             // J
    logic [DelayW-1:0]                     removal_delay;      // K
    logic [BufferW-1:0]                    buffer_size;        // BS
    logic [NumThresholds-1:0][BufferW-1:0] thresh;             // T
    logic [DealLimitW-1:0]                 deal_limit;         // dlim
    logic [LatencyW-1:0]                   latency;            // D
    logic signed [LagW-1:0]                lag;
  } udc_cfg_t;

  typedef udc_cfg_t [1:0] udc_cfg_sets_t;

  // GROUP TAG
  // Travels with every group from the deal buffer to the drain.
  typedef struct packed {
    logic              set_id;        // active set of the frame
    logic              frame_first;   // first group of the frame in this column
    logic              frame_last;    // last group of the frame in this column
    logic              slice_first;
    logic              slice_last;
    logic              line_first;    // k = 0
    logic              line_last;     // k = G - 1
    logic              first_line;    // line 0 of the slice
    logic [1:0]        chroma_lines;  // bit 0 line carries Cb, bit 1 Cr
    logic [GroupW-1:0] group;         // k
    logic [LineW-1:0]  line;          // l
    logic [1:0]        last_pix;      // real pixels minus one
  } udc_gtag_t;

  typedef struct packed {
    udc_gtag_t                 tag;
    udc_pixel_t [GroupPix-1:0] pix;
  } udc_sgroup_t;

  // HISTORY CANDIDATE AND BP DECISION
  typedef struct packed {
    logic                                   hit;     // every pixel within bound
    logic [GroupPix-1:0][HistoryIndexW-1:0] index;
    udc_pixel_t [GroupPix-1:0]              colour;
  } udc_ich_cand_t;

  typedef struct packed {
    logic                 use_bp;
    logic                 repeat_vector;
    logic [BpVectorW-1:0] vector_code;    // vector - 3
  } udc_bp_dec_t;

  // CODED GROUP
  // Values are residuals q (P-mode), samples q (midpoint) or unused (ICH).
  typedef struct packed {
    udc_gtag_t                                       tag;
    udc_mode_e                                       mode;
    logic                                            flat;
    logic [QpW-1:0]                                  qp;
    udc_bp_dec_t                                     bp;
    logic [GroupPix-1:0][HistoryIndexW-1:0]          ich_index;
    logic [NumComp-1:0]                              unit_present;
    logic [NumComp-1:0][WidthW-1:0]                  width;
    logic [NumComp-1:0][WidthW-1:0]                  prefix;
    logic [NumComp-1:0][GroupPix-1:0][ResidualW-1:0] value;
    logic [SizeW-1:0]                                size;
  } udc_cgroup_t;

  // SUBSTREAM LENGTHS OF ONE GROUP
  typedef struct packed {
    udc_gtag_t                            tag;
    logic [NumSubstreams-1:0][SsLenW-1:0] len;  // stuffing included
  } udc_glen_t;

  // STATUS EVENTS OF ONE GROUP
  typedef struct packed {
    logic              set_id;
    logic [QpW-1:0]    qp;
    logic [SizeW-1:0]  bits;
    logic [StuffW-1:0] stuff;
  } udc_gstat_t;

  // HELPERS
  // Quantizer step exponent s(c): luma floor(QP / 2), chroma ceil(QP / 2), plus the extra coded bit.
  function automatic logic [ShiftW-1:0] udc_shift(input logic [QpW-1:0] qp, input int unsigned comp,
                                                  input logic extra_bit);
    logic round_up;
    round_up = (comp != 0) && qp[0];
    return qp[QpW-1:1] + ShiftW'(round_up) + ShiftW'(extra_bit);
  endfunction

endpackage
