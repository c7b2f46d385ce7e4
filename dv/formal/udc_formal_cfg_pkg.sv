package udc_formal_cfg_pkg;
  import udc_pkg::*;

  // SET UNDER PROOF
  // One column of 16 x 8 pixels, 4:4:4 RGB at 8 bpc and 8 bpp, ICH and BP off, register reset
  // values elsewhere. The derived values are those of the model's derivation (status 0).
  localparam int unsigned SliceWidth = 16;
  localparam int unsigned SliceHeight = 8;
  localparam int unsigned Bpc = 8;
  localparam int unsigned Bpp16 = 128;
  localparam int unsigned Groups = 6;  // G
  localparam int unsigned ChunkSize = 16;
  localparam int unsigned LineBits = 8 * ChunkSize;  // B
  localparam int unsigned RateQ = 21;  // rq
  localparam int unsigned RateR = 2;  // rr
  localparam int unsigned SliceGroups = Groups * SliceHeight;  // Ns
  localparam int unsigned SliceBits = LineBits * SliceHeight;  // SB
  localparam int unsigned QpMax = 14;
  localparam int unsigned ActiveSubstreams = 3;  // A
  localparam int unsigned MaxSe = 35;
  localparam int unsigned MuxReserve = 150;  // X
  localparam int unsigned MuxDelay = 13;  // M
  localparam int unsigned DrainDelay = 22;  // Drb
  localparam int unsigned Credit = 2;  // J
  localparam int unsigned RemovalDelay = 8;  // K
  localparam int unsigned BufferSize = 168;  // BS
  localparam int unsigned DealLimit = 8;
  localparam int unsigned Latency = 160;  // D
  localparam int unsigned Lag = 31828;

  localparam logic [QpTableEntries-1:0][QpW-1:0] QpTable = {
    5'd16,
    5'd14,
    5'd13,
    5'd12,
    5'd10,
    5'd10,
    5'd9,
    5'd8,
    5'd7,
    5'd6,
    5'd5,
    5'd4,
    5'd3,
    5'd2,
    5'd1,
    5'd0
  };
  localparam logic [NumThresholds-1:0][FracW-1:0] ThreshFrac = {
    8'd240,
    8'd224,
    8'd208,
    8'd192,
    8'd176,
    8'd160,
    8'd144,
    8'd128,
    8'd112,
    8'd96,
    8'd80,
    8'd64,
    8'd48,
    8'd32,
    8'd16
  };
  localparam logic [NumThresholds-1:0][BufferW-1:0] Thresh = {
    16'd157,
    16'd147,
    16'd136,
    16'd126,
    16'd115,
    16'd105,
    16'd94,
    16'd84,
    16'd73,
    16'd63,
    16'd52,
    16'd42,
    16'd31,
    16'd21,
    16'd10
  };

  function automatic udc_cfg_t formal_cfg();
    udc_cfg_t cfg;
    cfg                   = '0;
    cfg.enable            = 1'b1;
    cfg.pic_width         = PicWidthW'(SliceWidth);
    cfg.pic_height        = PicHeightW'(SliceHeight);
    cfg.slice_width       = SliceWidthW'(SliceWidth);
    cfg.slice_height      = SliceHeightW'(SliceHeight);
    cfg.bpc               = BpcW'(Bpc);
    cfg.chroma            = Chroma444;
    cfg.bpp16             = 8'(Bpp16);
    cfg.flat_qp           = QpW'(2);
    cfg.first_line_offset = QpW'(4);
    cfg.flat_threshold    = 8'(2);
    cfg.qp_table          = QpTable;
    cfg.thresh_frac       = ThreshFrac;
    cfg.slice_cols        = 3'(1);
    cfg.groups            = GroupW'(Groups);
    cfg.chunk_size        = ChunkW'(ChunkSize);
    cfg.rate_q            = RateQW'(RateQ);
    cfg.rate_r            = GroupW'(RateR);
    cfg.slice_groups      = SliceGroupW'(SliceGroups);
    cfg.slice_bits        = SliceBitsW'(SliceBits);
    cfg.qp_max            = QpW'(QpMax);
    cfg.active_substreams = 2'(ActiveSubstreams);
    cfg.max_se            = MaxSeW'(MaxSe);
    cfg.mux_reserve       = ReserveW'(MuxReserve);
    cfg.mux_delay         = MuxDelayW'(MuxDelay);
    cfg.drain_delay       = DelayW'(DrainDelay);
    cfg.credit            = CreditW'(Credit);
    cfg.removal_delay     = DelayW'(RemovalDelay);
    cfg.buffer_size       = BufferW'(BufferSize);
    cfg.thresh            = Thresh;
    cfg.deal_limit        = DealLimitW'(DealLimit);
    cfg.latency           = LatencyW'(Latency);
    cfg.lag               = LagW'(Lag);
    return cfg;
  endfunction

  // CODEC SIZES
  // Midpoint group at QP q: flag and '10 0', then three samples per unit, each unit padded to
  // five bits.
  function automatic int unsigned midpoint_bits(input int unsigned qp);
    int unsigned luma_width;
    int unsigned chroma_width;
    int unsigned chroma_unit;
    luma_width   = Bpc - qp / 2;
    chroma_width = Bpc - (qp + 1) / 2;
    chroma_unit  = (3 * chroma_width > 5) ? 3 * chroma_width : 5;
    return 4 + 3 * luma_width + 2 * chroma_unit;
  endfunction

  localparam int unsigned MinGroupBits = 15;  // three padded 5-bit units

  // R(n) of every group of a slice from the remainder accumulator
  localparam int unsigned RateSumW = 12;

  typedef logic [SliceGroups-1:0][RateSumW-1:0] rate_table_t;

  function automatic rate_table_t slice_rate_table();
    rate_table_t table_out;
    int unsigned sum;
    int unsigned acc;
    sum = 0;
    acc = 0;
    for (int unsigned n = 0; n < SliceGroups; n++) begin
      if (n % Groups == 0) begin
        acc = 0;
      end
      acc = acc + RateR;
      if (acc >= Groups) begin
        acc = acc - Groups;
        sum = sum + RateQ + 1;
      end else begin
        sum = sum + RateQ;
      end
      table_out[n] = RateSumW'(sum);
    end
    return table_out;
  endfunction

  localparam rate_table_t RateTable = slice_rate_table();

endpackage
