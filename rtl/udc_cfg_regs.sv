// APB4 register file with the pending registers and the committed snapshot.
module udc_cfg_regs
  import udc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    // configuration state
    output udc_cfg_t regs_snapshot,
    output logic regs_commit,
    input udc_cfg_state_e top_regs_cfg_state,
    input udc_status_e top_regs_code,
    input logic top_regs_ready,
    input logic [1:0] top_regs_set_busy,
    input logic top_regs_publish,  // load the derived registers
    // Only the fields of the derived registers are read.
    // verilator lint_off UNUSEDSIGNAL
    input udc_cfg_t derive_result,
    // verilator lint_on UNUSEDSIGNAL
    // status unit
    output logic cfg_stat_irq_enable_we,
    output logic [5:0] cfg_stat_irq_enable_wdata,
    output logic cfg_stat_irq_clear_we,
    output logic [5:0] cfg_stat_irq_clear_mask,
    input logic [5:0] stat_cfg_irq_status,
    input logic [5:0] stat_cfg_irq_enable,
    input logic [31:0] stat_cfg_frame_count,
    input logic [31:0] stat_cfg_frame_bytes,
    input logic [31:0] stat_cfg_frame_bits,
    input logic [31:0] stat_cfg_frame_stuff,
    input logic [NumQp-1:0][31:0] stat_cfg_qp_hist
);

  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned WordW = 10;  // paddr[11:2]
  localparam int unsigned IrqW = 6;
  localparam int unsigned TableIdxW = 2;
  localparam int unsigned HistIdxW = 5;
  localparam int unsigned PerReg = 4;  // table entries per register

  localparam logic [DataW-1:0] IdValue = 32'h5544_4345;
  localparam logic [DataW-1:0] VersionValue = 32'h0001_0000;

  // WORD ADDRESSES
  localparam logic [WordW-1:0] WordId = 10'h000;
  localparam logic [WordW-1:0] WordVersion = 10'h001;
  localparam logic [WordW-1:0] WordCtrl = 10'h002;
  localparam logic [WordW-1:0] WordCommit = 10'h003;
  localparam logic [WordW-1:0] WordStatus = 10'h004;
  localparam logic [WordW-1:0] WordIrqStatus = 10'h005;
  localparam logic [WordW-1:0] WordIrqEnable = 10'h006;
  localparam logic [WordW-1:0] WordPicSize = 10'h008;
  localparam logic [WordW-1:0] WordSliceSize = 10'h009;
  localparam logic [WordW-1:0] WordFormat = 10'h00A;
  localparam logic [WordW-1:0] WordRate = 10'h00B;
  localparam logic [WordW-1:0] WordRcCtrl = 10'h00C;
  localparam logic [WordW-1:0] WordQpTable = 10'h010;
  localparam logic [WordW-1:0] WordThresh = 10'h014;
  localparam logic [WordW-1:0] WordDrvChunk = 10'h020;
  localparam logic [WordW-1:0] WordDrvRate = 10'h021;
  localparam logic [WordW-1:0] WordDrvDelay = 10'h022;
  localparam logic [WordW-1:0] WordDrvMux = 10'h023;
  localparam logic [WordW-1:0] WordDrvLatency = 10'h024;
  localparam logic [WordW-1:0] WordDrvBuffer = 10'h025;
  localparam logic [WordW-1:0] WordDrvLag = 10'h026;
  localparam logic [WordW-1:0] WordDrvDeal = 10'h027;
  localparam logic [WordW-1:0] WordDrvSlice = 10'h028;
  localparam logic [WordW-1:0] WordFrameCount = 10'h030;
  localparam logic [WordW-1:0] WordFrameBytes = 10'h031;
  localparam logic [WordW-1:0] WordFrameBits = 10'h032;
  localparam logic [WordW-1:0] WordFrameStuff = 10'h033;
  localparam logic [WordW-1:0] WordQpHist = 10'h040;

  typedef enum logic [3:0] {
    TargetNone,
    TargetCtrl,
    TargetCommit,
    TargetIrqStatus,
    TargetIrqEnable,
    TargetPicSize,
    TargetSliceSize,
    TargetFormat,
    TargetRate,
    TargetRcCtrl,
    TargetQpTable,
    TargetThresh
  } target_e;

  // Derived registers as software reads them.
  typedef struct packed {
    logic [GroupW-1:0]     groups;
    logic [ChunkW-1:0]     chunk_size;
    logic [GroupW-1:0]     rate_r;
    logic [RateQW-1:0]     rate_q;
    logic [DelayW-1:0]     removal_delay;
    logic [DelayW-1:0]     drain_delay;
    logic [CreditW-1:0]    credit;
    logic [ReserveW-1:0]   mux_reserve;
    logic [MaxSeW-1:0]     max_se;
    logic [MuxDelayW-1:0]  mux_delay;
    logic [LatencyW-1:0]   latency;
    logic [BufferW-1:0]    buffer_size;
    logic [LagW-1:0]       lag;
    logic [DealLimitW-1:0] deal_limit;
    logic [SliceBitsW-1:0] slice_bits;
  } drv_t;

  // REGISTER IMAGES
  function automatic logic [DataW-1:0] strobe_merge(
      input logic [DataW-1:0] old, input logic [DataW-1:0] wdata, input logic [StrbW-1:0] strb);
    logic [DataW-1:0] image;
    for (int b = 0; b < StrbW; b++) begin
      image[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return image;
  endfunction

  function automatic logic [DataW-1:0] qp_table_image(
      input logic [QpTableEntries-1:0][QpW-1:0] table_entries, input logic [TableIdxW-1:0] idx);
    logic [DataW-1:0] image;
    image = '0;
    for (int j = 0; j < PerReg; j++) begin
      image[8*j+:QpW] = table_entries[PerReg*idx+j];
    end
    return image;
  endfunction

  function automatic logic [DataW-1:0] thresh_image(
      input logic [NumThresholds-1:0][FracW-1:0] fractions, input logic [TableIdxW-1:0] idx);
    logic [DataW-1:0] image;
    image = '0;
    for (int j = 0; j < PerReg; j++) begin
      if (PerReg * idx + j < NumThresholds) begin
        image[8*j+:FracW] = fractions[PerReg*idx+j];
      end
    end
    return image;
  endfunction

  udc_cfg_t pend_q;
  udc_cfg_t snap_q;
  drv_t drv_q;

  logic [DataW-1:0] ctrl_image;
  logic [DataW-1:0] pic_size_image;
  logic [DataW-1:0] slice_size_image;
  logic [DataW-1:0] format_image;
  logic [DataW-1:0] rate_image;
  logic [DataW-1:0] rc_ctrl_image;
  logic [DataW-1:0] status_image;

  assign ctrl_image = DataW'({pend_q.bp_en, pend_q.ich_en, pend_q.enable});
  assign pic_size_image = {pend_q.pic_height, 3'd0, pend_q.pic_width};
  assign slice_size_image = {9'd0, pend_q.slice_height, 5'd0, pend_q.slice_width};
  assign format_image = {23'd0, pend_q.ycbcr, 2'd0, pend_q.chroma, pend_q.bpc};
  assign rate_image = {pend_q.gap, 8'd0, pend_q.bpp16};
  assign rc_ctrl_image = {
    8'd0, pend_q.flat_threshold, 3'd0, pend_q.first_line_offset, 3'd0, pend_q.flat_qp
  };
  assign status_image = {
    13'd0, top_regs_set_busy, top_regs_ready, 4'd0, top_regs_code, 6'd0, top_regs_cfg_state
  };

  // DECODE
  logic    [WordW-1:0] word;
  logic                aligned;
  logic                mapped;
  logic                writable;
  target_e             target;
  logic    [DataW-1:0] read_data;

  logic                qp_table_hit;
  logic                thresh_hit;
  logic                hist_hit;

  assign word = paddr[11:2];
  assign aligned = (paddr[1:0] == 2'd0);
  assign qp_table_hit = (word[WordW-1:TableIdxW] == WordQpTable[WordW-1:TableIdxW]);
  assign thresh_hit = (word[WordW-1:TableIdxW] == WordThresh[WordW-1:TableIdxW]);
  assign hist_hit = (word[WordW-1:HistIdxW] == WordQpHist[WordW-1:HistIdxW]) &&
      (word[HistIdxW-1:0] < HistIdxW'(NumQp));

  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    target = TargetNone;
    read_data = '0;
    case (word)
      WordId: read_data = IdValue;
      WordVersion: read_data = VersionValue;
      WordCtrl: begin
        writable = 1'b1;
        target = TargetCtrl;
        read_data = ctrl_image;
      end
      WordCommit: begin
        writable = 1'b1;
        target   = TargetCommit;
      end
      WordStatus: read_data = status_image;
      WordIrqStatus: begin
        writable = 1'b1;
        target = TargetIrqStatus;
        read_data = DataW'(stat_cfg_irq_status);
      end
      WordIrqEnable: begin
        writable = 1'b1;
        target = TargetIrqEnable;
        read_data = DataW'(stat_cfg_irq_enable);
      end
      WordPicSize: begin
        writable = 1'b1;
        target = TargetPicSize;
        read_data = pic_size_image;
      end
      WordSliceSize: begin
        writable = 1'b1;
        target = TargetSliceSize;
        read_data = slice_size_image;
      end
      WordFormat: begin
        writable = 1'b1;
        target = TargetFormat;
        read_data = format_image;
      end
      WordRate: begin
        writable = 1'b1;
        target = TargetRate;
        read_data = rate_image;
      end
      WordRcCtrl: begin
        writable = 1'b1;
        target = TargetRcCtrl;
        read_data = rc_ctrl_image;
      end
      WordDrvChunk: read_data = {7'd0, drv_q.groups, 5'd0, drv_q.chunk_size};
      WordDrvRate: read_data = {7'd0, drv_q.rate_r, 10'd0, drv_q.rate_q};
      WordDrvDelay: read_data = {6'd0, drv_q.removal_delay, 3'd0, drv_q.credit, drv_q.drain_delay};
      WordDrvMux: read_data = {7'd0, drv_q.mux_reserve, 1'd0, drv_q.max_se, 3'd0, drv_q.mux_delay};
      WordDrvLatency: read_data = DataW'(drv_q.latency);
      WordDrvBuffer: read_data = DataW'(drv_q.buffer_size);
      WordDrvLag: read_data = DataW'(drv_q.lag);
      WordDrvDeal: read_data = DataW'(drv_q.deal_limit);
      WordDrvSlice: read_data = DataW'(drv_q.slice_bits);
      WordFrameCount: read_data = stat_cfg_frame_count;
      WordFrameBytes: read_data = stat_cfg_frame_bytes;
      WordFrameBits: read_data = stat_cfg_frame_bits;
      WordFrameStuff: read_data = stat_cfg_frame_stuff;
      default: begin
        if (qp_table_hit) begin
          writable = 1'b1;
          target = TargetQpTable;
          read_data = qp_table_image(pend_q.qp_table, word[TableIdxW-1:0]);
        end else if (thresh_hit) begin
          writable = 1'b1;
          target = TargetThresh;
          read_data = thresh_image(pend_q.thresh_frac, word[TableIdxW-1:0]);
        end else if (hist_hit) begin
          read_data = stat_cfg_qp_hist[word[HistIdxW-1:0]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // APB ACCESS
  // APB holds address and data from the setup phase on, so the setup phase is
  // registered and the access cycle drives prdata, pslverr and the writes from flops.
  logic                    capture;
  logic                    error;
  logic                    pready_q;
  logic                    pslverr_q;
  logic    [    DataW-1:0] prdata_q;
  logic                    write_q;
  target_e                 target_q;
  logic    [TableIdxW-1:0] table_idx_q;
  logic    [    DataW-1:0] wdata_q;
  logic    [    StrbW-1:0] strb_q;

  assign capture = psel && !(penable && pready_q);
  assign error   = !aligned || !mapped || (pwrite && !writable);

  // The error and write flags are only set together with pready_q, so pready_q also tells
  // when they need clearing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      write_q   <= 1'b0;
    end else if (capture || pready_q) begin
      pready_q  <= capture;
      pslverr_q <= capture && error;
      write_q   <= capture && pwrite && !error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
      target_q <= TargetNone;
      table_idx_q <= '0;
      wdata_q <= '0;
      strb_q <= '0;
    end else if (capture) begin
      prdata_q <= (pwrite || error) ? '0 : read_data;
      target_q <= target;
      table_idx_q <= word[TableIdxW-1:0];
      wdata_q <= pwdata;
      strb_q <= pstrb;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // WRITES
  logic pend_we;

  assign pend_we = write_q && (target_q != TargetCommit) && (target_q != TargetIrqStatus) &&
      (target_q != TargetIrqEnable);
  assign regs_commit = write_q && (target_q == TargetCommit) && strb_q[0] && wdata_q[0];

  assign cfg_stat_irq_enable_we = write_q && (target_q == TargetIrqEnable) && strb_q[0];
  assign cfg_stat_irq_enable_wdata = wdata_q[IrqW-1:0];
  assign cfg_stat_irq_clear_we = write_q && (target_q == TargetIrqStatus) && strb_q[0];
  assign cfg_stat_irq_clear_mask = wdata_q[IrqW-1:0];

  // PENDING REGISTERS
  udc_cfg_t pend_d;
  logic [DataW-1:0] merged;

  always_comb begin
    pend_d = pend_q;
    merged = '0;
    case (target_q)
      TargetCtrl: begin
        merged = strobe_merge(ctrl_image, wdata_q, strb_q);
        {pend_d.bp_en, pend_d.ich_en, pend_d.enable} = merged[2:0];
      end
      TargetPicSize: begin
        merged = strobe_merge(pic_size_image, wdata_q, strb_q);
        pend_d.pic_width = merged[PicWidthW-1:0];
        pend_d.pic_height = merged[16+:PicHeightW];
      end
      TargetSliceSize: begin
        merged = strobe_merge(slice_size_image, wdata_q, strb_q);
        pend_d.slice_width = merged[SliceWidthW-1:0];
        pend_d.slice_height = merged[16+:SliceHeightW];
      end
      TargetFormat: begin
        merged = strobe_merge(format_image, wdata_q, strb_q);
        pend_d.bpc = merged[BpcW-1:0];
        pend_d.chroma = udc_chroma_e'(merged[5:4]);
        pend_d.ycbcr = merged[8];
      end
      TargetRate: begin
        merged = strobe_merge(rate_image, wdata_q, strb_q);
        pend_d.bpp16 = merged[7:0];
        pend_d.gap = merged[16+:GapW];
      end
      TargetRcCtrl: begin
        merged = strobe_merge(rc_ctrl_image, wdata_q, strb_q);
        pend_d.flat_qp = merged[QpW-1:0];
        pend_d.first_line_offset = merged[8+:QpW];
        pend_d.flat_threshold = merged[16+:8];
      end
      TargetQpTable: begin
        merged = strobe_merge(qp_table_image(pend_q.qp_table, table_idx_q), wdata_q, strb_q);
        for (int j = 0; j < PerReg; j++) begin
          pend_d.qp_table[PerReg*table_idx_q+j] = merged[8*j+:QpW];
        end
      end
      TargetThresh: begin
        merged = strobe_merge(thresh_image(pend_q.thresh_frac, table_idx_q), wdata_q, strb_q);
        for (int j = 0; j < PerReg; j++) begin
          if (PerReg * table_idx_q + j < NumThresholds) begin
            pend_d.thresh_frac[PerReg*table_idx_q+j] = merged[8*j+:FracW];
          end
        end
      end
      default: ;
    endcase
  end

  function automatic udc_cfg_t pend_reset();
    udc_cfg_t cfg;
    cfg = '0;
    cfg.pic_width = PicWidthW'(1024);
    cfg.pic_height = PicHeightW'(64);
    cfg.slice_width = SliceWidthW'(256);
    cfg.slice_height = SliceHeightW'(16);
    cfg.bpc = BpcW'(10);
    cfg.chroma = Chroma444;
    cfg.bpp16 = 8'd128;
    cfg.flat_qp = QpW'(2);
    cfg.first_line_offset = QpW'(4);
    cfg.flat_threshold = 8'd2;
    cfg.qp_table = {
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
    for (int i = 0; i < NumThresholds; i++) begin
      cfg.thresh_frac[i] = FracW'(16 * (i + 1));
    end
    return cfg;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= pend_reset();
    end else if (pend_we) begin
      pend_q <= pend_d;
    end
  end

  // SNAPSHOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else if (regs_commit) begin
      snap_q <= pend_q;
    end
  end

  assign regs_snapshot = snap_q;

  // DERIVED REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_q <= '0;
    end else if (top_regs_publish) begin
      drv_q.groups <= derive_result.groups;
      drv_q.chunk_size <= derive_result.chunk_size;
      drv_q.rate_r <= derive_result.rate_r;
      drv_q.rate_q <= derive_result.rate_q;
      drv_q.removal_delay <= derive_result.removal_delay;
      drv_q.drain_delay <= derive_result.drain_delay;
      drv_q.credit <= derive_result.credit;
      drv_q.mux_reserve <= derive_result.mux_reserve;
      drv_q.max_se <= derive_result.max_se;
      drv_q.mux_delay <= derive_result.mux_delay;
      drv_q.latency <= derive_result.latency;
      drv_q.buffer_size <= derive_result.buffer_size;
      drv_q.lag <= derive_result.lag;
      drv_q.deal_limit <= derive_result.deal_limit;
      drv_q.slice_bits <= derive_result.slice_bits;
    end
  end

endmodule
