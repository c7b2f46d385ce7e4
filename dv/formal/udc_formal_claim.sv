// One claim of an induction split into parts: asserted in its own part, assumed a cycle late in the others.
module udc_formal_claim #(
    parameter bit Prove = 1'b1
) (
    input logic clk,
    input logic holds
);

  // A part proves its claims at step k from every claim at step k - 1, so the others are
  // assumed through one more register. No part then leans on a claim at the step it proves.
  if (Prove) begin : gen_prove
    claim_p :
    assert property (@(posedge clk) holds);
  end else begin : gen_assume
    logic held_q;

    always_ff @(posedge clk) begin
      held_q <= holds;
    end

    held_p :
    assume property (@(posedge clk) held_q);
  end

endmodule
