// Candidate select of the index colour history: QP compare, lowest accepted index and colour.
module udc_ich_select
  import udc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QpW-1:0] rc_ich_qp,
    input logic match_select_valid_q3,
    input logic match_select_enable_q3,
    input logic [1:0] match_select_last_pix_q3,
    input logic [GroupPix-1:0][HistoryHistEntries-1:0][QpW-1:0] match_select_least_q3,
    input udc_pixel_t [HistoryHistEntries-1:0] match_select_colour_q3,
    input logic [GroupPix-1:0][AboveWindow-1:0][QpW-1:0] window_select_least_q3,
    input udc_pixel_t [AboveWindow-1:0] window_select_colour_q3,
    output logic ich_pred_cand_valid,
    output udc_ich_cand_t ich_pred_cand
);

  localparam int unsigned Slots = HistoryEntries;

  // STAGE 3: SELECT
  udc_pixel_t    [   Slots-1:0]                    cand_colour_d4;
  logic          [GroupPix-1:0][        Slots-1:0] accept_d4;
  logic          [GroupPix-1:0]                    found_d4;
  logic          [GroupPix-1:0][HistoryIndexW-1:0] slot_index_d4;
  udc_pixel_t    [GroupPix-1:0]                    slot_colour_d4;
  udc_ich_cand_t                                   cand_d4;

  assign cand_colour_d4 = {window_select_colour_q3, match_select_colour_q3};

  always_comb begin
    for (int s = 0; s < GroupPix; s++) begin
      logic [Slots-1:0][QpW-1:0] least;
      least = {window_select_least_q3[s], match_select_least_q3[s]};
      for (int k = 0; k < Slots; k++) begin
        accept_d4[s][k] = rc_ich_qp >= least[k];
      end
    end
  end

  // Lowest accepted index, from a tree of pairs in which the lower half wins when it holds
  // an accepted entry. The QP reaches the output through log-depth steps instead of a
  // chain over the entries. Entries not accepted enter as zero, so no hit selects zero.
  always_comb begin
    for (int s = 0; s < GroupPix; s++) begin
      logic       [Slots-1:0]                    node_found;
      logic       [Slots-1:0][HistoryIndexW-1:0] node_index;
      udc_pixel_t [Slots-1:0]                    node_colour;
      for (int k = 0; k < Slots; k++) begin
        node_found[k]  = accept_d4[s][k];
        node_index[k]  = accept_d4[s][k] ? HistoryIndexW'(k) : '0;
        node_colour[k] = accept_d4[s][k] ? cand_colour_d4[k] : '0;
      end
      for (int width = 1; width < Slots; width = width * 2) begin
        for (int k = 0; k + width < Slots; k = k + 2 * width) begin
          if (!node_found[k]) begin
            node_index[k]  = node_index[k+width];
            node_colour[k] = node_colour[k+width];
          end
          node_found[k] = node_found[k] || node_found[k+width];
        end
      end
      found_d4[s]       = node_found[0];
      slot_index_d4[s]  = node_index[0];
      slot_colour_d4[s] = node_colour[0];
    end
  end

  // A padded pixel repeats the slot of the last real one.
  always_comb begin
    logic [GroupPix-1:0] found_pix;
    cand_d4 = '0;
    for (int j = 0; j < GroupPix; j++) begin
      int slot;
      slot = GroupPix - 1 - int'(match_select_last_pix_q3) +
          ((j > int'(match_select_last_pix_q3)) ? int'(match_select_last_pix_q3) : j);
      cand_d4.index[j] = slot_index_d4[slot];
      cand_d4.colour[j] = slot_colour_d4[slot];
      found_pix[j] = found_d4[slot];
    end
    cand_d4.hit = match_select_enable_q3 && (&found_pix);
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ich_pred_cand_valid <= 1'b0;
    end else if (match_select_valid_q3 || ich_pred_cand_valid) begin
      ich_pred_cand_valid <= match_select_valid_q3;
    end
  end

  // The hit steers the predictor's mode, so it is reset. Indices and colours are data.
  logic                                         cand_hit_q;
  logic       [GroupPix-1:0][HistoryIndexW-1:0] cand_index_q;
  udc_pixel_t [GroupPix-1:0]                    cand_colour_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_hit_q <= 1'b0;
    end else if (match_select_valid_q3) begin
      cand_hit_q <= cand_d4.hit;
    end
  end

  always_ff @(posedge clk) begin
    if (match_select_valid_q3) begin
      cand_index_q  <= cand_d4.index;
      cand_colour_q <= cand_d4.colour;
    end
  end

  assign ich_pred_cand.hit    = cand_hit_q;
  assign ich_pred_cand.index  = cand_index_q;
  assign ich_pred_cand.colour = cand_colour_q;

endmodule
