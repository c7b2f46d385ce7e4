// History store of the index colour history, with its pending queue and move-to-front update.
module udc_ich_store
  import udc_pkg::*;
  import udc_ich_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                pred_ich_rec_valid,
    input  udc_gtag_t                           pred_ich_rec_tag,
    input  udc_pixel_t [          GroupPix-1:0] pred_ich_rec_pix,
    input  logic                                match_store_clear_d,
    input  logic                                match_store_apply_d,
    output udc_pixel_t [HistoryHistEntries-1:0] store_match_colour_q,
    output logic       [HistoryHistEntries-1:0] store_match_valid_q,
    output udc_pixel_t [       AboveWindow-1:0] store_window_colour_q,
    output logic       [       AboveWindow-1:0] store_window_valid_q
);

  localparam int unsigned Slots = HistoryEntries;
  localparam int unsigned PendingDepth = HistoryLag - 1;
  localparam int unsigned PendingCountW = $clog2(PendingDepth + 1);
  localparam int unsigned DistinctW = $clog2(GroupPix + 1);

  // COLOUR INPUTS
  udc_pixel_t [GroupPix-1:0] rec_pix;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      rec_pix[j] = luma_trim(pred_ich_rec_pix[j]);
    end
  end

  // PENDING UPDATES
  // Reconstructions wait here until the lookup that follows them by three groups. The
  // first reconstruction of a slice drops what is left of the previous slice.
  udc_pixel_t [ PendingDepth-1:0][ GroupPix-1:0] pending_front_q;
  logic       [ PendingDepth-1:0][DistinctW-1:0] pending_distinct_q;
  logic       [PendingCountW-1:0]                pending_count_q;
  udc_pixel_t [     GroupPix-1:0]                rec_front;
  logic       [    DistinctW-1:0]                rec_distinct;
  logic                                          push;
  logic                                          flush;
  logic       [PendingCountW-1:0]                push_slot;

  // distinct real colours of the group, the last pixel first
  always_comb begin
    rec_front    = '0;
    rec_distinct = '0;
    for (int j = GroupPix - 1; j >= 0; j--) begin
      logic repeated;
      repeated = 1'b0;
      for (int l = j + 1; l < GroupPix; l++) begin
        if (l <= int'(pred_ich_rec_tag.last_pix) && rec_pix[l] == rec_pix[j]) begin
          repeated = 1'b1;
        end
      end
      if (j <= int'(pred_ich_rec_tag.last_pix) && !repeated) begin
        rec_front[rec_distinct] = rec_pix[j];
        rec_distinct            = rec_distinct + DistinctW'(1);
      end
    end
  end

  assign push      = pred_ich_rec_valid;
  assign flush     = pred_ich_rec_valid && pred_ich_rec_tag.slice_first;
  assign push_slot = flush ? '0 : pending_count_q - PendingCountW'(match_store_apply_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (push || match_store_apply_d) begin
      pending_count_q <= push_slot + PendingCountW'(push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_distinct_q <= '0;
    end else begin
      for (int p = 0; p < PendingDepth; p++) begin
        if (push && push_slot == PendingCountW'(p)) begin
          pending_distinct_q[p] <= rec_distinct;
        end else if (match_store_apply_d && p + 1 < PendingDepth) begin
          pending_distinct_q[p] <= pending_distinct_q[p+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PendingDepth; p++) begin
      if (push && push_slot == PendingCountW'(p)) begin
        pending_front_q[p] <= rec_front;
      end else if (match_store_apply_d && p + 1 < PendingDepth) begin
        pending_front_q[p] <= pending_front_q[p+1];
      end
    end
  end

  // HISTORY UPDATE
  // The new colours go in front, newest first. An entry that matches one of them leaves
  // its place, and every other entry moves down by the new colours less the matched
  // entries above it. At most three entries match, because the entries are distinct.
  logic       [GroupPix-1:0][    Slots-1:0] match;
  logic       [   Slots-1:0]                matched;
  logic       [   Slots-1:0][DistinctW-1:0] move;
  udc_pixel_t [   Slots-1:0]                history_colour_q;
  logic       [   Slots-1:0]                history_valid_q;
  udc_pixel_t [   Slots-1:0]                history_colour_next;
  logic       [   Slots-1:0]                history_valid_next;

  always_comb begin
    for (int f = 0; f < GroupPix; f++) begin
      for (int e = 0; e < Slots; e++) begin
        match[f][e] = (f < int'(pending_distinct_q[0])) && history_valid_q[e] &&
            (history_colour_q[e] == pending_front_q[0][f]);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Slots; e++) begin
      logic [    Slots-1:0] lower;
      logic [DistinctW-1:0] passed;
      lower      = Slots'((64'(1) << e) - 64'(1));
      passed     = '0;
      matched[e] = 1'b0;
      for (int f = 0; f < GroupPix; f++) begin
        passed     = passed + DistinctW'(|(match[f] & lower));
        matched[e] = matched[e] || match[f][e];
      end
      move[e] = pending_distinct_q[0] - passed;
    end
  end

  for (genvar k = 0; k < Slots; k++) begin : g_entry
    udc_pixel_t moved_colour;
    logic       moved_valid;

    always_comb begin
      moved_colour = '0;
      moved_valid  = 1'b0;
      for (int d = 0; d <= GroupPix; d++) begin
        if (k >= d) begin
          if (!matched[k-d] && move[k-d] == DistinctW'(d)) begin
            moved_colour = moved_colour | history_colour_q[k-d];
            moved_valid  = moved_valid | history_valid_q[k-d];
          end
        end
      end
    end

    if (k < GroupPix) begin : g_front
      always_comb begin
        if (k < int'(pending_distinct_q[0])) begin
          history_colour_next[k] = pending_front_q[0][k];
          history_valid_next[k]  = 1'b1;
        end else begin
          history_colour_next[k] = moved_colour;
          history_valid_next[k]  = moved_valid;
        end
      end
    end else begin : g_back
      assign history_colour_next[k] = moved_colour;
      assign history_valid_next[k]  = moved_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else if (match_store_clear_d || match_store_apply_d) begin
      history_valid_q <= match_store_clear_d ? '0 : history_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (match_store_apply_d) begin
      history_colour_q <= history_colour_next;
    end
  end

  // OUTPUTS
  assign store_match_colour_q  = history_colour_q[HistoryHistEntries-1:0];
  assign store_match_valid_q   = history_valid_q[HistoryHistEntries-1:0];
  assign store_window_colour_q = history_colour_q[Slots-1:HistoryHistEntries];
  assign store_window_valid_q  = history_valid_q[Slots-1:HistoryHistEntries];

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{pred_ich_rec_tag};

endmodule
