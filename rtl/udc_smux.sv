// Substream multiplexer: a decoder request model orders the balance FIFO words into one stream.
module udc_smux
  import udc_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  udc_cfg_sets_t                                                 cfg_sets,
    input  logic          [              1:0]                             cfg_sets_load,
    input  logic          [NumSubstreams-1:0][         2:0]               ec_smux_count,
    input  logic          [NumSubstreams-1:0][         3:0][MuxWordW-1:0] ec_smux_words,
    input  logic          [NumSubstreams-1:0]                             ec_smux_word_last,
    input  logic                                                          ec_smux_len_valid,
    input  udc_glen_t                                                     ec_smux_len,
    output logic          [              2:0]                             smux_rbuf_count,
    output logic          [              3:0][MuxWordW-1:0]               smux_rbuf_words,
    output logic                                                          smux_rbuf_slice_last
);

  // SIZES
  localparam int Lanes = 4;
  localparam int LaneW = $clog2(Lanes);
  localparam int FifoWords = 512;  // one 128 x 64 RAM, see the sizing note below
  localparam int FifoPtrW = $clog2(FifoWords) + 1;
  localparam int WindowWords = 16;
  localparam int WindowW = $clog2(WindowWords + 1);
  localparam int WindowSlotW = $clog2(WindowWords);
  localparam int LenDepth = 32;
  localparam int LenPtrW = $clog2(LenDepth) + 1;
  localparam int StepDepth = 32;
  localparam int StepPtrW = $clog2(StepDepth) + 1;
  localparam int WordCountW = 4;  // words of one substream in one step, up to 8
  localparam int FunnelW = 4;  // funnel bits above maxSe, 0 to 15
  localparam int SpanW = SsLenW + 1;
  localparam int SubW = 2;
  localparam int Runs = 2 * NumSubstreams;  // substream runs of two steps
  localparam int RunIndexW = 3;
  localparam int RunEndTop = Lanes + 1;

  // Before its words are requested a substream holds about (M + 1) x maxSe
  // bits of its slice, 165 words with maxSe = 98 and M = 26. The next slice
  // writes behind a finished slice only while that slice's last requests
  // drain at four words a cycle, so one RAM of 512 words holds both. The
  // length queue holds at most M + 2 groups, and the step queue about M / 2
  // steps at a slice end.

  typedef struct packed {
    logic                                 set_id;
    logic                                 slice_last;
    logic [NumSubstreams-1:0][SsLenW-1:0] len;
  } len_entry_t;

  typedef struct packed {
    logic                                     last;   // holds the last word of its slice
    logic [NumSubstreams-1:0][WordCountW-1:0] words;  // words per substream, 0, 1, 2 in order
  } step_t;

  // BALANCE FIFOS
  logic [NumSubstreams-1:0][     LaneW:0]               fifo_pop;
  logic [NumSubstreams-1:0]                             fifo_pop_last;
  logic [NumSubstreams-1:0][FifoPtrW-1:0]               fifo_fill;
  logic [NumSubstreams-1:0][ WindowW-1:0]               fifo_avail;
  logic [NumSubstreams-1:0]                             fifo_last_valid;
  logic [NumSubstreams-1:0][FifoPtrW-1:0]               fifo_last_offset;
  logic [NumSubstreams-1:0][   Lanes-1:0][MuxWordW-1:0] fifo_popped;

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_fifo
    udc_smux_fifo #(
        .Words      (FifoWords),
        .WindowWords(WindowWords)
    ) u_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_count  (ec_smux_count[sub]),
        .push_words  (ec_smux_words[sub]),
        .push_last   (ec_smux_word_last[sub]),
        .pop_count   (fifo_pop[sub]),
        .pop_last    (fifo_pop_last[sub]),
        .fill        (fifo_fill[sub]),
        .avail       (fifo_avail[sub]),
        .last_valid  (fifo_last_valid[sub]),
        .last_offset (fifo_last_offset[sub]),
        .popped_words(fifo_popped[sub])
    );
  end

  // LENGTH QUEUE
  len_entry_t               lq_mem_q                                [LenDepth];
  logic       [LenPtrW-1:0] lq_wr_q;
  logic       [LenPtrW-1:0] lq_rd_q;
  logic       [LenPtrW-1:0] lq_count;
  logic       [        1:0] lq_ends_q;  // slice-last entries queued
  len_entry_t               lq_push_entry;
  len_entry_t               lq_head;
  logic                     lq_pop;
  logic                     lq_en;

  assign lq_push_entry.set_id     = ec_smux_len.tag.set_id;
  assign lq_push_entry.slice_last = ec_smux_len.tag.slice_last;
  assign lq_push_entry.len        = ec_smux_len.len;

  always_ff @(posedge clk) begin
    if (ec_smux_len_valid) begin
      lq_mem_q[lq_wr_q[LenPtrW-2:0]] <= lq_push_entry;
    end
  end

  assign lq_en = ec_smux_len_valid || lq_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_wr_q   <= '0;
      lq_rd_q   <= '0;
      lq_ends_q <= '0;
    end else if (lq_en) begin
      lq_wr_q <= lq_wr_q + LenPtrW'(ec_smux_len_valid);
      lq_rd_q <= lq_rd_q + LenPtrW'(lq_pop);
      lq_ends_q <= lq_ends_q + 2'(ec_smux_len_valid && ec_smux_len.tag.slice_last)
                   - 2'(lq_pop && lq_head.slice_last);
    end
  end

  assign lq_count = lq_wr_q - lq_rd_q;
  assign lq_head  = lq_mem_q[lq_rd_q[LenPtrW-2:0]];

  // REQUEST ENGINE
  // The funnel of an active substream is tracked as its fill above maxSe,
  // which the request rule keeps in 0 to 15 after every step.
  logic  [    MuxDelayW-1:0]                 step_mux_delay;
  logic  [       MaxSeW-1:0]                 step_max_se;
  logic                                      step_initial_q;
  logic  [NumSubstreams-1:0][   FunnelW-1:0] funnel_q;
  logic                                      hold_valid_q;
  logic  [NumSubstreams-1:0][WordCountW-1:0] hold_words_q;

  logic  [      LenPtrW-1:0]                 step_need;
  logic                                      step_tail;
  logic                                      step_ready;
  logic                                      step_fire;
  logic                                      step_final;
  logic                                      step_busy;
  logic  [   WordCountW-1:0]                 init_words;
  logic  [      FunnelW-1:0]                 init_funnel;
  logic  [NumSubstreams-1:0]                 step_active;
  logic  [NumSubstreams-1:0][WordCountW-1:0] step_words;
  logic  [NumSubstreams-1:0][   FunnelW-1:0] step_funnel;
  logic                                      sq_push;
  step_t                                     sq_push_entry;
  logic                                      sq_space;
  logic                                      engine_en;

  // The set fields and what the first step derives from them are kept per
  // set, which takes the configuration registers off the step path. The copy
  // loads on the set's load strobe, well before a core reads the new set.
  logic  [    MuxDelayW-1:0]                 set_mux_delay_q [2];
  logic  [       MaxSeW-1:0]                 set_max_se_q    [2];
  logic  [NumSubstreams-1:0]                 set_active_q    [2];
  logic  [   WordCountW-1:0]                 set_init_words_q[2];

  for (genvar set = 0; set < 2; set++) begin : gen_set
    logic [NumSubstreams-1:0] active;
    logic [   WordCountW-1:0] words;

    always_comb begin
      for (int sub = 0; sub < NumSubstreams; sub++) begin
        active[sub] = 2'(sub) < cfg_sets[set].active_substreams;
      end
    end

    assign words = WordCountW'((SpanW'(cfg_sets[set].max_se) + SpanW'(MuxWordW - 1)) >> 4);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_mux_delay_q[set]  <= '0;
        set_max_se_q[set]     <= '0;
        set_active_q[set]     <= '0;
        set_init_words_q[set] <= '0;
      end else if (cfg_sets_load[set]) begin
        set_mux_delay_q[set]  <= cfg_sets[set].mux_delay;
        set_max_se_q[set]     <= cfg_sets[set].max_se;
        set_active_q[set]     <= active;
        set_init_words_q[set] <= words;
      end
    end
  end

  assign step_mux_delay = set_mux_delay_q[lq_head.set_id];
  assign step_max_se    = set_max_se_q[lq_head.set_id];
  assign step_active    = set_active_q[lq_head.set_id];
  assign init_words     = set_init_words_q[lq_head.set_id];
  assign step_need      = LenPtrW'(step_mux_delay) + LenPtrW'(!step_initial_q);
  assign step_tail      = lq_ends_q != '0;
  assign step_ready     = (lq_count != '0) && (step_tail || (lq_count >= step_need));
  assign step_fire      = step_ready && sq_space;
  assign step_final     = !step_initial_q && lq_head.slice_last;

  assign init_funnel    = FunnelW'(0) - step_max_se[FunnelW-1:0];

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_step
    logic [SpanW-1:0] span;
    logic             short_funnel;

    assign short_funnel = lq_head.len[sub] > SsLenW'(funnel_q[sub]);
    assign span = SpanW'(lq_head.len[sub]) - SpanW'(funnel_q[sub]) + SpanW'(MuxWordW - 1);

    always_comb begin
      if (!step_active[sub] || step_final) begin
        step_words[sub] = '0;
      end else if (step_initial_q) begin
        step_words[sub] = init_words;
      end else if (short_funnel) begin
        step_words[sub] = WordCountW'(span >> 4);
      end else begin
        step_words[sub] = '0;
      end
    end

    assign step_funnel[sub] = step_initial_q ? init_funnel :
        funnel_q[sub] - lq_head.len[sub][FunnelW-1:0];
  end

  assign step_busy = step_words != '0;

  // Once a slice's last lengths are queued, each busy step waits in the hold
  // register until the next busy step or the final step shows whether it
  // carries the slice's last word.
  assign sq_push = step_fire && (step_final || (step_busy && (!step_tail || hold_valid_q)));
  assign sq_push_entry.last = step_final;
  assign sq_push_entry.words = step_tail ? hold_words_q : step_words;
  assign lq_pop = step_fire && !step_initial_q;
  assign engine_en = step_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_initial_q <= 1'b1;
      funnel_q       <= '0;
      hold_valid_q   <= 1'b0;
      hold_words_q   <= '0;
    end else if (engine_en) begin
      step_initial_q <= step_final;
      if (!step_final) begin
        funnel_q <= step_funnel;
      end
      if (step_final) begin
        hold_valid_q <= 1'b0;
      end else if (step_tail && step_busy) begin
        hold_valid_q <= 1'b1;
        hold_words_q <= step_words;
      end
    end
  end

  // STEP QUEUE
  // Even and odd entries sit in two banks, so the two entries read past the
  // head need one 16-way select each.
  step_t                sq_even_q     [StepDepth/2];
  step_t                sq_odd_q      [StepDepth/2];
  logic  [StepPtrW-1:0] sq_wr_q;
  logic  [StepPtrW-1:0] sq_rd_q;
  logic  [StepPtrW-2:0] sq_rd_next;
  logic  [StepPtrW-1:0] sq_count;
  logic  [         1:0] sq_pop;
  logic                 sq_write_back;
  logic  [StepPtrW-2:0] sq_back_addr;
  step_t                sq_back_entry;
  logic                 sq_en;

  always_ff @(posedge clk) begin
    if (sq_push && !sq_wr_q[0]) begin
      sq_even_q[sq_wr_q[StepPtrW-2:1]] <= sq_push_entry;
    end
    if (sq_push && sq_wr_q[0]) begin
      sq_odd_q[sq_wr_q[StepPtrW-2:1]] <= sq_push_entry;
    end
  end

  assign sq_en = sq_push || (sq_pop != '0) || sq_write_back;

  // STEP QUEUE OCCUPANCY
  // The plan takes its head and next valid flags from flops, because the
  // pointer difference and its compares would otherwise lead the whole plan.
  // Each flag is formed for every pop count, and the late pop only selects.
  logic       sq_one_q;  // one step or more queued
  logic       sq_two_q;  // two steps or more queued
  logic       sq_one_d;
  logic       sq_two_d;
  logic [4:1] sq_reach;  // steps after the push reach the index

  assign sq_count = sq_wr_q - sq_rd_q;

  always_comb begin
    for (int index = 1; index <= 4; index++) begin
      sq_reach[index] = (sq_count >= StepPtrW'(index)) ||
          (sq_push && (sq_count >= StepPtrW'(index - 1)));
    end

    case (sq_pop)
      2'd1: begin
        sq_one_d = sq_reach[2];
        sq_two_d = sq_reach[3];
      end
      2'd2: begin
        sq_one_d = sq_reach[3];
        sq_two_d = sq_reach[4];
      end
      default: begin
        sq_one_d = sq_reach[1];
        sq_two_d = sq_reach[2];
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_wr_q  <= '0;
      sq_rd_q  <= '0;
      sq_one_q <= 1'b0;
      sq_two_q <= 1'b0;
    end else if (sq_en) begin
      sq_wr_q  <= sq_wr_q + StepPtrW'(sq_push);
      sq_rd_q  <= sq_rd_q + StepPtrW'(sq_pop);
      sq_one_q <= sq_one_d;
      sq_two_q <= sq_two_d;
    end
  end

  assign sq_rd_next = sq_rd_q[StepPtrW-2:0] + (StepPtrW - 1)'(1);
  assign sq_space   = sq_count != StepPtrW'(StepDepth);

  // HEAD REGISTERS
  // The two oldest steps are kept in flops as well, so the plan does not
  // start behind the read mux of the queue. Each cycle they take the entries
  // the pointer will name next, after this cycle's write-back and push. A
  // write-back goes to these registers only, because the array is read two
  // and three entries past the head and never sees the stale copy.
  step_t                sq_head_q;
  step_t                sq_next_q;
  step_t                sq_head_d;
  step_t                sq_next_d;
  step_t                sq_third;
  step_t                sq_fourth;
  logic  [StepPtrW-2:0] sq_rd_third;
  logic  [StepPtrW-2:0] sq_rd_fourth;
  logic  [StepPtrW-2:0] sq_push_addr;
  logic  [StepPtrW-3:0] sq_even_index;
  step_t                sq_even_entry;
  step_t                sq_odd_entry;
  step_t                sq_head_kept;
  step_t                sq_next_kept;

  assign sq_rd_third = sq_rd_q[StepPtrW-2:0] + (StepPtrW - 1)'(2);
  assign sq_rd_fourth = sq_rd_q[StepPtrW-2:0] + (StepPtrW - 1)'(3);
  assign sq_push_addr = sq_wr_q[StepPtrW-2:0];
  assign sq_even_index = sq_rd_third[StepPtrW-2:1] + (StepPtrW - 2)'(sq_rd_third[0]);
  assign sq_even_entry = sq_even_q[sq_even_index];
  assign sq_odd_entry = sq_odd_q[sq_rd_third[StepPtrW-2:1]];
  assign sq_third     = (sq_push && (sq_push_addr == sq_rd_third)) ? sq_push_entry :
                        sq_rd_third[0] ? sq_odd_entry : sq_even_entry;
  assign sq_fourth    = (sq_push && (sq_push_addr == sq_rd_fourth)) ? sq_push_entry :
                        sq_rd_third[0] ? sq_even_entry : sq_odd_entry;

  always_comb begin
    sq_head_kept = sq_head_q;
    sq_next_kept = sq_next_q;
    if (sq_push && (sq_push_addr == sq_rd_q[StepPtrW-2:0])) begin
      sq_head_kept = sq_push_entry;
    end
    if (sq_push && (sq_push_addr == sq_rd_next)) begin
      sq_next_kept = sq_push_entry;
    end
    if (sq_write_back && (sq_back_addr == sq_rd_q[StepPtrW-2:0])) begin
      sq_head_kept = sq_back_entry;
    end
    if (sq_write_back && (sq_back_addr == sq_rd_next)) begin
      sq_next_kept = sq_back_entry;
    end

    case (sq_pop)
      2'd1: begin
        sq_head_d = sq_next_kept;
        sq_next_d = sq_third;
      end
      2'd2: begin
        sq_head_d = sq_third;
        sq_next_d = sq_fourth;
      end
      default: begin
        sq_head_d = sq_head_kept;
        sq_next_d = sq_next_kept;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (sq_en) begin
      sq_head_q <= sq_head_d;
      sq_next_q <= sq_next_d;
    end
  end

  // OUTPUT PLAN
  // Each cycle takes the next four requested words from the head step and,
  // once the head step ends, from the step behind it, but never across the
  // end of a slice.
  step_t                                     plan_head;
  step_t                                     plan_next;
  logic                                      plan_head_valid;
  logic                                      plan_next_valid;
  logic  [         Runs-1:0][WordCountW-1:0] run_words;
  logic  [         Runs-1:0][ RunEndTop-1:0] run_size;  // bit k: more than k words
  logic  [         Runs-1:0][ RunEndTop-1:0] run_past;  // bit k: run ends past lane k
  logic  [         Runs-1:0][       LaneW:0] run_edge;
  logic  [         Runs-1:0][WordCountW-1:0] run_left;
  logic  [        Lanes-1:0]                 lane_valid;
  logic  [        Lanes-1:0][      SubW-1:0] lane_sub;
  logic  [        Lanes-1:0][     LaneW-1:0] lane_rank;
  logic  [        Lanes-1:0]                 lane_zero;
  logic  [NumSubstreams-1:0][     Lanes-1:0] sub_lanes;
  logic  [NumSubstreams-1:0][     Lanes-1:0] sub_need_over;  // bit k: more than k lanes
  logic  [NumSubstreams-1:0][       LaneW:0] sub_need;
  logic  [NumSubstreams-1:0]                 sub_ok;
  logic  [NumSubstreams-1:0]                 sub_last_hit;
  logic  [NumSubstreams-1:0]                 done_q;
  logic                                      plan_go;
  logic                                      plan_head_done;
  logic                                      plan_next_done;
  logic                                      plan_slice_end;
  logic  [          LaneW:0]                 plan_count;

  assign plan_head = sq_head_q;
  assign plan_next = sq_next_q;
  assign plan_head_valid = sq_one_q;
  assign plan_next_valid = sq_two_q && !plan_head.last;

  // Run sizes and ends are thermometer codes saturated at one above the lane
  // count, which is all the plan needs. A sum is then an and-or merge, and a
  // compare against a lane is one bit, which keeps the adders and compares
  // of binary run ends off the path to the pops.
  function automatic logic [RunEndTop-1:0] run_merge(input logic [RunEndTop-1:0] a,
                                                     input logic [RunEndTop-1:0] b);
    logic [RunEndTop-1:0] sum;

    for (int k = 0; k < RunEndTop; k++) begin
      sum[k] = a[k] || b[k];
      for (int i = 0; i < k; i++) begin
        sum[k] = sum[k] || (a[i] && b[k-1-i]);
      end
    end
    return sum;
  endfunction

  function automatic logic [LaneW:0] lane_count(input logic [Lanes-1:0] over);
    logic [LaneW:0] count;

    count = '0;
    for (int k = 0; k < Lanes; k++) begin
      count = count + (LaneW + 1)'(over[k]);
    end
    return count;
  endfunction

  always_comb begin
    logic [RunEndTop-1:0] head_pair;
    logic [RunEndTop-1:0] next_pair;
    logic [RunEndTop-1:0] next_total;
    logic [RunIndexW-1:0] run;

    for (int j = 0; j < Runs; j++) begin
      if (j < NumSubstreams) begin
        run_words[j] = plan_head_valid ? plan_head.words[j] : '0;
      end else begin
        run_words[j] = plan_next_valid ? plan_next.words[j-NumSubstreams] : '0;
      end
      for (int k = 0; k < RunEndTop; k++) begin
        run_size[j][k] = run_words[j] > WordCountW'(k);
      end
    end

    head_pair   = run_merge(run_size[0], run_size[1]);
    next_pair   = run_merge(run_size[3], run_size[4]);
    next_total  = run_merge(next_pair, run_size[5]);
    run_past[0] = run_size[0];
    run_past[1] = head_pair;
    run_past[2] = run_merge(head_pair, run_size[2]);
    run_past[3] = run_merge(run_past[2], run_size[3]);
    run_past[4] = run_merge(run_past[2], next_pair);
    run_past[5] = run_merge(run_past[2], next_total);

    // Lane edges and words left
    for (int j = 0; j < Runs; j++) begin
      logic [WordCountW:0] reach;

      run_edge[j] = lane_count(run_past[j][Lanes-1:0]);
      reach = (WordCountW + 1)'(run_words[j]) + ((j == 0) ? '0 : (WordCountW + 1)'(run_edge[j-1]));
      run_left[j] = (reach > (WordCountW + 1)'(Lanes)) ?
          WordCountW'(reach - (WordCountW + 1)'(Lanes)) : '0;
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = run_past[Runs-1][lane];
      run = RunIndexW'(Runs - 1);
      for (int j = Runs - 1; j >= 0; j--) begin
        if (run_past[j][lane]) begin
          run = RunIndexW'(j);
        end
      end
      lane_sub[lane] = (run >= RunIndexW'(NumSubstreams)) ?
          SubW'(run - RunIndexW'(NumSubstreams)) : SubW'(run);
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      lane_rank[lane] = '0;
      for (int prior = 0; prior < lane; prior++) begin
        if (lane_sub[prior] == lane_sub[lane]) begin
          lane_rank[lane] = lane_rank[lane] + LaneW'(1);
        end
      end
    end

    // A substream takes the lanes of its head run and of its next run.
    for (int sub = 0; sub < NumSubstreams; sub++) begin
      logic [Lanes-1:0] head_lanes;
      logic [Lanes-1:0] next_lanes;

      head_lanes = run_past[sub][Lanes-1:0] & ~((sub == 0) ? '0 : run_past[sub-1][Lanes-1:0]);
      next_lanes = run_past[sub+NumSubstreams][Lanes-1:0] &
          ~run_past[sub+NumSubstreams-1][Lanes-1:0];
      sub_lanes[sub] = head_lanes | next_lanes;

      sub_need_over[sub] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (sub_lanes[sub][lane]) begin
          sub_need_over[sub] = {sub_need_over[sub][Lanes-2:0], 1'b1};
        end
      end
      sub_need[sub] = lane_count(sub_need_over[sub]);
    end
  end

  // WORD AVAILABILITY
  // A substream whose slice-last word is already at its FIFO head can always
  // serve: words after it in the same slice are zero. Otherwise the plan
  // waits until enough words are at the head. Only a slice-last word inside
  // the window can matter, so its offset is compared in window bits. The
  // need is a thermometer code and is compared bit by bit with the available
  // count and the slice-last slot, which come early from flops.
  logic [NumSubstreams-1:0]                  last_near;
  logic [NumSubstreams-1:0][WindowSlotW-1:0] last_slot;
  logic [NumSubstreams-1:0][      Lanes-1:0] avail_over;  // bit k: more than k words
  logic [NumSubstreams-1:0]                  last_in_need;

  for (genvar sub = 0; sub < NumSubstreams; sub++) begin : gen_avail
    assign last_near[sub] = fifo_last_valid[sub] &&
        (fifo_last_offset[sub][FifoPtrW-1:WindowSlotW] == '0);
    assign last_slot[sub] = fifo_last_offset[sub][WindowSlotW-1:0];

    for (genvar k = 0; k < Lanes; k++) begin : gen_over
      assign avail_over[sub][k] = fifo_avail[sub] > WindowW'(k);
    end

    assign last_in_need[sub] = (last_slot[sub] < WindowSlotW'(Lanes)) &&
        sub_need_over[sub][last_slot[sub][LaneW-1:0]];
    assign sub_ok[sub] = done_q[sub] || ((sub_need_over[sub] & ~avail_over[sub]) == '0) ||
        (last_near[sub] && (WindowW'(last_slot[sub]) < fifo_avail[sub]));
    assign sub_last_hit[sub] = !done_q[sub] && last_near[sub] && last_in_need[sub];
    assign fifo_pop_last[sub] = plan_go && sub_last_hit[sub];

    always_comb begin
      if (!plan_go || done_q[sub]) begin
        fifo_pop[sub] = '0;
      end else if (sub_last_hit[sub]) begin
        fifo_pop[sub] = (LaneW + 1)'(last_slot[sub]) + (LaneW + 1)'(1);
      end else begin
        fifo_pop[sub] = sub_need[sub];
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_zero
    assign lane_zero[lane] = done_q[lane_sub[lane]] || (last_near[lane_sub[lane]] &&
        (WindowSlotW'(lane_rank[lane]) > last_slot[lane_sub[lane]]));
  end

  assign plan_go = plan_head_valid && (sub_ok == '1);
  assign plan_head_done = !run_past[NumSubstreams-1][Lanes];
  assign plan_next_done = plan_next_valid && !run_past[Runs-1][Lanes];
  assign plan_slice_end = plan_go && ((plan_head_done && plan_head.last) ||
                                       (plan_next_done && plan_next.last));
  assign plan_count = run_edge[Runs-1];

  // STEP QUEUE UPDATE
  always_comb begin
    sq_pop              = '0;
    sq_write_back       = 1'b0;
    sq_back_addr        = sq_rd_q[StepPtrW-2:0];
    sq_back_entry.last  = plan_head.last;
    sq_back_entry.words = run_left[NumSubstreams-1:0];
    if (plan_go) begin
      if (!plan_head_done) begin
        sq_write_back = 1'b1;
      end else if (plan_next_valid && !plan_next_done) begin
        sq_pop              = 2'd1;
        sq_write_back       = 1'b1;
        sq_back_addr        = sq_rd_next;
        sq_back_entry.last  = plan_next.last;
        sq_back_entry.words = run_left[Runs-1:NumSubstreams];
      end else begin
        sq_pop = plan_next_done ? 2'd2 : 2'd1;
      end
    end
  end

  // SLICE-LAST TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (plan_go) begin
      done_q <= plan_slice_end ? '0 : (done_q | sub_last_hit);
    end
  end

  // LANE SELECT STAGE
  // The plan is registered, and the lanes are picked in the next cycle from
  // the words each FIFO popped for it.
  logic [  LaneW:0]               sel_count_q;
  logic                           sel_last_q;
  logic [Lanes-1:0][    SubW-1:0] sel_sub_q;
  logic [Lanes-1:0][   LaneW-1:0] sel_rank_q;
  logic [Lanes-1:0]               sel_zero_q;
  logic                           sel_en;
  logic [Lanes-1:0][MuxWordW-1:0] sel_words;

  assign sel_en = plan_go || (sel_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_count_q <= '0;
      sel_last_q  <= 1'b0;
      sel_sub_q   <= '0;
      sel_rank_q  <= '0;
      sel_zero_q  <= '0;
    end else if (sel_en) begin
      sel_count_q <= plan_go ? plan_count : '0;
      sel_last_q  <= plan_slice_end;
      sel_sub_q   <= lane_sub;
      sel_rank_q  <= lane_rank;
      sel_zero_q  <= lane_zero;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_select
    assign sel_words[lane] = sel_zero_q[lane] ? '0 : fifo_popped[sel_sub_q[lane]][sel_rank_q[lane]];
  end

  // OUTPUT REGISTER
  logic [  LaneW:0]               out_count_q;
  logic                           out_last_q;
  logic [Lanes-1:0][MuxWordW-1:0] out_words_q;
  logic                           out_en;

  assign out_en = (sel_count_q != '0) || (out_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_last_q  <= 1'b0;
      out_words_q <= '0;
    end else if (out_en) begin
      out_count_q <= sel_count_q;
      out_last_q  <= sel_last_q;
      out_words_q <= sel_words;
    end
  end

  assign smux_rbuf_count      = out_count_q;
  assign smux_rbuf_slice_last = out_last_q;
  assign smux_rbuf_words      = out_words_q;

  // UNUSED
  // The FIFO fill is read by the bound checker only.
  logic unused_signals;
  assign unused_signals = ^{cfg_sets, ec_smux_len.tag, fifo_fill};

endmodule
