// Checker of the entropy coder: word counts, group lengths and the slice-end flush.
// The disable clauses read the reset synchronously while the design resets asynchronously.
/* verilator lint_off SYNCASYNCNET */
module udc_ec_chk
  import udc_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input udc_cfg_sets_t                                 cfg_sets,
    input logic                                          pred_ec_group_valid,
    input udc_cgroup_t                                   pred_ec_group,
    input udc_gstat_t                                    ec_stat_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          rc_ec_stuff_valid,
    input logic          [       StuffW-1:0]             rc_ec_stuff,
    input logic          [NumSubstreams-1:0][       2:0] ec_smux_count,
    input logic          [NumSubstreams-1:0]             ec_smux_word_last,
    input logic                                          ec_smux_len_valid,
    input udc_glen_t                                     ec_smux_len,
    input logic                                          ec_stat_valid,
    input logic                                          e1_valid_q,
    input logic                                          e2_valid_q,
    input logic                                          e2_take,
    input udc_gtag_t                                     e2_tag_q,
    input logic          [NumSubstreams-1:0][SsLenW-1:0] e2_ss_len_q,
    input logic          [NumSubstreams-1:0][SsLenW-1:0] ss_len_now,
    input logic          [      NumComp-1:1][SsLenW-1:0] chroma_len,
    input logic          [      NumComp-1:1]             e1_present_q,
    input logic                                          e1_subsampled_q,
    input logic                                          e1_shared_q,
    input logic          [NumSubstreams-1:0]             len_close_q
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned AccW = 24;
  localparam int unsigned WordBits = $clog2(MuxWordW);
  localparam int unsigned MaxBits = 64;
  localparam int unsigned MaxSharedBits = 128;  // two chroma units in substream 1
  localparam int unsigned MaxWords = 4;
  localparam int unsigned FlightLenLag = RbufStopLatency + CoreInLatency + PredEntryLatency +
      PredLoopCycles + MuxStepLatency + 1;
  localparam int unsigned FlightCountW = $clog2(FlightWaitWindow + 1);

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

  // GROUPS IN FLIGHT
  logic [Depth-1:0][ SizeW-1:0] size_q;
  logic [Depth-1:0][StuffW-1:0] stuff_q;
  logic [ PtrW-1:0]             group_ptr_q;
  logic [ PtrW-1:0]             stuff_ptr_q;
  logic [ PtrW-1:0]             len_ptr_q;
  logic [ PtrW-1:0]             in_flight;

  assign in_flight = group_ptr_q - len_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q      <= '0;
      stuff_q     <= '0;
      group_ptr_q <= '0;
      stuff_ptr_q <= '0;
      len_ptr_q   <= '0;
    end else begin
      if (pred_ec_group_valid) begin
        size_q[group_ptr_q] <= pred_ec_group.size;
        group_ptr_q <= group_ptr_q + PtrW'(1);
      end
      if (rc_ec_stuff_valid) begin
        stuff_q[stuff_ptr_q] <= rc_ec_stuff;
        stuff_ptr_q <= stuff_ptr_q + PtrW'(1);
      end
      if (ec_smux_len_valid) begin
        len_ptr_q <= len_ptr_q + PtrW'(1);
      end
    end
  end

  // SLICE ACCOUNTING
  logic [NumSubstreams-1:0][AccW-1:0] bits_q;
  logic [NumSubstreams-1:0][AccW-1:0] words_q;
  logic [NumSubstreams-1:0][AccW-1:0] bits_total;
  logic [NumSubstreams-1:0][AccW-1:0] words_total;
  logic [NumSubstreams-1:0]           words_match;
  logic [        SizeW+1:0]           len_sum;

  always_comb begin
    len_sum = '0;
    for (int s = 0; s < NumSubstreams; s++) begin
      bits_total[s] = bits_q[s] + AccW'(ec_smux_len.len[s]);
      words_total[s] = words_q[s] + AccW'(ec_smux_count[s]);
      words_match[s] = len_close_q[s] ?
          (words_total[s] == ((bits_total[s] + AccW'(MuxWordW - 1)) >> WordBits)) :
          (words_total[s] == (bits_total[s] >> WordBits));
      len_sum += (SizeW + 2)'(ec_smux_len.len[s]);
    end
  end

  // Words count every cycle, because a slice's last group sends four words a cycle before
  // its deferred last word and its lengths.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q  <= '0;
      words_q <= '0;
    end else begin
      for (int s = 0; s < NumSubstreams; s++) begin
        if (ec_smux_len_valid) begin
          bits_q[s]  <= len_close_q[s] ? '0 : bits_total[s];
          words_q[s] <= len_close_q[s] ? '0 : words_total[s];
        end else begin
          words_q[s] <= words_total[s];
        end
      end
    end
  end

  // INPUT CONTRACT
  udc_chroma_e group_chroma;

  assign group_chroma = cfg_sets[pred_ec_group.tag.set_id].chroma;

  units_444_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_ec_group_valid && group_chroma == Chroma444 |-> pred_ec_group.unit_present == '1)
  else $error("4:4:4 group without all three units");

  units_subsampled_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_ec_group_valid && group_chroma != Chroma444 |-> pred_ec_group.unit_present[0] &&
      pred_ec_group.mode != ModeIch && pred_ec_group.mode != ModeBp)
  else $error("subsampled group without luma or with a 4:4:4 tool");

  format_known_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_ec_group_valid |-> group_chroma inside {Chroma444, Chroma422, Chroma420})
  else $error("group of a reserved chroma format");

  stuff_pairing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pred_ec_group_valid |=> rc_ec_stuff_valid)
  else $error("stuffing count missing one cycle after its group");

  stuff_unpaired_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rc_ec_stuff_valid |-> $past(
      pred_ec_group_valid
  ))
  else $error("stuffing count without a group");

  in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      in_flight < PtrW'(Depth - 1))
  else $error("too many groups in the entropy coder");

  // GROUPS IN FLIGHT AT THE RATE BUFFER
  // A group counts against a stop decision of cycle t when it is issued by t + RbufStopLatency
  // and its request step reaches the stored count after t. The issue lies a fixed time before
  // the loop exit and the step a fixed time after the lengths, so the count at the exit of the
  // last groups that count is every exit so far less the lengths of FlightLenLag or more
  // cycles ago.
  // This holds for any coder latency, the wait behind a carry included.
  logic [FlightLenLag-1:0] len_history_q;
  logic [FlightCountW-1:0] flight_q;
  logic [FlightCountW-1:0] flight_now;

  assign flight_now = flight_q + FlightCountW'(pred_ec_group_valid) -
      FlightCountW'(len_history_q[FlightLenLag-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_history_q <= '0;
      flight_q      <= '0;
    end else begin
      len_history_q <= {len_history_q[FlightLenLag-2:0], ec_smux_len_valid};
      flight_q      <= flight_now;
    end
  end

  flight_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      flight_now <= FlightCountW'(FlightIssued))
  else $error("%0d groups in flight at the rate buffer, above the budget", flight_now);

  // PIPELINE
  skid_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      e1_valid_q && e2_valid_q |-> e2_take)
  else $error("group arrived while the previous one waited for a slice-end word");

  // A group that waits in stage 2 is taken in the next cycle, unchanged.
  logic                                      wait_q;
  udc_gtag_t                                 wait_tag_q;
  logic      [NumSubstreams-1:0][SsLenW-1:0] wait_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= 1'b0;
      wait_tag_q <= '0;
      wait_len_q <= '0;
    end else begin
      wait_q     <= e2_valid_q && !e2_take;
      wait_tag_q <= e2_tag_q;
      wait_len_q <= e2_ss_len_q;
    end
  end

  wait_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      wait_q |-> e2_take && e2_tag_q == wait_tag_q && e2_ss_len_q == wait_len_q)
  else $error("group waiting in stage 2 was lost or changed");

  // The rate buffer's flight budget counts on this.
  wait_slice_first_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      e2_valid_q && !e2_take |-> e2_tag_q.slice_first)
  else $error("group other than a slice's first waited behind a carry");

  substream_bits_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      e1_valid_q |-> ss_len_now[0] <= SsLenW'(MaxBits) &&
      (SsLenW + 1)'(ss_len_now[1]) <= (SsLenW + 1)'(MaxSharedBits) && ss_len_now[2] <= SsLenW'(MaxBits))
  else $error("substream bits of one group above the packer width");

  slice_close_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      ec_smux_len_valid && ec_smux_len.tag.slice_last |-> len_close_q == '1)
  else $error("slice's last group does not close every substream");

  // SUBSAMPLED UNITS
  for (genvar c = 1; c < NumComp; c++) begin : gen_unit
    unit_padding_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        e1_valid_q && e1_subsampled_q |-> e1_present_q[c] ?
        chroma_len[c] >= SsLenW'(MinSubUnitBits) : chroma_len[c] == '0)
    else $error("subsampled chroma unit not padded to its minimum, or bits without a unit");
  end

  shared_substream_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      e1_valid_q && e1_shared_q |-> ss_len_now[2] == '0 &&
      ss_len_now[1] == chroma_len[1] + chroma_len[2])
  else $error("4:2:0 chroma units outside substream 1");

  separate_substreams_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      e1_valid_q && !e1_shared_q |-> ss_len_now[1] == chroma_len[1] &&
      ss_len_now[2] == chroma_len[2])
  else $error("chroma unit in the wrong substream");

  // WORDS
  for (genvar s = 0; s < NumSubstreams; s++) begin : gen_words
    word_count_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_smux_count[s] <= 3'(MaxWords))
    else $error("more than four words in a cycle");

    word_last_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_smux_word_last[s] |-> ec_smux_count[s] != '0)
    else $error("slice end flag without a word");

    // Another substream's deferred word can hold the closing lengths for one cycle.
    word_last_close_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_smux_word_last[s] && !ec_smux_len_valid |=> ec_smux_len_valid && len_close_q[s])
    else $error("slice end flag before the slice's last group");

    word_last_group_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_smux_word_last[s] && ec_smux_len_valid |-> len_close_q[s])
    else $error("slice end flag with a group inside the slice");

    words_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_smux_len_valid |-> words_match[s])
    else $error("words of the substream do not cover its bits");

    flush_a :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        ec_smux_len_valid && len_close_q[s] && bits_total[s] != '0 |->
        ec_smux_word_last[s] || $past(
        ec_smux_word_last[s]
    ))
    else $error("slice ended without its last word flagged");
  end

  // A group whose words take two cycles sends its lengths with the second.
  no_orphan_word_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (|ec_smux_count) && !ec_smux_len_valid |=> ec_smux_len_valid)
  else $error("words without a group");

  // LENGTHS
  length_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      ec_smux_len_valid |-> len_sum == (SizeW + 2)'(size_q[len_ptr_q]) +
      (SizeW + 2)'(stuff_q[len_ptr_q]))
  else $error("group length differs from S(n) plus stuffing");

  stat_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      ec_smux_len_valid |-> ec_stat_valid && ec_stat_group.bits == size_q[len_ptr_q] &&
      ec_stat_group.stuff == stuff_q[len_ptr_q] &&
      ec_stat_group.set_id == ec_smux_len.tag.set_id)
  else $error("group statistics disagree with the group");

  stat_only_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      ec_stat_valid |-> ec_smux_len_valid)
  else $error("statistics without a group");

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !$isunknown(
      {ec_smux_count, ec_smux_word_last, ec_smux_len_valid, ec_stat_valid}
  ))
  else $error("entropy coder valid unknown");

  // COVERAGE
  four_words_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      ec_smux_count[0] == 3'(MaxWords));

  two_units_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      e1_valid_q && e1_shared_q && e1_present_q == '1);

  deferred_word_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) e2_valid_q && !e2_take);

  flight_full_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      flight_now == FlightCountW'(FlightIssued));

  flight_near_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      flight_now == FlightCountW'(FlightIssued - 1));

  slice_end_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) |ec_smux_word_last);

endmodule

bind udc_ec udc_ec_chk u_ec_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_sets           (cfg_sets),
    .pred_ec_group_valid(pred_ec_group_valid),
    .pred_ec_group      (pred_ec_group),
    .rc_ec_stuff_valid  (rc_ec_stuff_valid),
    .rc_ec_stuff        (rc_ec_stuff),
    .ec_smux_count      (ec_smux_count),
    .ec_smux_word_last  (ec_smux_word_last),
    .ec_smux_len_valid  (ec_smux_len_valid),
    .ec_smux_len        (ec_smux_len),
    .ec_stat_group      (ec_stat_group),
    .ec_stat_valid      (ec_stat_valid),
    .e1_valid_q         (e1_valid_q),
    .e2_valid_q         (e2_valid_q),
    .e2_take            (e2_take),
    .e2_tag_q           (e2_tag_q),
    .e2_ss_len_q        (e2_ss_len_q),
    .ss_len_now         (ss_len_now),
    .chroma_len         (chroma_len),
    .e1_present_q       (e1_present_q),
    .e1_subsampled_q    (e1_subsampled_q),
    .e1_shared_q        (e1_shared_q),
    .len_close_q        (len_close_q)
);
