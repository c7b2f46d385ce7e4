// Assertions for the configuration unit.
module udc_cfg_chk
  import udc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic           [           11:0] paddr,
    input logic           [           31:0] pwdata,
    input logic           [            3:0] pstrb,
    input logic                             pready,
    input logic                             pslverr,
    input udc_cfg_sets_t                    cfg_sets,
    input logic           [            1:0] sets_load,
    input logic           [            1:0] set_busy,
    input logic                             start_ok,
    input logic                             start_drop,
    input logic                             set_id,
    input logic                             ife_cfg_start,
    input logic                             frame_valid,
    input logic                             frame_set,
    input logic                             pkt_cfg_frame_done,
    input logic                             pkt_cfg_frame_set,
    input logic                             stat_done,
    input logic                             stat_error,
    input logic                             regs_commit,
    input logic                             derive_done,
    input udc_status_e                      derive_code,
    input udc_cfg_state_e                   state,
    input udc_status_e                      code,
    input logic                             ready_valid,
    input udc_cfg_t                         ready_set,
    input logic           [SliceWidthW-1:0] ready_slice_width,
    input logic           [SliceGroupW-1:0] ready_slice_groups,
    input logic           [   ReserveW-1:0] ready_mux_reserve,
    input logic           [     DelayW-1:0] ready_drain_delay,
    input logic           [     DelayW-1:0] ready_removal_delay,
    input logic           [    BufferW-1:0] ready_buffer_size,
    input logic           [   LatencyW-1:0] ready_latency,
    input logic signed    [       LagW-1:0] ready_lag
);

  // Derivation length from the access phase of the commit to derive_done, in
  // cycles, for a configuration that passes the range checks and for one that
  // fails them.
  localparam int unsigned DeriveCycles = 442;
  localparam int unsigned DeriveRangeCycles = 23;
  localparam int unsigned CycleCountW = 10;
  localparam int unsigned LatencyBase = 128;

  // RESET SEEN
  // Checker only: state before the first reset is random in simulation, so
  // every property waits until reset has been asserted once.
  logic reset_seen_q;
  logic checking;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign checking = rst_n && reset_seen_q;

  // APB4
  apb_ready_access_a :
  assert property (@(posedge clk) disable iff (!checking) pready |-> psel && penable)
  else $error("pready outside an access phase");

  apb_error_ready_a :
  assert property (@(posedge clk) disable iff (!checking) pslverr |-> pready)
  else $error("pslverr without pready");

  apb_setup_access_a :
  assert property (@(posedge clk) disable iff (!checking) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  apb_held_a :
  assert property (@(posedge clk) disable iff (!checking) psel && !(penable && pready) |=> $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("address or data changed during a transfer");

  apb_reset_a :
  assert property (@(posedge clk) disable iff (!reset_seen_q) !rst_n |-> !pready)
  else $error("pready high in reset");

  // ACTIVE SETS
  // A set changes only in the cycle after its bind, and its load strobe is high in exactly
  // that cycle, so every copy of the set in the cores loads once per bind.
  logic bind_frame;
  logic [1:0] bind_q;

  assign bind_frame = ife_cfg_start && start_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_q <= '0;
    end else if (bind_frame || (bind_q != '0)) begin
      bind_q <= bind_frame ? {set_id, !set_id} : '0;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_set
    set_stable_a :
    assert property (@(posedge clk) disable iff (!checking) set_busy[s] |=> $stable(cfg_sets[s]))
    else $error("active set %0d changed while busy", s);

    set_write_a :
    assert property (@(posedge clk) disable iff (!checking) !$stable(cfg_sets[s]) |-> bind_q[s])
    else $error("active set %0d changed without a bind", s);

    set_load_a :
    assert property (@(posedge clk) disable iff (!checking) sets_load[s] == bind_q[s])
    else $error("load strobe of set %0d does not follow its bind", s);

    set_load_once_a :
    assert property (@(posedge clk) disable iff (!checking) sets_load[s] |=> !sets_load[s])
    else $error("load strobe of set %0d high for more than one cycle", s);
  end

  set_load_reset_a :
  assert property (@(posedge clk) disable iff (!reset_seen_q) !rst_n |-> sets_load == '0)
  else $error("set load strobe high in reset");

  start_excl_a :
  assert property (@(posedge clk) disable iff (!checking) !(start_ok && start_drop))
  else $error("start ok and drop together");

  start_free_a :
  assert property (@(posedge clk) disable iff (!checking) start_ok |-> !set_busy[set_id])
  else $error("offered set is busy");

  start_ok_a :
  assert property (@(posedge clk) disable iff (!checking) ife_cfg_start |-> start_ok)
  else $error("start of frame without start_ok");

  frame_bound_a :
  assert property (@(posedge clk) disable iff (!checking)
      ife_cfg_start |=> frame_valid && (frame_set == $past(
      set_id
  )) && set_busy[frame_set])
  else $error("bound frame not announced");

  frame_valid_a :
  assert property (@(posedge clk) disable iff (!checking) frame_valid |-> $past(ife_cfg_start))
  else $error("frame announced without a start");

  frame_done_a :
  assert property (@(posedge clk) disable iff (!checking)
      pkt_cfg_frame_done |-> set_busy[pkt_cfg_frame_set])
  else $error("frame done for a free set");

  // DERIVATION
  stat_excl_a :
  assert property (@(posedge clk) disable iff (!checking) !(stat_done && stat_error))
  else $error("derivation reported valid and error");

  stat_event_a :
  assert property (@(posedge clk) disable iff (!checking)
      (stat_done == (derive_done && (derive_code == StatusOk))) &&
      (stat_error == (derive_done && (derive_code != StatusOk))))
  else $error("derivation event does not match the ending derivation");

  commit_busy_a :
  assert property (@(posedge clk) disable iff (!checking) regs_commit |=> state == CfgBusy)
  else $error("commit did not make the configuration busy");

  publish_state_a :
  assert property (@(posedge clk) disable iff (!checking)
      derive_done && !regs_commit |=> state == ((code == StatusOk) ? CfgValid : CfgError))
  else $error("ending derivation not published");

  publish_code_a :
  assert property (@(posedge clk) disable iff (!checking) derive_done |=> code == $past(
      derive_code
  ))
  else $error("status code is not the one of the ending derivation");

  code_held_a :
  assert property (@(posedge clk) disable iff (!checking) !derive_done |=> $stable(code))
  else $error("status code changed without an ending derivation");

  ready_publish_a :
  assert property (@(posedge clk) disable iff (!checking)
      derive_done && (derive_code == StatusOk) |=> ready_valid)
  else $error("valid derivation did not make its set ready");

  ready_held_a :
  assert property (@(posedge clk) disable iff (!checking)
      !(derive_done && (derive_code == StatusOk)) |=> $stable(
      ready_set
  ) && $stable(
      ready_valid
  ))
  else $error("ready set changed without a valid derivation");

  state_code_a :
  assert property (@(posedge clk) disable iff (!checking)
      !(((state == CfgValid) && (code != StatusOk)) || ((state == CfgError) && (code == StatusOk))))
  else $error("status code disagrees with the configuration state");

  ready_set_a :
  assert property (@(posedge clk) disable iff (!checking)
      ready_valid |-> (32'(ready_latency) <= 2 * 32'(ready_slice_width) + LatencyBase) &&
      (ready_removal_delay != '0) && (ready_buffer_size >= BufferW'(ready_mux_reserve)) &&
      (SliceGroupW'(ready_drain_delay) < ready_slice_groups) && (ready_lag >= 0))
  else $error("ready set breaks a validation rule");

  // Cycles since the access phase of the last commit while the derivation runs.
  logic [CycleCountW-1:0] busy_cycles_q;
  logic                   range_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (regs_commit || (state == CfgBusy)) begin
      busy_cycles_q <= regs_commit ? CycleCountW'(1) :
          (&busy_cycles_q ? busy_cycles_q : busy_cycles_q + CycleCountW'(1));
    end
  end

  assign range_fail = (derive_code >= StatusSliceWidth) && (derive_code <= StatusBpp);

  derive_bound_a :
  assert property (@(posedge clk) disable iff (!checking)
      (state == CfgBusy) |-> (busy_cycles_q <= CycleCountW'(DeriveCycles)))
  else $error("derivation longer than %0d cycles", DeriveCycles);

  derive_length_a :
  assert property (@(posedge clk) disable iff (!checking)
      derive_done |-> (state == CfgBusy) &&
      (busy_cycles_q == CycleCountW'(range_fail ? DeriveRangeCycles : DeriveCycles)))
  else $error("derivation ended after %0d cycles", busy_cycles_q);

  // COVERAGE
  commit_at_done_c :
  cover property (@(posedge clk) disable iff (!checking) regs_commit && derive_done);

  commit_before_done_c :
  cover property (@(posedge clk) disable iff (!checking)
      regs_commit && (state == CfgBusy) && (busy_cycles_q == CycleCountW'(DeriveCycles - 1)));

  start_at_done_c :
  cover property (@(posedge clk) disable iff (!checking) ife_cfg_start && derive_done);

  both_busy_c :
  cover property (@(posedge clk) disable iff (!checking) &set_busy);

endmodule

bind udc_cfg udc_cfg_chk u_cfg_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pready             (pready),
    .pslverr            (pslverr),
    .cfg_sets           (cfg_sets),
    .sets_load          (cfg_sets_load),
    .set_busy           (set_busy_q),
    .start_ok           (cfg_ife_start_ok),
    .start_drop         (cfg_ife_start_drop),
    .set_id             (cfg_ife_set_id),
    .ife_cfg_start      (ife_cfg_start),
    .frame_valid        (cfg_pkt_frame_valid),
    .frame_set          (cfg_pkt_frame_set),
    .pkt_cfg_frame_done (pkt_cfg_frame_done),
    .pkt_cfg_frame_set  (pkt_cfg_frame_set),
    .stat_done          (cfg_stat_done),
    .stat_error         (cfg_stat_error),
    .regs_commit        (regs_commit),
    .derive_done        (derive_done),
    .derive_code        (derive_code),
    .state              (state_q),
    .code               (code_q),
    .ready_valid        (ready_valid_q),
    .ready_set          (ready_q),
    .ready_slice_width  (ready_q.slice_width),
    .ready_slice_groups (ready_q.slice_groups),
    .ready_mux_reserve  (ready_q.mux_reserve),
    .ready_drain_delay  (ready_q.drain_delay),
    .ready_removal_delay(ready_q.removal_delay),
    .ready_buffer_size  (ready_q.buffer_size),
    .ready_latency      (ready_q.latency),
    .ready_lag          (ready_q.lag)
);
