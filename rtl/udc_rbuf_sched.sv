// Drain schedule of the rate buffer: slots, slice records and the due bits of the oldest slice.
module udc_rbuf_sched
  import udc_pkg::*;
#(
    parameter  int RecDepth = 32,
    localparam int RecPtrW  = $clog2(RecDepth) + 1,
    localparam int FillW    = SliceBitsW - 3
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  udc_cfg_sets_t                             cfg_sets,
    input  logic          [           1:0]            cfg_sets_load,
    input  logic                                      pred_rbuf_slot_valid,
    input  udc_gtag_t                                 pred_rbuf_slot_tag,
    input  logic          [   RecPtrW-2:0]            write_rec,
    output logic                                      write_set_id,
    input  logic          [   RecPtrW-2:0]            fetch_rec,
    output logic                                      fetch_set_id,
    output logic          [   RecPtrW-1:0]            rec_tail,
    output logic          [   RecPtrW-1:0]            rec_due,
    output logic          [SliceBitsW-3:0]            due_inc,
    output logic          [           1:0][FillW-1:0] set_slice_bytes
);

  localparam int SlotCountW = 16;  // wraps far beyond any slice's drain
  localparam int RecIndexW = RecPtrW - 1;
  localparam int IdleSlotCycles = 3;
  localparam int IdleCountW = 2;

  // SET FIELDS
  // The fields the schedule reads are copied per set, which takes the
  // configuration registers off every path here. The copy is a cycle late,
  // well inside the settle time before a core reads a newly written set.
  localparam int SetCopyCycles = 1;

  if (SetCopyCycles > CfgSettleCycles) begin : gen_settle_check
    $error("the set copy is not current when a core first reads the set");
  end

  typedef struct packed {
    logic [GroupW-1:0]      groups;
    logic [ChunkW-1:0]      chunk_size;
    logic [RateQW-1:0]      rate_q;
    logic [GroupW-1:0]      rate_r;
    logic [SliceGroupW-1:0] slice_groups;
    logic [DelayW-1:0]      drain_delay;
    logic [FillW-1:0]       slice_bytes;
  } sched_set_t;

  sched_set_t set_d[2];
  sched_set_t set_q[2];

  // A copy loads on its set's load strobe. The store reads the slice size from here.
  for (genvar set = 0; set < 2; set++) begin : gen_set
    always_comb begin
      set_d[set].groups       = cfg_sets[set].groups;
      set_d[set].chunk_size   = cfg_sets[set].chunk_size;
      set_d[set].rate_q       = cfg_sets[set].rate_q;
      set_d[set].rate_r       = cfg_sets[set].rate_r;
      set_d[set].slice_groups = cfg_sets[set].slice_groups;
      set_d[set].drain_delay  = cfg_sets[set].drain_delay;
      set_d[set].slice_bytes  = FillW'(cfg_sets[set].slice_bits >> 3);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_q[set] <= '0;
      end else if (cfg_sets_load[set]) begin
        set_q[set] <= set_d[set];
      end
    end

    assign set_slice_bytes[set] = set_q[set].slice_bytes;
  end

  // SLOT DELAY
  typedef struct packed {
    logic valid;
    logic set_id;
    logic slice_first;
    logic slice_last;
  } slot_t;

  slot_t                     delay_q     [RbufSlotDelay];
  slot_t                     slot_in;
  slot_t                     slot;
  logic  [RbufSlotDelay-1:0] delay_valid;
  logic                      delay_en;

  assign slot_in.valid       = pred_rbuf_slot_valid;
  assign slot_in.set_id      = pred_rbuf_slot_tag.set_id;
  assign slot_in.slice_first = pred_rbuf_slot_tag.slice_first;
  assign slot_in.slice_last  = pred_rbuf_slot_tag.slice_last;

  for (genvar stage = 0; stage < RbufSlotDelay; stage++) begin : gen_delay_valid
    assign delay_valid[stage] = delay_q[stage].valid;
  end

  assign delay_en = pred_rbuf_slot_valid || (delay_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RbufSlotDelay; stage++) begin
        delay_q[stage] <= '0;
      end
    end else if (delay_en) begin
      delay_q[0] <= slot_in;
      for (int stage = 1; stage < RbufSlotDelay; stage++) begin
        delay_q[stage] <= delay_q[stage-1];
      end
    end
  end

  assign slot = delay_q[RbufSlotDelay-1];

  // SLICE RECORDS
  // One record per slice from its first slot until the due side and the
  // fetch side have both passed it.
  logic                   rec_set_q                                          [RecDepth];
  logic [   RecDepth-1:0] rec_finished_q;
  logic [ SlotCountW-1:0] rec_last_slot_q                                    [RecDepth];
  logic [    RecPtrW-1:0] tail_q;
  logic [SliceGroupW-1:0] tail_groups_q;  // slots of the newest slice so far
  logic [  RecIndexW-1:0] tail_index;
  logic [  RecIndexW-1:0] open_index;

  // SLOT COUNT
  // Every group of the column and every idle slot advance the slot count, and
  // a finished slice counts its slots after its last group from it.
  logic [ SlotCountW-1:0] slot_count_q;
  logic [ SlotCountW-1:0] slot_count_next;
  logic [ IdleCountW-1:0] idle_count_q;
  logic                   group_event;
  logic                   idle_event;
  logic                   slot_event;
  logic                   owing;
  logic                   slot_en;

  assign group_event = slot.valid;
  assign idle_event = !group_event && owing && (idle_count_q == IdleCountW'(IdleSlotCycles - 1));
  assign slot_event = group_event || idle_event;
  assign slot_count_next = slot_count_q + SlotCountW'(slot_event);
  assign slot_en = group_event || owing || (idle_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
      idle_count_q <= '0;
    end else if (slot_en) begin
      slot_count_q <= slot_count_next;
      if (group_event || idle_event || !owing) begin
        idle_count_q <= '0;
      end else begin
        idle_count_q <= idle_count_q + IdleCountW'(1);
      end
    end
  end

  assign tail_index = tail_q[RecIndexW-1:0];
  assign open_index = tail_index - RecIndexW'(!slot.slice_first);

  // The set bits are reset, so a lookup of a record that does not exist yet
  // still reads a defined set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rec = 0; rec < RecDepth; rec++) begin
        rec_set_q[rec] <= 1'b0;
      end
    end else if (group_event && slot.slice_first) begin
      rec_set_q[tail_index] <= slot.set_id;
    end
  end

  always_ff @(posedge clk) begin
    if (group_event && slot.slice_last) begin
      rec_last_slot_q[open_index] <= slot_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_finished_q <= '0;
      tail_q         <= '0;
      tail_groups_q  <= '0;
    end else if (group_event) begin
      rec_finished_q[open_index] <= slot.slice_last;
      if (slot.slice_first) begin
        tail_q        <= tail_q + RecPtrW'(1);
        tail_groups_q <= SliceGroupW'(1);
      end else begin
        tail_groups_q <= tail_groups_q + SliceGroupW'(1);
      end
    end
  end

  assign rec_tail     = tail_q;
  assign write_set_id = rec_set_q[write_rec];
  assign fetch_set_id = rec_set_q[fetch_rec];

  // DUE TARGET
  // The number of rate terms R(0) .. R(n) due for a slice from its slot
  // count, for the oldest slice that is not fully due and for the spare's
  // slice, the oldest after it that is not fully due either. The spare's
  // slice takes over in the cycle the oldest one ends.
  function automatic logic [SliceGroupW-1:0] due_target(
      input logic finished, input logic [SlotCountW-1:0] since_last,
      input logic [SliceGroupW-1:0] groups, input logic [DelayW-1:0] drain_delay,
      input logic [SliceGroupW-1:0] open_groups);
    logic [SliceGroupW-1:0] target;
    if (finished) begin
      if (since_last >= SlotCountW'(drain_delay)) begin
        target = groups;
      end else begin
        target = groups - SliceGroupW'(drain_delay) + SliceGroupW'(since_last);
      end
    end else if (open_groups > SliceGroupW'(drain_delay)) begin
      target = open_groups - SliceGroupW'(drain_delay);
    end else begin
      target = '0;
    end
    return target;
  endfunction

  logic [    RecPtrW-1:0] due_q;
  logic [    RecPtrW-1:0] spare_rec_q;  // record the spare follows
  logic [ SlotCountW-1:0] head_last_slot;
  logic [ SlotCountW-1:0] next_last_slot;
  logic                   next_finished;
  logic                   head_exists;
  logic                   next_exists;
  logic                   head_set;
  logic                   next_set;
  logic                   head_finished;
  logic [SliceGroupW-1:0] head_groups;
  logic [     DelayW-1:0] head_drain_delay;
  logic [     GroupW-1:0] head_line_groups;
  logic [ SliceBitsW-1:0] head_line_bits;
  logic [SliceGroupW-1:0] target;
  logic [SliceGroupW-1:0] next_target;
  logic [SliceGroupW-1:0] target_q;
  logic                   head_pop;
  logic                   spare_done;
  logic                   due_en;

  // RECORD COPIES
  // The records of the oldest slice and of the spare's slice are kept in
  // flops, so the due targets do not start behind a 32-way record mux. Each
  // cycle the copies take the records they will name next, with this cycle's
  // record writes applied. The record after the spare's is picked with a
  // one-hot copy of its index.
  typedef struct packed {
    logic                  set_id;
    logic                  finished;
    logic [SlotCountW-1:0] last_slot;  // valid once finished
  } rec_view_t;

  rec_view_t                 head_view_q;
  rec_view_t                 spare_view_q;
  rec_view_t                 head_view_d;
  rec_view_t                 spare_view_d;
  rec_view_t                 after_view;
  rec_view_t                 head_view_now;
  rec_view_t                 spare_view_now;
  rec_view_t                 after_view_now;
  logic      [ RecDepth-1:0] spare_sel_q;  // one-hot copy of spare_rec_q
  logic      [ RecDepth-1:0] after_sel;
  logic      [RecIndexW-1:0] head_index;
  logic      [RecIndexW-1:0] spare_index;
  logic      [RecIndexW-1:0] after_index;
  logic                      set_write;
  logic                      finished_write;
  logic                      last_write;
  logic                      spare_move;
  logic                      view_en;

  assign after_sel = {spare_sel_q[RecDepth-2:0], spare_sel_q[RecDepth-1]};
  assign head_index = due_q[RecIndexW-1:0];
  assign spare_index = spare_rec_q[RecIndexW-1:0];
  assign after_index = spare_index + RecIndexW'(1);
  assign set_write = group_event && slot.slice_first;
  assign finished_write = group_event;
  assign last_write = group_event && slot.slice_last;

  always_comb begin
    after_view = '0;
    for (int rec = 0; rec < RecDepth; rec++) begin
      after_view.set_id = after_view.set_id | (after_sel[rec] & rec_set_q[rec]);
      after_view.finished = after_view.finished | (after_sel[rec] & rec_finished_q[rec]);
      after_view.last_slot = after_view.last_slot |
          (rec_last_slot_q[rec] & {SlotCountW{after_sel[rec]}});
    end
  end

  // record writes of this cycle
  always_comb begin
    head_view_now  = head_view_q;
    spare_view_now = spare_view_q;
    after_view_now = after_view;
    if (set_write && (tail_index == head_index)) begin
      head_view_now.set_id = slot.set_id;
    end
    if (set_write && (tail_index == spare_index)) begin
      spare_view_now.set_id = slot.set_id;
    end
    if (set_write && (tail_index == after_index)) begin
      after_view_now.set_id = slot.set_id;
    end
    if (finished_write && (open_index == head_index)) begin
      head_view_now.finished = slot.slice_last;
    end
    if (finished_write && (open_index == spare_index)) begin
      spare_view_now.finished = slot.slice_last;
    end
    if (finished_write && (open_index == after_index)) begin
      after_view_now.finished = slot.slice_last;
    end
    if (last_write && (open_index == head_index)) begin
      head_view_now.last_slot = slot_count_next;
    end
    if (last_write && (open_index == spare_index)) begin
      spare_view_now.last_slot = slot_count_next;
    end
    if (last_write && (open_index == after_index)) begin
      after_view_now.last_slot = slot_count_next;
    end
  end

  assign spare_move = due_en && (head_pop || spare_done);
  assign head_view_d = (due_en && head_pop) ? spare_view_now : head_view_now;
  assign spare_view_d = spare_move ? after_view_now : spare_view_now;
  assign view_en = group_event || spare_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_view_q  <= '0;
      spare_view_q <= '0;
    end else if (view_en) begin
      head_view_q  <= head_view_d;
      spare_view_q <= spare_view_d;
    end
  end

  assign head_set = head_view_q.set_id;
  assign head_finished = head_view_q.finished;
  assign head_last_slot = head_view_q.last_slot;
  assign next_set = spare_view_q.set_id;
  assign next_finished = spare_view_q.finished;
  assign next_last_slot = spare_view_q.last_slot;

  assign head_exists = due_q != tail_q;
  assign next_exists = head_exists && (spare_rec_q != tail_q);
  assign head_groups = set_q[head_set].slice_groups;
  assign head_drain_delay = set_q[head_set].drain_delay;
  assign head_line_groups = set_q[head_set].groups;
  assign head_line_bits = SliceBitsW'({set_q[head_set].chunk_size, 3'b000});
  assign owing = head_exists && head_finished;

  assign target = !head_exists ? '0 : due_target(
      head_finished, slot_count_q - head_last_slot, head_groups, head_drain_delay, tail_groups_q
  );
  assign next_target = !next_exists ? '0 : due_target(
      next_finished,
      slot_count_q - next_last_slot,
      set_q[next_set].slice_groups,
      set_q[next_set].drain_delay,
      tail_groups_q
  );

  // RATE SEQUENCERS
  // One sequencer serves the oldest slice and the spare one follows the due
  // terms of the next slice while it waits, so the hand-over costs no cycle.
  // Each sequencer restarts at every line start, so a whole line can be added
  // in one step when a slice catches up on slots it got while it waited.
  localparam int Seqs = 2;

  logic                                   seq_sel_q;  // sequencer of the oldest slice
  logic                                   active_ready_q;
  logic                                   spare_ready_q;
  logic                                   active_restart;
  logic                                   spare_restart;
  logic [       Seqs-1:0]                 seq_restart;
  logic [       Seqs-1:0]                 seq_advance;
  logic [       Seqs-1:0]                 seq_cfg_set;
  logic [       Seqs-1:0][    GroupW-1:0] seq_groups;
  logic [       Seqs-1:0][    RateQW-1:0] seq_rates;
  logic [       Seqs-1:0][SliceBitsW-1:0] seq_sums;
  logic [     GroupW-1:0]                 seq_group;
  logic [ SliceBitsW-1:0]                 seq_sum;
  logic [     RateQW-1:0]                 seq_rate;

  // DUE BITS
  // The term count at the end of the current line and a last-line flag are
  // kept in flops, so each step is decided by two compares.
  logic [SliceGroupW-1:0]                 done_terms_q;
  logic [SliceGroupW-1:0]                 line_end_q;
  logic                                   last_line_q;
  logic [      FillW-1:0]                 line_base_q;  // bytes before the current line
  logic [      FillW-1:0]                 next_base;
  logic [ SliceBitsW-1:0]                 due_bits_q;
  logic [        FillW:0]                 due_inc_q;
  logic [        FillW:0]                 due_inc_next;
  logic [     ChunkW-1:0]                 head_inc;
  logic [      FillW-1:0]                 lead_inc;
  logic [     RateQW+2:0]                 byte_carry;
  logic                                   head_init;
  logic                                   step_ok;
  logic                                   step_line;
  logic                                   step_one;
  logic                                   lead_ok;

  // SPARE DUE TERMS
  logic [SliceGroupW-1:0]                 spare_terms_q;  // due terms of the next slice so far
  logic [SliceGroupW-1:0]                 spare_line_end_q;
  logic                                   spare_last_line_q;
  logic [      FillW-1:0]                 spare_line_base_q;
  logic [ SliceBitsW-1:0]                 spare_bits_q;
  logic [SliceGroupW-1:0]                 next_line_groups;
  logic [SliceGroupW-1:0]                 spare_next_end;
  logic [      FillW-1:0]                 spare_next_base;
  logic                                   spare_line_last;
  logic                                   spare_step;
  logic                                   spare_wrap;
  logic                                   after_exists;
  logic [        FillW:0]                 done_bytes_q;  // slices the spare finished

  assign seq_group = seq_groups[seq_sel_q];
  assign seq_sum = seq_sums[seq_sel_q];
  assign seq_rate = seq_rates[seq_sel_q];
  assign head_init = head_exists && !active_ready_q;
  assign step_ok = active_ready_q && head_exists && (done_terms_q < target_q);
  assign step_line = step_ok && (target_q >= line_end_q);
  assign step_one = step_ok && !step_line;
  assign head_pop = step_line && last_line_q;
  assign next_base = line_base_q + FillW'(set_q[head_set].chunk_size);
  assign byte_carry = (RateQW + 3)'(due_bits_q[2:0]) + (RateQW + 3)'(seq_rate);

  // SPARE STEP
  // While the oldest slice drains, the spare sequencer takes each term of the
  // next slice in the cycle it falls due and sums its bits, so a set change to
  // a smaller Drb costs no cycle at the hand-over. When the last term of its
  // slice falls due, the spare counts the whole slice as due and moves to the
  // following slice in the same cycle, so a slice that waits behind several
  // fully due ones is followed from its first due term as well.
  assign next_line_groups = SliceGroupW'(set_q[next_set].groups);
  assign spare_next_end = spare_line_end_q + next_line_groups;
  assign spare_next_base = spare_line_base_q + FillW'(set_q[next_set].chunk_size);
  assign spare_line_last = (spare_terms_q + SliceGroupW'(1)) == spare_line_end_q;
  assign spare_step = spare_ready_q && !head_pop && (spare_terms_q < next_target) &&
      !(spare_last_line_q && spare_line_last);
  assign spare_wrap = spare_step && spare_line_last;
  assign spare_done = spare_ready_q && !head_pop && (spare_terms_q < next_target) &&
      spare_last_line_q && spare_line_last;
  assign after_exists = (spare_rec_q + RecPtrW'(1)) != tail_q;

  // LEAD STEP
  // In the cycle the oldest slice ends, the slices the spare finished become
  // due and the spare's slice takes every term the spare has summed, so bytes
  // that are already due follow the last ones of the oldest slice without a
  // gap.
  assign lead_ok = head_pop && spare_ready_q;
  assign lead_inc = head_pop ? FillW'(done_bytes_q) + (lead_ok ? FillW'(spare_bits_q >> 3) : '0) :
      '0;

  assign active_restart = head_init || step_line;
  assign spare_restart = (next_exists && !spare_ready_q) || spare_wrap ||
      (spare_done && after_exists);

  for (genvar seq = 0; seq < Seqs; seq++) begin : gen_seq
    assign seq_restart[seq] = (seq_sel_q == 1'(seq)) ? active_restart : spare_restart;
    assign seq_advance[seq] = (seq_sel_q == 1'(seq)) ? step_one : spare_step;
    assign seq_cfg_set[seq] = (seq_sel_q == 1'(seq)) ? head_set : next_set;

    udc_rate_seq u_rate_seq (
        .clk     (clk),
        .rst_n   (rst_n),
        .restart (seq_restart[seq]),
        .advance (seq_advance[seq]),
        .rate_q  (set_q[seq_cfg_set[seq]].rate_q),
        .rate_r  (set_q[seq_cfg_set[seq]].rate_r),
        .groups  (set_q[seq_cfg_set[seq]].groups),
        .group   (seq_groups[seq]),
        .rate    (seq_rates[seq]),
        .rate_sum(seq_sums[seq])
    );
  end

  // bytes newly due: a group adds its rate, a line step fills up to the next line start
  always_comb begin
    if (step_line) begin
      head_inc = ChunkW'(next_base - FillW'(due_bits_q >> 3));
    end else if (step_one) begin
      head_inc = ChunkW'(byte_carry >> 3);
    end else begin
      head_inc = '0;
    end
  end

  assign due_inc_next = (FillW + 1)'(head_inc) + (FillW + 1)'(lead_inc);

  assign due_en = head_exists || (due_inc_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q          <= '0;
      spare_rec_q    <= RecPtrW'(1);
      spare_sel_q    <= RecDepth'(2);
      done_bytes_q   <= '0;
      seq_sel_q      <= 1'b0;
      active_ready_q <= 1'b0;
      spare_ready_q  <= 1'b0;
      target_q       <= '0;
      done_terms_q   <= '0;
      line_end_q     <= '0;
      last_line_q    <= 1'b0;
      line_base_q    <= '0;
      due_bits_q     <= '0;
      due_inc_q      <= '0;
    end else if (due_en) begin
      due_inc_q <= due_inc_next;
      if (head_pop) begin
        due_q <= spare_rec_q;
        spare_rec_q <= spare_rec_q + RecPtrW'(1);
        spare_sel_q <= after_sel;
        done_bytes_q <= '0;
        seq_sel_q <= !seq_sel_q;
        active_ready_q <= spare_ready_q || spare_restart;
        spare_ready_q <= 1'b0;
        target_q <= next_target;
        if (lead_ok) begin
          done_terms_q <= spare_terms_q;
          line_end_q   <= spare_line_end_q;
          last_line_q  <= spare_last_line_q;
          line_base_q  <= spare_line_base_q;
          due_bits_q   <= spare_bits_q;
        end else begin
          done_terms_q <= '0;
          line_end_q   <= next_line_groups;
          last_line_q  <= next_line_groups == set_q[next_set].slice_groups;
          line_base_q  <= '0;
          due_bits_q   <= '0;
        end
      end else begin
        active_ready_q <= head_exists;
        target_q       <= target;
        if (spare_done) begin
          spare_rec_q   <= spare_rec_q + RecPtrW'(1);
          spare_sel_q   <= after_sel;
          done_bytes_q  <= done_bytes_q + (FillW + 1)'(set_q[next_set].slice_bytes);
          spare_ready_q <= after_exists;
        end else begin
          spare_ready_q <= next_exists;
        end
        if (head_init) begin
          line_end_q  <= SliceGroupW'(head_line_groups);
          last_line_q <= SliceGroupW'(head_line_groups) == head_groups;
        end
        if (step_line) begin
          done_terms_q <= line_end_q;
          line_end_q   <= line_end_q + SliceGroupW'(head_line_groups);
          last_line_q  <= (line_end_q + SliceGroupW'(head_line_groups)) == head_groups;
          line_base_q  <= next_base;
          due_bits_q   <= {next_base, 3'b000};
        end else if (step_one) begin
          done_terms_q <= done_terms_q + SliceGroupW'(1);
          due_bits_q   <= due_bits_q + SliceBitsW'(seq_rate);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_terms_q     <= '0;
      spare_line_end_q  <= '0;
      spare_last_line_q <= 1'b0;
      spare_line_base_q <= '0;
      spare_bits_q      <= '0;
    end else if (spare_restart || spare_step) begin
      if (!spare_ready_q || spare_done) begin
        spare_terms_q     <= '0;
        spare_line_end_q  <= next_line_groups;
        spare_last_line_q <= next_line_groups == set_q[next_set].slice_groups;
        spare_line_base_q <= '0;
        spare_bits_q      <= '0;
      end else if (spare_wrap) begin
        spare_terms_q     <= spare_line_end_q;
        spare_line_end_q  <= spare_next_end;
        spare_last_line_q <= spare_next_end == set_q[next_set].slice_groups;
        spare_line_base_q <= spare_next_base;
        spare_bits_q      <= {spare_next_base, 3'b000};
      end else begin
        spare_terms_q <= spare_terms_q + SliceGroupW'(1);
        spare_bits_q  <= spare_bits_q + SliceBitsW'(seq_rates[!seq_sel_q]);
      end
    end
  end

  assign rec_due = due_q;
  assign due_inc = due_inc_q;

  // UNUSED
  // The line sums and the line bits are read by the bound checker only.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_sets, pred_rbuf_slot_tag, seq_group, seq_sum, head_line_bits};

endmodule
