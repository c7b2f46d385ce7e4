module udc_smux_order_formal
  import udc_pkg::*;
  import udc_formal_cfg_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 len_go,    // lengths of a group this cycle
    input logic [NumSubstreams-1:0][SsLenW-1:0] len_pick,
    input logic                                 last_pick  // the group ends its slice
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LenSlots = 32;
  localparam int unsigned SlotW = $clog2(LenSlots);
  localparam int unsigned LenPtrW = SlotW + 1;
  localparam int unsigned StepSlots = 32;
  localparam int unsigned StepPtrW = $clog2(StepSlots) + 1;
  localparam int unsigned LenHeld = 16;  // groups the proof lets the length queue hold
  localparam int unsigned StepHeld = 16;  // steps the proof lets the step queue hold
  localparam int unsigned RefDepth = 128;
  localparam int unsigned RefPtrW = $clog2(RefDepth);
  localparam int unsigned WordsW = 2;  // words of one substream in one step, up to 3
  localparam int unsigned StepWordsW = 4;
  localparam int unsigned FunnelW = 7;
  localparam int unsigned MinUnitLen = 5;
  localparam int unsigned MinSliceGroups = 32;
  localparam int unsigned CountW = $clog2(MinSliceGroups);
  localparam int unsigned InitWords = (MaxSe + MuxWordW - 1) / MuxWordW;
  localparam int unsigned InitFunnel = InitWords * MuxWordW;
  localparam int unsigned TopFunnel = MaxSe + MuxWordW - 1;

  typedef logic [NumSubstreams-1:0][FunnelW-1:0] funnel_t;
  typedef logic [NumSubstreams-1:0][WordsW-1:0] words_t;

  typedef struct packed {
    logic   last;
    words_t words;
  } step_t;

  // Lengths and slice flag as the design queues them
  typedef struct packed {
    logic                                 set_id;
    logic                                 slice_last;
    logic [NumSubstreams-1:0][SsLenW-1:0] len;
  } len_entry_t;

  // Design step queue entry
  typedef struct packed {
    logic                                     last;
    logic [NumSubstreams-1:0][StepWordsW-1:0] words;
  } queue_step_t;

  // REQUEST RULE
  // One group of the rule: the words the decoder takes after it and the funnels that follow.
  function automatic words_t rule_words(input funnel_t funnel,
                                        input logic [NumSubstreams-1:0][SsLenW-1:0] len);
    words_t words;
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      logic [FunnelW-1:0] left;
      left = funnel[sub] - FunnelW'(len[sub]);
      words[sub] = (left < FunnelW'(MaxSe)) ?
          WordsW'((FunnelW'(MaxSe) - left + FunnelW'(MuxWordW - 1)) >> 4) : '0;
    end
    return words;
  endfunction

  function automatic funnel_t rule_refill(input funnel_t funnel,
                                          input logic [NumSubstreams-1:0][SsLenW-1:0] len);
    funnel_t refill;
    words_t  words;
    words = rule_words(funnel, len);
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      refill[sub] = funnel[sub] - FunnelW'(len[sub]) + FunnelW'(words[sub]) * FunnelW'(MuxWordW);
    end
    return refill;
  endfunction

  function automatic logic [StepWordsW-1:0] step_total(input words_t words);
    return StepWordsW'(words[0]) + StepWordsW'(words[1]) + StepWordsW'(words[2]);
  endfunction

  // Words of a step left after the first taken ones, substreams 0, 1 and 2 in order
  function automatic words_t step_rest(input words_t words, input logic [StepWordsW-1:0] taken);
    words_t rest;
    logic [StepWordsW-1:0] skip;
    skip = taken;
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      if (skip >= StepWordsW'(words[sub])) begin
        rest[sub] = '0;
        skip      = skip - StepWordsW'(words[sub]);
      end else begin
        rest[sub] = words[sub] - WordsW'(skip);
        skip      = '0;
      end
    end
    return rest;
  endfunction

  function automatic logic same_step(input queue_step_t queued, input logic last,
                                     input words_t words);
    logic same;
    same = (queued.last == last);
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      same &= (queued.words[sub] == StepWordsW'(words[sub]));
    end
    return same;
  endfunction

  function automatic logic [1:0] step_sub(input words_t words, input logic [StepWordsW-1:0] index);
    if (index < StepWordsW'(words[0])) begin
      return 2'd0;
    end else if (index < StepWordsW'(words[0]) + StepWordsW'(words[1])) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  // CODER SIDE
  // Lengths come at most once a cycle, with no words, because the balance FIFOs are cut from
  // the proof. A slice has at least 32 groups, which every slice of the set (48 groups) has.
  logic                   len_valid;
  logic                   len_last;
  logic      [CountW-1:0] slice_count_q;  // groups of the open slice, saturating
  udc_glen_t              len;

  assign len_last  = last_pick && (slice_count_q == CountW'(MinSliceGroups - 1));
  assign len_valid = len_go && started_q;

  always_comb begin
    len                = '0;
    len.tag.slice_last = len_last;
    len.len            = len_pick;
  end

  always_comb begin
    if (len_valid) begin
      for (int sub = 0; sub < NumSubstreams; sub++) begin
        assume (len_pick[sub] >= SsLenW'(MinUnitLen));
        assume (len_pick[sub] <= SsLenW'(MaxSe));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_count_q <= '0;
    end else if (len_valid) begin
      if (len_last) begin
        slice_count_q <= '0;
      end else if (slice_count_q != CountW'(MinSliceGroups - 1)) begin
        slice_count_q <= slice_count_q + CountW'(1);
      end
    end
  end

  // DESIGN
  logic [2:0] smux_rbuf_count;
  logic [3:0][MuxWordW-1:0] smux_rbuf_words;
  logic smux_rbuf_slice_last;

  udc_smux u_smux (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sets({formal_cfg(), formal_cfg()}),
      .cfg_sets_load(2'b11),  // constant sets, copies load every cycle
      .ec_smux_count('0),
      .ec_smux_words('0),
      .ec_smux_word_last('0),
      .ec_smux_len_valid(len_valid),
      .ec_smux_len(len),
      .smux_rbuf_count(smux_rbuf_count),
      .smux_rbuf_words(smux_rbuf_words),
      .smux_rbuf_slice_last(smux_rbuf_slice_last)
  );

  // DESIGN STATE UNDER PROOF
  logic        [      LenPtrW-1:0]                 lq_rd;
  logic        [      LenPtrW-1:0]                 lq_wr;
  logic        [      LenPtrW-1:0]                 lq_count;
  logic        [              1:0]                 lq_ends;
  logic        [     StepPtrW-1:0]                 sq_rd;
  logic        [     StepPtrW-1:0]                 sq_count;
  logic                                            step_initial;
  logic                                            hold_valid;
  logic        [NumSubstreams-1:0][StepWordsW-1:0] hold_words;
  logic        [NumSubstreams-1:0][           3:0] engine_funnel;
  queue_step_t                                     sq_head;
  queue_step_t                                     sq_next;
  logic                                            plan_go;
  logic                                            plan_slice_end;
  logic        [        Lanes-1:0]                 lane_valid;
  logic        [        Lanes-1:0][           1:0] lane_sub;

  assign lq_rd          = u_smux.lq_rd_q;
  assign lq_wr          = u_smux.lq_wr_q;
  assign lq_count       = u_smux.lq_count;
  assign lq_ends        = u_smux.lq_ends_q;
  assign sq_rd          = u_smux.sq_rd_q;
  assign sq_count       = u_smux.sq_count;
  assign step_initial   = u_smux.step_initial_q;
  assign hold_valid     = u_smux.hold_valid_q;
  assign hold_words     = u_smux.hold_words_q;
  assign engine_funnel  = u_smux.funnel_q;
  assign sq_head        = u_smux.sq_head_q;
  assign sq_next        = u_smux.sq_next_q;
  assign plan_go        = u_smux.plan_go;
  assign plan_slice_end = u_smux.plan_slice_end;
  assign lane_valid     = u_smux.lane_valid;
  assign lane_sub       = u_smux.lane_sub;

  // Each queue holds at most half its entries.
  always_comb begin
    if (started_q) begin
      assume (lq_count <= LenPtrW'(LenHeld));
      assume (sq_count <= StepPtrW'(StepHeld));
    end
  end

  // REFERENCE
  // Steps of the rule in order, queued when a group's lengths arrive. A slice's first lengths
  // also queue its initial step, and its last lengths mark the step queued last.
  step_t               ref_q        [RefDepth];
  logic    [RefPtrW:0] ref_wr_q;
  logic    [RefPtrW:0] ref_rd_q;
  logic                ref_open_q;
  funnel_t             ref_funnel_q;
  funnel_t             ref_funnel;
  words_t              ref_words;
  step_t               ref_init;
  logic    [RefPtrW:0] ref_step_ptr;
  logic                ref_busy;

  assign ref_funnel     = ref_open_q ? ref_funnel_q : {NumSubstreams{FunnelW'(InitFunnel)}};
  assign ref_words      = rule_words(ref_funnel, len_pick);
  assign ref_busy       = ref_words != '0;
  assign ref_init.last  = 1'b0;
  assign ref_init.words = {NumSubstreams{WordsW'(InitWords)}};
  assign ref_step_ptr   = ref_open_q ? ref_wr_q : ref_wr_q + 1'b1;

  always_ff @(posedge clk) begin
    if (len_valid) begin
      if (!ref_open_q) begin
        ref_q[ref_wr_q[RefPtrW-1:0]] <= ref_init;
      end
      if (!len_last) begin
        ref_q[ref_step_ptr[RefPtrW-1:0]] <= {1'b0, ref_words};
      end else begin
        ref_q[ref_step_ptr[RefPtrW-1:0]-1'b1].last <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_q     <= '0;
      ref_open_q   <= 1'b0;
      ref_funnel_q <= '0;
    end else if (len_valid) begin
      ref_wr_q     <= ref_step_ptr + (RefPtrW + 1)'(!len_last && ref_busy);
      ref_open_q   <= !len_last;
      ref_funnel_q <= rule_refill(ref_funnel, len_pick);
    end
  end

  // Per group of the length queue, in the design's slot: the funnels before it, the reference
  // slot of its step and whether it starts its slice.
  funnel_t               group_funnel_q[LenSlots];
  logic    [  RefPtrW:0] group_ref_q   [LenSlots];
  logic                  group_first_q [LenSlots];
  logic    [LenPtrW-1:0] group_wr_q;

  always_ff @(posedge clk) begin
    if (len_valid) begin
      group_funnel_q[group_wr_q[SlotW-1:0]] <= ref_funnel;
      group_ref_q[group_wr_q[SlotW-1:0]]    <= ref_step_ptr;
      group_first_q[group_wr_q[SlotW-1:0]]  <= !ref_open_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_wr_q <= '0;
    end else if (len_valid) begin
      group_wr_q <= group_wr_q + LenPtrW'(1);
    end
  end

  // PLAN AGAINST THE REFERENCE
  // Each planned cycle takes the rest of the head step and runs on into the next one.
  logic  [StepWordsW-1:0] ref_taken_q;
  step_t                  ref_head;
  step_t                  ref_next;
  logic                   ref_head_valid;
  logic                   ref_next_valid;
  logic  [StepWordsW-1:0] ref_head_total;
  logic  [StepWordsW-1:0] ref_next_total;
  logic  [StepWordsW-1:0] ref_head_left;
  logic  [  StepWordsW:0] ref_room;
  logic  [  StepWordsW:0] plan_count;
  logic  [  StepWordsW:0] ref_taken;
  logic                   ref_head_done;
  logic                   ref_next_done;
  logic                   expect_end;
  logic  [     Lanes-1:0] lane_ok;

  assign ref_head = ref_q[ref_rd_q[RefPtrW-1:0]];
  assign ref_next = ref_q[ref_rd_q[RefPtrW-1:0]+1'b1];
  assign ref_head_valid = ref_wr_q != ref_rd_q;
  assign ref_next_valid = (ref_wr_q - ref_rd_q > (RefPtrW + 1)'(1)) && !ref_head.last;
  assign ref_head_total = step_total(ref_head.words);
  assign ref_next_total = step_total(ref_next.words);
  assign ref_head_left = ref_head_valid ? ref_head_total - ref_taken_q : '0;
  assign ref_room = (StepWordsW + 1)'(ref_head_left) +
      (ref_next_valid ? (StepWordsW + 1)'(ref_next_total) : '0);

  always_comb begin
    plan_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      plan_count = plan_count + (StepWordsW + 1)'(lane_valid[lane]);
      if (StepWordsW'(lane) < ref_head_left) begin
        lane_ok[lane] = (lane_sub[lane] ==
                         step_sub(ref_head.words, ref_taken_q + StepWordsW'(lane)));
      end else begin
        lane_ok[lane] = ((StepWordsW + 1)'(lane) < ref_room) &&
            (lane_sub[lane] == step_sub(ref_next.words, StepWordsW'(lane) - ref_head_left));
      end
    end
  end

  assign ref_taken = (StepWordsW + 1)'(ref_taken_q) + plan_count;
  assign ref_head_done = ref_head_valid && (ref_taken >= (StepWordsW + 1)'(ref_head_total));
  assign ref_next_done = ref_head_done && ref_next_valid &&
      (ref_taken - (StepWordsW + 1)'(ref_head_total) >= (StepWordsW + 1)'(ref_next_total));
  assign expect_end = (ref_head_done && ref_head.last &&
                       (ref_taken == (StepWordsW + 1)'(ref_head_total))) ||
      (ref_next_done && ref_next.last &&
       (ref_taken - (StepWordsW + 1)'(ref_head_total) == (StepWordsW + 1)'(ref_next_total)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rd_q    <= '0;
      ref_taken_q <= '0;
    end else if (plan_go) begin
      if (ref_next_done) begin
        ref_rd_q    <= ref_rd_q + (RefPtrW + 1)'(2);
        ref_taken_q <= '0;
      end else if (ref_head_done) begin
        ref_rd_q    <= ref_rd_q + (RefPtrW + 1)'(1);
        ref_taken_q <= StepWordsW'(ref_taken - (StepWordsW + 1)'(ref_head_total));
      end else begin
        ref_taken_q <= StepWordsW'(ref_taken);
      end
    end
  end

  // PROPERTIES
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_check
    plan_order_p :
    assert property (@(posedge clk) !rst_n || !plan_go || !lane_valid[lane] || lane_ok[lane]);
  end

  plan_slice_end_p :
  assert property (@(posedge clk) !rst_n || !plan_go || (plan_slice_end == expect_end));

  reference_depth_p :
  assert property (@(posedge clk) !rst_n || (ref_wr_q - ref_rd_q) < (RefPtrW + 1)'(RefDepth - 2));

  // INVARIANTS
  // The groups in the length queue, from its head, against what the rule made of them.
  logic [  RefPtrW:0] design_ref;  // reference slot of the design's next queued step
  logic [LenPtrW-1:0] last_pos;  // the slice-last group in the length queue

  assign last_pos = lq_count - LenPtrW'(1) - LenPtrW'(slice_count_q);

  len_entry_t             group_entry [LenHeld];
  funnel_t                group_funnel[LenHeld];
  logic       [RefPtrW:0] group_ref   [LenHeld];
  logic                   group_first [LenHeld];
  logic                   group_valid [LenHeld];
  words_t                 group_words [LenHeld];
  logic                   group_busy  [LenHeld];

  for (genvar pos = 0; pos < LenHeld; pos++) begin : gen_group
    logic [SlotW-1:0] slot;

    assign slot              = lq_rd[SlotW-1:0] + SlotW'(pos);
    assign group_entry[pos]  = u_smux.lq_mem_q[slot];
    assign group_funnel[pos] = group_funnel_q[slot];
    assign group_ref[pos]    = group_ref_q[slot];
    assign group_first[pos]  = group_first_q[slot];
    assign group_valid[pos]  = LenPtrW'(pos) < lq_count;
    assign group_words[pos]  = rule_words(group_funnel[pos], group_entry[pos].len);
    assign group_busy[pos]   = group_words[pos] != '0;
  end

  // From each group on, the next busy or slice-last group is the slice's last one, so the
  // step queued before that group is the slice's last step.
  logic group_to_end[LenHeld+1];

  assign group_to_end[LenHeld] = 1'b0;

  for (genvar pos = 0; pos < LenHeld; pos++) begin : gen_to_end
    assign group_to_end[pos] = group_valid[pos] &&
        (group_entry[pos].slice_last || (!group_busy[pos] && group_to_end[pos+1]));
  end

  assign design_ref = (lq_count == '0) ? ref_wr_q :
      ((step_initial || hold_valid) ? group_ref[0] - 1'b1 : group_ref[0]);

  // The last lengths of a slice mark a step the design has not queued yet.
  mark_pending_p :
  assert property (@(posedge clk) !rst_n || !len_valid || !len_last || (ref_wr_q != design_ref));

  group_count_p :
  assert property (@(posedge clk) !rst_n || (group_wr_q == lq_wr));

  slice_ends_p :
  assert property (@(posedge clk) !rst_n || ((lq_ends <= 2'd1) &&
      ((lq_ends == 2'd1) == (LenPtrW'(slice_count_q) < lq_count)) &&
      (ref_open_q == (slice_count_q != '0))));

  for (genvar pos = 0; pos < LenHeld; pos++) begin : gen_group_check
    group_range_p :
    assert property (@(posedge clk) !rst_n || !group_valid[pos] ||
        ((group_entry[pos].len[0] >= SsLenW'(MinUnitLen)) &&
         (group_entry[pos].len[1] >= SsLenW'(MinUnitLen)) &&
         (group_entry[pos].len[2] >= SsLenW'(MinUnitLen)) &&
         (group_entry[pos].len[0] <= SsLenW'(MaxSe)) &&
         (group_entry[pos].len[1] <= SsLenW'(MaxSe)) &&
         (group_entry[pos].len[2] <= SsLenW'(MaxSe)) &&
         (group_funnel[pos][0] >= FunnelW'(MaxSe)) && (group_funnel[pos][0] <= FunnelW'(TopFunnel)) &&
         (group_funnel[pos][1] >= FunnelW'(MaxSe)) && (group_funnel[pos][1] <= FunnelW'(TopFunnel)) &&
         (group_funnel[pos][2] >= FunnelW'(MaxSe)) && (group_funnel[pos][2] <= FunnelW'(TopFunnel)) &&
         (!group_first[pos] || (group_funnel[pos] == {NumSubstreams{FunnelW'(InitFunnel)}})) &&
         (group_entry[pos].slice_last == ((lq_ends == 2'd1) && (LenPtrW'(pos) == last_pos))) &&
         ((group_ref[pos] - ref_rd_q) <= (ref_wr_q - ref_rd_q)) &&
         ((design_ref - ref_rd_q) <= (group_ref[pos] - ref_rd_q))));

    if (pos < LenHeld - 1) begin : gen_chain
      group_chain_p :
      assert property (@(posedge clk) !rst_n || !group_valid[pos+1] ||
          (group_entry[pos].slice_last ?
           (group_first[pos+1] && (group_ref[pos+1] == group_ref[pos] + 1'b1)) :
           (!group_first[pos+1] &&
            (group_funnel[pos+1] == rule_refill(
          group_funnel[pos], group_entry[pos].len
      )) && (group_ref[pos+1] == group_ref[pos] + (RefPtrW + 1)'(group_busy[pos])))));
    end

    // The newest group leaves the reference where the next lengths start.
    group_newest_p :
    assert property (@(posedge clk) !rst_n || !group_valid[pos] ||
        (LenPtrW'(pos) != lq_count - LenPtrW'(1)) ||
        ((ref_wr_q == group_ref[pos] +
          (RefPtrW + 1)'(!group_entry[pos].slice_last && group_busy[pos])) &&
         (group_entry[pos].slice_last ||
          (ref_funnel_q == rule_refill(
        group_funnel[pos], group_entry[pos].len
    )))));

    // The step of a group, and the initial step ahead of a slice's first group, wait in the
    // reference. Either is marked last when its slice's last group follows with no busy group
    // between.
    step_t step_slot;
    step_t init_slot;

    assign step_slot = ref_q[group_ref[pos][RefPtrW-1:0]];
    assign init_slot = ref_q[group_ref[pos][RefPtrW-1:0]-1'b1];

    group_step_p :
    assert property (@(posedge clk) !rst_n || !group_valid[pos] ||
        group_entry[pos].slice_last || !group_busy[pos] ||
        ((step_slot.words == group_words[pos]) && (step_slot.last == group_to_end[pos+1])));

    group_init_p :
    assert property (@(posedge clk) !rst_n || !group_valid[pos] || !group_first[pos] ||
        ((pos == 0) && !step_initial) ||
        ((init_slot.words == ref_init.words) && (init_slot.last == group_to_end[pos])));
  end

  // Request engine
  step_t hold_slot;

  assign hold_slot = ref_q[design_ref[RefPtrW-1:0]];

  engine_state_p :
  assert property (@(posedge clk) !rst_n ||
      ((step_initial || (lq_count != '0)) && (!ref_open_q || (lq_count != '0)) &&
       (!step_initial || (lq_count == '0) || group_first[0]) &&
       (!hold_valid || (!step_initial && (lq_ends != 2'd0))) &&
       (step_initial || (lq_ends != 2'd0) || (lq_count >= LenPtrW'(MuxDelay)))));

  engine_funnel_p :
  assert property (@(posedge clk) !rst_n || step_initial ||
      ((engine_funnel[0] == 4'(group_funnel[0][0] - FunnelW'(MaxSe))) &&
       (engine_funnel[1] == 4'(group_funnel[0][1] - FunnelW'(MaxSe))) &&
       (engine_funnel[2] == 4'(group_funnel[0][2] - FunnelW'(MaxSe)))));

  // Until the tail holds a step, a busy group is still queued ahead of the slice's last one.
  engine_tail_p :
  assert property (@(posedge clk) !rst_n || (lq_ends == 2'd0) || step_initial || hold_valid ||
      !group_to_end[0]);

  engine_hold_p :
  assert property (@(posedge clk) !rst_n || !hold_valid ||
      ((hold_words[0] == StepWordsW'(hold_slot.words[0])) &&
       (hold_words[1] == StepWordsW'(hold_slot.words[1])) &&
       (hold_words[2] == StepWordsW'(hold_slot.words[2])) &&
       (step_total(
      hold_slot.words
  ) != '0) && (hold_slot.last == group_to_end[0])));

  // Step queue: the design's steps are the reference's, the head less the words taken.
  step_queue_p :
  assert property (@(posedge clk) !rst_n ||
      ((RefPtrW + 1)'(sq_count) == design_ref - ref_rd_q) &&
      ((design_ref - ref_rd_q) <= (ref_wr_q - ref_rd_q)) &&
      ((sq_count != '0) || (ref_taken_q == '0)));

  step_flags_p :
  assert property (@(posedge clk) !rst_n ||
      ((u_smux.sq_one_q == (sq_count != '0)) && (u_smux.sq_two_q == (sq_count > StepPtrW'(1)))));

  step_head_p :
  assert property (@(posedge clk) !rst_n || (sq_count == '0) ||
      ((ref_taken_q < ref_head_total) &&
       same_step(
      sq_head, ref_head.last, step_rest(ref_head.words, ref_taken_q)
  )));

  step_next_p :
  assert property (@(posedge clk) !rst_n || (sq_count < StepPtrW'(2)) || same_step(
      sq_next, ref_next.last, ref_next.words
  ));

  for (genvar pos = 0; pos < StepHeld; pos++) begin : gen_step_check
    logic        [StepPtrW-2:0] addr;
    queue_step_t                entry;
    step_t                      expected;

    assign addr = sq_rd[StepPtrW-2:0] + (StepPtrW - 1)'(pos);
    assign entry    = addr[0] ? u_smux.sq_odd_q[addr[StepPtrW-2:1]] :
                                u_smux.sq_even_q[addr[StepPtrW-2:1]];
    assign expected = ref_q[ref_rd_q[RefPtrW-1:0]+RefPtrW'(pos)];

    step_busy_p :
    assert property (@(posedge clk) !rst_n || (StepPtrW'(pos) >= sq_count) || (step_total(
        expected.words
    ) != '0));

    if (pos >= 2) begin : gen_array
      step_entry_p :
      assert property (@(posedge clk) !rst_n || (StepPtrW'(pos) >= sq_count) || same_step(
          entry, expected.last, expected.words
      ));
    end
  end

  // Set copies, loaded in the first cycle after reset
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  fresh_state_p :
  assert property (@(posedge clk) !rst_n || loaded_q ||
      ((lq_count == '0) && (sq_count == '0) && step_initial && !hold_valid && !ref_open_q &&
       (ref_wr_q == ref_rd_q) && (ref_taken_q == '0)));

  set_copy_p :
  assert property (@(posedge clk) !rst_n || !loaded_q ||
      ((u_smux.set_mux_delay_q[0] == MuxDelayW'(MuxDelay)) &&
       (u_smux.set_mux_delay_q[1] == MuxDelayW'(MuxDelay)) &&
       (u_smux.set_max_se_q[0] == MaxSeW'(MaxSe)) && (u_smux.set_max_se_q[1] == MaxSeW'(MaxSe)) &&
       (u_smux.set_active_q[0] == '1) && (u_smux.set_active_q[1] == '1) &&
       (u_smux.set_init_words_q[0] == 4'(InitWords)) &&
       (u_smux.set_init_words_q[1] == 4'(InitWords))));

  // COVERAGE
  regular_step_c :
  cover property (@(posedge clk) rst_n && u_smux.step_fire && !step_initial && (lq_ends == '0));

endmodule
