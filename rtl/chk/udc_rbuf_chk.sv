// Assertions on the rate buffer: offer and take, due against present, fill, slot counters and stop.
module udc_rbuf_chk
  import udc_pkg::*;
#(
    parameter  int RecDepth,
    parameter  int WindowBytes,
    localparam int RecPtrW      = $clog2(RecDepth) + 1,
    localparam int WindowCountW = $clog2(WindowBytes + 1),
    localparam int BytePtrW     = $clog2(RbufBits / 8) + 1,
    localparam int DueW         = SliceBitsW,
    localparam int PendW        = SliceBitsW + 1,
    localparam int SpaceW       = SliceBitsW + 4,
    localparam int SlotCountW   = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input udc_cfg_sets_t                    cfg_sets,
    input logic          [             2:0] smux_rbuf_count,
    input logic                             smux_rbuf_slice_last,
    input logic                             pred_rbuf_slot_valid,
    input logic          [ OfferCountW-1:0] rbuf_pkt_count,
    input logic          [             3:0] pkt_rbuf_take,
    input logic                             rbuf_ife_stop,
    input logic                             rbuf_stat_underflow,
    // due and space
    input logic          [        DueW-1:0] due_avail_q,
    input logic signed   [       PendW-1:0] pending_q,
    input logic          [WindowCountW-1:0] window_count,
    input logic          [    BytePtrW-1:0] stored_bytes,
    input logic                             space_stop,
    input logic                             behind,
    input logic                             hold,
    input logic                             rec_stop,
    input logic signed   [      SpaceW-1:0] space_limit,
    input logic          [     RecPtrW-1:0] rec_tail,
    input logic          [     RecPtrW-1:0] rec_due,
    input logic          [     RecPtrW-1:0] rec_write,
    input logic          [     RecPtrW-1:0] rec_fetch,
    // schedule
    input logic                             group_event,
    input logic                             slot_first,
    input logic          [             1:0] idle_count_q,
    input logic          [ SliceGroupW-1:0] tail_groups_q,
    input logic                             tail_set,
    input logic                             tail_finished,
    input logic                             head_exists,
    input logic          [ SliceGroupW-1:0] head_groups,
    input logic          [ SliceGroupW-1:0] target,
    input logic          [ SliceGroupW-1:0] done_terms_q,
    input logic          [      GroupW-1:0] head_line_groups,
    input logic          [      GroupW-1:0] seq_group,
    input logic          [  SliceBitsW-1:0] seq_sum,
    input logic          [  SliceBitsW-1:0] head_line_bits,
    input logic                             seq_ready_q,
    input logic                             step_line,
    input logic                             head_pop,
    input logic          [ SliceGroupW-1:0] next_target,
    input logic                             spare_ready_q,
    input logic          [ SliceGroupW-1:0] spare_terms_q,
    input logic          [ SliceGroupW-1:0] target_q,
    input logic                             spare_done,
    input logic                             after_exists,
    input logic                             after_set,
    input logic                             spare_set,
    // record copies of the schedule
    input logic                             head_set,
    input logic                             head_rec_set,
    input logic                             head_finished,
    input logic                             head_rec_finished,
    input logic          [  SlotCountW-1:0] head_last_slot,
    input logic          [  SlotCountW-1:0] head_rec_last_slot,
    input logic                             spare_rec_set,
    input logic                             spare_finished,
    input logic                             spare_rec_finished,
    input logic          [  SlotCountW-1:0] spare_last_slot,
    input logic          [  SlotCountW-1:0] spare_rec_last_slot,
    // fill
    input logic          [  SliceBitsW-5:0] slice_words_total,
    input logic          [  SliceBitsW-4:0] slice_bytes,
    input logic                             fetch_go,
    input logic                             slice_done,
    input logic                             fetch_set,
    input logic          [             3:0] seg_words,
    input logic          [             3:0] seg_fill,
    input logic          [             3:0] seg_next,
    // slice ends of the fetch
    input logic          [    BytePtrW-1:0] fetch_pos,
    input logic                             cur_done,
    input logic          [    BytePtrW-1:0] cur_left,
    input logic          [    BytePtrW-1:0] cur_rec_end,
    input logic                             next_done,
    input logic          [    BytePtrW-1:0] next_left,
    input logic          [    BytePtrW-1:0] next_rec_end
);

  localparam int IdleSlotCycles = 3;
  localparam int FlightCountW = $clog2(FlightWindow + 1);
  localparam int SramBytes = RbufBits / 8;
  localparam int SliceByteW = SliceBitsW - 3;

  // RESET SEEN
  // Checker only: state before the first reset is random in simulation, so
  // every property waits until reset has been asserted once.
  logic reset_seen_q;
  logic checking;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign checking = rst_n && reset_seen_q;

  // OFFER AND TAKE
  // The take comes from a packetizer flop and reaches the counts a cycle
  // after the packetizer decided it, so it is checked against the counts
  // that do not yet include it.
  localparam int OfferCap = OfferBytes + OutBytes;

  count_range_a :
  assert property (@(posedge clk) disable iff (!checking) rbuf_pkt_count <= OfferCountW'(OfferCap))
  else $error("more than the offer cap offered");

  take_range_a :
  assert property (@(posedge clk) disable iff (!checking) pkt_rbuf_take <= 4'(OutBytes))
  else $error("more than a beat taken");

  take_le_due_a :
  assert property (@(posedge clk) disable iff (!checking)
      (DueW'(pkt_rbuf_take) <= due_avail_q) &&
      (WindowCountW'(pkt_rbuf_take) <= window_count))
  else $error("packetizer took bytes that are not due or not present");

  offer_count_a :
  assert property (@(posedge clk) disable iff (!checking)
      (DueW'(rbuf_pkt_count) <= due_avail_q) &&
      (WindowCountW'(rbuf_pkt_count) <= window_count))
  else $error("bytes offered before they are due or present");

  // Due bytes are offered as soon as they are due, up to the cap, so the
  // output timing never depends on when the words were written.
  due_offered_a :
  assert property (@(posedge clk) disable iff (!checking)
      (due_avail_q >= DueW'(OfferCap)) ? (rbuf_pkt_count == OfferCountW'(OfferCap)) :
                                       (DueW'(rbuf_pkt_count) == due_avail_q))
  else $error("due bytes not in the window");

  // DUE AGAINST PRESENT
  due_le_present_a :
  assert property (@(posedge clk) disable iff (!checking) pending_q >= 0)
  else $error("a due byte is not written yet");

  // SRAM AND WINDOW BOUNDS
  stored_has_record_a :
  assert property (@(posedge clk) disable iff (!checking)
      rec_fetch == rec_tail |-> stored_bytes == '0)
  else $error("bytes stored with every slice fetched");

  sram_no_overflow_a :
  assert property (@(posedge clk) disable iff (!checking)
      (BytePtrW + 1)'(stored_bytes) <= (BytePtrW + 1)'(SramBytes))
  else $error("rate buffer SRAM overflow");

  window_range_a :
  assert property (@(posedge clk) disable iff (!checking)
      window_count <= WindowCountW'(WindowBytes))
  else $error("byte window overflow");

  // SLICE RECORDS
  rec_order_a :
  assert property (@(posedge clk) disable iff (!checking)
      (RecPtrW'(rec_tail - rec_due) <= RecPtrW'(RecDepth)) &&
      (RecPtrW'(rec_tail - rec_fetch) <= RecPtrW'(RecDepth)) &&
      (RecPtrW'(rec_tail - rec_write) <= RecPtrW'(rec_tail - rec_fetch)))
  else $error("slice records out of order");

  rec_no_overflow_a :
  assert property (@(posedge clk) disable iff (!checking)
      group_event && slot_first |->
      (RecPtrW'(rec_tail - rec_due) < RecPtrW'(RecDepth)) &&
      (RecPtrW'(rec_tail - rec_fetch) < RecPtrW'(RecDepth)))
  else $error("slice record queue overflow");

  write_has_record_a :
  assert property (@(posedge clk) disable iff (!checking)
      smux_rbuf_count != '0 |-> rec_write != rec_tail)
  else $error("words of a slice that has no slot yet");

  // SLOT COUNTERS
  idle_count_range_a :
  assert property (@(posedge clk) disable iff (!checking) idle_count_q < 2'(IdleSlotCycles))
  else $error("idle cycle count out of range");

  // A finished slice's set can be rewritten for a later frame, so the count
  // is checked while the slice is open only.
  tail_groups_range_a :
  assert property (@(posedge clk) disable iff (!checking)
      !tail_finished |-> tail_groups_q <= cfg_sets[tail_set].slice_groups)
  else $error("more slots than groups in the open slice");

  group_continues_slice_a :
  assert property (@(posedge clk) disable iff (!checking)
      group_event && !slot_first |-> (rec_tail != rec_due) || (rec_tail != rec_fetch))
  else $error("group slot without an open slice");

  target_range_a :
  assert property (@(posedge clk) disable iff (!checking) head_exists |-> target <= head_groups)
  else $error("due target beyond the slice");

  done_terms_range_a :
  assert property (@(posedge clk) disable iff (!checking)
      head_exists |-> done_terms_q <= head_groups)
  else $error("due terms beyond the slice");

  line_group_range_a :
  assert property (@(posedge clk) disable iff (!checking)
      head_exists && seq_ready_q |-> seq_group < head_line_groups)
  else $error("rate sequence group out of the line");

  // The rate of a whole line adds up to one chunk.
  line_sum_a :
  assert property (@(posedge clk) disable iff (!checking)
      step_line && (seq_group == head_line_groups - GroupW'(1)) |-> seq_sum == head_line_bits)
  else $error("rate sequence of a line does not add up to its chunk");

  // DUE TERMS KEEP UP
  // The spare's slice starts with every term that was due for it a cycle
  // earlier, as the oldest slice does at every step.
  lead_covers_due_a :
  assert property (@(posedge clk) disable iff (!checking) head_pop && spare_ready_q && !$past(
      spare_done
  ) |-> spare_terms_q == $past(
      next_target
  ))
  else $error("next slice starts behind its due terms");

  // A slice the spare moves on to belongs to the set of the one it finished,
  // because the older set is still in use.
  spare_same_set_a :
  assert property (@(posedge clk) disable iff (!checking)
      spare_done && after_exists |-> after_set == spare_set)
  else $error("spare moved on to a slice of another set");

  head_keeps_up_a :
  assert property (@(posedge clk) disable iff (!checking)
      head_exists && seq_ready_q |-> (SliceGroupW + 1)'(target_q) <=
      (SliceGroupW + 1)'(done_terms_q) + (SliceGroupW + 1)'(1))
  else $error("oldest slice more than a step behind its due terms");

  spare_keeps_up_a :
  assert property (@(posedge clk) disable iff (!checking)
      spare_ready_q |-> (SliceGroupW + 1)'(next_target) <=
      (SliceGroupW + 1)'(spare_terms_q) + (SliceGroupW + 1)'(1))
  else $error("next slice more than a step behind its due terms");

  spare_done_c :
  cover property (@(posedge clk) disable iff (!checking) spare_done && after_exists);

  // RECORD COPIES
  // The flop copies of the oldest and the spare's record always match the
  // records they name. The last slot is written with the finished flag.
  head_copy_a :
  assert property (@(posedge clk) disable iff (!checking)
      (head_set == head_rec_set) && (head_finished == head_rec_finished) &&
      (!head_finished || (head_last_slot == head_rec_last_slot)))
  else $error("copy of the oldest slice's record differs from the record");

  spare_copy_a :
  assert property (@(posedge clk) disable iff (!checking)
      (spare_set == spare_rec_set) && (spare_finished == spare_rec_finished) &&
      (!spare_finished || (spare_last_slot == spare_rec_last_slot)))
  else $error("copy of the spare's record differs from the record");

  // The fetch keeps a written slice end as its distance from the fetch position.
  cur_left_a :
  assert property (@(posedge clk) disable iff (!checking)
      cur_done |-> cur_left == cur_rec_end - fetch_pos)
  else $error("current slice end differs from its record");

  next_left_a :
  assert property (@(posedge clk) disable iff (!checking)
      next_done |-> next_left == next_rec_end - fetch_pos)
  else $error("next slice end differs from its record");

  // FILL
  words_fit_slice_a :
  assert property (@(posedge clk) disable iff (!checking)
      smux_rbuf_count != '0 && smux_rbuf_slice_last |->
      (SliceBitsW'(slice_words_total) << 1) <= SliceBitsW'(slice_bytes))
  else $error("slice words exceed the slice size");

  // The fetch side counts the bytes of each slice, words and fill, and the
  // count must end exactly at the slice size.
  logic [SliceByteW-1:0] fetched_q;
  logic [SliceByteW-1:0] fetched_now;

  assign fetched_now = fetched_q + SliceByteW'(seg_words) + SliceByteW'(seg_fill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q <= '0;
    end else if (fetch_go) begin
      fetched_q <= slice_done ? SliceByteW'(seg_next) : fetched_now;
    end
  end

  fill_to_size_a :
  assert property (@(posedge clk) disable iff (!checking)
      fetch_go && slice_done |-> fetched_now == SliceByteW'(cfg_sets[fetch_set].slice_bits >> 3))
  else $error("slice stream does not end at its size");

  fetch_within_size_a :
  assert property (@(posedge clk) disable iff (!checking)
      fetch_go && !slice_done |-> fetched_now < SliceByteW'(cfg_sets[fetch_set].slice_bits >> 3))
  else $error("slice stream runs past its size");

  // GROUPS IN FLIGHT
  // The room rule counts on at most FlightIssued groups between an issue and
  // the mux request its lengths trigger. A group leaves the loop a fixed time
  // after its issue, so the bound holds when no FlightWindow consecutive
  // cycles carry more loop exits than that. A group that waits behind a carry
  // has a window one cycle longer, which the front end's cadence fills with no
  // more issues (FlightIssued is counted over it), and the entropy coder's
  // checker counts the groups in flight from the lengths themselves (flight_a).
  logic [FlightWindow-2:0] exit_history_q;
  logic [FlightCountW-1:0] exits_in_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_history_q <= '0;
    end else begin
      exit_history_q <= {exit_history_q[FlightWindow-3:0], pred_rbuf_slot_valid};
    end
  end

  always_comb begin
    exits_in_window = FlightCountW'(pred_rbuf_slot_valid);
    for (int cycle = 0; cycle < FlightWindow - 1; cycle++) begin
      exits_in_window = exits_in_window + FlightCountW'(exit_history_q[cycle]);
    end
  end

  flight_bound_a :
  assert property (@(posedge clk) disable iff (!checking)
      exits_in_window <= FlightCountW'(FlightIssued))
  else $error("%0d groups in flight, the room rule allows %0d", exits_in_window, FlightIssued);

  // STOP
  // The stop rule only trips while the due bytes not taken exceed the lag
  // budget, so a link that keeps up never stops the input.
  stop_not_ample_a :
  assert property (@(posedge clk) disable iff (!checking)
      space_stop |-> (signed'(SpaceW'(due_avail_q)) <<< 3) > space_limit)
  else $error("input stopped while the link is within its lag budget");

  underflow_pulse_a :
  assert property (@(posedge clk) disable iff (!checking)
      rbuf_stat_underflow |=> !rbuf_stat_underflow)
  else $error("underflow is not a pulse");

  // A hold at a set change keeps the input back while the link is within
  // its lag budget, so only a link that falls behind raises UNDERFLOW.
  underflow_behind_a :
  assert property (@(posedge clk) disable iff (!checking) rbuf_stat_underflow |-> $past(behind))
  else $error("underflow while the link is within its lag budget");

  underflow_with_stop_a :
  assert property (@(posedge clk) disable iff (!checking) rbuf_stat_underflow |-> rbuf_ife_stop)
  else $error("underflow without a stop");

  // COVERAGE
  idle_slot_c :
  cover property (@(posedge clk) disable iff (!checking)
      idle_count_q == 2'(IdleSlotCycles - 1) && !group_event);

  line_jump_c :
  cover property (@(posedge clk) disable iff (!checking)
      step_line && (seq_group < head_line_groups - GroupW'(1)));

  lead_terms_c :
  cover property (@(posedge clk) disable iff (!checking)
      head_pop && spare_ready_q && (spare_terms_q > SliceGroupW'(1)));

  stop_c :
  cover property (@(posedge clk) disable iff (!checking) rbuf_ife_stop);

  record_stop_c :
  cover property (@(posedge clk) disable iff (!checking) rec_stop);

  set_hold_c :
  cover property (@(posedge clk) disable iff (!checking) hold);

  flight_window_full_c :
  cover property (@(posedge clk) disable iff (!checking)
      exits_in_window == FlightCountW'(FlightIssued));

endmodule

bind udc_rbuf udc_rbuf_chk #(
    .RecDepth   (RecDepth),
    .WindowBytes(WindowBytes)
) u_rbuf_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_sets            (cfg_sets),
    .smux_rbuf_count     (smux_rbuf_count),
    .smux_rbuf_slice_last(smux_rbuf_slice_last),
    .pred_rbuf_slot_valid(pred_rbuf_slot_valid),
    .rbuf_pkt_count      (rbuf_pkt_count),
    .pkt_rbuf_take       (pkt_rbuf_take),
    .rbuf_ife_stop       (rbuf_ife_stop),
    .rbuf_stat_underflow (rbuf_stat_underflow),
    .due_avail_q         (due_avail_q),
    .pending_q           (pending_q),
    .window_count        (window_count),
    .stored_bytes        (stored_bytes),
    .space_stop          (space_stop),
    .behind              (behind),
    .hold                (hold),
    .rec_stop            (rec_stop),
    .space_limit         (space_limit),
    .rec_tail            (rec_tail),
    .rec_due             (rec_due),
    .rec_write           (rec_write),
    .rec_fetch           (rec_fetch),
    .group_event         (u_sched.group_event),
    .slot_first          (u_sched.slot.slice_first),
    .idle_count_q        (u_sched.idle_count_q),
    .tail_groups_q       (u_sched.tail_groups_q),
    .tail_set            (u_sched.rec_set_q[u_sched.tail_index-1'b1]),
    .tail_finished       (u_sched.rec_finished_q[u_sched.tail_index-1'b1]),
    .head_exists         (u_sched.head_exists),
    .head_groups         (u_sched.head_groups),
    .target              (u_sched.target),
    .done_terms_q        (u_sched.done_terms_q),
    .head_line_groups    (u_sched.head_line_groups),
    .seq_group           (u_sched.seq_group),
    .seq_sum             (u_sched.seq_sum),
    .head_line_bits      (u_sched.head_line_bits),
    .seq_ready_q         (u_sched.active_ready_q),
    .step_line           (u_sched.step_line),
    .head_pop            (u_sched.head_pop),
    .next_target         (u_sched.next_target),
    .spare_ready_q       (u_sched.spare_ready_q),
    .spare_terms_q       (u_sched.spare_terms_q),
    .target_q            (u_sched.target_q),
    .spare_done          (u_sched.spare_done),
    .after_exists        (u_sched.after_exists),
    .after_set           (u_sched.rec_set_q[u_sched.spare_rec_q[RecPtrW-2:0]+1'b1]),
    .spare_set           (u_sched.next_set),
    .head_set            (u_sched.head_set),
    .head_rec_set        (u_sched.rec_set_q[u_sched.head_index]),
    .head_finished       (u_sched.head_finished),
    .head_rec_finished   (u_sched.rec_finished_q[u_sched.head_index]),
    .head_last_slot      (u_sched.head_last_slot),
    .head_rec_last_slot  (u_sched.rec_last_slot_q[u_sched.head_index]),
    .spare_rec_set       (u_sched.rec_set_q[u_sched.spare_index]),
    .spare_finished      (u_sched.next_finished),
    .spare_rec_finished  (u_sched.rec_finished_q[u_sched.spare_index]),
    .spare_last_slot     (u_sched.next_last_slot),
    .spare_rec_last_slot (u_sched.rec_last_slot_q[u_sched.spare_index]),
    .slice_words_total   (u_store.slice_words_total),
    .slice_bytes         (u_store.slice_bytes),
    .fetch_go            (u_store.fetch_go),
    .slice_done          (u_store.slice_done),
    .fetch_set           (u_sched.rec_set_q[u_store.cur_index]),
    .seg_words           (u_store.seg_words),
    .seg_fill            (u_store.seg_fill),
    .seg_next            (u_store.seg_next),
    .fetch_pos           (u_store.fetch_pos_q),
    .cur_done            (u_store.cur_done_q),
    .cur_left            (u_store.cur_left_q),
    .cur_rec_end         (u_store.rec_end_q[u_store.cur_index]),
    .next_done           (u_store.next_done_q),
    .next_left           (u_store.next_left_q),
    .next_rec_end        (u_store.rec_end_q[u_store.cur_index+1'b1])
);
