// Input front end: framing, frame binding, padding and dealing of pixel beats to the columns.
module udc_ife
  import udc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rst_ife_run,
    input  udc_cfg_sets_t                cfg_sets,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,
    input  logic          [ InBeatW-1:0] s_axis_tdata,
    input  logic                         s_axis_tuser,
    input  logic                         s_axis_tlast,
    input  logic                         cfg_ife_start_ok,
    input  logic                         cfg_ife_start_drop,
    input  logic                         cfg_ife_set_id,
    input  logic          [LatencyW-1:0] cfg_ife_start_latency,
    output logic                         ife_cfg_start,
    output logic          [NumCores-1:0] ife_core_group_valid,
    output udc_sgroup_t   [NumCores-1:0] ife_core_group,
    input  logic          [NumCores-1:0] rbuf_ife_stop,
    output logic                         ife_stat_framing
);

  localparam int unsigned OccW = $clog2(DealPixels + 1);
  localparam int unsigned SegBeatW = $clog2(MaxSliceWidth / BeatPix);
  localparam int unsigned SegCountW = SegBeatW + 1;
  localparam int unsigned ColCountW = ColW + 1;

  typedef enum logic [1:0] {
    StIdle  = 2'd0,  // outside a frame, beats dropped
    StFrame = 2'd1,  // beats dealt to the columns
    StDone  = 2'd2,  // all lines in, the next beat must start a frame
    StPad   = 2'd3   // padding the rest of a broken frame
  } state_e;

  // FRAMING STATE
  state_e                                state_q;
  state_e                                state_d;
  logic                                  frame_set_q;
  logic                                  frame_push_q;
  logic       [  SegBeatW-1:0]           seg_beat_q;
  logic       [      ColW-1:0]           col_q;
  logic       [PicHeightW-1:0]           pic_line_q;
  logic                                  framing_q;
  logic       [  LatencyW-1:0]           hold_left_q;

  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t                              cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic       [ SegCountW-1:0]           seg_beats;
  logic                                  seg_last;
  logic                                  line_last;
  logic                                  frame_last;
  logic                                  admit;
  logic                                  outside;
  logic                                  frame_end;
  logic                                  hold_done;
  logic                                  sof_take;
  logic                                  sof_blocked;
  logic                                  accept;
  logic                                  start;
  logic                                  frame_beat;
  logic                                  pad_beat;
  logic                                  advance;
  logic                                  tlast_error;
  logic                                  sof_error;
  logic                                  extra_error;
  logic                                  start_error;
  logic                                  framing_error;

  // DEALING
  logic       [  NumCores-1:0][OccW-1:0] occ_q;
  logic                                  deal_valid;
  logic       [      ColW-1:0]           deal_col;
  logic                                  deal_set_id;
  logic                                  csc_deal_valid_q2;
  logic       [      ColW-1:0]           csc_deal_col_q2;
  udc_pixel_t [   BeatPix-1:0]           csc_deal_pix_q2;
  logic       [  NumCores-1:0]           ife_deal_frame_valid;

  // GEOMETRY OF THE FRAME IN HAND
  assign cfg = cfg_sets[frame_set_q];
  assign seg_beats = SegCountW'(cfg.slice_width >> 2);
  assign seg_last = (SegCountW'(seg_beat_q) == seg_beats - 1'b1);
  assign line_last = seg_last && (ColCountW'(col_q) == cfg.slice_cols - 1'b1);
  assign frame_last = line_last && (pic_line_q == cfg.pic_height - 1'b1);

  // ADMISSION
  // The column of the next beat takes it while it holds fewer than dlim
  // pixels that have not been issued, counted from acceptance.
  assign admit = (occ_q[col_q] < OccW'(cfg.deal_limit));
  assign outside = (state_q == StIdle) || (state_q == StDone);

  // tready looks at tuser, because a start of frame must stay on the bus
  // until it can be taken. Inside a frame it ends the frame and waits for the
  // padding, outside a frame it waits for the set decision and the hold. The
  // synchronized reset gates tready directly, so the port is low in reset and
  // takes a beat in the first cycle after the release.
  assign sof_take = cfg_ife_start_drop || (cfg_ife_start_ok && hold_done);
  assign sof_blocked = !outside || !sof_take;
  assign s_axis_tready = rst_ife_run && !(s_axis_tuser && sof_blocked) && ((state_q != StFrame) || admit);

  assign accept = s_axis_tvalid && s_axis_tready;
  assign start = accept && outside && s_axis_tuser && cfg_ife_start_ok;
  assign frame_beat = accept && (state_q == StFrame);
  assign pad_beat = (state_q == StPad) && admit;
  assign advance = frame_beat || pad_beat;
  assign ife_cfg_start = start;

  // FRAMING ERRORS
  // The first beat of a frame is never the end of a line, so tlast on it is
  // an early end whatever the new set holds.
  assign tlast_error = frame_beat && (s_axis_tlast != line_last);
  assign sof_error = (state_q == StFrame) && s_axis_tvalid && s_axis_tuser;
  assign extra_error = accept && (state_q == StDone) && !s_axis_tuser;
  assign start_error = start && s_axis_tlast;
  assign framing_error = tlast_error || sof_error || extra_error || start_error;

  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle, StDone: begin
        if (start) begin
          state_d = start_error ? StPad : StFrame;
        end else if (accept) begin
          state_d = StIdle;
        end
      end
      StFrame: begin
        if (sof_error) begin
          state_d = StPad;
        end else if (frame_beat) begin
          if (frame_last) begin
            state_d = tlast_error ? StIdle : StDone;
          end else if (tlast_error) begin
            state_d = StPad;
          end
        end
      end
      StPad: begin
        if (pad_beat && frame_last) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_set_q <= 1'b0;
    end else if (start) begin
      frame_set_q <= cfg_ife_set_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_q <= 1'b0;
    end else if (framing_error || framing_q) begin
      framing_q <= framing_error;
    end
  end

  assign ife_stat_framing = framing_q;

  // START HOLD
  // A start under a smaller D than the previous frame's waits until D_prev - D
  // cycles after that frame's last beat or padding beat, so the older frame's
  // tail cannot make it late. The count holds D_prev - 1 in the cycle after
  // that beat. Dropped frames neither wait nor restart it.
  assign frame_end = advance && frame_last;
  assign hold_done = (hold_left_q <= cfg_ife_start_latency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left_q <= '0;
    end else if (frame_end || (hold_left_q != '0)) begin
      hold_left_q <= frame_end ? cfg.latency - 1'b1 : hold_left_q - 1'b1;
    end
  end

  // POSITION OF THE NEXT BEAT
  // The start beat is beat 0 of column 0, so the count resumes at beat 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_beat_q <= '0;
      col_q      <= '0;
      pic_line_q <= '0;
    end else if (start || advance) begin
      if (start) begin
        seg_beat_q <= SegBeatW'(1);
        col_q      <= '0;
        pic_line_q <= '0;
      end else if (!seg_last) begin
        seg_beat_q <= seg_beat_q + 1'b1;
      end else begin
        seg_beat_q <= '0;
        col_q      <= line_last ? '0 : col_q + 1'b1;
        if (line_last) begin
          pic_line_q <= pic_line_q + 1'b1;
        end
      end
    end
  end

  // FRAME BINDING
  // The set is copied into its slot in the start cycle, so the columns of
  // the frame are known one cycle later, ahead of its first pixels.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_push_q <= 1'b0;
    end else if (start || frame_push_q) begin
      frame_push_q <= start;
    end
  end

  for (genvar col = 0; col < NumCores; col++) begin : gen_frame_push
    assign ife_deal_frame_valid[col] = frame_push_q && (ColCountW'(unsigned'(col)) < cfg.slice_cols);
  end

  // OCCUPANCY
  assign deal_valid  = start || advance;
  assign deal_col    = start ? '0 : col_q;
  assign deal_set_id = start ? cfg_ife_set_id : frame_set_q;

  for (genvar col = 0; col < NumCores; col++) begin : gen_occ
    logic            dealt;
    logic [OccW-1:0] issued;

    assign dealt = deal_valid && (deal_col == ColW'(unsigned'(col)));
    assign issued = ife_core_group_valid[col] ? OccW'(ife_core_group[col].tag.last_pix) + 1'b1 : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occ_q[col] <= '0;
      end else if (dealt || ife_core_group_valid[col]) begin
        occ_q[col] <= occ_q[col] + (dealt ? OccW'(BeatPix) : '0) - issued;
      end
    end
  end

  // COLOUR TRANSFORM
  udc_ife_csc u_csc (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_sets         (cfg_sets),
      .ife_csc_valid    (deal_valid),
      .ife_csc_pad      (pad_beat),
      .ife_csc_set_id   (deal_set_id),
      .ife_csc_col      (deal_col),
      .ife_csc_data     (s_axis_tdata),
      .csc_deal_valid_q2(csc_deal_valid_q2),
      .csc_deal_col_q2  (csc_deal_col_q2),
      .csc_deal_pix_q2  (csc_deal_pix_q2)
  );

  // DEAL BUFFERS
  for (genvar col = 0; col < NumCores; col++) begin : gen_deal
    udc_ife_deal u_deal (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg_sets            (cfg_sets),
        .ife_deal_frame_valid(ife_deal_frame_valid[col]),
        .ife_deal_frame_set  (frame_set_q),
        .ife_deal_wr_valid   (csc_deal_valid_q2 && (csc_deal_col_q2 == ColW'(unsigned'(col)))),
        .ife_deal_wr_pix     (csc_deal_pix_q2),
        .rbuf_deal_stop      (rbuf_ife_stop[col]),
        .deal_ife_group_valid(ife_core_group_valid[col]),
        .deal_ife_group      (ife_core_group[col])
    );
  end

endmodule
