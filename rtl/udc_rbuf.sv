// Rate buffer of a slice core: stores the mux words and drains them on the slot schedule.
module udc_rbuf
  import udc_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  udc_cfg_sets_t                                 cfg_sets,
    input  logic          [            1:0]               cfg_sets_load,
    input  logic          [            2:0]               smux_rbuf_count,
    input  logic          [            3:0][MuxWordW-1:0] smux_rbuf_words,
    input  logic                                          smux_rbuf_slice_last,
    input  logic                                          pred_rbuf_slot_valid,
    input  udc_gtag_t                                     pred_rbuf_slot_tag,
    output logic          [     OfferW-1:0]               rbuf_pkt_data,
    output logic          [OfferCountW-1:0]               rbuf_pkt_count,
    input  logic          [            3:0]               pkt_rbuf_take,
    output logic                                          rbuf_ife_stop,
    output logic                                          rbuf_stat_underflow
);

  localparam int RecDepth = 32;  // slices from first slot until drained
  localparam int RecPtrW = $clog2(RecDepth) + 1;
  localparam int RecStopMargin = 2;  // slices that can still start after a stop
  localparam int WindowBytes = 64;  // a whole number of rows
  localparam int WindowCountW = $clog2(WindowBytes + 1);
  localparam int BytePtrW = $clog2(RbufBits / 8) + 1;
  localparam int FillW = SliceBitsW - 3;
  localparam int DueW = SliceBitsW;  // due bytes not yet taken
  localparam int TakeSteps = OutBytes + 1;
  localparam int OfferCap = OfferBytes + OutBytes;
  localparam int PendW = SliceBitsW + 1;  // stream bytes written and not yet due, signed
  localparam int SpaceW = SliceBitsW + 4;  // signed bit balance of the stop rule
  localparam int BeatBits = 8 * OutBytes;
  localparam int FlightGroups = FlightIssued + 2;  // a new slice's first request and one spare
  localparam int RoomW = $clog2(RbufBits) + 1;
  localparam int FlightW = MuxDelayW + 1;
  localparam int GroupBitsW = MaxSeW + 3;  // A x maxSe plus the rate

  // SCHEDULE
  logic [   RecPtrW-1:0]            rec_tail;
  logic [   RecPtrW-1:0]            rec_due;
  logic [   RecPtrW-1:0]            rec_write;
  logic [   RecPtrW-1:0]            rec_fetch;
  logic                             write_set_id;
  logic                             fetch_set_id;
  logic [SliceBitsW-3:0]            due_inc;
  logic [           1:0][FillW-1:0] set_slice_bytes;

  udc_rbuf_sched #(
      .RecDepth(RecDepth)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
      .pred_rbuf_slot_valid(pred_rbuf_slot_valid),
      .pred_rbuf_slot_tag  (pred_rbuf_slot_tag),
      .write_rec           (rec_write[RecPtrW-2:0]),
      .write_set_id        (write_set_id),
      .fetch_rec           (rec_fetch[RecPtrW-2:0]),
      .fetch_set_id        (fetch_set_id),
      .rec_tail            (rec_tail),
      .rec_due             (rec_due),
      .due_inc             (due_inc),
      .set_slice_bytes     (set_slice_bytes)
  );

  // STORAGE
  logic [WindowCountW-1:0] window_count;
  logic [WindowCountW-1:0] window_base;
  logic [       FillW-1:0] write_rest;
  logic [    BytePtrW-1:0] stored_bytes;

  udc_rbuf_store #(
      .RecDepth   (RecDepth),
      .WindowBytes(WindowBytes)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .smux_rbuf_count     (smux_rbuf_count),
      .smux_rbuf_words     (smux_rbuf_words),
      .smux_rbuf_slice_last(smux_rbuf_slice_last),
      .rec_tail            (rec_tail),
      .write_set_id        (write_set_id),
      .set_slice_bytes     (set_slice_bytes),
      .rec_write           (rec_write),
      .rec_fetch           (rec_fetch),
      .pkt_rbuf_take       (pkt_rbuf_take),
      .rbuf_pkt_data       (rbuf_pkt_data),
      .window_count        (window_count),
      .window_base         (window_base),
      .write_rest          (write_rest),
      .stored_bytes        (stored_bytes)
  );

  // DUE BYTES
  // due_avail counts bytes that are due and not yet taken; pending counts
  // stream bytes that are written and not yet due, fill included.
  logic        [     DueW-1:0] due_avail_q;
  logic signed [    PendW-1:0] pending_q;
  logic signed [    PendW-1:0] pending_base;
  logic signed [    PendW-1:0] pending_next;
  logic                        count_en;
  logic        [     DueW-1:0] due_base;
  logic        [TakeSteps-1:0] take_hot;
  logic        [     DueW-1:0] due_avail_next;

  // A slice's last write brings its words and its fill, which together make
  // up the rest of the slice, so the count adds nothing then. The flag comes
  // late, so both sums are formed ahead of it.
  assign pending_base = pending_q - PendW'(due_inc);
  assign pending_next = smux_rbuf_slice_last ? pending_base + PendW'(write_rest) :
      pending_base + PendW'({smux_rbuf_count, 1'b0});
  assign count_en = (due_inc != '0) || (pkt_rbuf_take != '0) || (smux_rbuf_count != '0);
  assign due_base = due_avail_q + DueW'(due_inc);

  // The take comes from a packetizer flop elsewhere on the chip, so the
  // counts are formed for every take value and the take only selects one.
  always_comb begin
    due_avail_next = '0;
    for (int step = 0; step < TakeSteps; step++) begin
      take_hot[step] = pkt_rbuf_take == 4'(step);
      due_avail_next = due_avail_next | ((due_base - DueW'(step)) & {DueW{take_hot[step]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_avail_q <= '0;
      pending_q   <= '0;
    end else if (count_en) begin
      due_avail_q <= due_avail_next;
      pending_q   <= pending_next;
    end
  end

  // OFFER COUNT
  // The offer is the least of the due bytes, the window bytes and OfferCap,
  // taken from their next values so that the register shows the counts of
  // its own cycle. OfferCap covers a beat beyond the two takes that the
  // packetizer has made and the count has not yet seen.
  logic [WindowCountW-1:0]                  offer_base;
  logic [   TakeSteps-1:0][OfferCountW-1:0] offer_step;
  logic [ OfferCountW-1:0]                  offer_next;
  logic [ OfferCountW-1:0]                  offer_count_q;
  logic                                     offer_en;

  assign offer_base = (due_base < DueW'(window_base)) ? WindowCountW'(due_base) : window_base;

  always_comb begin
    offer_next = '0;
    for (int step = 0; step < TakeSteps; step++) begin
      logic [WindowCountW-1:0] left;

      left = offer_base - WindowCountW'(step);
      offer_step[step] = (left > WindowCountW'(OfferCap)) ? OfferCountW'(OfferCap) :
          OfferCountW'(left);
      offer_next = offer_next | (offer_step[step] & {OfferCountW{take_hot[step]}});
    end
  end

  assign offer_en = count_en || (window_base != window_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_count_q <= '0;
    end else if (offer_en) begin
      offer_count_q <= offer_next;
    end
  end

  assign rbuf_pkt_count = offer_count_q;

  // PHYSICAL SPACE
  // Every bit the groups in flight can still write lies within V + X of the
  // due position, where V + X = Rphys - lag - Bint - 64 is the share of the
  // buffer that the lag budget leaves to the schedule. Those bits fit while
  // the stored bits, less the written bits not yet due, stay within
  // lag + Bint + 64, so the stop trips once the link falls behind its lag
  // budget. It also trips when the slice records run short. Both raise
  // UNDERFLOW.
  //
  // At a set change the previous frame's bytes, due or not, can still be
  // stored while a slice of the new set is written, and their interleave
  // backlog alone may exceed the new set's budget. The input is then held
  // only when the stored bits and what the groups in flight can still write
  // would pass Rphys. The link is within its budget, so the hold raises no
  // UNDERFLOW. Between slices the write pointer names a record that does
  // not exist yet, so its set is not used then.
  logic signed [ SpaceW-1:0] set_budget     [2];
  logic signed [ SpaceW-1:0] set_budget_q   [2];
  logic signed [ SpaceW-1:0] fetch_budget;
  logic                      writing;
  logic                      overlap;
  logic        [  RoomW-1:0] room_limit_q   [2];
  logic                      room_short;
  logic signed [ SpaceW-1:0] space_limit;
  logic signed [ SpaceW-1:0] space_used;
  logic        [RecPtrW-1:0] rec_used_due;
  logic        [RecPtrW-1:0] rec_used_fetch;
  logic                      space_stop;
  logic                      behind;
  logic                      hold;
  logic                      rec_stop;
  logic                      stop_q;
  logic                      behind_q;
  logic                      underflow_q;
  logic                      stop_en;

  // SET LIMITS
  // The set fields are copied first and the limits are derived from the
  // copies over two more stages. A set is written at its frame's start, long
  // before the frame's first slot, so the limits simply follow both sets.
  // The copy loads on the set's load strobe and each later stage one cycle
  // after the stage before it.
  for (genvar set = 0; set < 2; set++) begin : gen_limit
    localparam int ThirdW = ChunkW + 17;
    localparam int ThirdScale = 21846;  // 2^16 / 3 rounded up, exact below 2^14

    logic        [    ChunkW+1:0] chunk_d;
    logic        [    ChunkW+1:0] chunk_q;
    logic        [           2:0] cols_q;
    logic signed [      LagW-1:0] lag_q;
    logic        [    MaxSeW-1:0] max_se_q;
    logic                         three_subs_d;
    logic                         three_subs_q;
    logic        [    RateQW-1:0] rate_q_q;
    logic        [ MuxDelayW-1:0] mux_delay_q;
    logic                         terms_load_q;
    logic                         limit_load_q;
    logic        [    ThirdW-1:0] thirds;
    logic        [    ChunkW+1:0] backlog_bytes;
    logic        [    ChunkW+1:0] backlog_bytes_q;
    logic signed [      LagW-1:0] lag_d2_q;
    logic        [GroupBitsW-1:0] group_bits;
    logic        [GroupBitsW-1:0] group_bits_q;
    logic        [   FlightW-1:0] flight_groups;
    logic        [   FlightW-1:0] flight_groups_q;
    logic        [     RoomW-1:0] room_limit;

    // set copy
    assign chunk_d = (ChunkW + 2)'(cfg_sets[set].chunk_size);
    assign three_subs_d = cfg_sets[set].active_substreams == 2'd3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chunk_q      <= '0;
        cols_q       <= '0;
        lag_q        <= '0;
        max_se_q     <= '0;
        three_subs_q <= 1'b0;
        rate_q_q     <= '0;
        mux_delay_q  <= '0;
      end else if (cfg_sets_load[set]) begin
        chunk_q      <= chunk_d;
        cols_q       <= cfg_sets[set].slice_cols;
        lag_q        <= cfg_sets[set].lag;
        max_se_q     <= cfg_sets[set].max_se;
        three_subs_q <= three_subs_d;
        rate_q_q     <= cfg_sets[set].rate_q;
        mux_delay_q  <= cfg_sets[set].mux_delay;
      end
    end

    // Bint = ceil((m - 1) x chunk_size / m) bytes
    assign thirds = ThirdW'({chunk_q, 1'b0} + (ChunkW + 2)'(2)) * ThirdW'(ThirdScale);

    always_comb begin
      case (cols_q)
        3'd2: backlog_bytes = (chunk_q + (ChunkW + 2)'(1)) >> 1;
        3'd3: backlog_bytes = (ChunkW + 2)'(thirds >> 16);
        3'd4: backlog_bytes = ((chunk_q << 1) + chunk_q + (ChunkW + 2)'(3)) >> 2;
        default: backlog_bytes = '0;
      endcase
    end

    // A x maxSe bits of a group plus stuffing up to the rate
    always_comb begin
      group_bits = GroupBitsW'({max_se_q, 1'b0}) + GroupBitsW'(rate_q_q) + GroupBitsW'(1);
      if (three_subs_q) begin
        group_bits = group_bits + GroupBitsW'(max_se_q);
      end
    end

    assign flight_groups = FlightW'(mux_delay_q) + FlightW'(FlightGroups);

    // stage loads
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        terms_load_q <= 1'b0;
        limit_load_q <= 1'b0;
      end else if (cfg_sets_load[set] || terms_load_q || limit_load_q) begin
        terms_load_q <= cfg_sets_load[set];
        limit_load_q <= terms_load_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        backlog_bytes_q <= '0;
        lag_d2_q        <= '0;
        group_bits_q    <= '0;
        flight_groups_q <= '0;
      end else if (terms_load_q) begin
        backlog_bytes_q <= backlog_bytes;
        lag_d2_q        <= lag_q;
        group_bits_q    <= group_bits;
        flight_groups_q <= flight_groups;
      end
    end

    // lag + Bint + 64, and Rphys less what the groups of the set can still
    // write once the input stops: those in flight with a slice's first
    // request and a spare, the M groups whose words the mux still holds, and
    // the padding of a slice end
    assign set_budget[set] = SpaceW'(lag_d2_q) + SpaceW'({backlog_bytes_q, 3'b000})
                             + SpaceW'(BeatBits);
    assign room_limit = RoomW'(RbufBits) - RoomW'(flight_groups_q) * RoomW'(group_bits_q)
                        - RoomW'(NumSubstreams * MuxWordW);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_budget_q[set] <= '0;
        room_limit_q[set] <= '0;
      end else if (limit_load_q) begin
        set_budget_q[set] <= set_budget[set];
        room_limit_q[set] <= room_limit;
      end
    end
  end

  assign fetch_budget = set_budget_q[fetch_set_id];
  assign writing = rec_write != rec_tail;
  assign overlap = writing && (write_set_id != fetch_set_id);
  assign room_short = RoomW'({stored_bytes, 3'b000}) > room_limit_q[write_set_id];
  assign space_limit = fetch_budget;
  assign space_used = SpaceW'({stored_bytes, 3'b000}) - (SpaceW'(pending_q) <<< 3);
  assign rec_used_due = rec_tail - rec_due;
  assign rec_used_fetch = rec_tail - rec_fetch;
  assign space_stop = space_used > space_limit;
  assign rec_stop = (rec_used_due >= RecPtrW'(RecDepth - RecStopMargin)) ||
      (rec_used_fetch >= RecPtrW'(RecDepth - RecStopMargin));
  assign behind = space_stop || rec_stop;
  assign hold = overlap && room_short && !behind;
  assign stop_en = behind || hold || stop_q || behind_q || underflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q      <= 1'b0;
      behind_q    <= 1'b0;
      underflow_q <= 1'b0;
    end else if (stop_en) begin
      stop_q      <= behind || hold;
      behind_q    <= behind;
      underflow_q <= behind && !behind_q;
    end
  end

  assign rbuf_ife_stop       = stop_q;
  assign rbuf_stat_underflow = underflow_q;

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^cfg_sets;

endmodule
