// Both packer widths of the coder, with the words past each count cleared as the mux reads them.
module udc_ec_packer_sent
  import udc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 group_valid,
    input  logic [1:0][     127:0]               group_bits,
    input  logic [1:0][SsLenW-1:0]               group_len,
    input  logic [1:0]                           group_close,
    output logic [1:0][       2:0]               word_count,
    output logic [1:0][       3:0][MuxWordW-1:0] words,
    output logic [1:0]                           word_last,
    output logic [1:0]                           close_defer,
    output logic [1:0]                           close_pending
);

  localparam int unsigned MaxWords = 4;

  logic [1:0][MaxWords-1:0][MuxWordW-1:0] packed_words;

  for (genvar p = 0; p < 2; p++) begin : gen_packer
    localparam int unsigned PackerBitsW = (p == 1) ? 128 : 64;

    udc_ec_packer #(
        .BitsW   (PackerBitsW),
        .MaxWords(MaxWords)
    ) u_packer (
        .clk          (clk),
        .rst_n        (rst_n),
        .group_valid  (group_valid),
        .group_bits   (group_bits[p][127-:PackerBitsW]),
        .group_len    (group_len[p]),
        .group_close  (group_close[p]),
        .word_count   (word_count[p]),
        .words        (packed_words[p]),
        .word_last    (word_last[p]),
        .close_defer  (close_defer[p]),
        .close_pending(close_pending[p])
    );

    // SENT WORDS
    always_comb begin
      for (int i = 0; i < MaxWords; i++) begin
        words[p][i] = (3'(i) < word_count[p]) ? packed_words[p][i] : '0;
      end
    end
  end

endmodule
