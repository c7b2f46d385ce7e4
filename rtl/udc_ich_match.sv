// History compare of the index colour history, with the group pipeline and the slots of entries 0 to 24.
module udc_ich_match
  import udc_pkg::*;
  import udc_ich_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input udc_cfg_sets_t cfg_sets,
    input logic [1:0] cfg_sets_load,
    input logic ife_ich_group_valid,
    input udc_sgroup_t ife_ich_group,
    input udc_pixel_t [HistoryHistEntries-1:0] store_match_colour_q,
    input logic [HistoryHistEntries-1:0] store_match_valid_q,
    output logic match_store_clear_d,
    output logic match_store_apply_d,
    output logic [1:0][NumComp-1:0] match_window_set_wide_q,
    output logic match_window_valid_q1,
    output logic [1:0] match_window_last_pix_q1,
    output logic match_window_valid_q2,
    output logic match_window_above_q,
    output logic [1:0] match_window_last_pix_q2,
    output logic [NumComp-1:0] match_window_wide_q2,
    output udc_pixel_t [GroupPix-1:0] match_window_pix_q2,
    output logic match_window_staged_q,
    output udc_pixel_t match_window_staged_pix_q,
    output logic [NumComp-1:0] match_window_staged_wide_q,
    output logic match_select_valid_q3,
    output logic match_select_enable_q3,
    output logic [1:0] match_select_last_pix_q3,
    output logic [GroupPix-1:0][HistoryHistEntries-1:0][QpW-1:0] match_select_least_q3,
    output udc_pixel_t [HistoryHistEntries-1:0] match_select_colour_q3
);

  localparam int unsigned Entries = HistoryHistEntries;
  localparam int unsigned LookupCountW = $clog2(HistoryLag);

  // COLOUR INPUTS
  udc_pixel_t [GroupPix-1:0] group_pix;
  udc_pixel_t [ Entries-1:0] history;

  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      group_pix[j] = luma_trim(ife_ich_group.pix[j]);
    end
    for (int e = 0; e < Entries; e++) begin
      history[e] = luma_trim(store_match_colour_q[e]);
    end
  end

  // SET REGISTERS
  // A set is written CfgSettleCycles or more before its first group arrives, so what the
  // lookup needs from it is registered and no path runs from cfg_sets into the comparators.
  // The registers of a set load in the cycle after it is written, on its bit of cfg_sets_load.
  logic [1:0][NumComp-1:0] set_wide_d;
  logic [1:0][NumComp-1:0] set_wide_q;
  logic [1:0]              set_enable_d;
  logic [1:0]              set_enable_q;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      set_enable_d[set] = cfg_sets[set].ich_en && (cfg_sets[set].chroma == Chroma444);
      for (int c = 0; c < NumComp; c++) begin
        set_wide_d[set][c] = (c != 0) && !cfg_sets[set].ycbcr;
      end
    end
  end

  for (genvar set = 0; set < 2; set++) begin : gen_set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_wide_q[set]   <= '0;
        set_enable_q[set] <= 1'b0;
      end else if (cfg_sets_load[set]) begin
        set_wide_q[set]   <= set_wide_d[set];
        set_enable_q[set] <= set_enable_d[set];
      end
    end
  end

  // STAGE 0: ARRIVAL
  udc_gtag_t                     tag_d1;
  udc_ich_stage_t                stage_d1;
  udc_pixel_t     [GroupPix-1:0] pix_d1;

  assign tag_d1               = ife_ich_group.tag;
  assign stage_d1.slice_first = tag_d1.slice_first;
  assign stage_d1.first_line  = tag_d1.first_line;
  assign stage_d1.last_pix    = tag_d1.last_pix;
  assign stage_d1.enable      = set_enable_q[tag_d1.set_id];
  assign stage_d1.wide        = set_wide_q[tag_d1.set_id];

  // padding repeats the last real pixel
  always_comb begin
    for (int j = 0; j < GroupPix; j++) begin
      pix_d1[j] = (j > int'(tag_d1.last_pix)) ? group_pix[tag_d1.last_pix] : group_pix[j];
    end
  end

  // STAGE 1 REGISTERS
  logic                          valid_q1;
  udc_ich_stage_t                stage_q1;
  udc_pixel_t     [GroupPix-1:0] pix_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else if (ife_ich_group_valid || valid_q1) begin
      valid_q1 <= ife_ich_group_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q1 <= StageIdle;
    end else if (ife_ich_group_valid) begin
      stage_q1 <= stage_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (ife_ich_group_valid) begin
      pix_q1 <= pix_d1;
    end
  end

  // STAGE 2 REGISTERS
  logic                          valid_q2;
  udc_ich_stage_t                stage_q2;
  udc_pixel_t     [GroupPix-1:0] pix_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else if (valid_q1 || valid_q2) begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q2 <= StageIdle;
    end else if (valid_q1) begin
      stage_q2 <= stage_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      pix_q2 <= pix_q1;
    end
  end

  // STAGE 3 REGISTERS
  logic       valid_q3;
  logic       enable_q3;
  logic [1:0] last_pix_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else if (valid_q2 || valid_q3) begin
      valid_q3 <= valid_q2;
    end
  end

  // A group that starts a slice sees an empty history, so it never hits. Its lookups are
  // not gated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q3   <= 1'b0;
      last_pix_q3 <= '0;
    end else if (valid_q2) begin
      enable_q3   <= stage_q2.enable && !stage_q2.slice_first;
      last_pix_q3 <= stage_q2.last_pix;
    end
  end

  // STAGED LOOKUP
  // Pixels 1 and 2 of a group come from the stage registers, so they are known a cycle
  // before their lookup and are registered then. This keeps the lookup decode off the
  // comparator inputs, which see a two-way mux with a registered select.
  logic                     next_second;  // pixel 1 of the arriving group
  logic                     next_third;  // pixel 2 of the group at stage 1
  logic                     next_above;  // window of the group at stage 1
  logic                     staged_q;
  udc_pixel_t               staged_pix_q;
  logic       [NumComp-1:0] staged_wide_q;
  logic                     staged_slice_first_q;
  logic                     above_q;
  logic                     shared_staged_q;
  udc_pixel_t               shared_pix_q;
  logic       [NumComp-1:0] shared_wide_q;

  assign next_second = ife_ich_group_valid && (tag_d1.last_pix != 2'd0);
  assign next_third  = valid_q1 && (stage_q1.last_pix == 2'd2);
  assign next_above  = valid_q1 && !stage_q1.first_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= 1'b0;
    end else if (next_second || next_third || staged_q) begin
      staged_q <= next_second || next_third;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_wide_q        <= '0;
      staged_slice_first_q <= 1'b1;
    end else if (next_second || next_third) begin
      staged_wide_q        <= next_third ? stage_q1.wide : stage_d1.wide;
      staged_slice_first_q <= next_third ? stage_q1.slice_first : stage_d1.slice_first;
    end
  end

  always_ff @(posedge clk) begin
    if (next_second || next_third) begin
      staged_pix_q <= next_third ? pix_q1[GroupPix-1] : pix_d1[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= 1'b0;
    end else if (next_above || above_q) begin
      above_q <= next_above;
    end
  end

  // The window's shared comparators take pixel 2 of the group at stage 2 while it compares
  // the line above, whichever pixel the lookup serves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_staged_q <= 1'b0;
      shared_wide_q   <= '0;
    end else if (next_above || next_second || next_third || shared_staged_q) begin
      shared_staged_q <= next_above || next_second || next_third;
      shared_wide_q   <= (next_above || next_third) ? stage_q1.wide : stage_d1.wide;
    end
  end

  always_ff @(posedge clk) begin
    if (next_above || next_second || next_third) begin
      shared_pix_q <= (next_above || next_third) ? pix_q1[GroupPix-1] : pix_d1[1];
    end
  end

  // HISTORY LOOKUP
  // The history seen by the lookups of group n is H(n - 4). The store holds back the update
  // of group n - 3 and applies it in the cycle of the last lookup of group n.
  // Pixel p is looked up in the cycle p after the group arrives, pixel 0 straight from the
  // port, so every lookup is done by cycle 2 and the select reads only slots and the QP.
  // A group keeps the next one back by its real pixels, so lookups never overlap.
  udc_ich_lookup_t                             lookup;
  logic                                        lookup_slice_first;
  udc_pixel_t                                  lookup_pix;
  logic            [     NumComp-1:0]          lookup_wide;
  logic            [     Entries-1:0][QpW-1:0] lookup_least;
  logic            [LookupCountW-1:0]          lookup_count_q;

  assign lookup = lookup_decode(
      ife_ich_group_valid, tag_d1.last_pix, valid_q1, stage_q1.last_pix, valid_q2, stage_q2.last_pix
  );

  assign lookup_pix = staged_q ? staged_pix_q : pix_d1[0];
  assign lookup_wide = staged_q ? staged_wide_q : stage_d1.wide;
  assign lookup_slice_first = staged_q ? staged_slice_first_q : stage_d1.slice_first;

  for (genvar k = 0; k < Entries; k++) begin : g_lookup
    assign lookup_least[k] = entry_least(
        lookup_pix, history[k], lookup_wide, store_match_valid_q[k]
    );
  end

  assign match_store_clear_d = lookup.last && lookup_slice_first;
  assign match_store_apply_d = lookup.last && !lookup_slice_first &&
      (lookup_count_q == LookupCountW'(HistoryLag - 1));

  // groups of the slice looked up so far, up to the lag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_count_q <= '0;
    end else if (lookup.last) begin
      if (lookup_slice_first) begin
        lookup_count_q <= LookupCountW'(1);
      end else if (lookup_count_q != LookupCountW'(HistoryLag - 1)) begin
        lookup_count_q <= lookup_count_q + LookupCountW'(1);
      end
    end
  end

  // The colours are kept for the select, because the history moves on after the last lookup.
  udc_pixel_t [Entries-1:0] history_snapshot_q;

  always_ff @(posedge clk) begin
    if (lookup.last) begin
      history_snapshot_q <= history;
    end
  end

  // RESULT SLOTS
  // The real pixels of a group fill the slots up to slot 2, so that the next group,
  // which can follow a short group by one cycle, overwrites only slots already read.
  logic [GroupPix-1:0][Entries-1:0][QpW-1:0] slot_least_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < GroupPix; s++) begin
      if (lookup.write[s]) begin
        slot_least_q[s] <= lookup_least;
      end
    end
  end

  // OUTPUTS
  assign match_window_set_wide_q    = set_wide_q;
  assign match_window_valid_q1      = valid_q1;
  assign match_window_last_pix_q1   = stage_q1.last_pix;
  assign match_window_valid_q2      = valid_q2;
  assign match_window_above_q       = above_q;
  assign match_window_last_pix_q2   = stage_q2.last_pix;
  assign match_window_wide_q2       = stage_q2.wide;
  assign match_window_pix_q2        = pix_q2;
  assign match_window_staged_q      = shared_staged_q;
  assign match_window_staged_pix_q  = shared_pix_q;
  assign match_window_staged_wide_q = shared_wide_q;
  assign match_select_valid_q3      = valid_q3;
  assign match_select_enable_q3     = enable_q3;
  assign match_select_last_pix_q3   = last_pix_q3;
  assign match_select_least_q3      = slot_least_q;
  assign match_select_colour_q3     = history_snapshot_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{cfg_sets, tag_d1};

  // The staged registers stand in for the decoded pixel and the stage 2 line flag.
  logic unused_fields;
  assign unused_fields = ^{lookup.pixel, stage_q2.first_line};

endmodule
