// Rate buffer of a slice core: stores the mux words and drains them on the slot schedule.
module udc_rbuf
  import udc_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  udc_cfg_sets_t                              cfg_sets,
    input  logic          [         2:0]               smux_rbuf_count,
    input  logic          [         3:0][MuxWordW-1:0] smux_rbuf_words,
    input  logic                                       smux_rbuf_slice_last,
    input  logic                                       pred_rbuf_slot_valid,
    input  udc_gtag_t                                  pred_rbuf_slot_tag,
    output logic          [OutDataW-1:0]               rbuf_pkt_data,
    output logic          [         3:0]               rbuf_pkt_count,
    input  logic          [         3:0]               pkt_rbuf_take,
    output logic                                       rbuf_ife_stop,
    output logic                                       rbuf_stat_underflow
);

  localparam int RecDepth = 32;  // slices from first slot until drained
  localparam int RecPtrW = $clog2(RecDepth) + 1;
  localparam int RecStopMargin = 2;  // slices that can still start after a stop
  localparam int WindowBytes = 40;
  localparam int WindowCountW = $clog2(WindowBytes + 1);
  localparam int BytePtrW = $clog2(RbufBits / 8) + 1;
  localparam int FillW = SliceBitsW - 3;
  localparam int DueW = SliceBitsW;  // due bytes not yet taken
  localparam int PendW = SliceBitsW + 1;  // stream bytes written and not yet due, signed
  localparam int SpaceW = SliceBitsW + 4;  // signed bit balance of the stop rule
  localparam int BeatBits = 8 * OutBytes;

  // SCHEDULE
  logic [RecPtrW-1:0] rec_tail;
  logic [RecPtrW-1:0] rec_due;
  logic [RecPtrW-1:0] rec_write;
  logic [RecPtrW-1:0] rec_fetch;
  logic               write_set_id;
  logic               fetch_set_id;
  logic [   ChunkW:0] due_inc;

  udc_rbuf_sched #(
      .RecDepth(RecDepth)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .pred_rbuf_slot_valid(pred_rbuf_slot_valid),
      .pred_rbuf_slot_tag  (pred_rbuf_slot_tag),
      .write_rec           (rec_write[RecPtrW-2:0]),
      .write_set_id        (write_set_id),
      .fetch_rec           (rec_fetch[RecPtrW-2:0]),
      .fetch_set_id        (fetch_set_id),
      .rec_tail            (rec_tail),
      .rec_due             (rec_due),
      .due_inc             (due_inc)
  );

  // STORAGE
  logic [WindowCountW-1:0] window_count;
  logic [       FillW-1:0] write_inc;
  logic [    BytePtrW-1:0] stored_bytes;

  udc_rbuf_store #(
      .RecDepth   (RecDepth),
      .WindowBytes(WindowBytes)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .smux_rbuf_count     (smux_rbuf_count),
      .smux_rbuf_words     (smux_rbuf_words),
      .smux_rbuf_slice_last(smux_rbuf_slice_last),
      .rec_tail            (rec_tail),
      .write_set_id        (write_set_id),
      .rec_write           (rec_write),
      .rec_fetch           (rec_fetch),
      .pkt_rbuf_take       (pkt_rbuf_take),
      .rbuf_pkt_data       (rbuf_pkt_data),
      .window_count        (window_count),
      .write_inc           (write_inc),
      .stored_bytes        (stored_bytes)
  );

  // DUE BYTES
  // due_avail counts bytes that are due and not yet taken; pending counts
  // stream bytes that are written and not yet due, fill included.
  logic        [ DueW-1:0] due_avail_q;
  logic signed [PendW-1:0] pending_q;
  logic                    count_en;

  assign count_en = (due_inc != '0) || (pkt_rbuf_take != '0) || (write_inc != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_avail_q <= '0;
      pending_q   <= '0;
    end else if (count_en) begin
      due_avail_q <= due_avail_q + DueW'(due_inc) - DueW'(pkt_rbuf_take);
      pending_q   <= pending_q + PendW'(write_inc) - PendW'(due_inc);
    end
  end

  always_comb begin
    if ((due_avail_q < DueW'(OutBytes)) && (due_avail_q < DueW'(window_count))) begin
      rbuf_pkt_count = 4'(due_avail_q);
    end else if (window_count < WindowCountW'(OutBytes)) begin
      rbuf_pkt_count = 4'(window_count);
    end else begin
      rbuf_pkt_count = 4'(OutBytes);
    end
  end

  // PHYSICAL SPACE
  // Every bit the groups in flight can still write lies within V + X of the
  // due position, where V + X = Rphys - lag - Bint - 64 is the share of the
  // buffer that the lag budget leaves to the schedule. Those bits fit while
  // the stored bits, less the written bits not yet due, stay within
  // lag + Bint + 64, so the stop trips once the link falls behind its lag
  // budget. It also trips when the slice records run short.
  //
  // The budget is taken from the sets of the oldest stored slice and of the
  // slice being written, the smaller one when both exist. Between slices the
  // write pointer names a record that does not exist yet, so its set is not
  // used then.
  logic signed [ SpaceW-1:0] set_budget     [2];
  logic signed [ SpaceW-1:0] set_budget_q   [2];
  logic signed [ SpaceW-1:0] fetch_budget;
  logic signed [ SpaceW-1:0] write_budget;
  logic                      writing;
  logic signed [ SpaceW-1:0] space_limit;
  logic signed [ SpaceW-1:0] space_used;
  logic        [RecPtrW-1:0] rec_used_due;
  logic        [RecPtrW-1:0] rec_used_fetch;
  logic                      space_stop;
  logic                      rec_stop;
  logic                      stop_q;
  logic                      underflow_q;
  logic                      stop_en;

  // lag + Bint + 64 per set, with Bint = (m - 1) x chunk_size / 4 bytes rounded up.
  // A set is written at its frame's start, long before the frame's first slot,
  // so the registered budgets simply follow both sets every cycle.
  for (genvar set = 0; set < 2; set++) begin : gen_budget
    logic [       1:0] other_cols;
    logic [ChunkW+1:0] backlog_chunks;
    logic [ChunkW+1:0] backlog_bytes;

    assign other_cols = 2'(cfg_sets[set].slice_cols - 3'd1);
    assign backlog_chunks = (other_cols[0] ? (ChunkW + 2)'(cfg_sets[set].chunk_size) : '0)
        + (other_cols[1] ? (ChunkW + 2)'({cfg_sets[set].chunk_size, 1'b0}) : '0);
    assign backlog_bytes = (backlog_chunks + (ChunkW + 2)'(3)) >> 2;
    assign set_budget[set] = SpaceW'(cfg_sets[set].lag) + SpaceW'({backlog_bytes, 3'b000})
                             + SpaceW'(BeatBits);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_budget_q[set] <= '0;
      end else begin
        set_budget_q[set] <= set_budget[set];
      end
    end
  end

  assign fetch_budget = set_budget_q[fetch_set_id];
  assign write_budget = set_budget_q[write_set_id];
  assign writing = rec_write != rec_tail;
  assign space_limit = (writing && (write_budget < fetch_budget)) ? write_budget : fetch_budget;
  assign space_used = SpaceW'({stored_bytes, 3'b000}) - (SpaceW'(pending_q) <<< 3);
  assign rec_used_due = rec_tail - rec_due;
  assign rec_used_fetch = rec_tail - rec_fetch;
  assign space_stop = space_used > space_limit;
  assign rec_stop = (rec_used_due >= RecPtrW'(RecDepth - RecStopMargin)) ||
      (rec_used_fetch >= RecPtrW'(RecDepth - RecStopMargin));
  assign stop_en = space_stop || rec_stop || stop_q || underflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q      <= 1'b0;
      underflow_q <= 1'b0;
    end else if (stop_en) begin
      stop_q      <= space_stop || rec_stop;
      underflow_q <= (space_stop || rec_stop) && !stop_q;
    end
  end

  assign rbuf_ife_stop       = stop_q;
  assign rbuf_stat_underflow = underflow_q;

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^cfg_sets;

endmodule
