// Cover points of the test plan, bound to the encoder top for the coverage build.
module udc_tb_cover
  import udc_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    // register bus and links
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic                                  pready,
    input logic                                  pslverr,
    input logic          [        11:0]          paddr,
    input logic          [        31:0]          pwdata,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic                                  m_axis_tlast,
    // configuration
    input logic                                  derive_done,
    input udc_status_e                           derive_code,
    input logic                                  bind_frame,
    input udc_cfg_t                              ready_set,
    input logic          [         1:0]          set_busy,
    input udc_cfg_sets_t                         cfg_sets,
    // sticky events
    input logic                                  ife_stat_framing,
    input logic          [NumCores-1:0]          core_stat_underflow,
    input logic                                  cfg_stat_done,
    input logic                                  cfg_stat_error,
    input logic                                  pkt_stat_frame_done,
    // coded groups and rate controller of every core
    input logic          [NumCores-1:0]          coded_valid,
    input udc_cgroup_t   [NumCores-1:0]          coded,
    input logic          [NumCores-1:0]          size_valid,
    input logic signed   [NumCores-1:0][RcW-1:0] size_fill,            // C(n)
    input logic signed   [NumCores-1:0][RcW-1:0] size_rate_sum,        // R(n) + J x rq
    input logic signed   [NumCores-1:0][RcW-1:0] size_room,            // E(n)
    input logic signed   [NumCores-1:0][RcW-1:0] size_removal          // R(n - K)
);

  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrCommit = 12'h00C;
  localparam logic [11:0] AddrPicSize = 12'h020;
  localparam logic [11:0] AddrThreshLast = 12'h05C;
  localparam int NearFullTenths = 9;  // signed, so that a negative F(n) compares as such

  // RESET SEEN
  // Flops start random, so no point is counted before the first reset. The initial
  // value serves simulation only.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  logic active;

  assign active = rst_n && reset_seen_q;

  // STATUS CODES
  // Codes 10 and 11 are never raised. Every point is written out, because the
  // coverage file merges the points of a generate loop into one.
  logic code_done;

  assign code_done = active && derive_done;

  status_0_c :
  cover property (@(posedge clk) code_done && derive_code == StatusOk);

  status_1_c :
  cover property (@(posedge clk) code_done && derive_code == StatusSliceWidth);

  status_2_c :
  cover property (@(posedge clk) code_done && derive_code == StatusPicWidth);

  status_3_c :
  cover property (@(posedge clk) code_done && derive_code == StatusSliceHeight);

  status_4_c :
  cover property (@(posedge clk) code_done && derive_code == StatusPicHeight);

  status_5_c :
  cover property (@(posedge clk) code_done && derive_code == StatusBpc);

  status_6_c :
  cover property (@(posedge clk) code_done && derive_code == StatusFormat);

  status_7_c :
  cover property (@(posedge clk) code_done && derive_code == StatusBpp);

  status_8_c :
  cover property (@(posedge clk) code_done && derive_code == StatusForcedSize);

  status_9_c :
  cover property (@(posedge clk) code_done && derive_code == StatusLatency);

  // FORMATS AND DEPTHS
  logic frame_rgb;
  logic frame_444;
  logic frame_422;
  logic frame_420;
  logic frame_8;
  logic frame_10;
  logic frame_12;

  assign frame_rgb = active && bind_frame && ready_set.chroma == Chroma444 && !ready_set.ycbcr;
  assign frame_444 = active && bind_frame && ready_set.chroma == Chroma444 && ready_set.ycbcr;
  assign frame_422 = active && bind_frame && ready_set.chroma == Chroma422;
  assign frame_420 = active && bind_frame && ready_set.chroma == Chroma420;
  assign frame_8   = ready_set.bpc == BpcW'(8);
  assign frame_10  = ready_set.bpc == BpcW'(10);
  assign frame_12  = ready_set.bpc == BpcW'(12);

  format_rgb_8_c :
  cover property (@(posedge clk) frame_rgb && frame_8);

  format_rgb_10_c :
  cover property (@(posedge clk) frame_rgb && frame_10);

  format_rgb_12_c :
  cover property (@(posedge clk) frame_rgb && frame_12);

  format_444_8_c :
  cover property (@(posedge clk) frame_444 && frame_8);

  format_444_10_c :
  cover property (@(posedge clk) frame_444 && frame_10);

  format_444_12_c :
  cover property (@(posedge clk) frame_444 && frame_12);

  format_422_8_c :
  cover property (@(posedge clk) frame_422 && frame_8);

  format_422_10_c :
  cover property (@(posedge clk) frame_422 && frame_10);

  format_422_12_c :
  cover property (@(posedge clk) frame_422 && frame_12);

  format_420_8_c :
  cover property (@(posedge clk) frame_420 && frame_8);

  format_420_10_c :
  cover property (@(posedge clk) frame_420 && frame_10);

  format_420_12_c :
  cover property (@(posedge clk) frame_420 && frame_12);

  tools_444_c :
  cover property (@(posedge clk) active && bind_frame && ready_set.ich_en && ready_set.bp_en);

  // MODES
  logic [NumCores-1:0] group_map;
  logic [NumCores-1:0] group_bp_vector;
  logic [NumCores-1:0] group_bp_repeat;
  logic [NumCores-1:0] group_mid;
  logic [NumCores-1:0] group_ich;

  for (genvar core = 0; core < NumCores; core++) begin : g_mode
    assign group_map[core] = coded_valid[core] && coded[core].mode == ModeMap;
    assign group_bp_vector[core] = coded_valid[core] && coded[core].mode == ModeBp &&
        !coded[core].bp.repeat_vector;
    assign group_bp_repeat[core] = coded_valid[core] && coded[core].mode == ModeBp &&
        coded[core].bp.repeat_vector;
    assign group_mid[core] = coded_valid[core] && coded[core].mode == ModeMid;
    assign group_ich[core] = coded_valid[core] && coded[core].mode == ModeIch;
  end

  mode_map_c :
  cover property (@(posedge clk) active && |group_map);

  mode_bp_vector_c :
  cover property (@(posedge clk) active && |group_bp_vector);

  mode_bp_repeat_c :
  cover property (@(posedge clk) active && |group_bp_repeat);

  mode_mid_c :
  cover property (@(posedge clk) active && |group_mid);

  mode_ich_c :
  cover property (@(posedge clk) active && |group_ich);

  // FIRST GROUP OF A SLICE
  // Every column, in the first slice row of a frame and in a later one
  logic [NumCores-1:0] first_top_row;
  logic [NumCores-1:0] first_later_row;

  for (genvar core = 0; core < NumCores; core++) begin : g_first
    assign first_top_row[core] = coded_valid[core] && coded[core].tag.slice_first &&
        coded[core].tag.frame_first;
    assign first_later_row[core] = coded_valid[core] && coded[core].tag.slice_first &&
        !coded[core].tag.frame_first;
  end

  slice_first_top_0_c :
  cover property (@(posedge clk) active && first_top_row[0]);

  slice_first_later_0_c :
  cover property (@(posedge clk) active && first_later_row[0]);

  slice_first_top_1_c :
  cover property (@(posedge clk) active && first_top_row[1]);

  slice_first_later_1_c :
  cover property (@(posedge clk) active && first_later_row[1]);

  slice_first_top_2_c :
  cover property (@(posedge clk) active && first_top_row[2]);

  slice_first_later_2_c :
  cover property (@(posedge clk) active && first_later_row[2]);

  slice_first_top_3_c :
  cover property (@(posedge clk) active && first_top_row[3]);

  slice_first_later_3_c :
  cover property (@(posedge clk) active && first_later_row[3]);

  // BUSY AFTER FLAT, BUFFER NEARLY FULL
  // A slice that has coded a flat group and then a busy one reaches F(n) of at
  // least 90% of cap(n) - R(n - K). The size stage trails the coded group by a
  // few groups, which does not matter for a flag held to the end of the slice.
  logic [NumCores-1:0] near_full;

  for (genvar core = 0; core < NumCores; core++) begin : g_fill
    logic                  flat_seen_q;
    logic                  busy_after_flat_q;
    logic signed [RcW+3:0] rate_sum;
    logic signed [RcW+3:0] room;
    logic signed [RcW+3:0] removal;
    logic signed [RcW+3:0] fill;
    logic signed [RcW+3:0] cap;
    logic signed [RcW+3:0] headroom;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flat_seen_q       <= 1'b0;
        busy_after_flat_q <= 1'b0;
      end else if (coded_valid[core]) begin
        flat_seen_q <= coded[core].flat || (flat_seen_q && !coded[core].tag.slice_first);
        busy_after_flat_q <= (!coded[core].flat && flat_seen_q && !coded[core].tag.slice_first) ||
            (busy_after_flat_q && !coded[core].tag.slice_first);
      end
    end

    // Elements of a signed packed array are unsigned, so each is made signed here.
    assign rate_sum = (RcW + 4)'($signed(size_rate_sum[core]));
    assign room = (RcW + 4)'($signed(size_room[core]));
    assign removal = (RcW + 4)'($signed(size_removal[core]));
    assign cap = (rate_sum < room) ? rate_sum : room;
    assign fill = (RcW + 4)'($signed(size_fill[core])) - removal;
    assign headroom = cap - removal;
    assign near_full[core] = size_valid[core] && busy_after_flat_q && headroom > 0 &&
        10 * fill >= NearFullTenths * headroom;
  end

  busy_after_flat_near_full_c :
  cover property (@(posedge clk) active && |near_full);

  // 4:2:0 WITH AN ODD LINE COUNT
  // Only the last line of such a picture carries both chroma components.
  logic [NumCores-1:0] both_chroma_420;

  for (genvar core = 0; core < NumCores; core++) begin : g_odd
    assign both_chroma_420[core] = coded_valid[core] && coded[core].tag.chroma_lines == 2'b11 &&
        cfg_sets[coded[core].tag.set_id].chroma == Chroma420;
  end

  chroma_420_odd_lines_c :
  cover property (@(posedge clk) active && |both_chroma_420);

  // REGISTER WRITE MID-FRAME
  logic apb_write;

  assign apb_write = psel && penable && pwrite && pready && !pslverr;

  pending_write_mid_frame_c :
  cover property (@(posedge clk) active && apb_write && |set_busy &&
      (paddr == AddrCtrl || (paddr >= AddrPicSize && paddr <= AddrThreshLast)));

  commit_mid_frame_c :
  cover property (@(posedge clk) active && apb_write && |set_busy && paddr == AddrCommit && pwdata[0]);

  // BACKPRESSURE AT A LINE END
  line_end_stall_c :
  cover property (@(posedge clk) active && m_axis_tvalid && !m_axis_tready && m_axis_tlast);

  // STICKY EVENTS
  framing_event_c :
  cover property (@(posedge clk) active && ife_stat_framing);

  underflow_event_c :
  cover property (@(posedge clk) active && |core_stat_underflow);

  cfg_done_event_c :
  cover property (@(posedge clk) active && cfg_stat_done);

  cfg_error_event_c :
  cover property (@(posedge clk) active && cfg_stat_error);

  frame_done_event_c :
  cover property (@(posedge clk) active && pkt_stat_frame_done);

endmodule

bind udc_top udc_tb_cover u_tb_cover (
    .clk(clk),
    .rst_n(rst_sync_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .pslverr(pslverr),
    .paddr(paddr),
    .pwdata(pwdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .derive_done(u_cfg.derive_done),
    .derive_code(u_cfg.derive_code),
    .bind_frame(u_cfg.bind_frame),
    .ready_set(u_cfg.ready_q),
    .set_busy(u_cfg.set_busy_q),
    .cfg_sets(cfg_sets),
    .ife_stat_framing(ife_stat_framing),
    .core_stat_underflow(core_stat_underflow),
    .cfg_stat_done(cfg_stat_done),
    .cfg_stat_error(cfg_stat_error),
    .pkt_stat_frame_done(pkt_stat_frame_done),
    .coded_valid({
      g_core[3].u_core.pred_ec_group_valid,
      g_core[2].u_core.pred_ec_group_valid,
      g_core[1].u_core.pred_ec_group_valid,
      g_core[0].u_core.pred_ec_group_valid
    }),
    .coded({
      g_core[3].u_core.pred_ec_group,
      g_core[2].u_core.pred_ec_group,
      g_core[1].u_core.pred_ec_group,
      g_core[0].u_core.pred_ec_group
    }),
    .size_valid({
      g_core[3].u_core.u_rc.pred_rc_size_valid,
      g_core[2].u_core.u_rc.pred_rc_size_valid,
      g_core[1].u_core.u_rc.pred_rc_size_valid,
      g_core[0].u_core.u_rc.pred_rc_size_valid
    }),
    .size_fill({
      g_core[3].u_core.u_rc.c_next,
      g_core[2].u_core.u_rc.c_next,
      g_core[1].u_core.u_rc.c_next,
      g_core[0].u_core.u_rc.c_next
    }),
    .size_rate_sum({
      g_core[3].u_core.u_rc.size_record_q.rate_sum,
      g_core[2].u_core.u_rc.size_record_q.rate_sum,
      g_core[1].u_core.u_rc.size_record_q.rate_sum,
      g_core[0].u_core.u_rc.size_record_q.rate_sum
    }),
    .size_room({
      g_core[3].u_core.u_rc.size_record_q.room,
      g_core[2].u_core.u_rc.size_record_q.room,
      g_core[1].u_core.u_rc.size_record_q.room,
      g_core[0].u_core.u_rc.size_record_q.room
    }),
    .size_removal({
      g_core[3].u_core.u_rc.size_record_q.removal,
      g_core[2].u_core.u_rc.size_record_q.removal,
      g_core[1].u_core.u_rc.size_record_q.removal,
      g_core[0].u_core.u_rc.size_record_q.removal
    })
);
