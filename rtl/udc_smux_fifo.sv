// Balance FIFO of one substream: up to four mux words in and out per cycle.
module udc_smux_fifo
  import udc_pkg::*;
#(
    parameter  int Words       = 512,
    parameter  int WindowWords = 16,
    localparam int Lanes       = 4,
    localparam int LaneW       = $clog2(Lanes),
    localparam int AddrW       = $clog2(Words),
    localparam int PtrW        = AddrW + 1,
    localparam int WindowW     = $clog2(WindowWords + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [    LaneW:0]               push_count,
    input  logic [  Lanes-1:0][MuxWordW-1:0] push_words,
    input  logic                             push_last,
    input  logic [    LaneW:0]               pop_count,
    input  logic                             pop_last,
    output logic [   PtrW-1:0]               fill,
    output logic [WindowW-1:0]               avail,
    output logic                             last_valid,
    output logic [   PtrW-1:0]               last_offset,
    output logic [  Lanes-1:0][MuxWordW-1:0] popped_words
);

  localparam int Rows = Words / Lanes;
  localparam int RowAddrW = AddrW - LaneW;
  localparam int RowW = Lanes * MuxWordW;
  localparam int LastDepth = 2;  // slice ends held at once
  localparam int WindowSlotW = $clog2(WindowWords);
  localparam int PopCounts = 2 ** (LaneW + 1);  // every value of pop_count
  localparam int PushCounts = 2 ** (LaneW + 1);  // every value of push_count

  typedef logic [Lanes-1:0][MuxWordW-1:0] row_t;
  typedef logic [WindowWords-1:0][MuxWordW-1:0] window_t;

  // WINDOW READ
  // Four slots from a start slot. Each slot position modulo 4 first picks
  // its row of the window, and the four words are then rotated into lane
  // order, which is far smaller than a 16-way select per lane.
  function automatic row_t window_read(input window_t words, input logic [WindowSlotW-1:0] start);
    row_t column;
    row_t lanes;

    for (int j = 0; j < Lanes; j++) begin
      logic [WindowSlotW-LaneW-1:0] row;

      row = start[WindowSlotW-1:LaneW] + (WindowSlotW - LaneW)'(LaneW'(j) < start[LaneW-1:0]);
      column[j] = words[{row, LaneW'(j)}];
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      lanes[lane] = column[start[LaneW-1:0]+LaneW'(lane)];
    end
    return lanes;
  endfunction

  // ROW ASSEMBLY
  // The open row is written through on every push, and words that spill into
  // the next row are written one cycle later, so one write port suffices.
  logic [    PtrW-1:0] wr_ptr_q;
  logic [    PtrW-1:0] written_q;  // words readable from the RAM
  row_t                row_q;
  logic                dirty_q;
  logic [   LaneW-1:0] word_offset;
  logic [     LaneW:0] row_room;
  logic [   LaneW+1:0] word_span;
  logic                row_full;
  logic                row_spill;
  logic                push_any;
  row_t                merged;
  row_t                spill;
  logic                ram_we;
  logic [RowAddrW-1:0] ram_waddr;
  row_t                ram_wdata;
  logic                write_en;

  assign push_any    = push_count != '0;
  assign word_offset = wr_ptr_q[LaneW-1:0];
  assign row_room    = (LaneW + 1)'(Lanes) - (LaneW + 1)'(word_offset);
  assign word_span   = (LaneW + 2)'(word_offset) + (LaneW + 2)'(push_count);
  assign row_full    = word_span >= (LaneW + 2)'(Lanes);
  assign row_spill   = word_span > (LaneW + 2)'(Lanes);

  always_comb begin
    for (int word = 0; word < Lanes; word++) begin
      logic [LaneW-1:0] lane;

      lane = LaneW'(word) - word_offset;
      if ((LaneW'(word) >= word_offset) && ((LaneW + 1)'(lane) < push_count)) begin
        merged[word] = push_words[lane];
      end else begin
        merged[word] = row_q[word];
      end
      spill[word] = push_words[lane];
    end
  end

  assign ram_we    = push_any || dirty_q;
  assign ram_waddr = wr_ptr_q[AddrW-1:LaneW];
  assign ram_wdata = push_any ? merged : row_q;
  assign write_en  = push_any || dirty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= '0;
      written_q <= '0;
      row_q     <= '0;
      dirty_q   <= 1'b0;
    end else if (write_en) begin
      if (push_any) begin
        wr_ptr_q  <= wr_ptr_q + PtrW'(push_count);
        written_q <= wr_ptr_q + PtrW'(row_spill ? row_room : push_count);
        row_q     <= row_full ? spill : merged;
        dirty_q   <= row_spill;
      end else begin
        written_q <= wr_ptr_q;
        dirty_q   <= 1'b0;
      end
    end
  end

  // RAM
  logic                ram_re;
  logic [RowAddrW-1:0] ram_raddr;
  logic [    RowW-1:0] ram_rdata;

  udc_ram_1r1w #(
      .Depth(Rows),
      .Width(RowW)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // READ WINDOW
  // Rows are read ahead into a small circular window, so the head words of
  // the FIFO are always in flops however they are aligned, and a pop only
  // moves the window's read pointer.
  logic [PtrW-1:0] fetch_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] unfetched;
  logic [LaneW:0] fetch_room;
  logic [LaneW:0] fetch_count;
  logic [WindowW-1:0] committed;
  logic fetch_go;
  logic f1_valid_q;
  logic [LaneW-1:0] f1_offset_q;
  logic [LaneW:0] f1_count_q;
  row_t f1_row;
  row_t f1_rotated;
  window_t window_q;
  logic [WindowW-1:0] window_wr_q;
  logic [WindowW-1:0] window_rd_q;
  logic [WindowW-1:0] window_count;
  logic read_en;
  logic pointer_en;

  assign unfetched = written_q - fetch_ptr_q;
  assign fetch_room = (LaneW + 1)'(Lanes) - (LaneW + 1)'(fetch_ptr_q[LaneW-1:0]);
  assign fetch_count = (PtrW'(fetch_room) > unfetched) ? (LaneW + 1)'(unfetched) : fetch_room;
  assign window_count = window_wr_q - window_rd_q;
  assign committed = window_count + (f1_valid_q ? WindowW'(f1_count_q) : '0);
  assign fetch_go = (unfetched != '0) && (committed <= WindowW'(WindowWords - Lanes));
  assign ram_re = fetch_go;
  assign ram_raddr = fetch_ptr_q[AddrW-1:LaneW];
  assign f1_row = ram_rdata;
  assign read_en = fetch_go || f1_valid_q;
  assign pointer_en = f1_valid_q || (pop_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q <= '0;
      f1_valid_q  <= 1'b0;
      f1_offset_q <= '0;
      f1_count_q  <= '0;
    end else if (read_en) begin
      if (fetch_go) begin
        fetch_ptr_q <= fetch_ptr_q + PtrW'(fetch_count);
      end
      f1_valid_q  <= fetch_go;
      f1_offset_q <= fetch_ptr_q[LaneW-1:0];
      f1_count_q  <= fetch_count;
    end
  end

  // Words of a fetched row land behind the words already in the window. The
  // row is rotated once so that a slot always takes the word of its own
  // position modulo 4.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      f1_rotated[j] = f1_row[f1_offset_q+LaneW'(j)-window_wr_q[LaneW-1:0]];
    end
  end

  for (genvar slot = 0; slot < WindowWords; slot++) begin : gen_window
    logic [WindowSlotW-1:0] append;
    logic                   slot_we;

    assign append  = WindowSlotW'(slot) - window_wr_q[WindowSlotW-1:0];
    assign slot_we = f1_valid_q && (append < WindowSlotW'(f1_count_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q[slot] <= '0;
      end else if (slot_we) begin
        window_q[slot] <= f1_rotated[slot%Lanes];
      end
    end
  end

  // POP SELECT
  // The pop count arrives late in the cycle, so the read pointers are formed
  // for every count from the flops, and the decoded count only selects.
  logic [PopCounts-1:0]              pop_hot;
  logic [PopCounts-1:0][   PtrW-1:0] rd_ptr_sum;
  logic [PopCounts-1:0][WindowW-1:0] window_rd_sum;
  logic [     PtrW-1:0]              rd_ptr_next;
  logic [  WindowW-1:0]              window_rd_next;

  always_comb begin
    rd_ptr_next    = '0;
    window_rd_next = '0;
    for (int count = 0; count < PopCounts; count++) begin
      pop_hot[count]       = pop_count == (LaneW + 1)'(count);
      rd_ptr_sum[count]    = rd_ptr_q + PtrW'(count);
      window_rd_sum[count] = window_rd_q + WindowW'(count);
      rd_ptr_next          = rd_ptr_next | (pop_hot[count] ? rd_ptr_sum[count] : '0);
      window_rd_next       = window_rd_next | (pop_hot[count] ? window_rd_sum[count] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_wr_q <= '0;
      window_rd_q <= '0;
      rd_ptr_q    <= '0;
    end else if (pointer_en) begin
      window_wr_q <= window_wr_q + (f1_valid_q ? WindowW'(f1_count_q) : '0);
      window_rd_q <= window_rd_next;
      rd_ptr_q    <= rd_ptr_next;
    end
  end

  // POPPED WORDS
  // A fetch lands only behind the words in the window, so the words of a pop
  // stay in their slots for one more cycle and are read from there.
  logic [WindowSlotW-1:0] pop_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_slot_q <= '0;
    end else if (pop_count != '0) begin
      pop_slot_q <= window_rd_q[WindowSlotW-1:0];
    end
  end

  assign popped_words = window_read(window_q, pop_slot_q);

  assign fill = wr_ptr_q - fetch_ptr_q;
  assign avail = window_count;

  // SLICE-LAST POSITIONS
  // The caller flags the pop that takes the slice-last word, because its plan
  // knows that before the pop count settles. The enable holds while a slice
  // end is queued instead of waiting for that late flag, which is safe
  // because a pop is never flagged with no slice end queued. The push
  // position is formed for every push count from the write pointer, so the
  // count from the port only selects.
  logic [ LastDepth-1:0][PtrW-1:0] last_pos_q;
  logic [           1:0]           last_count_q;
  logic [PushCounts-1:0][PtrW-1:0] last_push_sum;
  logic [      PtrW-1:0]           last_push_pos;
  logic [           1:0]           last_count_kept;
  logic [           1:0]           last_count_popped;
  logic                            last_slot;
  logic                            last_en;

  assign last_valid        = last_count_q != '0;
  assign last_offset       = last_pos_q[0] - rd_ptr_q;
  assign last_count_kept   = last_count_q + 2'(push_last);
  assign last_count_popped = last_count_kept - 2'd1;
  assign last_slot         = 1'(last_count_q - 2'(pop_last));
  assign last_en           = push_last || last_valid;

  always_comb begin
    last_push_pos = '0;
    for (int count = 0; count < PushCounts; count++) begin
      last_push_sum[count] = wr_ptr_q + PtrW'(count) - PtrW'(1);
      if (push_count == (LaneW + 1)'(count)) begin
        last_push_pos = last_push_pos | last_push_sum[count];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pos_q   <= '0;
      last_count_q <= '0;
    end else if (last_en) begin
      if (pop_last) begin
        last_pos_q[0] <= last_pos_q[1];
      end
      if (push_last) begin
        last_pos_q[last_slot] <= last_push_pos;
      end
      last_count_q <= pop_last ? last_count_popped : last_count_kept;
    end
  end

endmodule
