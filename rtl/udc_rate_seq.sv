// Per-line rate sequence of a slice: r(k) from a remainder accumulator, and its running sum.
module udc_rate_seq
  import udc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  restart,
    input  logic                  advance,
    input  logic [    RateQW-1:0] rate_q,
    input  logic [    GroupW-1:0] rate_r,
    input  logic [    GroupW-1:0] groups,
    output logic [    GroupW-1:0] group,
    output logic [    RateQW-1:0] rate,
    output logic [SliceBitsW-1:0] rate_sum
);

  localparam int unsigned AccW = GroupW + 1;

  typedef struct packed {
    logic [RateQW-1:0] rate;
    logic [GroupW-1:0] acc;
  } rate_step_t;

  // One accumulator step; a group that starts a line begins from a cleared accumulator.
  function automatic rate_step_t rate_step(
      input logic [GroupW-1:0] acc, input logic line_start, input logic [RateQW-1:0] quotient,
      input logic [GroupW-1:0] remainder, input logic [GroupW-1:0] line_groups);
    logic       [AccW-1:0] sum;
    rate_step_t            result;
    sum = line_start ? AccW'(remainder) : AccW'(acc) + AccW'(remainder);
    if (sum >= AccW'(line_groups)) begin
      result.rate = quotient + RateQW'(1);
      result.acc  = GroupW'(sum - AccW'(line_groups));
    end else begin
      result.rate = quotient;
      result.acc  = GroupW'(sum);
    end
    return result;
  endfunction

  // STATE
  // The current group k with r(k) and R(k), and the next group k + 1 with r(k + 1) and the
  // accumulator after it, so that a step is one short add per field.
  logic       [    GroupW-1:0] group_q;
  logic       [    RateQW-1:0] rate_cur_q;
  logic       [SliceBitsW-1:0] sum_q;
  logic       [    GroupW-1:0] next_group_q;
  logic       [    RateQW-1:0] next_rate_q;
  logic       [    GroupW-1:0] next_acc_q;

  logic       [    GroupW-1:0] last_group;
  logic                        single_group;
  rate_step_t                  first_step;
  rate_step_t                  second_step;
  rate_step_t                  follow_step;
  logic       [    GroupW-1:0] follow_group;

  logic       [    GroupW-1:0] group_d;
  logic       [    RateQW-1:0] rate_cur_d;
  logic       [SliceBitsW-1:0] sum_d;
  logic       [    GroupW-1:0] next_group_d;
  logic       [    RateQW-1:0] next_rate_d;
  logic       [    GroupW-1:0] next_acc_d;
  logic                        step_en;

  assign last_group = groups - GroupW'(1);
  assign single_group = (groups == GroupW'(1));

  // RESTART VALUES
  // The remainder is below the group count, so group 0 always takes the quotient.
  assign first_step.rate = rate_q;
  assign first_step.acc = rate_r;
  assign second_step = rate_step(first_step.acc, single_group, rate_q, rate_r, groups);

  // ADVANCE VALUES
  assign follow_group = (next_group_q == last_group) ? '0 : next_group_q + GroupW'(1);
  assign follow_step = rate_step(next_acc_q, (follow_group == '0), rate_q, rate_r, groups);

  always_comb begin
    if (restart) begin
      group_d      = '0;
      rate_cur_d   = first_step.rate;
      sum_d        = SliceBitsW'(first_step.rate);
      next_group_d = single_group ? '0 : GroupW'(1);
      next_rate_d  = second_step.rate;
      next_acc_d   = second_step.acc;
    end else begin
      group_d      = next_group_q;
      rate_cur_d   = next_rate_q;
      sum_d        = sum_q + SliceBitsW'(next_rate_q);
      next_group_d = follow_group;
      next_rate_d  = follow_step.rate;
      next_acc_d   = follow_step.acc;
    end
  end

  assign step_en = restart || advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q      <= '0;
      rate_cur_q   <= '0;
      sum_q        <= '0;
      next_group_q <= '0;
      next_rate_q  <= '0;
      next_acc_q   <= '0;
    end else if (step_en) begin
      group_q      <= group_d;
      rate_cur_q   <= rate_cur_d;
      sum_q        <= sum_d;
      next_group_q <= next_group_d;
      next_rate_q  <= next_rate_d;
      next_acc_q   <= next_acc_d;
    end
  end

  assign group    = group_q;
  assign rate     = rate_cur_q;
  assign rate_sum = sum_q;

endmodule
