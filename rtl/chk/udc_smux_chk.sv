// Assertions on the substream multiplexer: FIFO bounds, request engine and word output.
module udc_smux_chk
  import udc_pkg::*;
#(
    parameter int FifoWords = 512,
    parameter int LenDepth = 32,
    parameter int StepDepth = 32,
    parameter int WindowWords = 16,
    localparam int WindowW = $clog2(WindowWords + 1),
    localparam int FifoPtrW = $clog2(FifoWords) + 1,
    localparam int LenPtrW = $clog2(LenDepth) + 1,
    localparam int StepPtrW = $clog2(StepDepth) + 1,
    localparam int Lanes = 4,
    localparam int LenEntryW = 2 + NumSubstreams * SsLenW,  // set, slice-last, lengths
    localparam int StepEntryW = 1 + NumSubstreams * 4  // last, words
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input udc_cfg_sets_t                                   cfg_sets,
    input logic          [NumSubstreams-1:0][         2:0] ec_smux_count,
    input logic          [NumSubstreams-1:0]               ec_smux_word_last,
    input logic                                            ec_smux_len_valid,
    input udc_glen_t                                       ec_smux_len,
    input logic          [              2:0]               smux_rbuf_count,
    input logic                                            smux_rbuf_slice_last,
    input logic          [NumSubstreams-1:0][         2:0] fifo_pop,
    input logic          [NumSubstreams-1:0][FifoPtrW-1:0] fifo_fill,
    input logic          [NumSubstreams-1:0][ WindowW-1:0] fifo_avail,
    input logic          [NumSubstreams-1:0][         1:0] fifo_last_count,
    input logic          [NumSubstreams-1:0]               fifo_last_pop,
    input logic          [NumSubstreams-1:0]               fifo_last_valid,
    input logic          [NumSubstreams-1:0][FifoPtrW-1:0] fifo_last_offset,
    input logic          [      LenPtrW-1:0]               lq_count,
    input logic          [              1:0]               lq_ends_q,
    input logic                                            lq_pop,
    input logic          [     StepPtrW-1:0]               sq_count,
    input logic                                            sq_one_q,
    input logic                                            sq_two_q,
    input logic                                            sq_push,
    input logic          [              1:0]               sq_pop,
    input logic                                            step_fire,
    input logic                                            step_final,
    input logic                                            step_initial_q,
    input logic                                            hold_valid_q,
    input logic          [NumSubstreams-1:0]               step_active,
    input logic          [       MaxSeW-1:0]               step_max_se,
    input logic          [NumSubstreams-1:0][  SsLenW-1:0] step_len,
    input logic                                            plan_head_valid,
    input logic                                            plan_go,
    input logic                                            plan_slice_end,
    input logic          [        Lanes-1:0]               lane_valid,
    input logic          [        Lanes-1:0][         1:0] lane_sub,
    input logic          [NumSubstreams-1:0]               done_q,
    input logic          [NumSubstreams-1:0]               sub_last_hit,
    input logic          [      LenPtrW-1:0]               lq_wr_q,
    input logic          [      LenPtrW-1:0]               lq_rd_q,
    input logic          [    LenEntryW-1:0]               lq_mem              [   LenDepth],
    input logic          [     StepPtrW-1:0]               sq_rd_q,
    input logic          [   StepEntryW-1:0]               sq_even             [StepDepth/2],
    input logic          [   StepEntryW-1:0]               sq_odd              [StepDepth/2],
    input logic          [   StepEntryW-1:0]               sq_head_q,
    input logic          [   StepEntryW-1:0]               sq_next_q,
    input logic          [NumSubstreams-1:0][         3:0] funnel_q,
    input logic          [NumSubstreams-1:0][         3:0] hold_words_q,
    input logic          [    MuxDelayW-1:0]               set_mux_delay       [          2],
    input logic          [       MaxSeW-1:0]               set_max_se          [          2],
    input logic          [NumSubstreams-1:0]               set_active          [          2],
    input logic          [              3:0]               set_init_words      [          2]
);

  localparam int StallLimit = 32;  // cycles a planned step may wait for its words
  localparam int LastDepth = 2;  // slice ends held at once
  localparam int StallW = $clog2(StallLimit) + 1;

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

  // INPUT WORDS AND LENGTHS
  logic [MaxSeW-1:0] len_max_se;

  assign len_max_se = cfg_sets[ec_smux_len.tag.set_id].max_se;

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_input
    push_count_range_a :
    assert property (@(posedge clk) disable iff (!checking) ec_smux_count[sub] <= 3'(Lanes))
    else $error("substream %0d: more than 4 words in a cycle", sub);

    last_has_word_a :
    assert property (@(posedge clk) disable iff (!checking)
        ec_smux_word_last[sub] |-> ec_smux_count[sub] != '0)
    else $error("substream %0d: slice-last flag without a word", sub);

    len_inactive_zero_a :
    assert property (@(posedge clk) disable iff (!checking)
        ec_smux_len_valid && (2'(sub) >= cfg_sets[ec_smux_len.tag.set_id].active_substreams)
        |-> ec_smux_len.len[sub] == '0)
    else $error("substream %0d: bits in an inactive substream", sub);

    len_max_se_a :
    assert property (@(posedge clk) disable iff (!checking)
        ec_smux_len_valid |-> ec_smux_len.len[sub] <= SsLenW'(len_max_se))
    else $error("substream %0d: group length above maxSe", sub);

    // BALANCE FIFO
    // The open row is rewritten whole, so its RAM row must hold no unread
    // word of an older pass.
    logic [FifoPtrW:0] fill_after;

    assign fill_after = (FifoPtrW + 1)'(fifo_fill[sub]) + (FifoPtrW + 1)'(ec_smux_count[sub]);

    fifo_no_overflow_a :
    assert property (@(posedge clk) disable iff (!checking)
        fill_after <= (FifoPtrW + 1)'(FifoWords - 4))
    else $error("substream %0d: balance FIFO overflow", sub);

    fifo_no_underflow_a :
    assert property (@(posedge clk) disable iff (!checking)
        WindowW'(fifo_pop[sub]) <= fifo_avail[sub])
    else $error("substream %0d: balance FIFO underflow", sub);

    last_queue_no_overflow_a :
    assert property (@(posedge clk) disable iff (!checking)
        ec_smux_word_last[sub] |-> (fifo_last_count[sub] < 2'(LastDepth)) || fifo_last_pop[sub])
    else $error("substream %0d: more than two slice ends in the FIFO", sub);

    last_pop_flag_a :
    assert property (@(posedge clk) disable iff (!checking) fifo_last_pop[sub] ==
        (fifo_last_valid[sub] && (FifoPtrW'(fifo_pop[sub]) > fifo_last_offset[sub])))
    else $error("substream %0d: slice-last pop flag differs from the pop count", sub);
  end

  // LENGTH AND STEP QUEUES
  len_queue_no_overflow_a :
  assert property (@(posedge clk) disable iff (!checking)
      ec_smux_len_valid |-> (lq_count < LenPtrW'(LenDepth)) || lq_pop)
  else $error("length queue overflow");

  len_queue_ends_range_a :
  assert property (@(posedge clk) disable iff (!checking) lq_ends_q <= 2'(LastDepth))
  else $error("more than two slice ends in the length queue");

  len_queue_no_underflow_a :
  assert property (@(posedge clk) disable iff (!checking) lq_pop |-> lq_count != '0)
  else $error("length queue underflow");

  step_queue_no_overflow_a :
  assert property (@(posedge clk) disable iff (!checking)
      sq_push |-> sq_count < StepPtrW'(StepDepth))
  else $error("step queue overflow");

  step_queue_no_underflow_a :
  assert property (@(posedge clk) disable iff (!checking) StepPtrW'(sq_pop) <= sq_count)
  else $error("step queue underflow");

  step_queue_flags_a :
  assert property (@(posedge clk) disable iff (!checking)
      (sq_one_q == (sq_count != '0)) && (sq_two_q == (sq_count > StepPtrW'(1))))
  else $error("step queue flags differ from the pointers");

  // A step requests at most the words of the longest unit with an empty
  // funnel, 8 at 7-bit lengths.
  localparam int StepWordsMax = (2 ** SsLenW + MuxWordW - 2) / MuxWordW;

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_step_words
    step_head_words_a :
    assert property (@(posedge clk) disable iff (!checking)
        sq_count != '0 |-> sq_head_q[4*sub+:4] <= 4'(StepWordsMax))
    else $error("substream %0d: head step holds more than %0d words", sub, StepWordsMax);

    step_next_words_a :
    assert property (@(posedge clk) disable iff (!checking)
        sq_count > StepPtrW'(1) |-> sq_next_q[4*sub+:4] <= 4'(StepWordsMax))
    else $error("substream %0d: second step holds more than %0d words", sub, StepWordsMax);
  end

  // REQUEST ENGINE
  final_step_has_words_a :
  assert property (@(posedge clk) disable iff (!checking) step_fire && step_final |-> hold_valid_q)
  else $error("slice ended with no step holding its last word");

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_funnel
    funnel_holds_group_a :
    assert property (@(posedge clk) disable iff (!checking)
        step_fire && !step_initial_q && step_active[sub] |-> step_len[sub] <= SsLenW'(step_max_se))
    else $error("substream %0d: group larger than the decoder funnel", sub);

    funnel_inactive_a :
    assert property (@(posedge clk) disable iff (!checking)
        step_fire && !step_initial_q && !step_active[sub] |-> step_len[sub] == '0)
    else $error("substream %0d: inactive substream has bits", sub);
  end

  // WORD OUTPUT
  out_count_range_a :
  assert property (@(posedge clk) disable iff (!checking) smux_rbuf_count <= 3'(Lanes))
  else $error("more than 4 mux words in a cycle");

  out_last_has_word_a :
  assert property (@(posedge clk) disable iff (!checking)
      smux_rbuf_slice_last |-> smux_rbuf_count != '0)
  else $error("slice-last flag without a word");

  // A planned step waits only for words that are on their way from the coder.
  logic [StallW-1:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (plan_head_valid || (stall_q != '0)) begin
      stall_q <= (plan_head_valid && !plan_go) ? stall_q + StallW'(1) : '0;
    end
  end

  stall_bound_a :
  assert property (@(posedge clk) disable iff (!checking) stall_q < StallW'(StallLimit))
  else $error("requested words missing for %0d cycles", StallLimit);

  // Every substream the slice requested from has had its slice-last word
  // taken by the end of the slice, so nothing of the slice stays behind.
  logic [NumSubstreams-1:0] requested_q;
  logic [NumSubstreams-1:0] requested_now;

  always_comb begin
    requested_now = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_valid[lane] && (lane_sub[lane] < 2'(NumSubstreams))) begin
        requested_now[lane_sub[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= '0;
    end else if (plan_go) begin
      requested_q <= plan_slice_end ? '0 : (requested_q | requested_now);
    end
  end

  slice_end_consumed_a :
  assert property (@(posedge clk) disable iff (!checking)
      plan_slice_end |-> ((requested_q | requested_now) & ~(done_q | sub_last_hit)) == '0)
  else $error("slice ended before a substream's last word was taken");

  // REQUEST ORDER
  // A reference of the specification's request rule runs on the group lengths and queues its
  // steps, each the words taken of substreams 0, 1 and 2 in that order. Every planned lane must
  // name the substream the reference gives for that word, and the plan must end the slice on
  // exactly the reference's last word.
  localparam int OrderDepth = 64;
  localparam int OrderPtrW = $clog2(OrderDepth);
  localparam int OrderWordsW = 3;  // words of one substream in one step, up to 7
  localparam int OrderFunnelW = 8;
  localparam int OrderSumW = 6;

  typedef struct packed {
    logic                                      last;
    logic [NumSubstreams-1:0][OrderWordsW-1:0] words;
  } order_step_t;

  order_step_t order_q[OrderDepth];
  logic [OrderPtrW:0] order_wr_q;
  logic [OrderPtrW:0] order_rd_q;
  logic [NumSubstreams-1:0][OrderFunnelW-1:0] order_funnel_q;
  logic order_open_q;  // a slice's steps are queued
  logic [OrderSumW-1:0] order_taken_q;
  order_step_t order_init;
  order_step_t order_step;
  logic [NumSubstreams-1:0][OrderFunnelW-1:0] order_left;
  logic [NumSubstreams-1:0][OrderFunnelW-1:0] order_refill;
  logic [MaxSeW-1:0] order_max_se;
  logic [1:0] order_subs;
  order_step_t order_head;
  order_step_t order_next;
  logic order_head_valid;
  logic order_next_valid;
  logic [OrderSumW-1:0] order_head_total;
  logic [OrderSumW-1:0] order_next_total;
  logic [OrderSumW-1:0] order_head_left;
  logic [OrderSumW-1:0] order_room;
  logic [OrderSumW-1:0] order_count;
  logic [OrderSumW-1:0] order_taken;
  logic order_head_done;
  logic order_next_done;
  logic order_lanes_ok;
  logic order_expect_end;

  typedef logic [NumSubstreams-1:0][OrderWordsW-1:0] order_words_t;

  function automatic logic [OrderSumW-1:0] step_total(input order_words_t words);
    return OrderSumW'(words[0]) + OrderSumW'(words[1]) + OrderSumW'(words[2]);
  endfunction

  // Substream of word index of a step, from the words of substreams 0 and 1
  function automatic logic [1:0] step_sub(input logic [OrderWordsW-1:0] first,
                                          input logic [OrderWordsW-1:0] second,
                                          input logic [OrderSumW-1:0] index);
    if (index < OrderSumW'(first)) begin
      return 2'd0;
    end else if (index < OrderSumW'(first) + OrderSumW'(second)) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  assign order_max_se = cfg_sets[ec_smux_len.tag.set_id].max_se;
  assign order_subs   = cfg_sets[ec_smux_len.tag.set_id].active_substreams;

  // Steps of one group
  always_comb begin
    order_init.last = 1'b0;
    order_step.last = 1'b0;
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      order_init.words[sub] = (2'(sub) < order_subs) ?
          OrderWordsW'((OrderFunnelW'(order_max_se) + OrderFunnelW'(MuxWordW - 1)) >> 4) : '0;
      order_left[sub] = (order_open_q ? order_funnel_q[sub] :
                         OrderFunnelW'(order_init.words[sub]) << 4) -
          OrderFunnelW'(ec_smux_len.len[sub]);
      if ((2'(sub) < order_subs) && (order_left[sub] < OrderFunnelW'(order_max_se))) begin
        order_step.words[sub] = OrderWordsW'((OrderFunnelW'(order_max_se) - order_left[sub] +
                                              OrderFunnelW'(MuxWordW - 1)) >> 4);
      end else begin
        order_step.words[sub] = '0;
      end
      order_refill[sub] = order_left[sub] + (OrderFunnelW'(order_step.words[sub]) << 4);
    end
  end

  // A slice's first lengths also queue its initial step, and its last lengths mark the step
  // queued last.
  logic [OrderPtrW-1:0] order_init_ptr;
  logic [  OrderPtrW:0] order_step_ptr;
  logic [  OrderPtrW:0] order_wr_next;

  assign order_init_ptr = order_wr_q[OrderPtrW-1:0];
  assign order_step_ptr = order_open_q ? order_wr_q : order_wr_q + 1'b1;
  assign order_wr_next = order_step_ptr +
      (OrderPtrW + 1)'(!ec_smux_len.tag.slice_last && (order_step.words != '0));

  always_ff @(posedge clk) begin
    if (ec_smux_len_valid) begin
      if (!order_open_q) begin
        order_q[order_init_ptr] <= order_init;
      end
      if (!ec_smux_len.tag.slice_last) begin
        order_q[order_step_ptr[OrderPtrW-1:0]] <= order_step;
      end
      if (ec_smux_len.tag.slice_last) begin
        order_q[order_step_ptr[OrderPtrW-1:0]-1'b1].last <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q     <= '0;
      order_open_q   <= 1'b0;
      order_funnel_q <= '0;
    end else if (ec_smux_len_valid) begin
      order_wr_q     <= order_wr_next;
      order_open_q   <= !ec_smux_len.tag.slice_last;
      order_funnel_q <= order_refill;
    end
  end

  // Words of this plan against the head step and the one behind it
  assign order_head       = order_q[order_rd_q[OrderPtrW-1:0]];
  assign order_next       = order_q[order_rd_q[OrderPtrW-1:0]+1'b1];
  assign order_head_valid = order_wr_q != order_rd_q;
  assign order_next_valid = (order_wr_q - order_rd_q > (OrderPtrW + 1)'(1)) && !order_head.last;
  assign order_head_total = step_total(order_head.words);
  assign order_next_total = step_total(order_next.words);
  assign order_head_left  = order_head_valid ? order_head_total - order_taken_q : '0;
  assign order_room       = order_head_left + (order_next_valid ? order_next_total : '0);
  assign order_taken      = order_taken_q + order_count;

  always_comb begin
    order_count    = '0;
    order_lanes_ok = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_valid[lane]) begin
        order_count = order_count + OrderSumW'(1);
        if (OrderSumW'(lane) >= order_room) begin
          order_lanes_ok = 1'b0;
        end else if (OrderSumW'(lane) < order_head_left) begin
          order_lanes_ok &= lane_sub[lane] ==
              step_sub(order_head.words[0], order_head.words[1], order_taken_q + OrderSumW'(lane));
        end else begin
          order_lanes_ok &= lane_sub[lane] == step_sub(order_next.words[0], order_next.words[1],
                                                       OrderSumW'(lane) - order_head_left);
        end
      end
    end
  end

  assign order_head_done = order_head_valid && (order_taken >= order_head_total);
  assign order_next_done = order_head_done && order_next_valid &&
      (order_taken - order_head_total >= order_next_total);
  assign order_expect_end = (order_head_done && order_head.last &&
                             (order_taken == order_head_total)) ||
      (order_next_done && order_next.last && (order_taken - order_head_total == order_next_total));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_rd_q    <= '0;
      order_taken_q <= '0;
    end else if (plan_go) begin
      if (order_next_done) begin
        order_rd_q    <= order_rd_q + (OrderPtrW + 1)'(2);
        order_taken_q <= '0;
      end else if (order_head_done) begin
        order_rd_q    <= order_rd_q + (OrderPtrW + 1)'(1);
        order_taken_q <= order_taken - order_head_total;
      end else begin
        order_taken_q <= order_taken;
      end
    end
  end

  mux_order_a :
  assert property (@(posedge clk) disable iff (!checking) plan_go |-> order_lanes_ok)
  else $error("mux words out of the request order");

  mux_slice_end_a :
  assert property (@(posedge clk) disable iff (!checking)
      plan_go |-> plan_slice_end == order_expect_end)
  else $error("slice end %0d where the request rule gives %0d", plan_slice_end, order_expect_end);

  order_depth_a :
  assert property (@(posedge clk) disable iff (!checking)
      order_wr_q - order_rd_q < (OrderPtrW + 1)'(OrderDepth - 1))
  else $error("request order reference full");

  // REQUEST ENGINE AGAINST THE ORDER REFERENCE
  // Each group in the length queue is kept here with the reference funnels before it and the
  // reference slot of its step. These are the invariants of the multiplexer's order proof: the
  // queued lengths, the engine, the held step and the step queue are what the reference says.
  localparam int SlotW = $clog2(LenDepth);

  logic [NumSubstreams-1:0][OrderFunnelW-1:0] group_funnel_q[LenDepth];
  logic [      OrderPtrW:0]                   group_ref_q   [LenDepth];
  logic                                       group_first_q [LenDepth];
  logic [       MaxSeW-1:0]                   group_max_se_q[LenDepth];
  logic [              1:0]                   group_subs_q  [LenDepth];
  logic [      LenPtrW-1:0]                   group_wr_q;
  logic [NumSubstreams-1:0][OrderFunnelW-1:0] order_before;

  always_comb begin
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      order_before[sub] = order_open_q ? order_funnel_q[sub] :
          OrderFunnelW'(order_init.words[sub]) << 4;
    end
  end

  always_ff @(posedge clk) begin
    if (ec_smux_len_valid) begin
      group_funnel_q[group_wr_q[SlotW-1:0]] <= order_before;
      group_ref_q[group_wr_q[SlotW-1:0]]    <= order_step_ptr;
      group_first_q[group_wr_q[SlotW-1:0]]  <= !order_open_q;
      group_max_se_q[group_wr_q[SlotW-1:0]] <= order_max_se;
      group_subs_q[group_wr_q[SlotW-1:0]]   <= order_subs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_wr_q <= '0;
    end else if (ec_smux_len_valid) begin
      group_wr_q <= group_wr_q + LenPtrW'(1);
    end
  end

  // Groups from the head of the length queue
  logic [NumSubstreams-1:0][SsLenW-1:0] group_len[LenDepth];
  logic group_last[LenDepth];
  logic [NumSubstreams-1:0][OrderFunnelW-1:0] group_funnel[LenDepth];
  logic [NumSubstreams-1:0][OrderFunnelW-1:0] group_refill[LenDepth];
  order_words_t group_words[LenDepth];
  logic group_busy[LenDepth];
  logic [OrderPtrW:0] group_ref[LenDepth];
  logic group_first[LenDepth];
  logic [MaxSeW-1:0] group_max_se[LenDepth];
  logic [1:0] group_subs[LenDepth];
  logic group_valid[LenDepth];
  logic [OrderPtrW:0] design_ref;  // reference slot of the next queued step

  for (genvar pos = 0; pos < LenDepth; pos++) begin : gen_group
    logic [SlotW-1:0] slot;
    logic [LenEntryW-1:0] entry;

    assign slot = lq_rd_q[SlotW-1:0] + SlotW'(pos);
    assign entry = lq_mem[slot];
    assign group_last[pos] = entry[LenEntryW-2];
    assign group_funnel[pos] = group_funnel_q[slot];
    assign group_ref[pos] = group_ref_q[slot];
    assign group_first[pos] = group_first_q[slot];
    assign group_max_se[pos] = group_max_se_q[slot];
    assign group_subs[pos] = group_subs_q[slot];
    assign group_valid[pos] = LenPtrW'(pos) < lq_count;

    always_comb begin
      for (int sub = 0; sub < NumSubstreams; sub++) begin
        logic [OrderFunnelW-1:0] left;
        group_len[pos][sub] = entry[sub*SsLenW+:SsLenW];
        left = group_funnel[pos][sub] - OrderFunnelW'(group_len[pos][sub]);
        if ((2'(sub) < group_subs[pos]) && (left < OrderFunnelW'(group_max_se[pos]))) begin
          group_words[pos][sub] = OrderWordsW'((OrderFunnelW'(group_max_se[pos]) - left +
                                                OrderFunnelW'(MuxWordW - 1)) >> 4);
        end else begin
          group_words[pos][sub] = '0;
        end
        group_refill[pos][sub] = left + (OrderFunnelW'(group_words[pos][sub]) << 4);
      end
    end

    assign group_busy[pos] = group_words[pos] != '0;
  end

  // From each group on, the next busy or slice-last group is the slice's last one, so the
  // step queued before that group is the slice's last step.
  logic group_to_end[LenDepth+1];

  assign group_to_end[LenDepth] = 1'b0;

  for (genvar pos = 0; pos < LenDepth; pos++) begin : gen_to_end
    assign group_to_end[pos] = group_valid[pos] &&
        (group_last[pos] || (!group_busy[pos] && group_to_end[pos+1]));
  end

  assign design_ref = (lq_count == '0) ? order_wr_q :
      ((step_initial_q || hold_valid_q) ? group_ref[0] - 1'b1 : group_ref[0]);

  order_group_count_a :
  assert property (@(posedge clk) disable iff (!checking) group_wr_q == lq_wr_q)
  else $error("length queue write count differs from the lengths seen");

  for (genvar pos = 0; pos < LenDepth; pos++) begin : gen_group_check
    logic range_ok;
    logic [OrderPtrW-1:0] init_slot;

    always_comb begin
      range_ok = 1'b1;
      for (int sub = 0; sub < NumSubstreams; sub++) begin
        if (2'(sub) < group_subs[pos]) begin
          range_ok &= (group_len[pos][sub] <= SsLenW'(group_max_se[pos])) &&
              (group_funnel[pos][sub] >= OrderFunnelW'(group_max_se[pos])) &&
              (group_funnel[pos][sub] <= OrderFunnelW'(group_max_se[pos]) +
                                         OrderFunnelW'(MuxWordW - 1));
        end else begin
          range_ok &= (group_len[pos][sub] == '0) && (group_funnel[pos][sub] == '0);
        end
      end
    end

    assign init_slot = group_ref[pos][OrderPtrW-1:0] - 1'b1;

    order_group_range_a :
    assert property (@(posedge clk) disable iff (!checking) group_valid[pos] |->
        range_ok && ((group_ref[pos] - order_rd_q) <= (order_wr_q - order_rd_q)) &&
        ((design_ref - order_rd_q) <= (group_ref[pos] - order_rd_q)))
    else $error("queued group %0d out of range or out of reference order", pos);

    if (pos < LenDepth - 1) begin : gen_chain
      order_group_chain_a :
      assert property (@(posedge clk) disable iff (!checking) group_valid[pos+1] |->
          (group_last[pos] ?
           (group_first[pos+1] && (group_ref[pos+1] == group_ref[pos] + 1'b1)) :
           (!group_first[pos+1] && (group_funnel[pos+1] == group_refill[pos]) &&
            (group_ref[pos+1] == group_ref[pos] + (OrderPtrW + 1)'(group_busy[pos])))))
      else $error("queued groups %0d and %0d do not follow the request rule", pos, pos + 1);
    end

    order_group_newest_a :
    assert property (@(posedge clk) disable iff (!checking)
        group_valid[pos] && (LenPtrW'(pos) == lq_count - LenPtrW'(1)) |->
        (order_wr_q == group_ref[pos] + (OrderPtrW + 1)'(!group_last[pos] && group_busy[pos])) &&
        (group_last[pos] || (order_funnel_q == group_refill[pos])))
    else $error("newest queued group differs from the reference");

    order_group_step_a :
    assert property (@(posedge clk) disable iff (!checking)
        group_valid[pos] && !group_last[pos] && group_busy[pos] |->
        (order_q[group_ref[pos][OrderPtrW-1:0]].words == group_words[pos]) &&
        (order_q[group_ref[pos][OrderPtrW-1:0]].last == group_to_end[pos+1]))
    else $error("reference step of queued group %0d differs", pos);

    order_group_init_a :
    assert property (@(posedge clk) disable iff (!checking)
        group_valid[pos] && group_first[pos] && ((pos != 0) || step_initial_q) |->
        (order_q[init_slot].words[0] ==
         OrderWordsW'(group_funnel[pos][0] >> 4)) &&
        (order_q[init_slot].words[1] ==
         OrderWordsW'(group_funnel[pos][1] >> 4)) &&
        (order_q[init_slot].words[2] ==
         OrderWordsW'(group_funnel[pos][2] >> 4)) &&
        (order_q[init_slot].last == group_to_end[pos]))
    else $error("reference initial step ahead of queued group %0d differs", pos);
  end

  // Engine state, funnels and held step
  logic [LenPtrW-1:0] slice_ends;

  always_comb begin
    slice_ends = '0;
    for (int pos = 0; pos < LenDepth; pos++) begin
      slice_ends = slice_ends + LenPtrW'(group_valid[pos] && group_last[pos]);
    end
  end

  order_engine_state_a :
  assert property (@(posedge clk) disable iff (!checking)
      (step_initial_q || (lq_count != '0)) && (!order_open_q || (lq_count != '0)) &&
      (!step_initial_q || (lq_count == '0) || group_first[0]) &&
      (!hold_valid_q || (!step_initial_q && (lq_ends_q != '0))) &&
      (step_initial_q || (lq_ends_q != '0) ||
       (lq_count >= LenPtrW'(set_mux_delay[lq_mem[lq_rd_q[SlotW-1:0]][LenEntryW-1]]))) &&
      (LenPtrW'(lq_ends_q) == slice_ends))
  else $error("request engine state differs from the queued groups");

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_engine_funnel
    order_engine_funnel_a :
    assert property (@(posedge clk) disable iff (!checking)
        !step_initial_q && (2'(sub) < group_subs[0]) |->
        funnel_q[sub] == 4'(group_funnel[0][sub] - OrderFunnelW'(group_max_se[0])))
    else $error("substream %0d: engine funnel differs from the reference", sub);
  end

  order_engine_tail_a :
  assert property (@(posedge clk) disable iff (!checking)
      (lq_ends_q != '0) && !step_initial_q && !hold_valid_q |-> !group_to_end[0])
  else $error("slice tail without a held step or a busy group ahead of its end");

  order_engine_hold_a :
  assert property (@(posedge clk) disable iff (!checking) hold_valid_q |->
      (hold_words_q[0] == 4'(order_q[design_ref[OrderPtrW-1:0]].words[0])) &&
      (hold_words_q[1] == 4'(order_q[design_ref[OrderPtrW-1:0]].words[1])) &&
      (hold_words_q[2] == 4'(order_q[design_ref[OrderPtrW-1:0]].words[2])) &&
      (step_total(
      order_q[design_ref[OrderPtrW-1:0]].words
  ) != '0) && (order_q[design_ref[OrderPtrW-1:0]].last == group_to_end[0]))
  else $error("held step differs from the reference");

  order_mark_pending_a :
  assert property (@(posedge clk) disable iff (!checking)
      ec_smux_len_valid && ec_smux_len.tag.slice_last |-> order_step_ptr != design_ref)
  else $error("slice end marks a step already queued");

  // Step queue: the reference's steps, the head less the words taken
  function automatic logic same_step(input logic [StepEntryW-1:0] queued, input logic last,
                                     input order_words_t words);
    return (queued[StepEntryW-1] == last) && (queued[3:0] == 4'(words[0])) &&
        (queued[7:4] == 4'(words[1])) && (queued[11:8] == 4'(words[2]));
  endfunction

  function automatic order_words_t step_rest(input order_words_t words,
                                             input logic [OrderSumW-1:0] taken);
    order_words_t rest;
    logic [OrderSumW-1:0] skip;
    skip = taken;
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      if (skip >= OrderSumW'(words[sub])) begin
        rest[sub] = '0;
        skip      = skip - OrderSumW'(words[sub]);
      end else begin
        rest[sub] = words[sub] - OrderWordsW'(skip);
        skip      = '0;
      end
    end
    return rest;
  endfunction

  order_step_queue_a :
  assert property (@(posedge clk) disable iff (!checking)
      ((OrderPtrW + 1)'(sq_count) == design_ref - order_rd_q) &&
      ((design_ref - order_rd_q) <= (order_wr_q - order_rd_q)) &&
      ((sq_count != '0) || (order_taken_q == '0)))
  else
    $error(
        "step queue holds %0d steps where the reference has %0d", sq_count, design_ref - order_rd_q
    );

  order_step_head_a :
  assert property (@(posedge clk) disable iff (!checking) sq_count != '0 |->
      (order_taken_q < order_head_total) &&
      same_step(
      sq_head_q, order_head.last, step_rest(order_head.words, order_taken_q)
  ))
  else $error("head step differs from the reference");

  order_step_next_a :
  assert property (@(posedge clk) disable iff (!checking) sq_count > StepPtrW'(1) |-> same_step(
      sq_next_q, order_next.last, order_next.words
  ))
  else $error("second step differs from the reference");

  for (genvar pos = 0; pos < StepDepth; pos++) begin : gen_step_check
    order_step_t expected;

    assign expected = order_q[order_rd_q[OrderPtrW-1:0]+OrderPtrW'(pos)];

    order_step_busy_a :
    assert property (@(posedge clk) disable iff (!checking)
        StepPtrW'(pos) < sq_count |-> step_total(
        expected.words
    ) != '0)
    else $error("queued step %0d has no words", pos);

    // The head and the step behind it are held in registers, checked above.
    if (pos >= 2) begin : gen_array
      logic [  StepPtrW-2:0] addr;
      logic [StepEntryW-1:0] entry;

      assign addr  = sq_rd_q[StepPtrW-2:0] + (StepPtrW - 1)'(pos);
      assign entry = addr[0] ? sq_odd[addr[StepPtrW-2:1]] : sq_even[addr[StepPtrW-2:1]];

      order_step_entry_a :
      assert property (@(posedge clk) disable iff (!checking)
          StepPtrW'(pos) < sq_count |-> same_step(
          entry, expected.last, expected.words
      ))
      else $error("queued step %0d differs from the reference", pos);
    end else begin : gen_head
      logic unused_last;
      assign unused_last = expected.last;
    end
  end

  // The queue pointers are compared as counts, so their wrap bits are not read.
  logic unused_wrap;
  assign unused_wrap = ^{lq_rd_q[LenPtrW-1], sq_rd_q[StepPtrW-1]};

  // Set copies and the state after reset
  // A copy is compared once its set has been stable for two cycles, the time it takes to load.
  logic          checking_q;
  udc_cfg_sets_t cfg_sets_q;
  udc_cfg_sets_t cfg_sets_2q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= checking;
    end
  end

  always_ff @(posedge clk) begin
    cfg_sets_q  <= cfg_sets;
    cfg_sets_2q <= cfg_sets_q;
  end

  for (genvar set = 0; set < 2; set++) begin : gen_set_check
    logic [NumSubstreams-1:0] active;

    always_comb begin
      for (int sub = 0; sub < NumSubstreams; sub++) begin
        active[sub] = 2'(sub) < cfg_sets[set].active_substreams;
      end
    end

    order_set_copy_a :
    assert property (@(posedge clk) disable iff (!checking)
        checking_q && (cfg_sets[set] == cfg_sets_q[set]) && (cfg_sets[set] == cfg_sets_2q[set]) |->
        (set_mux_delay[set] == cfg_sets[set].mux_delay) &&
        (set_max_se[set] == cfg_sets[set].max_se) && (set_active[set] == active) &&
        (set_init_words[set] == 4'((OrderFunnelW'(cfg_sets[set].max_se) +
                                    OrderFunnelW'(MuxWordW - 1)) >> 4)))
    else $error("set %0d: copy differs from the set registers", set);
  end

  order_fresh_state_a :
  assert property (@(posedge clk) disable iff (!checking) !checking_q |->
      (lq_count == '0) && (sq_count == '0) && step_initial_q && !hold_valid_q &&
      (order_wr_q == order_rd_q) && !order_open_q)
  else $error("state after reset differs");

  // COVERAGE
  tail_hold_c :
  cover property (@(posedge clk) disable iff (!checking) step_fire && step_final);

  two_step_cycle_c :
  cover property (@(posedge clk) disable iff (!checking) plan_go && (sq_pop == 2'(2)));

  wait_for_words_c :
  cover property (@(posedge clk) disable iff (!checking) plan_head_valid && !plan_go);

endmodule

bind udc_smux udc_smux_chk u_smux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_sets(cfg_sets),
    .ec_smux_count(ec_smux_count),
    .ec_smux_word_last(ec_smux_word_last),
    .ec_smux_len_valid(ec_smux_len_valid),
    .ec_smux_len(ec_smux_len),
    .smux_rbuf_count(smux_rbuf_count),
    .smux_rbuf_slice_last(smux_rbuf_slice_last),
    .fifo_pop(fifo_pop),
    .fifo_fill(fifo_fill),
    .fifo_avail(fifo_avail),
    .fifo_last_count({
      gen_fifo[2].u_fifo.last_count_q,
      gen_fifo[1].u_fifo.last_count_q,
      gen_fifo[0].u_fifo.last_count_q
    }),
    .fifo_last_pop(fifo_pop_last),
    .fifo_last_valid(fifo_last_valid),
    .fifo_last_offset(fifo_last_offset),
    .lq_count(lq_count),
    .lq_ends_q(lq_ends_q),
    .lq_pop(lq_pop),
    .sq_count(sq_count),
    .sq_one_q(sq_one_q),
    .sq_two_q(sq_two_q),
    .sq_push(sq_push),
    .sq_pop(sq_pop),
    .step_fire(step_fire),
    .step_final(step_final),
    .step_initial_q(step_initial_q),
    .hold_valid_q(hold_valid_q),
    .step_active(step_active),
    .step_max_se(step_max_se),
    .step_len(lq_head.len),
    .plan_head_valid(plan_head_valid),
    .plan_go(plan_go),
    .plan_slice_end(plan_slice_end),
    .lane_valid(lane_valid),
    .lane_sub(lane_sub),
    .done_q(done_q),
    .sub_last_hit(sub_last_hit),
    .lq_wr_q(lq_wr_q),
    .lq_rd_q(lq_rd_q),
    .lq_mem(lq_mem_q),
    .sq_rd_q(sq_rd_q),
    .sq_even(sq_even_q),
    .sq_odd(sq_odd_q),
    .sq_head_q(sq_head_q),
    .sq_next_q(sq_next_q),
    .funnel_q(funnel_q),
    .hold_words_q(hold_words_q),
    .set_mux_delay(set_mux_delay_q),
    .set_max_se(set_max_se_q),
    .set_active(set_active_q),
    .set_init_words(set_init_words_q)
);
