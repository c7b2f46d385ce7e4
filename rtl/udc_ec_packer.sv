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
    input  logic                              group_close,   // last bits of the slice
    output logic [         2:0]               word_count,
    output logic [MaxWords-1:0][MuxWordW-1:0] words,
    output logic                              word_last,
    output logic                              close_defer,   // words of the group wait a cycle
    output logic                              close_pending
);

  localparam int unsigned PartW = $clog2(MuxWordW);
  localparam int unsigned WindowW = MuxWordW + BitsW;
  localparam int unsigned TotalW = $clog2(WindowW);
  localparam int unsigned CountW = TotalW - PartW;
  localparam int unsigned SentW = MaxWords * MuxWordW;
  localparam int unsigned CarryW = WindowW - SentW;
  localparam int unsigned CarryLenW = $clog2(CarryW + 1);
  localparam int unsigned CarryWords = (CarryW + MuxWordW - 1) / MuxWordW;
  localparam int unsigned CarryCountW = $clog2(CarryWords + 1);

  // PARTIAL WORD AND CARRY
  logic [   MuxWordW-1:0]               part_q;
  logic [      PartW-1:0]               part_len_q;
  logic                                 carry_q;
  logic                                 carry_close_q;
  logic [     CarryW-1:0]               carry_bits_q;
  logic [  CarryLenW-1:0]               carry_len_q;

  logic [    WindowW-1:0]               window;
  logic [     TotalW-1:0]               total;
  logic [     CountW-1:0]               full_words;
  logic [      PartW-1:0]               rest_len;
  logic [     MaxWords:0][MuxWordW-1:0] window_words;
  logic [   MuxWordW-1:0]               rest_word;
  logic [   CarryWords:0][MuxWordW-1:0] carry_words;
  logic [CarryCountW-1:0]               carry_full;
  logic [      PartW-1:0]               carry_rest_len;
  logic [   MuxWordW-1:0]               carry_rest_word;

  logic [            2:0]               count_d;
  logic [   MaxWords-1:0][MuxWordW-1:0] words_d;
  logic                                 last_d;
  logic                                 part_en;
  logic [   MuxWordW-1:0]               part_d;
  logic [      PartW-1:0]               part_len_d;
  logic                                 carry_d;
  logic [     CarryW-1:0]               carry_bits_d;
  logic [  CarryLenW-1:0]               carry_len_d;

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

  // CARRY
  // Bits past the first four words wait a cycle in the carry, and the coder holds its next
  // group for that cycle. A slice's zero-padded last word that does not fit is carried too.
  assign carry_bits_d = window[CarryW-1:0];
  assign carry_len_d = CarryLenW'(total - TotalW'(SentW));
  assign carry_full = CarryCountW'(carry_len_q >> PartW);
  assign carry_rest_len = carry_len_q[PartW-1:0];

  always_comb begin
    for (int i = 0; i <= CarryWords; i++) begin
      carry_words[i] = (i < CarryWords) ? carry_bits_q[CarryW-1-MuxWordW*i-:MuxWordW] : MuxWordW'(0);
    end
  end

  assign carry_rest_word = carry_words[carry_full];

  // WORDS OUT
  always_comb begin
    count_d    = '0;
    words_d    = '0;
    last_d     = 1'b0;
    part_en    = 1'b0;
    part_d     = part_q;
    part_len_d = part_len_q;
    carry_d    = 1'b0;
    if (carry_q) begin
      for (int i = 0; i < MaxWords; i++) begin
        if (i < CarryWords && CarryCountW'(i) < carry_full) begin
          words_d[i] = carry_words[i];
        end
      end
      count_d = 3'(carry_full);
      part_en = 1'b1;
      if (!carry_close_q) begin
        part_d     = carry_rest_word;
        part_len_d = carry_rest_len;
      end else begin
        part_d     = '0;
        part_len_d = '0;
        last_d     = 1'b1;
        if (carry_rest_len != '0) begin
          words_d[$clog2(MaxWords)'(carry_full)] = carry_rest_word;
          count_d = 3'(carry_full) + 3'd1;
        end
      end
    end else if (group_valid) begin
      part_en = 1'b1;
      for (int i = 0; i < MaxWords; i++) begin
        if (CountW'(i) < full_words) begin
          words_d[i] = window_words[i];
        end
      end
      if (full_words > CountW'(MaxWords)) begin
        count_d = 3'(MaxWords);
        carry_d = 1'b1;
      end else begin
        count_d = 3'(full_words);
      end
      if (!group_close) begin
        part_d     = rest_word;
        part_len_d = rest_len;
      end else begin
        // The substream closes: the open word goes out zero-padded, in the next cycle when
        // four complete words already fill this one.
        part_d     = '0;
        part_len_d = '0;
        if (full_words > CountW'(MaxWords)) begin
          last_d = 1'b0;
        end else if (rest_len == '0) begin
          last_d = (full_words != '0);
        end else if (full_words < CountW'(MaxWords)) begin
          words_d[full_words[$clog2(MaxWords)-1:0]] = rest_word;
          count_d = 3'(full_words) + 3'd1;
          last_d = 1'b1;
        end else begin
          carry_d = 1'b1;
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
      carry_q       <= 1'b0;
      carry_close_q <= 1'b0;
      carry_len_q   <= '0;
      carry_bits_q  <= '0;
    end else if (carry_q || carry_d) begin
      carry_q       <= carry_d;
      carry_close_q <= group_close;
      carry_len_q   <= carry_len_d;
      carry_bits_q  <= carry_bits_d;
    end
  end

  // OUTPUT REGISTERS
  // The words are zero whenever the count is, so the count and the last flag tell when the
  // outputs still need clearing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count <= '0;
      words      <= '0;
      word_last  <= 1'b0;
    end else if (part_en || (word_count != '0) || word_last) begin
      word_count <= count_d;
      words      <= words_d;
      word_last  <= last_d;
    end
  end

  assign close_defer   = carry_d;
  assign close_pending = carry_q;

endmodule
