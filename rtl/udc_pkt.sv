// Packetizer that sends each frame's header and line packets on the output stream.
module udc_pkt
  import udc_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  udc_cfg_sets_t                                 cfg_sets,
    input  logic                                          cfg_pkt_frame_valid,
    input  logic                                          cfg_pkt_frame_set,
    output logic                                          pkt_cfg_frame_done,
    output logic                                          pkt_cfg_frame_set,
    input  logic          [NumCores-1:0][     OfferW-1:0] rbuf_pkt_data,
    input  logic          [NumCores-1:0][OfferCountW-1:0] rbuf_pkt_count,
    output logic          [NumCores-1:0][            3:0] pkt_rbuf_take,
    output logic                                          m_axis_tvalid,
    input  logic                                          m_axis_tready,
    output logic          [OutDataW-1:0]                  m_axis_tdata,
    output logic          [OutBytes-1:0]                  m_axis_tkeep,
    output logic                                          m_axis_tlast,
    output logic                                          m_axis_tuser,
    output logic                                          pkt_stat_frame_done,
    output logic                                          pkt_stat_frame_set,
    output logic          [        31:0]                  pkt_stat_frame_bytes
);

  // CONSTANTS
  localparam int unsigned ByteCountW = $clog2(OutBytes + 1);
  localparam int unsigned LaneW = $clog2(OutBytes);
  localparam int unsigned HeaderBeats = HeaderBytes / OutBytes;
  localparam int unsigned HeaderBeatW = $clog2(HeaderBeats);
  localparam int unsigned QueueDepth = 2;  // one frame per active set
  localparam int unsigned FrameBytesW = 32;

  // A beat takes two cycles from the take to the output register, and a freed
  // slot is seen one cycle after the pop, so three slots keep one beat a cycle.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned FillW = $clog2(OutDepth + 2);

  // HEADER LAYOUT
  localparam logic [3:0][7:0] HeaderMagic = {8'h45, 8'h43, 8'h44, 8'h55};
  localparam logic [7:0] HeaderVersion = 8'd1;
  localparam int unsigned HdrMagic = 0;
  localparam int unsigned HdrVersion = 4;
  localparam int unsigned HdrFormat = 5;
  localparam int unsigned HdrBpc = 6;
  localparam int unsigned HdrCols = 7;
  localparam int unsigned HdrPicWidth = 8;
  localparam int unsigned HdrPicHeight = 10;
  localparam int unsigned HdrSliceWidth = 12;
  localparam int unsigned HdrSliceHeight = 14;
  localparam int unsigned HdrBpp = 15;
  localparam int unsigned HdrChunk = 16;
  localparam int unsigned HdrDrain = 18;
  localparam int unsigned HdrRemoval = 20;
  localparam int unsigned HdrMuxDelay = 22;
  localparam int unsigned HdrFlatQp = 23;
  localparam int unsigned HdrFirstLine = 24;
  localparam int unsigned HdrFlatThreshold = 25;
  localparam int unsigned HdrCredit = 26;
  localparam int unsigned HdrQpTable = 28;
  localparam int unsigned HdrThresh = 44;

  // TYPES
  typedef enum logic [1:0] {
    PhaseIdle   = 2'd0,
    PhaseHeader = 2'd1,
    PhaseLines  = 2'd2
  } udc_pkt_phase_e;

  // Two source words and their byte masks, before lane assembly.
  typedef struct packed {
    logic [OutDataW-1:0]   lo_word;
    logic [OutDataW-1:0]   hi_word;
    logic [LaneW-1:0]      hi_shift;    // lane of the first byte of hi_word
    logic [OutBytes-1:0]   lo_keep;
    logic [OutBytes-1:0]   keep;
    logic [ByteCountW-1:0] bytes;
    logic                  last;
    logic                  user;
    logic                  frame_last;
    logic                  set_id;
  } udc_pkt_lanes_t;

  typedef struct packed {
    logic [OutDataW-1:0]   data;
    logic [OutBytes-1:0]   keep;
    logic [ByteCountW-1:0] bytes;
    logic                  last;
    logic                  user;
    logic                  frame_last;
    logic                  set_id;
  } udc_pkt_beat_t;

  // HELPERS
  function automatic logic [OutBytes-1:0] byte_mask(input logic [ByteCountW-1:0] count);
    logic [OutBytes-1:0] mask;
    for (int unsigned lane = 0; lane < OutBytes; lane++) begin
      mask[lane] = ByteCountW'(lane) < count;
    end
    return mask;
  endfunction

  function automatic logic [OutDataW-1:0] lane_mask(input logic [OutBytes-1:0] keep);
    logic [OutDataW-1:0] mask;
    for (int unsigned lane = 0; lane < OutBytes; lane++) begin
      mask[lane*8+:8] = {8{keep[lane]}};
    end
    return mask;
  endfunction

  // Fields of a set that the header and the line packets read.
  typedef struct packed {
    logic                                bp_en;
    logic                                ich_en;
    logic                                ycbcr;
    udc_chroma_e                         chroma;
    logic [BpcW-1:0]                     bpc;
    logic [2:0]                          slice_cols;
    logic [PicWidthW-1:0]                pic_width;
    logic [PicHeightW-1:0]               pic_height;
    logic [SliceWidthW-1:0]              slice_width;
    logic [SliceHeightW-1:0]             slice_height;
    logic [7:0]                          bpp16;
    logic [ChunkW-1:0]                   chunk_size;
    logic [DelayW-1:0]                   drain_delay;
    logic [DelayW-1:0]                   removal_delay;
    logic [MuxDelayW-1:0]                mux_delay;
    logic [QpW-1:0]                      flat_qp;
    logic signed [QpW-1:0]               first_line_offset;
    logic [7:0]                          flat_threshold;
    logic [CreditW-1:0]                  credit;
    logic [QpTableEntries-1:0][QpW-1:0]  qp_table;
    logic [NumThresholds-1:0][FracW-1:0] thresh_frac;
  } udc_pkt_set_t;

  // The derived values the decoder computes itself are not sent.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic udc_pkt_set_t set_fields(input udc_cfg_t cfg);
    udc_pkt_set_t fields;
    fields.bp_en             = cfg.bp_en;
    fields.ich_en            = cfg.ich_en;
    fields.ycbcr             = cfg.ycbcr;
    fields.chroma            = cfg.chroma;
    fields.bpc               = cfg.bpc;
    fields.slice_cols        = cfg.slice_cols;
    fields.pic_width         = cfg.pic_width;
    fields.pic_height        = cfg.pic_height;
    fields.slice_width       = cfg.slice_width;
    fields.slice_height      = cfg.slice_height;
    fields.bpp16             = cfg.bpp16;
    fields.chunk_size        = cfg.chunk_size;
    fields.drain_delay       = cfg.drain_delay;
    fields.removal_delay     = cfg.removal_delay;
    fields.mux_delay         = cfg.mux_delay;
    fields.flat_qp           = cfg.flat_qp;
    fields.first_line_offset = cfg.first_line_offset;
    fields.flat_threshold    = cfg.flat_threshold;
    fields.credit            = cfg.credit;
    fields.qp_table          = cfg.qp_table;
    fields.thresh_frac       = cfg.thresh_frac;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [HeaderBytes-1:0][7:0] header_of(input udc_pkt_set_t cfg);
    logic [HeaderBytes-1:0][7:0] header;
    header = '0;
    header[HdrMagic+:4] = HeaderMagic;
    header[HdrVersion] = HeaderVersion;
    header[HdrFormat] = 8'({cfg.bp_en, cfg.ich_en, cfg.ycbcr, cfg.chroma});
    header[HdrBpc] = 8'(cfg.bpc);
    header[HdrCols] = 8'(cfg.slice_cols);
    header[HdrPicWidth+:2] = 16'(cfg.pic_width);
    header[HdrPicHeight+:2] = 16'(cfg.pic_height);
    header[HdrSliceWidth+:2] = 16'(cfg.slice_width);
    header[HdrSliceHeight] = 8'(cfg.slice_height);
    header[HdrBpp] = cfg.bpp16;
    header[HdrChunk+:2] = 16'(cfg.chunk_size);
    header[HdrDrain+:2] = 16'(cfg.drain_delay);
    header[HdrRemoval+:2] = 16'(cfg.removal_delay);
    header[HdrMuxDelay] = 8'(cfg.mux_delay);
    header[HdrFlatQp] = 8'(cfg.flat_qp);
    header[HdrFirstLine] = {{(8 - QpW) {cfg.first_line_offset[QpW-1]}}, cfg.first_line_offset};
    header[HdrFlatThreshold] = cfg.flat_threshold;
    header[HdrCredit] = 8'(cfg.credit);
    for (int unsigned entry = 0; entry < QpTableEntries; entry++) begin
      header[HdrQpTable+entry] = 8'(cfg.qp_table[entry]);
    end
    for (int unsigned entry = 0; entry < NumThresholds; entry++) begin
      header[HdrThresh+entry] = cfg.thresh_frac[entry];
    end
    return header;
  endfunction

  // SET COPIES
  // A set is copied when its frame is bound, the cycle it first shows on
  // cfg_sets, and it stays unchanged until that frame is done. The bind
  // reaches the frame queue a cycle later, so a frame starts no earlier than
  // one cycle after its copy is current.
  udc_pkt_set_t set_q      [2];
  logic         bind_q;
  logic         bind_set_q;

  for (genvar set = 0; set < 2; set++) begin : gen_set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_q[set] <= '0;
      end else if (cfg_pkt_frame_valid && (cfg_pkt_frame_set == 1'(set))) begin
        set_q[set] <= set_fields(cfg_sets[set]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_q     <= 1'b0;
      bind_set_q <= 1'b0;
    end else if (cfg_pkt_frame_valid || bind_q) begin
      bind_q     <= cfg_pkt_frame_valid;
      bind_set_q <= cfg_pkt_frame_set;
    end
  end

  // FRAME QUEUE
  // Frames bound by the configuration unit and not yet started here.
  logic [QueueDepth-1:0] queue_valid_q;
  logic [QueueDepth-1:0] queue_set_q;
  logic [QueueDepth-1:0] queue_valid_d;
  logic [QueueDepth-1:0] queue_set_d;
  logic [QueueDepth-1:0] queue_en;
  logic                  frame_start;

  logic [QueueDepth-1:0] queue_kept_valid;
  logic [QueueDepth-1:0] queue_kept_set;
  logic [QueueDepth-1:0] queue_write;

  // The valid bits stay packed from slot 0, so a new frame goes to the lowest
  // free slot after the shift.
  assign queue_kept_valid = frame_start ? queue_valid_q >> 1 : queue_valid_q;
  assign queue_kept_set = frame_start ? queue_set_q >> 1 : queue_set_q;
  assign queue_write = bind_q ? ~queue_kept_valid & {queue_kept_valid[QueueDepth-2:0], 1'b1} : '0;
  assign queue_valid_d = queue_kept_valid | queue_write;
  assign queue_set_d = (queue_kept_set & ~queue_write) | ({QueueDepth{bind_set_q}} & queue_write);
  assign queue_en = {QueueDepth{frame_start}} | queue_write;

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : gen_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_valid_q[slot] <= 1'b0;
        queue_set_q[slot]   <= 1'b0;
      end else if (queue_en[slot]) begin
        queue_valid_q[slot] <= queue_valid_d[slot];
        queue_set_q[slot]   <= queue_set_d[slot];
      end
    end
  end

  // FRAME STATE
  udc_pkt_phase_e                   phase_q;
  udc_pkt_phase_e                   phase_d;
  logic                             frame_set_q;
  logic           [HeaderBeatW-1:0] header_beat_q;
  logic           [       ColW-1:0] col_q;
  logic                             col_last_q;
  logic           [     ChunkW-1:0] chunk_left_q;
  logic           [ PicHeightW-1:0] lines_left_q;
  logic                             line_last_q;
  logic           [       ColW-1:0] col_d;
  logic                             col_last_d;
  logic           [     ChunkW-1:0] chunk_left_d;
  logic           [ PicHeightW-1:0] lines_left_d;
  logic                             line_last_d;

  udc_pkt_set_t                     frame_cfg;
  logic           [            2:0] frame_cols;
  logic           [     ChunkW-1:0] frame_chunk;
  logic           [            2:0] start_cols;
  logic           [     ChunkW-1:0] start_chunk;
  logic           [ PicHeightW-1:0] start_lines;
  logic           [       ColW-1:0] last_col;
  logic           [       ColW-1:0] next_col;
  logic                             chunk_ends;
  logic                             spans;
  logic           [ ByteCountW-1:0] lo_bytes;
  logic           [ ByteCountW-1:0] hi_bytes;
  logic                             lo_ready;
  logic                             hi_ready;
  logic           [      FillW-1:0] fill;
  logic                             credit_ok;
  logic                             header_fire;
  logic                             header_end;
  logic                             line_fire;
  logic                             line_end;
  logic                             frame_end;
  logic                             phase_en;
  logic                             line_state_en;

  assign frame_cfg = set_q[frame_set_q];
  assign frame_cols = frame_cfg.slice_cols;
  assign frame_chunk = frame_cfg.chunk_size;
  assign start_cols = set_q[queue_set_q[0]].slice_cols;
  assign start_chunk = set_q[queue_set_q[0]].chunk_size;
  assign start_lines = set_q[queue_set_q[0]].pic_height;
  assign last_col = ColW'(frame_cols - 3'd1);
  assign next_col = col_q + ColW'(1);

  // COLUMN VIEWS
  logic [NumCores-1:0][            3:0] take_d;
  logic [NumCores-1:0][            3:0] take_q;
  logic [NumCores-1:0][            3:0] take_prev_q;
  logic [NumCores-1:0][OfferCountW-1:0] count_q;  // offer count as it arrives
  logic [NumCores-1:0][OfferCountW-1:0] view;  // count less the takes it lacks
  logic [NumCores-1:0][   OutDataW-1:0] offer_word;  // offered bytes past the last take

  // BEAT FORMING
  // A beat holds the rest of the chunk in turn, up to 8 bytes, and fills up
  // from the next column's chunk unless the packet ends within it.
  assign chunk_ends = chunk_left_q <= ChunkW'(OutBytes);
  assign spans = chunk_ends && !col_last_q;
  assign lo_bytes = chunk_ends ? ByteCountW'(chunk_left_q) : ByteCountW'(OutBytes);
  assign hi_bytes = spans ? ByteCountW'(OutBytes) - lo_bytes : '0;
  assign lo_ready = view[col_q] >= OfferCountW'(lo_bytes);
  assign hi_ready = view[next_col] >= OfferCountW'(hi_bytes);

  assign header_fire = (phase_q == PhaseHeader) && credit_ok;
  assign header_end = header_fire && (header_beat_q == HeaderBeatW'(HeaderBeats - 1));
  assign line_fire = (phase_q == PhaseLines) && credit_ok && lo_ready && hi_ready;
  assign line_end = line_fire && chunk_ends && col_last_q;
  assign frame_end = line_end && line_last_q;
  assign frame_start = queue_valid_q[0] && ((phase_q == PhaseIdle) || frame_end);

  always_comb begin
    for (int unsigned col = 0; col < NumCores; col++) begin
      take_d[col] = '0;
      if (line_fire && (col_q == ColW'(col))) begin
        take_d[col] = 4'(lo_bytes);
      end else if (line_fire && spans && (next_col == ColW'(col))) begin
        take_d[col] = 4'(hi_bytes);
      end
    end
  end

  // TAKES IN FLIGHT
  // The take leaves from a flop and the count is registered as it arrives,
  // so a count seen here lacks the takes of the last two cycles, and the
  // offered bytes lack the take of the last cycle. Both are subtracted here.
  for (genvar col = 0; col < NumCores; col++) begin : gen_take
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take_q[col]      <= '0;
        take_prev_q[col] <= '0;
      end else if ((take_d[col] != '0) || (take_q[col] != '0) || (take_prev_q[col] != '0)) begin
        take_q[col]      <= take_d[col];
        take_prev_q[col] <= take_q[col];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[col] <= '0;
      end else if (count_q[col] != rbuf_pkt_count[col]) begin
        count_q[col] <= rbuf_pkt_count[col];
      end
    end

    assign view[col] = count_q[col] - OfferCountW'(take_q[col]) - OfferCountW'(take_prev_q[col]);
    assign offer_word[col] = OutDataW'(rbuf_pkt_data[col] >> {take_q[col], 3'b000});
  end

  assign pkt_rbuf_take = take_q;

  // PHASE
  always_comb begin
    phase_d = phase_q;
    if (frame_start) begin
      phase_d = PhaseHeader;
    end else if (frame_end) begin
      phase_d = PhaseIdle;
    end else if (header_end) begin
      phase_d = PhaseLines;
    end
  end

  assign phase_en = frame_start || frame_end || header_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
    end else if (phase_en) begin
      phase_q <= phase_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_set_q <= 1'b0;
    end else if (frame_start) begin
      frame_set_q <= queue_set_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_beat_q <= '0;
    end else if (frame_start || header_fire) begin
      header_beat_q <= frame_start ? '0 : header_beat_q + HeaderBeatW'(1);
    end
  end

  // LINE POSITION
  always_comb begin
    col_d        = col_q;
    col_last_d   = col_last_q;
    chunk_left_d = chunk_left_q;
    lines_left_d = lines_left_q;
    line_last_d  = line_last_q;
    if (frame_start) begin
      col_d        = '0;
      col_last_d   = start_cols == 3'd1;
      chunk_left_d = start_chunk;
      lines_left_d = start_lines;
      line_last_d  = start_lines == PicHeightW'(1);
    end else if (!chunk_ends) begin
      chunk_left_d = chunk_left_q - ChunkW'(OutBytes);
    end else if (!col_last_q) begin
      col_d        = next_col;
      col_last_d   = next_col == last_col;
      chunk_left_d = frame_chunk - ChunkW'(hi_bytes);
    end else begin
      col_d        = '0;
      col_last_d   = frame_cols == 3'd1;
      chunk_left_d = frame_chunk;
      lines_left_d = lines_left_q - PicHeightW'(1);
      line_last_d  = lines_left_q == PicHeightW'(2);
    end
  end

  assign line_state_en = frame_start || line_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q        <= '0;
      col_last_q   <= 1'b0;
      chunk_left_q <= '0;
      lines_left_q <= '0;
      line_last_q  <= 1'b0;
    end else if (line_state_en) begin
      col_q        <= col_d;
      col_last_q   <= col_last_d;
      chunk_left_q <= chunk_left_d;
      lines_left_q <= lines_left_d;
      line_last_q  <= line_last_d;
    end
  end

  // SOURCE WORDS
  // The source words are registered as taken, and the lanes are assembled in
  // the next cycle.
  logic           [HeaderBeats-1:0][OutDataW-1:0] header_words;
  udc_pkt_lanes_t                                 lanes_d;
  udc_pkt_lanes_t                                 lanes_q;
  logic                                           lanes_valid_q;
  logic                                           fire;
  logic           [ ByteCountW-1:0]               lo_count;
  logic           [ ByteCountW-1:0]               beat_count;

  assign header_words = header_of(frame_cfg);
  assign fire = header_fire || line_fire;
  assign lo_count = header_fire ? ByteCountW'(OutBytes) : lo_bytes;
  assign beat_count = (header_fire || spans) ? ByteCountW'(OutBytes) : lo_bytes;

  always_comb begin
    lanes_d.lo_word    = header_fire ? header_words[header_beat_q] : offer_word[col_q];
    lanes_d.hi_word    = offer_word[next_col];
    lanes_d.hi_shift   = LaneW'(lo_count);
    lanes_d.lo_keep    = byte_mask(lo_count);
    lanes_d.keep       = byte_mask(beat_count);
    lanes_d.bytes      = beat_count;
    lanes_d.last       = header_fire ? header_end : line_end;
    lanes_d.user       = header_fire && (header_beat_q == '0);
    lanes_d.frame_last = frame_end;
    lanes_d.set_id     = frame_set_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid_q <= 1'b0;
    end else if (fire || lanes_valid_q) begin
      lanes_valid_q <= fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q <= '0;
    end else if (fire) begin
      lanes_q <= lanes_d;
    end
  end

  // LANE ASSEMBLY
  udc_pkt_beat_t                beat_in;
  logic          [OutDataW-1:0] hi_shifted;

  assign hi_shifted = lanes_q.hi_word << {lanes_q.hi_shift, 3'b000};

  always_comb begin
    beat_in.data = (lanes_q.lo_word & lane_mask(lanes_q.lo_keep)) |
        (hi_shifted & lane_mask(lanes_q.keep & ~lanes_q.lo_keep));
    beat_in.keep = lanes_q.keep;
    beat_in.bytes = lanes_q.bytes;
    beat_in.last = lanes_q.last;
    beat_in.user = lanes_q.user;
    beat_in.frame_last = lanes_q.frame_last;
    beat_in.set_id = lanes_q.set_id;
  end

  // OUTPUT QUEUE
  // Slot 0 drives the port, so every output comes straight from a flop.
  logic          [OutDepth-1:0] out_valid_q;
  udc_pkt_beat_t [OutDepth-1:0] out_beat_q;
  logic          [OutDepth-1:0] out_valid_d;
  udc_pkt_beat_t [OutDepth-1:0] out_beat_d;
  logic          [OutDepth-1:0] out_en;
  logic                         out_pop;

  assign out_pop = out_valid_q[0] && m_axis_tready;

  // CREDIT
  // Beats in the lane register and the queue, counted from flops only, so the
  // take never waits on m_axis_tready.
  always_comb begin
    fill = FillW'(lanes_valid_q);
    for (int unsigned slot = 0; slot < OutDepth; slot++) begin
      fill = fill + FillW'(out_valid_q[slot]);
    end
  end

  assign credit_ok = fill < FillW'(OutDepth);

  always_comb begin
    logic          [OutDepth-1:0] kept_valid;
    udc_pkt_beat_t [OutDepth-1:0] kept_beat;
    logic          [OutDepth-1:0] write;
    kept_valid = out_pop ? out_valid_q >> 1 : out_valid_q;
    kept_beat  = out_beat_q;
    if (out_pop) begin
      for (int unsigned slot = 0; slot + 1 < OutDepth; slot++) begin
        kept_beat[slot] = out_beat_q[slot+1];
      end
    end
    write = lanes_valid_q ? ~kept_valid & {kept_valid[OutDepth-2:0], 1'b1} : '0;
    for (int unsigned slot = 0; slot < OutDepth; slot++) begin
      out_valid_d[slot] = kept_valid[slot] || write[slot];
      out_beat_d[slot]  = write[slot] ? beat_in : kept_beat[slot];
      out_en[slot]      = out_pop || write[slot];
    end
  end

  for (genvar slot = 0; slot < OutDepth; slot++) begin : gen_out
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[slot] <= 1'b0;
        out_beat_q[slot]  <= '0;
      end else if (out_en[slot]) begin
        out_valid_q[slot] <= out_valid_d[slot];
        out_beat_q[slot]  <= out_beat_d[slot];
      end
    end
  end

  assign m_axis_tvalid = out_valid_q[0];
  assign m_axis_tdata  = out_beat_q[0].data;
  assign m_axis_tkeep  = out_beat_q[0].keep;
  assign m_axis_tlast  = out_beat_q[0].last;
  assign m_axis_tuser  = out_beat_q[0].user;

  // FRAME DONE
  logic [FrameBytesW-1:0] frame_bytes_q;
  logic [FrameBytesW-1:0] frame_bytes_sum;
  logic                   frame_sent;
  logic                   frame_done_q;
  logic                   frame_done_set_q;
  logic [FrameBytesW-1:0] frame_done_bytes_q;

  assign frame_bytes_sum = frame_bytes_q + FrameBytesW'(out_beat_q[0].bytes);
  assign frame_sent = out_pop && out_beat_q[0].frame_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_bytes_q <= '0;
    end else if (out_pop) begin
      frame_bytes_q <= frame_sent ? '0 : frame_bytes_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_q <= 1'b0;
    end else if (frame_sent || frame_done_q) begin
      frame_done_q <= frame_sent;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_set_q   <= 1'b0;
      frame_done_bytes_q <= '0;
    end else if (frame_sent) begin
      frame_done_set_q   <= out_beat_q[0].set_id;
      frame_done_bytes_q <= frame_bytes_sum;
    end
  end

  assign pkt_cfg_frame_done   = frame_done_q;
  assign pkt_cfg_frame_set    = frame_done_set_q;
  assign pkt_stat_frame_done  = frame_done_q;
  assign pkt_stat_frame_set   = frame_done_set_q;
  assign pkt_stat_frame_bytes = frame_done_bytes_q;

endmodule
