// Load strobe of a bench that writes cfg_sets directly, one cycle per change as after a bind.
module udc_unit_sets_load
  import udc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  udc_cfg_sets_t       cfg_sets,
    output logic          [1:0] cfg_sets_load
);

  udc_cfg_sets_t sets_seen_q;

  for (genvar set = 0; set < 2; set++) begin : gen_load
    assign cfg_sets_load[set] = cfg_sets[set] != sets_seen_q[set];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_seen_q <= '0;
    end else if (cfg_sets_load != '0) begin
      sets_seen_q <= cfg_sets;
    end
  end

endmodule
