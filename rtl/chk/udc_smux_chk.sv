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
    localparam int Lanes = 4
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
    input logic          [      LenPtrW-1:0]               lq_count,
    input logic          [              1:0]               lq_ends_q,
    input logic                                            lq_pop,
    input logic          [     StepPtrW-1:0]               sq_count,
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
    input logic          [NumSubstreams-1:0]               sub_last_hit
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
    .fifo_last_pop({
      gen_fifo[2].u_fifo.last_pop, gen_fifo[1].u_fifo.last_pop, gen_fifo[0].u_fifo.last_pop
    }),
    .lq_count(lq_count),
    .lq_ends_q(lq_ends_q),
    .lq_pop(lq_pop),
    .sq_count(sq_count),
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
    .sub_last_hit(sub_last_hit)
);
