// Sequential derivation and validation of a committed configuration.
module udc_cfg_derive
  import udc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        regs_commit,    // restart on the new snapshot
    input  udc_cfg_t    regs_snapshot,
    output udc_cfg_t    derive_result,
    output logic        derive_done,    // one cycle, with derive_code
    output udc_status_e derive_code
);

  // DATAPATH SIZES
  localparam int unsigned AccW = 24;  // largest product: gap x (groups + 2)
  localparam int unsigned SrcW = 16;  // multiplier or dividend
  localparam int unsigned CountW = 4;
  localparam int unsigned ThreshIdxW = 4;
  localparam int unsigned RateCeilW = RateQW + 1;
  localparam int unsigned SlotsW = 9;  // Xs
  localparam int unsigned SpanW = 11;  // Drb + Xs + J
  localparam int unsigned DrainQuotW = 7;  // whole periods in the budget
  localparam int unsigned BpcSeW = MaxSeW + 1;
  localparam int unsigned ColsW = 3;
  localparam int unsigned Bpp16W = 8;
  localparam int unsigned MuxSpanW = 8;  // maxSe + 15 + bias of M
  localparam int unsigned DelayGroupsW = 8;  // floor((Drb + Xs + J) / G) + 2
  localparam int unsigned ColsLessW = 2;  // m - 1
  localparam int unsigned DealProdW = 12;  // (m - 1) x L
  localparam int unsigned SminW = 5;

  // CONSTANTS OF THE DERIVATION
  localparam int unsigned RateFracW = 7;  // bpp16 in sixteenths, 8 bits a byte
  localparam int unsigned ByteShift = 3;
  localparam int unsigned LatencyBase = 128;  // Dmax = 2 L + LatencyBase
  localparam int unsigned BudgetBase = LatencyBase - PipeCycles;
  localparam int unsigned MuxDelayMargin = 3;  // groups added to the fill time
  localparam int unsigned MuxDelayBias = (MinUnitBits - 1) + MinUnitBits * MuxDelayMargin;
  localparam int unsigned DelayGroupsBias = 2;  // gap counted twice more
  localparam int unsigned LagMargin = 64;
  localparam int unsigned ThreshShift = FracW;
  localparam int unsigned MinBpp16 = 96;
  localparam int unsigned MaxBpp16 = 192;
  localparam int unsigned MinBpc = 8;
  localparam int unsigned MidBpc = 10;
  localparam int unsigned MaxBpc = 12;
  localparam int unsigned FullSubstreams = 3;
  localparam int unsigned PairSubstreams = 2;
  localparam logic [1:0] ChromaReserved = 2'd3;

  // Unit sizes at QPmax: flatness flag, mode field and one bit per sample.
  localparam int unsigned MidModeBits = 3;
  localparam int unsigned MidLumaBits = 1 + MidModeBits + GroupPix;
  localparam int unsigned MidUnitBits = (GroupPix > MinUnitBits) ? GroupPix : MinUnitBits;
  localparam int unsigned SminFull = MidLumaBits + 2 * MidUnitBits;
  localparam int unsigned SminSub = MidLumaBits + MinSubUnitBits;
  localparam int unsigned SminSubPair = MidLumaBits + 2 * MinSubUnitBits;

  // Largest unit sizes: 4 bpc + 3 (luma), 4 bpc + 1 (chroma), 8 bpc + 2 (4:2:0).
  localparam int unsigned LumaSeBias = 3;
  localparam int unsigned ChromaSeBias = 1;
  localparam int unsigned PairSeBias = 2;

  typedef enum logic [5:0] {
    StepIdle,
    StepPicRem,
    StepTripleWidth,
    StepCheck,
    StepGroups,
    StepRateProd,
    StepChunk,
    StepRateDiv,
    StepRateCeil,
    StepSliceGroups,
    StepSliceBits,
    StepForced,
    StepMaxSe,
    StepMuxSpan,
    StepReserve,
    StepMuxDelayBias,
    StepMuxDelay,
    StepReserveSlots,
    StepFitMul,
    StepFitReserve,
    StepFitCheck,
    StepDealMul,
    StepDealDiv,
    StepDeal,
    StepBudgetBase,
    StepBudgetDeal,
    StepBudgetGap,
    StepPeriodBase,
    StepPeriod,
    StepDrainDiv,
    StepDrainRem,
    StepLastGroup,
    StepDrainRemMin,
    StepSpanMul,
    StepSpan,
    StepDrain,
    StepRemoval,
    StepCredit,
    StepCreditDrain,
    StepCreditRemoval,
    StepBuffer,
    StepBufferCheck,
    StepSliceCheck,
    StepThresh,
    StepDelaySum,
    StepSpanCredit,
    StepDelayDiv,
    StepDelayGroups,
    StepGapMul,
    StepDelaySlots,
    StepLatencyGap,
    StepLatencyDeal,
    StepLatency,
    StepLagSlots,
    StepLagMul,
    StepLagReserve,
    StepInterleaveDiv,
    StepInterleave,
    StepLagInterleave,
    StepLagMargin,
    StepLag,
    StepDone
  } step_e;

  typedef enum logic [1:0] {
    PhaseLoad,
    PhaseRun,
    PhaseFinal
  } phase_e;

  typedef enum logic [2:0] {
    OpNone,
    OpAdd,
    OpSub,
    OpMul,
    OpDiv,
    OpMax,
    OpMin
  } op_e;

  // Derived values and the working values between steps.
  typedef struct packed {
    logic [ColsW-1:0]                      slice_cols;
    logic [QpW-1:0]                        qp_max;
    logic [1:0]                            active;
    logic [GroupW-1:0]                     groups;
    logic [ChunkW-1:0]                     chunk;
    logic [RateQW-1:0]                     rate_quot;
    logic [GroupW-1:0]                     rate_rem;
    logic [RateCeilW-1:0]                  rate_ceil;      // ceil(B / G)
    logic [SliceGroupW-1:0]                slice_groups;
    logic [SliceBitsW-1:0]                 slice_bits;
    logic [MaxSeW-1:0]                     max_se;
    logic [ReserveW-1:0]                   reserve;        // X
    logic [MuxDelayW-1:0]                  mux_delay;
    logic [SlotsW-1:0]                     reserve_slots;  // Xs
    logic [DealLimitW-1:0]                 deal_limit;
    logic [DrainQuotW-1:0]                 drain_quot;
    logic [DelayW-1:0]                     drain_delay;
    logic [DelayW-1:0]                     removal_delay;
    logic [CreditW-1:0]                    credit;
    logic [BufferW-1:0]                    buffer_size;
    logic [NumThresholds-1:0][BufferW-1:0] thresh;
    logic [SpanW-1:0]                      span;           // Drb + Xs + J
    logic [LatencyW-1:0]                   latency;
    logic signed [LagW-1:0]                lag;
    logic                                  pic_rem;        // pic_height not a multiple
    logic                                  forced_fail;    // groups at QPmax do not fit
    logic                                  drain_fail;     // no usable Drb
  } work_t;

  // STATE
  step_e                              step_q;
  phase_e                             phase_q;
  logic        [          CountW-1:0] count_q;
  logic        [      ThreshIdxW-1:0] thresh_idx_q;
  logic        [            AccW-1:0] acc_q;
  logic        [            AccW-1:0] operand_q;
  logic        [            SrcW-1:0] src_q;
  logic        [            SrcW-1:0] quot_q;
  logic        [            AccW-1:0] tmp_q;
  logic        [            AccW-1:0] tmp2_q;
  work_t                              work_q;
  udc_status_e                        code_q;

  // SNAPSHOT VIEWS
  logic        [     SliceWidthW-1:0] width;
  logic        [    SliceHeightW-1:0] height;
  logic        [ChunkW+ByteShift-1:0] chunk_bits;  // B
  logic        [           ColsW-1:0] cols_less;  // m - 1
  logic        [           FracW-1:0] fraction;
  logic                               format_pair;  // a group can code two subsampled chroma units
  logic        [           SminW-1:0] smin;
  logic        [          BpcSeW-1:0] luma_se;
  logic        [          BpcSeW-1:0] chroma_se;
  logic        [          BpcSeW-1:0] format_se;
  logic                               one_col;
  logic        [     SliceGroupW-1:0] budget_groups;  // Ns, or G with two or more columns
  logic        [      SliceBitsW-1:0] budget_bits;  // SB, or B with two or more columns

  assign width = regs_snapshot.slice_width;
  assign height = regs_snapshot.slice_height;
  assign chunk_bits = {work_q.chunk, ByteShift'(0)};
  assign cols_less = work_q.slice_cols - ColsW'(1);
  assign fraction = regs_snapshot.thresh_frac[thresh_idx_q];

  assign format_pair = work_q.groups[0] && ((regs_snapshot.chroma == Chroma422) ||
      ((regs_snapshot.chroma == Chroma420) && regs_snapshot.pic_height[0]));
  assign smin = (regs_snapshot.chroma == Chroma444) ? SminW'(SminFull) :
      format_pair ? SminW'(SminSubPair) : SminW'(SminSub);

  // The bpc terms are shifts of a 4-bit value with a small bias.
  assign luma_se = (BpcSeW'(regs_snapshot.bpc) << 2) + BpcSeW'(LumaSeBias);
  assign chroma_se = (regs_snapshot.chroma == Chroma420) ?
      (BpcSeW'(regs_snapshot.bpc) << 3) + BpcSeW'(PairSeBias) :
      (BpcSeW'(regs_snapshot.bpc) << 2) + BpcSeW'(ChromaSeBias);
  assign format_se = (chroma_se > luma_se) ? chroma_se : luma_se;


  // Groups at QPmax must fit the slice with one column and every line with more.
  assign one_col = (work_q.slice_cols == ColsW'(1));
  assign budget_groups = one_col ? work_q.slice_groups : SliceGroupW'(work_q.groups);
  assign budget_bits = one_col ? work_q.slice_bits : SliceBitsW'(chunk_bits);

  // RANGE CHECKS
  // Codes 1 to 7. The third multiple of the width comes from the adder.
  logic [PicWidthW:0] pic_width;
  logic [ColsW-1:0] cols;
  udc_status_e range_code;

  assign pic_width = (PicWidthW + 1)'(regs_snapshot.pic_width);

  always_comb begin
    cols = '0;
    if (pic_width == (PicWidthW + 1)'(width)) cols = ColsW'(1);
    if (pic_width == (PicWidthW + 1)'(width) << 1) cols = ColsW'(2);
    if (pic_width == (PicWidthW + 1)'(tmp_q)) cols = ColsW'(3);
    if (pic_width == (PicWidthW + 1)'(width) << 2) cols = ColsW'(4);
  end

  always_comb begin
    range_code = StatusOk;
    if ((width[1:0] != 2'd0) || (width < SliceWidthW'(MinSliceWidth)) ||
        (width > SliceWidthW'(MaxSliceWidth))) begin
      range_code = StatusSliceWidth;
    end else if (cols == '0) begin
      range_code = StatusPicWidth;
    end else if ((height < SliceHeightW'(MinSliceHeight)) ||
                 (height > SliceHeightW'(MaxSliceHeight))) begin
      range_code = StatusSliceHeight;
    end else if ((regs_snapshot.pic_height == '0) || work_q.pic_rem) begin
      range_code = StatusPicHeight;
    end else if ((regs_snapshot.bpc != BpcW'(MinBpc)) && (regs_snapshot.bpc != BpcW'(MidBpc)) &&
                 (regs_snapshot.bpc != BpcW'(MaxBpc))) begin
      range_code = StatusBpc;
    end else if ((regs_snapshot.chroma == udc_chroma_e'(ChromaReserved)) ||
                 ((regs_snapshot.chroma != Chroma444) &&
                  (!regs_snapshot.ycbcr || regs_snapshot.ich_en || regs_snapshot.bp_en))) begin
      range_code = StatusFormat;
    end else if ((regs_snapshot.bpp16 < 8'(MinBpp16)) || (regs_snapshot.bpp16 > 8'(MaxBpp16))) begin
      range_code = StatusBpp;
    end
  end

  // STEP TABLE
  // Each step is one operation of the shared adder: its kind, the number of
  // iterations of a multiply or divide, the carry in (round up for a divide)
  // and the two operands. A multiply takes its multiplier from operand a.
  typedef struct packed {
    op_e               op;
    logic [CountW-1:0] last;   // iterations minus one
    logic              carry;
    logic [AccW-1:0]   a;
    logic [AccW-1:0]   b;
  } step_op_t;

  function automatic step_op_t step_entry(op_e kind, int unsigned iterations, logic carry,
                                          logic [AccW-1:0] a, logic [AccW-1:0] b);
    step_op_t entry;
    entry.op = kind;
    entry.last = CountW'(iterations - 1);
    entry.carry = carry;
    entry.a = a;
    entry.b = b;
    return entry;
  endfunction

  step_op_t step_op;
  op_e op;
  logic op_carry;

  always_comb begin
    step_op = step_entry(OpNone, 1, 1'b0, '0, '0);
    case (step_q)
      StepPicRem:
      step_op = step_entry(OpDiv, PicHeightW, 1'b0, AccW'(regs_snapshot.pic_height), AccW'(height));
      StepTripleWidth: step_op = step_entry(OpAdd, 1, 1'b0, AccW'(width) << 1, AccW'(width));
      StepGroups: step_op = step_entry(OpDiv, SliceWidthW, 1'b1, AccW'(width), AccW'(GroupPix));
      StepRateProd:
      step_op = step_entry(OpMul, Bpp16W, 1'b0, AccW'(regs_snapshot.bpp16), AccW'(width));
      StepChunk: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'((1 << RateFracW) - 1));
      StepRateDiv:
      step_op =
          step_entry(OpDiv, ChunkW + ByteShift, 1'b0, AccW'(chunk_bits), AccW'(work_q.groups));
      StepRateCeil:
      step_op = step_entry(OpAdd, 1, 1'b0, AccW'(work_q.rate_quot), AccW'(work_q.rate_rem != '0));
      StepSliceGroups:
      step_op = step_entry(OpMul, SliceHeightW, 1'b0, AccW'(height), AccW'(work_q.groups));
      StepSliceBits:
      step_op = step_entry(OpMul, SliceHeightW, 1'b0, AccW'(height), AccW'(chunk_bits));
      StepForced: step_op = step_entry(OpSub, 1, 1'b1, AccW'(work_q.rate_quot), AccW'(smin));
      StepMaxSe: step_op = step_entry(OpMax, 1, 1'b1, AccW'(format_se), AccW'(work_q.rate_ceil));
      StepMuxSpan: step_op = step_entry(OpAdd, 1, 1'b0, AccW'(work_q.max_se), AccW'(MuxWordW - 1));
      StepReserve:
      step_op = step_entry(OpAdd, 1, 1'b0, tmp_q << 1,
                           (work_q.active == 2'(FullSubstreams)) ? tmp_q : '0);
      StepMuxDelayBias: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(MuxDelayBias));
      StepMuxDelay: step_op = step_entry(OpDiv, MuxSpanW, 1'b0, tmp_q, AccW'(MinUnitBits));
      StepReserveSlots:
      step_op = step_entry(OpDiv, ReserveW, 1'b1, AccW'(work_q.reserve), AccW'(work_q.rate_quot));
      StepFitMul: step_op = step_entry(OpMul, SminW, 1'b0, AccW'(smin), AccW'(budget_groups));
      StepFitReserve: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(work_q.reserve));
      StepFitCheck: step_op = step_entry(OpSub, 1, 1'b1, AccW'(budget_bits), tmp_q);
      StepDealMul: step_op = step_entry(OpMul, ColsLessW, 1'b0, AccW'(cols_less), AccW'(width));
      StepDealDiv: step_op = step_entry(OpDiv, DealProdW, 1'b1, tmp_q, AccW'(work_q.slice_cols));
      StepDeal: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(DealMargin));
      StepBudgetBase: step_op = step_entry(OpAdd, 1, 1'b0, AccW'(width) << 1, AccW'(BudgetBase));
      StepBudgetDeal: step_op = step_entry(OpSub, 1, 1'b1, tmp_q, AccW'(work_q.deal_limit));
      StepBudgetGap: step_op = step_entry(OpSub, 1, 1'b1, tmp_q, AccW'(regs_snapshot.gap) << 1);
      StepPeriodBase:
      step_op = step_entry(OpAdd, 1, 1'b0, AccW'(work_q.groups) << 1, AccW'(work_q.groups));
      StepPeriod: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(regs_snapshot.gap));
      StepDrainDiv: step_op = step_entry(OpDiv, LatencyW, 1'b0, tmp2_q, tmp_q);
      StepDrainRem: step_op = step_entry(OpDiv, LatencyW, 1'b0, tmp_q, AccW'(GroupPix));
      StepLastGroup: step_op = step_entry(OpSub, 1, 1'b0, AccW'(work_q.groups), '0);
      StepDrainRemMin: step_op = step_entry(OpMin, 1, 1'b1, tmp_q, tmp2_q);
      StepSpanMul:
      step_op = step_entry(OpMul, DrainQuotW, 1'b0, AccW'(work_q.drain_quot), AccW'(work_q.groups));
      StepSpan: step_op = step_entry(OpAdd, 1, 1'b0, tmp2_q, tmp_q);
      StepDrain: step_op = step_entry(OpSub, 1, 1'b1, tmp_q, AccW'(work_q.reserve_slots));
      StepRemoval:
      step_op = step_entry(OpSub, 1, 1'b0, AccW'(work_q.drain_delay), AccW'(work_q.mux_delay));
      // Xs is at least 1 because X is positive, so K - Xs is the slack above the smallest K.
      StepCredit:
      step_op =
          step_entry(OpSub, 1, 1'b1, AccW'(work_q.removal_delay), AccW'(work_q.reserve_slots));
      StepCreditDrain:
      step_op = step_entry(OpSub, 1, 1'b1, AccW'(work_q.drain_delay), AccW'(work_q.credit));
      StepCreditRemoval:
      step_op = step_entry(OpSub, 1, 1'b1, AccW'(work_q.removal_delay), AccW'(work_q.credit));
      StepBuffer:
      step_op =
          step_entry(OpMul, RateQW, 1'b0, AccW'(work_q.rate_quot), AccW'(work_q.removal_delay));
      StepBufferCheck:
      step_op = step_entry(OpSub, 1, 1'b1, AccW'(work_q.buffer_size), AccW'(work_q.reserve));
      StepSliceCheck:
      step_op = step_entry(OpSub, 1, 1'b1, AccW'(work_q.drain_delay), AccW'(work_q.slice_groups));
      StepThresh:
      step_op = step_entry(OpMul, FracW, 1'b0, AccW'(fraction), AccW'(work_q.buffer_size));
      StepDelaySum:
      step_op = step_entry(OpAdd, 1, 1'b0, AccW'(work_q.drain_delay), AccW'(work_q.reserve_slots));
      StepSpanCredit:
      step_op = step_entry(OpAdd, 1, 1'b0, AccW'(work_q.span), AccW'(work_q.credit));
      StepDelayDiv:
      step_op = step_entry(OpDiv, SpanW, 1'b0, AccW'(work_q.span), AccW'(work_q.groups));
      StepDelayGroups: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(DelayGroupsBias));
      StepGapMul: step_op = step_entry(OpMul, DelayGroupsW, 1'b0, tmp_q, AccW'(regs_snapshot.gap));
      StepDelaySlots:
      step_op = step_entry(OpAdd, 1, 1'b0, AccW'(work_q.span) << 1, AccW'(work_q.span));
      StepLatencyGap: step_op = step_entry(OpAdd, 1, 1'b0, tmp2_q, tmp_q);
      StepLatencyDeal: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(work_q.deal_limit));
      StepLatency: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(PipeCycles));
      StepLagSlots: step_op = step_entry(OpAdd, 1, 1'b1, AccW'(work_q.span), '0);
      StepLagMul: step_op = step_entry(OpMul, RateCeilW, 1'b0, AccW'(work_q.rate_ceil), tmp_q);
      StepLagReserve: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(work_q.reserve));
      // The backlog in bytes is chunk - floor(chunk / m), the round-up of (m - 1) / m of a chunk.
      StepInterleaveDiv:
      step_op = step_entry(OpDiv, ChunkW, 1'b0, AccW'(work_q.chunk), AccW'(work_q.slice_cols));
      StepInterleave: step_op = step_entry(OpSub, 1, 1'b1, AccW'(work_q.chunk), tmp2_q);
      StepLagInterleave: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, tmp2_q);
      StepLagMargin: step_op = step_entry(OpAdd, 1, 1'b0, tmp_q, AccW'(LagMargin));
      StepLag: step_op = step_entry(OpSub, 1, 1'b1, AccW'(RbufBits), tmp_q);
      default: ;
    endcase
  end

  assign op = step_op.op;
  assign op_carry = step_op.carry;

  // SHARED ADDER
  // Multiply and divide run most significant bit first. A subtract is
  // a + ~b + carry, so a clear carry gives a - b - 1.
  logic            src_bit;
  logic [AccW-1:0] add_a;
  logic [AccW-1:0] add_b;
  logic            add_cin;
  logic [  AccW:0] sum;
  logic            sum_neg;  // subtract result below zero
  logic [AccW-1:0] result;

  assign src_bit = src_q[count_q];

  always_comb begin
    add_a   = acc_q;
    add_b   = '0;
    add_cin = 1'b0;
    if (phase_q == PhaseRun) begin
      if (op == OpMul) begin
        add_a = acc_q << 1;
        add_b = src_bit ? operand_q : '0;
      end else begin
        add_a   = {acc_q[AccW-2:0], src_bit};
        add_b   = ~operand_q;
        add_cin = 1'b1;
      end
    end else if (op == OpDiv) begin
      add_a   = AccW'(quot_q);
      add_cin = op_carry && (acc_q != '0);
    end else if (op == OpAdd) begin
      add_b   = operand_q;
      add_cin = op_carry;
    end else begin
      add_b   = ~operand_q;
      add_cin = op_carry;
    end
  end

  assign sum = {1'b0, add_a} + {1'b0, add_b} + (AccW + 1)'(add_cin);
  assign sum_neg = !sum[AccW];

  always_comb begin
    case (op)
      OpMul:   result = acc_q;
      OpMax:   result = sum_neg ? operand_q : acc_q;
      OpMin:   result = sum_neg ? acc_q : operand_q;
      default: result = sum[AccW-1:0];
    endcase
  end

  // SEQUENCE
  logic        iterate;
  logic        load;
  logic        run;
  logic        final_step;
  logic        removal_bad;  // K < 1
  step_e       step_after;
  udc_status_e final_code;

  assign iterate = (op == OpMul) || (op == OpDiv);
  assign load = (phase_q == PhaseLoad) && (step_q != StepIdle) && (step_q != StepDone);
  assign run = (phase_q == PhaseRun);
  assign final_step = (phase_q == PhaseFinal);
  assign removal_bad = sum_neg || (sum[DelayW-1:0] == '0);

  // Codes 8 and 9 in order. Code 10 is never raised, because every configuration that passes
  // code 9 leaves lag at 7,098 bits or more.
  always_comb begin
    if (work_q.forced_fail) begin
      final_code = StatusForcedSize;
    end else if (work_q.drain_fail) begin
      final_code = StatusLatency;
    end else begin
      final_code = StatusOk;
    end
  end

  // Every configuration that passes the range checks runs every step, so the
  // derivation length is fixed. A failed budget leaves Drb at 0 and a failed K
  // leaves BS and the thresholds at 0 rather than skipping their steps.
  always_comb begin
    step_after = step_e'(step_q + 6'd1);
    case (step_q)
      StepCheck: if (range_code != StatusOk) step_after = StepDone;
      StepThresh: if (thresh_idx_q != ThreshIdxW'(NumThresholds - 1)) step_after = StepThresh;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= StepIdle;
      phase_q <= PhaseLoad;
      count_q <= '0;
    end else if (regs_commit) begin
      step_q  <= StepPicRem;
      phase_q <= PhaseLoad;
      count_q <= '0;
    end else if (step_q == StepDone) begin
      step_q <= StepIdle;
    end else if (load) begin
      phase_q <= iterate ? PhaseRun : PhaseFinal;
      count_q <= step_op.last;
    end else if (run) begin
      if (count_q == '0) phase_q <= PhaseFinal;
      count_q <= count_q - CountW'(1);
    end else if (final_step) begin
      step_q  <= step_after;
      phase_q <= PhaseLoad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_idx_q <= '0;
    end else if (regs_commit) begin
      thresh_idx_q <= '0;
    end else if (final_step && (step_q == StepThresh)) begin
      thresh_idx_q <= thresh_idx_q + ThreshIdxW'(1);
    end
  end

  // ITERATION REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      operand_q <= '0;
      src_q <= '0;
      quot_q <= '0;
    end else if (load) begin
      acc_q <= iterate ? '0 : step_op.a;
      operand_q <= step_op.b;
      src_q <= step_op.a[SrcW-1:0];
      quot_q <= '0;
    end else if (run) begin
      acc_q  <= ((op == OpMul) || sum[AccW]) ? sum[AccW-1:0] : add_a;
      quot_q <= {quot_q[SrcW-2:0], sum[AccW]};
    end
  end

  // RESULTS
  logic  commit_or_final;
  work_t work_d;

  assign commit_or_final = regs_commit || final_step;

  always_comb begin
    work_d = work_q;
    case (step_q)
      StepPicRem: work_d.pic_rem = (acc_q != '0);
      StepCheck: begin
        if (range_code == StatusOk) begin
          work_d.slice_cols = cols;
          work_d.qp_max = (QpW'(regs_snapshot.bpc) - QpW'(1)) << 1;
          work_d.active = (regs_snapshot.chroma == Chroma420) ? 2'(PairSubstreams) :
              2'(FullSubstreams);
        end
      end
      StepGroups: work_d.groups = result[GroupW-1:0];
      StepChunk: work_d.chunk = result[RateFracW+:ChunkW];
      StepRateDiv: begin
        work_d.rate_quot = quot_q[RateQW-1:0];
        work_d.rate_rem  = acc_q[GroupW-1:0];
      end
      StepRateCeil: work_d.rate_ceil = result[RateCeilW-1:0];
      StepSliceGroups: work_d.slice_groups = result[SliceGroupW-1:0];
      StepSliceBits: work_d.slice_bits = result[SliceBitsW-1:0];
      StepForced: work_d.forced_fail = sum_neg;
      StepMaxSe: work_d.max_se = result[MaxSeW-1:0];
      StepReserve: work_d.reserve = result[ReserveW-1:0];
      StepMuxDelay: work_d.mux_delay = result[MuxDelayW-1:0];
      StepReserveSlots: work_d.reserve_slots = result[SlotsW-1:0];
      StepFitCheck: if (sum_neg) work_d.forced_fail = 1'b1;
      StepDeal: work_d.deal_limit = result[DealLimitW-1:0];
      StepBudgetGap: work_d.drain_fail = sum_neg;
      StepDrainDiv: work_d.drain_quot = quot_q[DrainQuotW-1:0];
      StepDrain: begin
        if (sum_neg || work_q.drain_fail) work_d.drain_fail = 1'b1;
        else work_d.drain_delay = result[DelayW-1:0];
      end
      StepRemoval: begin
        work_d.removal_delay = result[DelayW-1:0];
        if (removal_bad) work_d.drain_fail = 1'b1;
      end
      StepCredit: begin
        if (sum_neg || work_q.drain_fail) work_d.credit = '0;
        else if (result > AccW'(CreditMax)) work_d.credit = CreditW'(CreditMax);
        else work_d.credit = result[CreditW-1:0];
      end
      StepCreditDrain: work_d.drain_delay = result[DelayW-1:0];
      StepCreditRemoval: work_d.removal_delay = result[DelayW-1:0];
      StepBuffer: if (!work_q.drain_fail) work_d.buffer_size = result[BufferW-1:0];
      StepBufferCheck: if (sum_neg) work_d.drain_fail = 1'b1;
      StepSliceCheck: if (!sum_neg) work_d.drain_fail = 1'b1;
      StepThresh: work_d.thresh[thresh_idx_q] = result[ThreshShift+:BufferW];
      StepDelaySum, StepSpanCredit: work_d.span = result[SpanW-1:0];
      StepLatency: work_d.latency = result[LatencyW-1:0];
      StepLag: work_d.lag = result[LagW-1:0];
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= '0;
      code_q <= StatusOk;
    end else if (commit_or_final) begin
      if (regs_commit) begin
        work_q <= '0;
        code_q <= StatusOk;
      end else begin
        work_q <= work_d;
        if (step_q == StepCheck) code_q <= range_code;
        if (step_q == StepLag) code_q <= final_code;
      end
    end
  end

  // Scratch values between steps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmp_q  <= '0;
      tmp2_q <= '0;
    end else if (commit_or_final) begin
      if (regs_commit) begin
        tmp_q  <= '0;
        tmp2_q <= '0;
      end else begin
        case (step_q)
          StepTripleWidth, StepRateProd, StepMuxSpan, StepMuxDelayBias, StepFitMul,
              StepFitReserve, StepDealMul, StepDealDiv,
              StepBudgetBase, StepBudgetDeal, StepPeriodBase, StepPeriod, StepDrainRemMin,
              StepSpan, StepDelayDiv, StepDelayGroups, StepGapMul, StepLatencyGap,
              StepLatencyDeal, StepLagSlots, StepLagMul, StepLagReserve, StepLagInterleave,
              StepLagMargin:
          tmp_q <= result;
          StepDrainDiv: tmp_q <= acc_q;
          StepDrainRem: tmp_q <= AccW'(quot_q);
          StepBudgetGap, StepLastGroup, StepSpanMul, StepDelaySlots: tmp2_q <= result;
          StepInterleaveDiv: tmp2_q <= AccW'(quot_q);
          StepInterleave: tmp2_q <= result << ByteShift;
          default: ;
        endcase
      end
    end
  end

  // OUTPUTS
  always_comb begin
    derive_result = regs_snapshot;
    derive_result.slice_cols = work_q.slice_cols;
    derive_result.groups = work_q.groups;
    derive_result.chunk_size = work_q.chunk;
    derive_result.rate_q = work_q.rate_quot;
    derive_result.rate_r = work_q.rate_rem;
    derive_result.slice_groups = work_q.slice_groups;
    derive_result.slice_bits = work_q.slice_bits;
    derive_result.qp_max = work_q.qp_max;
    derive_result.active_substreams = work_q.active;
    derive_result.max_se = work_q.max_se;
    derive_result.mux_reserve = work_q.reserve;
    derive_result.mux_delay = work_q.mux_delay;
    derive_result.drain_delay = work_q.drain_delay;
    derive_result.removal_delay = work_q.removal_delay;
    derive_result.credit = work_q.credit;
    derive_result.buffer_size = work_q.buffer_size;
    derive_result.thresh = work_q.thresh;
    derive_result.deal_limit = work_q.deal_limit;
    derive_result.latency = work_q.latency;
    derive_result.lag = work_q.lag;
  end

  assign derive_done = (step_q == StepDone);
  assign derive_code = code_q;

endmodule
