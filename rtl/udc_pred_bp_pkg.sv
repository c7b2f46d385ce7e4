// Widths, cost types and adder functions shared by the block prediction parts.
package udc_pred_bp_pkg;
  import udc_pkg::*;

  localparam int unsigned NumVectors = BpMaxVector - BpMinVector + 1;
  localparam int unsigned StepVectors = NumVectors / GroupPix;
  localparam int unsigned GroupSamples = GroupPix * NumComp;
  // Component 0 is Y and has at most 12 bits, so the nine errors of a group stay below 2^16
  // and an all-ones cost is above every real one.
  localparam int unsigned LumaW = InSampleW;
  localparam int unsigned SadW = SampleW + 3;
  localparam int unsigned Candidates = 2;

  // A largest difference D kept as the ones' complement of a difference and its sign, so that
  // D = ones + sign. Comparing the pair orders by D, and an equal D either way gives the same D.
  typedef struct packed {
    logic [SampleW-1:0] ones;
    logic               sign;
  } largest_t;

  typedef struct packed {
    logic [SadW-1:0]      sad;
    logic [BpVectorW-1:0] code;
  } rank_t;

  typedef struct packed {
    rank_t                  rank;
    largest_t [NumComp-1:0] largest;
  } cost_t;

  typedef struct packed {
    logic [SadW-1:0] sum;
    logic [SadW-1:0] carry;
  } redundant_t;

  // 3:2 compressor whose carry word takes a spare bit at its bottom
  function automatic redundant_t compress(input logic [SadW-1:0] x, input logic [SadW-1:0] y,
                                          input logic [SadW-1:0] z, input logic spare);
    redundant_t out;
    out.sum = x ^ y ^ z;
    out.carry = {
      (x[SadW-2:0] & y[SadW-2:0]) | (x[SadW-2:0] & z[SadW-2:0]) | (y[SadW-2:0] & z[SadW-2:0]), spare
    };
    return out;
  endfunction

endpackage
