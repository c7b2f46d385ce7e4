// Assertions on the packetizer: link rules, packet lengths, takes and frame accounting.
module udc_pkt_chk
  import udc_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input udc_cfg_sets_t                                   cfg_sets,
    input logic                                            cfg_pkt_frame_valid,
    input logic                                            cfg_pkt_frame_set,
    input logic                                            pkt_cfg_frame_done,
    input logic                                            pkt_cfg_frame_set,
    input logic          [  NumCores-1:0][OfferCountW-1:0] rbuf_pkt_count,
    input logic          [  NumCores-1:0][            3:0] pkt_rbuf_take,
    input logic          [  NumCores-1:0][            3:0] take_d,
    input logic          [  NumCores-1:0][            3:0] take_prev_q,
    input logic          [  NumCores-1:0][OfferCountW-1:0] count_q,
    input logic          [  NumCores-1:0][OfferCountW-1:0] view,
    input logic                                            m_axis_tvalid,
    input logic                                            m_axis_tready,
    input logic          [  OutDataW-1:0]                  m_axis_tdata,
    input logic          [  OutBytes-1:0]                  m_axis_tkeep,
    input logic                                            m_axis_tlast,
    input logic                                            m_axis_tuser,
    input logic                                            pkt_stat_frame_done,
    input logic                                            pkt_stat_frame_set,
    input logic          [          31:0]                  pkt_stat_frame_bytes,
    input logic          [           1:0]                  queue_valid_q,
    input logic          [           2:0]                  fill,
    input logic          [           2:0]                  out_valid_q,
    input logic                                            lanes_valid_q,
    input logic          [PicHeightW-1:0]                  lines_left_q,
    input logic          [    ChunkW-1:0]                  chunk_left_q,
    input logic          [           1:0]                  phase_q,
    input logic                                            bind_q,
    input logic                                            frame_start,
    input logic                                            start_set,
    input logic          [           1:0]                  copy_current
);

  localparam int unsigned OutDepth = 3;
  localparam int unsigned PhaseLines = 2;
  localparam int unsigned PacketBytesW = 16;
  localparam int unsigned FrameBytesW = 32;

  // RESET SEEN
  // Flops start random, so no property is evaluated before the first reset. The initial
  // value serves simulation only, and nothing in the design relies on it.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  // LINK RULES
  udc_handshake_chk #(
      .Width(OutDataW + OutBytes + 2)
  ) u_axis_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser})
  );

  valid_low_in_reset_a :
  assert property (@(posedge clk) disable iff (!reset_seen_q) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  keep_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      m_axis_tvalid |-> (m_axis_tkeep != '0) && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0))
  else $error("tkeep is not a run of low bytes");

  keep_full_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == '1)
  else $error("partial beat before the end of a packet");

  // TAKES
  // A take leaves from a flop, and the packetizer's view of a column is the
  // count it holds less the takes that count has not seen. Every property is
  // on the packetizer's side, and the rate buffer's checker asserts that
  // each take finds its bytes due and present there.
  logic [NumCores-1:0][3:0] take_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seen_q <= '0;
    end else begin
      take_seen_q <= take_d;
    end
  end

  for (genvar col = 0; col < NumCores; col++) begin : gen_take
    take_registered_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        pkt_rbuf_take[col] == take_seen_q[col])
    else $error("column %0d: take does not leave from its flop", col);

    view_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        (OfferCountW + 1)'(pkt_rbuf_take[col]) + (OfferCountW + 1)'(take_prev_q[col]) <=
        (OfferCountW + 1)'(count_q[col]))
    else $error("column %0d: takes in flight exceed the count they were taken from", col);

    take_le_view_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        OfferCountW'(take_d[col]) <= view[col])
    else $error("column %0d: take above the packetizer's view", col);

    take_beat_range_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        take_d[col] <= 4'(OutBytes))
    else $error("column %0d: take above a beat", col);

    count_range_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        rbuf_pkt_count[col] <= OfferCountW'(OfferBytes + OutBytes))
    else $error("column %0d: count above the offer cap", col);
  end

  logic [5:0] take_sum;
  logic [5:0] take_out_sum;

  always_comb begin
    take_sum     = '0;
    take_out_sum = '0;
    for (int unsigned col = 0; col < NumCores; col++) begin
      take_sum     = take_sum + 6'(take_d[col]);
      take_out_sum = take_out_sum + 6'(pkt_rbuf_take[col]);
    end
  end

  take_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) take_sum <= 6'(OutBytes))
  else $error("more than a beat taken in one cycle");

  take_in_lines_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (take_sum != '0) |-> (phase_q == 2'(PhaseLines)))
  else $error("bytes taken outside the line packets");

  // QUEUES
  fill_range_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) fill <= 3'(OutDepth))
  else $error("more beats in flight than output slots");

  fill_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      fill == 3'(lanes_valid_q) + 3'(out_valid_q[0]) + 3'(out_valid_q[1]) + 3'(out_valid_q[2]))
  else $error("credit count disagrees with the beats in flight");

  out_packed_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (!out_valid_q[1] || out_valid_q[0]) && (!out_valid_q[2] || out_valid_q[1]))
  else $error("output queue has a hole");

  queue_packed_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      !queue_valid_q[1] || queue_valid_q[0])
  else $error("frame queue has a hole");

  // A beat spans at most two chunks only because a chunk is at least a beat.
  bound_set_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      cfg_pkt_frame_valid |-> (cfg_sets[cfg_pkt_frame_set].chunk_size >= ChunkW'(OutBytes)) &&
      (cfg_sets[cfg_pkt_frame_set].slice_cols inside {[3'd1 : 3'(NumCores)]}) &&
      (cfg_sets[cfg_pkt_frame_set].pic_height != '0))
  else $error("frame bound with a geometry the packetizer cannot frame");

  queue_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      bind_q |-> !queue_valid_q[1])
  else $error("frame bound while two frames wait");

  // SET COPIES
  // A frame starts on a copy that already matched its set a cycle earlier.
  logic [1:0] copy_current_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_current_q <= '0;
    end else begin
      copy_current_q <= copy_current;
    end
  end

  copy_margin_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      frame_start |-> copy_current[start_set] && copy_current_q[start_set])
  else $error("frame started on a set copy that is not settled");

  line_state_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (phase_q == 2'(PhaseLines)) |-> (lines_left_q != '0) && (chunk_left_q != '0))
  else $error("line position out of range");

  // FRAME TRACKING
  // Frames in bind order, the oldest first. The link frame is the oldest whose
  // last packet has not left.
  logic [             1:0] bound_valid_q;
  logic [             1:0] bound_set_q;
  logic                    sent_pending_q;
  logic                    header_sent_q;
  logic [  PicHeightW-1:0] lines_sent_q;
  logic [PacketBytesW-1:0] packet_bytes_q;
  logic [ FrameBytesW-1:0] frame_bytes_q;
  logic [ FrameBytesW-1:0] frame_total_q;
  logic                    link_valid;
  logic                    link_set;
  logic [             2:0] link_cols;
  logic [      ChunkW-1:0] link_chunk;
  logic [  PicHeightW-1:0] link_lines;
  logic                    handshake;
  logic [             3:0] beat_bytes;
  logic [PacketBytesW-1:0] packet_bytes;
  logic [PacketBytesW-1:0] packet_expected;
  logic                    packet_end;
  logic                    frame_sent;

  assign link_valid = sent_pending_q ? bound_valid_q[1] : bound_valid_q[0];
  assign link_set   = sent_pending_q ? bound_set_q[1] : bound_set_q[0];
  assign link_cols  = cfg_sets[link_set].slice_cols;
  assign link_chunk = cfg_sets[link_set].chunk_size;
  assign link_lines = cfg_sets[link_set].pic_height;
  assign handshake  = m_axis_tvalid && m_axis_tready;

  always_comb begin
    beat_bytes = '0;
    for (int unsigned lane = 0; lane < OutBytes; lane++) begin
      beat_bytes = beat_bytes + 4'(m_axis_tkeep[lane]);
    end
  end

  assign packet_bytes = packet_bytes_q + PacketBytesW'(beat_bytes);
  assign packet_expected = header_sent_q ?
      PacketBytesW'(link_cols) * PacketBytesW'(link_chunk) :
      PacketBytesW'(HeaderBytes);
  assign packet_end = handshake && m_axis_tlast;
  assign frame_sent = packet_end && header_sent_q && (lines_sent_q + PicHeightW'(1) == link_lines);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q  <= '0;
      bound_set_q    <= '0;
      sent_pending_q <= 1'b0;
      header_sent_q  <= 1'b0;
      lines_sent_q   <= '0;
      packet_bytes_q <= '0;
      frame_bytes_q  <= '0;
      frame_total_q  <= '0;
    end else begin
      if (pkt_cfg_frame_done) begin
        bound_valid_q  <= {1'b0, bound_valid_q[1]};
        bound_set_q    <= {1'b0, bound_set_q[1]};
        sent_pending_q <= 1'b0;
        if (cfg_pkt_frame_valid) begin
          bound_valid_q[bound_valid_q[1]] <= 1'b1;
          bound_set_q[bound_valid_q[1]]   <= cfg_pkt_frame_set;
        end
      end else if (cfg_pkt_frame_valid) begin
        bound_valid_q[bound_valid_q[0]] <= 1'b1;
        bound_set_q[bound_valid_q[0]]   <= cfg_pkt_frame_set;
      end
      if (handshake) begin
        packet_bytes_q <= m_axis_tlast ? '0 : packet_bytes;
        frame_bytes_q  <= frame_sent ? '0 : frame_bytes_q + FrameBytesW'(beat_bytes);
      end
      if (packet_end) begin
        header_sent_q <= !frame_sent;
        lines_sent_q  <= (frame_sent || !header_sent_q) ? '0 : lines_sent_q + PicHeightW'(1);
      end
      if (frame_sent) begin
        sent_pending_q <= 1'b1;
        frame_total_q  <= frame_bytes_q + FrameBytesW'(beat_bytes);
      end
    end
  end

  // BYTES TAKEN AND SENT
  // A take shows on its flop a cycle after the beat is formed, and the beat
  // leaves at least two cycles after that, so the line bytes taken never
  // trail those sent and lead them by at most the beats held here. The next
  // frame takes nothing before its header has pushed the last beat out.
  localparam int unsigned HeldBytes = (OutDepth + 2) * OutBytes;

  logic [FrameBytesW-1:0] taken_q;
  logic [FrameBytesW-1:0] line_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q     <= '0;
      line_sent_q <= '0;
    end else begin
      taken_q <= taken_q + FrameBytesW'(take_out_sum);
      if (handshake && header_sent_q) begin
        line_sent_q <= line_sent_q + FrameBytesW'(beat_bytes);
      end
    end
  end

  taken_leads_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (taken_q >= line_sent_q) && (taken_q - line_sent_q <= FrameBytesW'(HeldBytes)))
  else $error("%0d line bytes taken against %0d sent", taken_q, line_sent_q);

  taken_equals_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      frame_sent |-> taken_q == line_sent_q + FrameBytesW'(beat_bytes))
  else
    $error(
        "frame ends with %0d line bytes taken and %0d sent",
        taken_q,
        line_sent_q + FrameBytesW'(beat_bytes)
    );

  beat_in_frame_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      m_axis_tvalid |-> link_valid)
  else $error("beat with no frame bound");

  tuser_first_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      m_axis_tvalid |-> m_axis_tuser == (!header_sent_q && (packet_bytes_q == '0)))
  else $error("tuser not on exactly the first beat of the header");

  packet_length_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      m_axis_tvalid |-> (packet_bytes <= packet_expected) &&
      (m_axis_tlast == (packet_bytes == packet_expected)))
  else $error("packet of %0d bytes, expected %0d", packet_bytes, packet_expected);

  frame_done_after_last_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      frame_sent |=> pkt_cfg_frame_done)
  else $error("no frame done after the frame's last packet");

  frame_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_cfg_frame_done |-> sent_pending_q)
  else $error("frame done without a sent frame");

  frame_done_set_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_cfg_frame_done |-> (pkt_cfg_frame_set == bound_set_q[0]) && bound_valid_q[0])
  else $error("frame done names the wrong set");

  frame_bytes_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_stat_frame_done |-> pkt_stat_frame_bytes == frame_total_q)
  else $error("frame byte count disagrees with the bytes sent");

  done_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (pkt_cfg_frame_done == pkt_stat_frame_done) && (pkt_cfg_frame_set == pkt_stat_frame_set))
  else $error("frame done differs between cfg and stat");

  bind_free_set_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      cfg_pkt_frame_valid |-> !((bound_valid_q[0] && (bound_set_q[0] == cfg_pkt_frame_set)) ||
      (bound_valid_q[1] && (bound_set_q[1] == cfg_pkt_frame_set))) || pkt_cfg_frame_done)
  else $error("frame bound to a set in use");

  // COVERAGE
  spanning_beat_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (pkt_rbuf_take[0] != '0 && pkt_rbuf_take[1] != '0) ||
      (pkt_rbuf_take[1] != '0 && pkt_rbuf_take[2] != '0) ||
      (pkt_rbuf_take[2] != '0 && pkt_rbuf_take[3] != '0));

  stalled_last_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      m_axis_tvalid && m_axis_tlast && !m_axis_tready);

  back_to_back_frames_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pkt_cfg_frame_done && m_axis_tvalid);

endmodule

bind udc_pkt udc_pkt_chk u_pkt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_sets(cfg_sets),
    .cfg_pkt_frame_valid(cfg_pkt_frame_valid),
    .cfg_pkt_frame_set(cfg_pkt_frame_set),
    .pkt_cfg_frame_done(pkt_cfg_frame_done),
    .pkt_cfg_frame_set(pkt_cfg_frame_set),
    .rbuf_pkt_count(rbuf_pkt_count),
    .pkt_rbuf_take(pkt_rbuf_take),
    .take_d(take_d),
    .take_prev_q(take_prev_q),
    .count_q(count_q),
    .view(view),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .pkt_stat_frame_done(pkt_stat_frame_done),
    .pkt_stat_frame_set(pkt_stat_frame_set),
    .pkt_stat_frame_bytes(pkt_stat_frame_bytes),
    .queue_valid_q(queue_valid_q),
    .fill(fill),
    .out_valid_q(out_valid_q),
    .lanes_valid_q(lanes_valid_q),
    .lines_left_q(lines_left_q),
    .chunk_left_q(chunk_left_q),
    .phase_q(phase_q),
    .bind_q(bind_q),
    .frame_start(frame_start),
    .start_set(queue_set_q[0]),
    .copy_current({set_q[1] == set_fields(cfg_sets[1]), set_q[0] == set_fields(cfg_sets[0])})
);
