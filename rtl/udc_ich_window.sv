// Line-above compare of the index colour history, with entries 25 to 31 and their slots.
module udc_ich_window
  import udc_pkg::*;
  import udc_ich_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    ife_ich_group_valid,
    input  udc_sgroup_t                                             ife_ich_group,
    input  udc_pixel_t  [AboveWindow-1:0]                           lbuf_ich_above,
    input  udc_pixel_t  [AboveWindow-1:0]                           store_window_colour_q,
    input  logic        [AboveWindow-1:0]                           store_window_valid_q,
    input  logic        [            1:0][    NumComp-1:0]          match_window_set_wide_q,
    input  logic                                                    match_window_valid_q1,
    input  logic        [            1:0]                           match_window_last_pix_q1,
    input  logic                                                    match_window_valid_q2,
    input  logic                                                    match_window_above_q,
    input  logic        [            1:0]                           match_window_last_pix_q2,
    input  logic        [    NumComp-1:0]                           match_window_wide_q2,
    input  udc_pixel_t  [   GroupPix-1:0]                           match_window_pix_q2,
    input  logic                                                    match_window_staged_q,
    input  udc_pixel_t                                              match_window_staged_pix_q,
    input  logic        [    NumComp-1:0]                           match_window_staged_wide_q,
    output logic        [   GroupPix-1:0][AboveWindow-1:0][QpW-1:0] window_select_least_q3,
    output udc_pixel_t  [AboveWindow-1:0]                           window_select_colour_q3
);

  // COLOUR INPUTS
  udc_pixel_t [AboveWindow-1:0] above;
  udc_pixel_t [AboveWindow-1:0] history;
  udc_pixel_t                   group_first;

  always_comb begin
    for (int d = 0; d < AboveWindow; d++) begin
      above[d]   = luma_trim(lbuf_ich_above[d]);
      history[d] = luma_trim(store_window_colour_q[d]);
    end
  end

  assign group_first = luma_trim(ife_ich_group.pix[0]);

  // STAGE REGISTERS OF THE HISTORY COMPARE
  logic                      valid_q1;
  logic       [         1:0] last_pix_q1;
  logic                      valid_q2;
  logic       [         1:0] last_pix_q2;
  logic       [ NumComp-1:0] wide_q2;
  udc_pixel_t [GroupPix-2:0] pix_q2;

  assign valid_q1    = match_window_valid_q1;
  assign last_pix_q1 = match_window_last_pix_q1;
  assign valid_q2    = match_window_valid_q2;
  assign last_pix_q2 = match_window_last_pix_q2;
  assign wide_q2     = match_window_wide_q2;
  assign pix_q2      = match_window_pix_q2[GroupPix-2:0];

  // HISTORY LOOKUP
  // The same lookup order as the history compare, decoded here from its stage registers.
  udc_ich_lookup_t lookup;

  assign lookup = lookup_decode(
      ife_ich_group_valid, ife_ich_group.tag.last_pix, valid_q1, last_pix_q1, valid_q2, last_pix_q2
  );

  // SHARED COMPARATORS
  // Off the first line entries 25 to 31 are never indexed, so their comparators take the
  // window for slot 2 of the group at stage 2, whichever group looks up. The history compare
  // registers their pixel a cycle ahead unless it is pixel 0 of the arriving group.
  logic                                  above_compare;
  udc_pixel_t                            shared_pix;
  logic       [    NumComp-1:0]          shared_wide;
  logic       [AboveWindow-1:0][QpW-1:0] shared_least;

  assign above_compare = match_window_above_q;
  assign shared_pix = match_window_staged_q ? match_window_staged_pix_q : group_first;
  assign shared_wide   = match_window_staged_q ? match_window_staged_wide_q :
      match_window_set_wide_q[ife_ich_group.tag.set_id];

  for (genvar d = 0; d < AboveWindow; d++) begin : g_shared
    assign shared_least[d] = entry_least(
        shared_pix,
        above_compare ? above[d] : history[d],
        shared_wide,
        above_compare || store_window_valid_q[d]
    );
  end

  // The window wins a tie, because the group that looks up then never uses these entries.
  udc_pixel_t [AboveWindow-1:0] top_colour_q;

  always_ff @(posedge clk) begin
    if (above_compare) begin
      top_colour_q <= above;
    end else if (lookup.last) begin
      top_colour_q <= history;
    end
  end

  // STAGE 2: LINE ABOVE
  // Slots 0 and 1 compare the window here. Slot 2 is compared by the shared comparators.
  udc_pixel_t [GroupPix-2:0]                           above_pix_d3;
  logic       [GroupPix-2:0]                           above_write;
  logic       [GroupPix-2:0][AboveWindow-1:0][QpW-1:0] above_least_d3;

  assign above_pix_d3[0] = pix_q2[0];
  assign above_pix_d3[1] = (last_pix_q2 == 2'd2) ? pix_q2[1] : pix_q2[0];
  assign above_write[0]  = above_compare && (last_pix_q2 == 2'd2);
  assign above_write[1]  = above_compare && (last_pix_q2 != 2'd0);

  for (genvar s = 0; s < GroupPix - 1; s++) begin : g_slot
    for (genvar d = 0; d < AboveWindow; d++) begin : g_above
      assign above_least_d3[s][d] = entry_least(above_pix_d3[s], above[d], wide_q2, 1'b1);
    end
  end

  // RESULT SLOTS
  logic [GroupPix-1:0][AboveWindow-1:0][QpW-1:0] slot_least_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < GroupPix - 1; s++) begin
      if (above_write[s]) begin
        slot_least_q[s] <= above_least_d3[s];
      end else if (lookup.write[s]) begin
        slot_least_q[s] <= shared_least;
      end
    end
    if (lookup.write[GroupPix-1] || above_compare) begin
      slot_least_q[GroupPix-1] <= shared_least;
    end
  end

  // OUTPUTS
  assign window_select_least_q3  = slot_least_q;
  assign window_select_colour_q3 = top_colour_q;

  // UNUSED INPUTS
  // Pixel 2 at stage 2 reaches the shared comparators through the staged pixel.
  logic unused_inputs;
  assign unused_inputs = ^{ife_ich_group, match_window_pix_q2[GroupPix-1]};

  // The checker reads the serve flags from the history compare.
  logic unused_serve;
  assign unused_serve = ^{lookup.serve_first, lookup.serve_second, lookup.serve_third, lookup.pixel};

endmodule
