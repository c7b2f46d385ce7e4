// Balance FIFO cut from a proof: every output is free in every cycle.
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

  (* anyseq *) logic [PtrW-1:0] free_fill;
  (* anyseq *) logic [WindowW-1:0] free_avail;
  (* anyseq *) logic free_last_valid;
  (* anyseq *) logic [PtrW-1:0] free_last_offset;
  (* anyseq *) logic [Lanes-1:0][MuxWordW-1:0] free_words;

  assign fill         = free_fill;
  assign avail        = free_avail;
  assign last_valid   = free_last_valid;
  assign last_offset  = free_last_offset;
  assign popped_words = free_words;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, push_count, push_words, push_last, pop_count, pop_last};

endmodule
