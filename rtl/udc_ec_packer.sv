// Bit packer of one substream: groups' bits in, complete 16-bit words out.
module udc_ec_packer
  import udc_pkg::*;
#(
    parameter int unsigned BitsW = 64,  // bits one group can add in a cycle
    parameter int unsigned MaxWords = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              group_valid,
    input  logic [   BitsW-1:0]               group_bits,    // earliest bit in the MSB
    input  logic [  SsLenW-1:0]               group_len,
    input  logic                              group_close,   // the group ends the slice
    output logic [         2:0]               word_count,
    output logic [MaxWords-1:0][MuxWordW-1:0] words,
    output logic                              word_last,
    output logic                              close_defer,   // the slice's last word waits
    output logic                              close_pending
);

  localparam int unsigned PartW = $clog2(MuxWordW);
  localparam int unsigned WindowW = MuxWordW + BitsW;
  localparam int unsigned TotalW = $clog2(WindowW);
  localparam int unsigned CountW = TotalW - PartW;

  // PARTIAL WORD
  logic [MuxWordW-1:0]               part_q;
  logic [   PartW-1:0]               part_len_q;
  logic                              pending_q;
  logic [MuxWordW-1:0]               pending_word_q;

  logic [ WindowW-1:0]               window;
  logic [  TotalW-1:0]               total;
  logic [  CountW-1:0]               full_words;
  logic [   PartW-1:0]               rest_len;
  logic [  MaxWords:0][MuxWordW-1:0] window_words;
  logic [MuxWordW-1:0]               rest_word;

  logic [         2:0]               count_d;
  logic [MaxWords-1:0][MuxWordW-1:0] words_d;
  logic                              last_d;
  logic                              part_en;
  logic [MuxWordW-1:0]               part_d;
  logic [   PartW-1:0]               part_len_d;
  logic                              pending_d;

  // WINDOW
  // The group's bits are shifted behind the open partial word, so the window holds every
  // bit not yet sent, earliest first; bits past the total are zero.
  assign window = {part_q, BitsW'(0)} | ({group_bits, MuxWordW'(0)} >> part_len_q);
  assign total = TotalW'(part_len_q) + TotalW'(group_len);
  assign full_words = total[TotalW-1:PartW];
  assign rest_len = total[PartW-1:0];

  always_comb begin
    for (int i = 0; i <= MaxWords; i++) begin
      window_words[i] = (i < WindowW / MuxWordW) ?
          window[WindowW-1-MuxWordW*i-:MuxWordW] : MuxWordW'(0);
    end
  end

  assign rest_word = window_words[full_words];

  // WORDS OUT
  always_comb begin
    count_d    = '0;
    words_d    = '0;
    last_d     = 1'b0;
    part_en    = 1'b0;
    part_d     = part_q;
    part_len_d = part_len_q;
    pending_d  = 1'b0;
    if (pending_q) begin
      count_d = 3'd1;
      words_d[0] = pending_word_q;
      last_d = 1'b1;
    end else if (group_valid) begin
      part_en = 1'b1;
      for (int i = 0; i < MaxWords; i++) begin
        if (CountW'(i) < full_words) begin
          words_d[i] = window_words[i];
        end
      end
      count_d = 3'(full_words);
      if (!group_close) begin
        part_d     = rest_word;
        part_len_d = rest_len;
      end else begin
        // The slice ends: the open word goes out zero-padded, in the next cycle when four
        // complete words already fill this one.
        part_d     = '0;
        part_len_d = '0;
        if (rest_len == '0) begin
          last_d = (full_words != '0);
        end else if (full_words < CountW'(MaxWords)) begin
          words_d[full_words[$clog2(MaxWords)-1:0]] = rest_word;
          count_d = 3'(full_words) + 3'd1;
          last_d = 1'b1;
        end else begin
          pending_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q     <= '0;
      part_len_q <= '0;
    end else if (part_en) begin
      part_q     <= part_d;
      part_len_q <= part_len_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= 1'b0;
      pending_word_q <= '0;
    end else if (pending_q || part_en) begin
      pending_q      <= pending_d;
      pending_word_q <= rest_word;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count <= '0;
      words      <= '0;
      word_last  <= 1'b0;
    end else begin
      word_count <= count_d;  // outputs follow every cycle, zero when idle
      words      <= words_d;
      word_last  <= last_d;
    end
  end

  assign close_defer   = pending_d;
  assign close_pending = pending_q;

endmodule
