// Entropy coder: group syntax of the three substreams, stuffing and word packing.
module udc_ec
  import udc_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // A set carries fields for every unit, and this unit reads only its own.
    input  udc_cfg_sets_t                                        cfg_sets,
    input  logic                                                 pred_ec_group_valid,
    input  udc_cgroup_t                                          pred_ec_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 rc_ec_stuff_valid,
    input  logic          [       StuffW-1:0]                    rc_ec_stuff,
    output logic          [NumSubstreams-1:0][2:0]               ec_smux_count,
    output logic          [NumSubstreams-1:0][3:0][MuxWordW-1:0] ec_smux_words,
    output logic          [NumSubstreams-1:0]                    ec_smux_word_last,
    output logic                                                 ec_smux_len_valid,
    output udc_glen_t                                            ec_smux_len,
    output logic                                                 ec_stat_valid,
    output udc_gstat_t                                           ec_stat_group
);

  // FIELD WIDTHS
  localparam int unsigned HeadW = 11;  // flag, mode field and BP vector
  localparam int unsigned HeadLenW = 4;
  localparam int unsigned LumaPrefixW = 14;  // p + 1 ones and a zero, p up to 12
  localparam int unsigned ChromaPrefixW = 13;
  localparam int unsigned PrefixLenW = 4;
  localparam int unsigned PayloadW = 3 * 12;  // three samples of up to 12 bits
  localparam int unsigned PayloadLenW = 6;
  localparam int unsigned UnitBitsW = 64;  // bits of one unit
  localparam int unsigned BitsW = 2 * UnitBitsW;  // bits of one substream in one group
  localparam int unsigned MaxWords = 4;
  localparam int unsigned MaxWidth = 12;
  localparam int unsigned IndexBits = HistoryIndexW;

  localparam logic [2:0] MidField = 3'b100;
  localparam logic [3:0] IchField = 4'b1010;
  localparam logic [4:0] BpNewField = 5'b10110;
  localparam logic [4:0] BpRepeatField = 5'b10111;

  typedef struct packed {
    logic [ChromaPrefixW-1:0] prefix;       // MSB aligned
    logic [PrefixLenW-1:0]    prefix_len;
    logic [PayloadW-1:0]      payload;      // MSB aligned
    logic [PayloadLenW-1:0]   payload_len;
  } unit_code_t;

  // FUNCTIONS
  // Three values of one unit in width bits each, two's complement, earliest in the MSBs.
  function automatic logic [PayloadW-1:0] pack_values(
      input logic [GroupPix-1:0][ResidualW-1:0] values, input logic [WidthW-1:0] width);
    logic [PayloadW-1:0] result;
    logic [PayloadW-1:0] masked;
    result = '0;
    for (int w = 1; w <= MaxWidth; w++) begin
      if (width == WidthW'(w)) begin
        for (int j = 0; j < GroupPix; j++) begin
          masked = PayloadW'(values[j]) & ((PayloadW'(1) << w) - PayloadW'(1));
          result |= masked << (PayloadW - w * (j + 1));
        end
      end
    end
    return result;
  endfunction

  // A run of ones followed by a zero, MSB aligned.
  function automatic logic [LumaPrefixW-1:0] ones_then_zero(input logic [PrefixLenW-1:0] ones);
    return ~({LumaPrefixW{1'b1}} >> ones);
  endfunction

  function automatic logic [PayloadLenW-1:0] three_times(input logic [WidthW-1:0] width);
    return PayloadLenW'(width) + (PayloadLenW'(width) << 1);
  endfunction

  // STAGE 0: UNIT CODES
  logic       [       BpcW-1:0] depth;
  logic       [     WidthW-1:0] mid_luma_width;
  logic       [     WidthW-1:0] mid_chroma_width;
  logic                         p_mode;
  logic       [      HeadW-1:0] head_now;
  logic       [   HeadLenW-1:0] head_len_now;
  logic       [LumaPrefixW-1:0] luma_prefix_now;
  logic       [ PrefixLenW-1:0] luma_prefix_len_now;
  unit_code_t [    NumComp-1:0] unit_now;

  logic       [    NumComp-1:1] present_now;
  logic                         subsampled_now;
  logic                         shared_now;

  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t                     group_cfg;
  // verilator lint_on UNUSEDSIGNAL

  assign group_cfg = cfg_sets[pred_ec_group.tag.set_id];
  assign depth = group_cfg.bpc;
  assign subsampled_now = (group_cfg.chroma != Chroma444);
  assign shared_now = (group_cfg.chroma == Chroma420);
  assign present_now = subsampled_now ? pred_ec_group.unit_present[NumComp-1:1] : '1;

  // SUBSTREAM CLOSE
  // A substream closes at its last unit in the slice. With G even, group G - 1 codes no Cb
  // unit, so substream 1 closes one group early on a last line that carries Cb alone in
  // substream 1 (every 4:2:2 line, a 4:2:0 Cb line).
  logic                     close_early_now;
  logic [NumSubstreams-1:0] close_now;

  assign close_early_now = subsampled_now && !group_cfg.groups[0] &&
      (pred_ec_group.tag.line == LineW'(group_cfg.slice_height - 1'b1)) &&
      (pred_ec_group.tag.group == group_cfg.groups - GroupW'(2)) &&
      pred_ec_group.tag.chroma_lines[0] && !(shared_now && pred_ec_group.tag.chroma_lines[1]);
  assign close_now = {
    pred_ec_group.tag.slice_last,
    pred_ec_group.tag.slice_last || close_early_now,
    pred_ec_group.tag.slice_last
  };
  assign mid_luma_width = WidthW'(depth) - WidthW'(pred_ec_group.qp >> 1);
  assign mid_chroma_width = WidthW'(depth) - WidthW'((QpW'(pred_ec_group.qp) + QpW'(1)) >> 1);
  assign p_mode = (pred_ec_group.mode == ModeMap) || (pred_ec_group.mode == ModeBp);

  // Flag and mode field
  always_comb begin
    head_now     = '0;
    head_len_now = '0;
    case (pred_ec_group.mode)
      ModeMid: begin
        head_now     = {pred_ec_group.flat, MidField, 7'b0};
        head_len_now = HeadLenW'(4);
      end
      ModeIch: begin
        head_now     = {pred_ec_group.flat, IchField, 6'b0};
        head_len_now = HeadLenW'(5);
      end
      ModeBp: begin
        if (pred_ec_group.bp.repeat_vector) begin
          head_now     = {pred_ec_group.flat, BpRepeatField, 5'b0};
          head_len_now = HeadLenW'(6);
        end else begin
          head_now     = {pred_ec_group.flat, BpNewField, pred_ec_group.bp.vector_code};
          head_len_now = HeadLenW'(HeadW);
        end
      end
      default: begin
        head_now     = {pred_ec_group.flat, 10'b0};
        head_len_now = HeadLenW'(1);
      end
    endcase
  end

  // Luma prefix: '0' for p = 0, else p + 1 ones and a zero
  always_comb begin
    luma_prefix_now     = '0;
    luma_prefix_len_now = '0;
    if (p_mode) begin
      if (pred_ec_group.prefix[0] == '0) begin
        luma_prefix_len_now = PrefixLenW'(1);
      end else begin
        luma_prefix_now     = ones_then_zero(PrefixLenW'(pred_ec_group.prefix[0]) + PrefixLenW'(1));
        luma_prefix_len_now = PrefixLenW'(pred_ec_group.prefix[0]) + PrefixLenW'(2);
      end
    end
  end

  // Unit payloads, and the chroma prefixes of p ones and a zero
  always_comb begin
    for (int c = 0; c < NumComp; c++) begin
      unit_now[c] = '0;
      case (pred_ec_group.mode)
        ModeMid: begin
          unit_now[c].payload =
              pack_values(pred_ec_group.value[c], (c == 0) ? mid_luma_width : mid_chroma_width);
          unit_now[c].payload_len = three_times((c == 0) ? mid_luma_width : mid_chroma_width);
        end
        ModeIch: begin
          unit_now[c].payload = {pred_ec_group.ich_index[c], (PayloadW - IndexBits)'(0)};
          unit_now[c].payload_len = PayloadLenW'(IndexBits);
        end
        default: begin
          unit_now[c].payload = pack_values(pred_ec_group.value[c], pred_ec_group.width[c]);
          unit_now[c].payload_len = three_times(pred_ec_group.width[c]);
          if (c != 0) begin
            unit_now[c].prefix = ChromaPrefixW'(ones_then_zero(PrefixLenW'(pred_ec_group.prefix[c]))
                                                >> (LumaPrefixW - ChromaPrefixW));
            unit_now[c].prefix_len = PrefixLenW'(pred_ec_group.prefix[c]) + PrefixLenW'(1);
          end
        end
      endcase
    end
  end

  // Stage 1 registers
  logic                           e1_valid_q;
  udc_gtag_t                      e1_tag_q;
  logic       [          QpW-1:0] e1_qp_q;
  logic       [        HeadW-1:0] e1_head_q;
  logic       [     HeadLenW-1:0] e1_head_len_q;
  logic       [  LumaPrefixW-1:0] e1_luma_prefix_q;
  logic       [   PrefixLenW-1:0] e1_luma_prefix_len_q;
  unit_code_t [      NumComp-1:0] e1_unit_q;
  logic       [      NumComp-1:1] e1_present_q;
  logic                           e1_subsampled_q;
  logic                           e1_shared_q;
  logic       [NumSubstreams-1:0] e1_close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else if (pred_ec_group_valid || e1_valid_q) begin
      e1_valid_q <= pred_ec_group_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_tag_q             <= '0;
      e1_qp_q              <= '0;
      e1_head_q            <= '0;
      e1_head_len_q        <= '0;
      e1_luma_prefix_q     <= '0;
      e1_luma_prefix_len_q <= '0;
      e1_unit_q            <= '0;
      e1_present_q         <= '0;
      e1_subsampled_q      <= 1'b0;
      e1_shared_q          <= 1'b0;
      e1_close_q           <= '0;
    end else if (pred_ec_group_valid) begin
      e1_tag_q             <= pred_ec_group.tag;
      e1_qp_q              <= pred_ec_group.qp;
      e1_head_q            <= head_now;
      e1_head_len_q        <= head_len_now;
      e1_luma_prefix_q     <= luma_prefix_now;
      e1_luma_prefix_len_q <= luma_prefix_len_now;
      e1_unit_q            <= unit_now;
      e1_present_q         <= present_now;
      e1_subsampled_q      <= subsampled_now;
      e1_shared_q          <= shared_now;
      e1_close_q           <= close_now;
    end
  end

  // STAGE 1: SUBSTREAM BITS AND LENGTHS
  // The stuffing of a group arrives in this stage and only lengthens substream 0, whose
  // appended bits are zeros.
  logic [NumSubstreams-1:0][ BitsW-1:0] ss_bits_now;
  logic [NumSubstreams-1:0][SsLenW-1:0] ss_len_now;
  logic [       SsLenW-1:0]             luma_len;
  logic [       SsLenW-1:0]             luma_padded;
  logic [       SsLenW-1:0]             luma_prefix_end;
  logic [        SizeW-1:0]             bits_now;
  logic [       StuffW-1:0]             stuff_now;

  assign stuff_now = rc_ec_stuff_valid ? rc_ec_stuff : '0;
  assign luma_prefix_end = SsLenW'(e1_head_len_q) + SsLenW'(e1_luma_prefix_len_q);
  assign luma_len = luma_prefix_end + SsLenW'(e1_unit_q[0].payload_len);
  assign luma_padded = (luma_len < SsLenW'(MinUnitBits)) ? SsLenW'(MinUnitBits) : luma_len;

  // Chroma units, padded to their minimum length, or empty when the group codes none
  logic [NumComp-1:1][UnitBitsW-1:0] chroma_bits;
  logic [NumComp-1:1][   SsLenW-1:0] chroma_len;
  logic [ SsLenW-1:0]                chroma_min_len;

  assign chroma_min_len = e1_subsampled_q ? SsLenW'(MinSubUnitBits) : SsLenW'(MinUnitBits);

  always_comb begin
    for (int c = 1; c < NumComp; c++) begin
      chroma_bits[c] = {e1_unit_q[c].prefix, (UnitBitsW - ChromaPrefixW)'(0)} |
          ({e1_unit_q[c].payload, (UnitBitsW - PayloadW)'(0)} >> e1_unit_q[c].prefix_len);
      chroma_len[c] = SsLenW'(e1_unit_q[c].prefix_len) + SsLenW'(e1_unit_q[c].payload_len);
      if (chroma_len[c] < chroma_min_len) begin
        chroma_len[c] = chroma_min_len;
      end
      if (!e1_present_q[c]) begin
        chroma_bits[c] = '0;
        chroma_len[c]  = '0;
      end
    end
  end

  // Substream 1 carries Cr behind Cb in 4:2:0, and substream 2 stays empty.
  always_comb begin
    ss_bits_now[0] = {e1_head_q, (BitsW - HeadW)'(0)} |
        ({e1_luma_prefix_q, (BitsW - LumaPrefixW)'(0)} >> e1_head_len_q) |
        ({e1_unit_q[0].payload, (BitsW - PayloadW)'(0)} >> luma_prefix_end);
    ss_len_now[0] = luma_padded + SsLenW'(stuff_now);
    if (e1_shared_q) begin
      ss_bits_now[1] = {chroma_bits[1], UnitBitsW'(0)} |
          ({chroma_bits[2], UnitBitsW'(0)} >> chroma_len[1]);
      ss_len_now[1] = chroma_len[1] + chroma_len[2];
      ss_bits_now[2] = '0;
      ss_len_now[2] = '0;
    end else begin
      ss_bits_now[1] = {chroma_bits[1], UnitBitsW'(0)};
      ss_len_now[1]  = chroma_len[1];
      ss_bits_now[2] = {chroma_bits[2], UnitBitsW'(0)};
      ss_len_now[2]  = chroma_len[2];
    end
  end

  assign bits_now = SizeW'(luma_padded) + SizeW'(ss_len_now[1]) + SizeW'(ss_len_now[2]);

  // Stage 2 registers; a group waits here for one cycle behind a slice's deferred last word
  logic                                      e2_valid_q;
  logic                                      e2_take;
  logic                                      close_wait;
  udc_gtag_t                                 e2_tag_q;
  logic      [NumSubstreams-1:0]             e2_close_q;
  logic      [          QpW-1:0]             e2_qp_q;
  logic      [        SizeW-1:0]             e2_bits_q;
  logic      [       StuffW-1:0]             e2_stuff_q;
  logic      [NumSubstreams-1:0][ BitsW-1:0] e2_ss_bits_q;
  logic      [NumSubstreams-1:0][SsLenW-1:0] e2_ss_len_q;
  logic      [NumSubstreams-1:0]             close_pending;
  logic      [NumSubstreams-1:0]             close_defer;

  assign close_wait = |close_pending;
  assign e2_take = e2_valid_q && !close_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else if (e1_valid_q || e2_take) begin
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_tag_q     <= '0;
      e2_close_q   <= '0;
      e2_qp_q      <= '0;
      e2_bits_q    <= '0;
      e2_stuff_q   <= '0;
      e2_ss_bits_q <= '0;
      e2_ss_len_q  <= '0;
    end else if (e1_valid_q) begin
      e2_tag_q     <= e1_tag_q;
      e2_close_q   <= e1_close_q;
      e2_qp_q      <= e1_qp_q;
      e2_bits_q    <= bits_now;
      e2_stuff_q   <= stuff_now;
      e2_ss_bits_q <= ss_bits_now;
      e2_ss_len_q  <= ss_len_now;
    end
  end

  // STAGE 2: PACKERS
  // Only substream 1 can take two units of a group.
  for (genvar s = 0; s < NumSubstreams; s++) begin : gen_packer
    localparam int unsigned PackerBitsW = (s == 1) ? BitsW : UnitBitsW;

    udc_ec_packer #(
        .BitsW   (PackerBitsW),
        .MaxWords(MaxWords)
    ) u_packer (
        .clk          (clk),
        .rst_n        (rst_n),
        .group_valid  (e2_take),
        .group_bits   (e2_ss_bits_q[s][BitsW-1-:PackerBitsW]),
        .group_len    (e2_ss_len_q[s]),
        .group_close  (e2_close_q[s]),
        .word_count   (ec_smux_count[s]),
        .words        (ec_smux_words[s]),
        .word_last    (ec_smux_word_last[s]),
        .close_defer  (close_defer[s]),
        .close_pending(close_pending[s])
    );
  end

  // Lengths and statistics leave with the group's last word, a cycle later when some of its
  // words wait in a packer's carry.
  logic                           len_ready;
  logic                           len_hold_q;
  udc_glen_t                      len_now;
  udc_glen_t                      len_hold_data_q;
  udc_gstat_t                     stat_now;
  udc_gstat_t                     stat_hold_data_q;
  logic       [NumSubstreams-1:0] close_hold_q;
  logic       [NumSubstreams-1:0] len_close_q;  // substreams the sent lengths close

  assign len_now.tag = e2_tag_q;
  assign len_now.len = e2_ss_len_q;
  assign stat_now.set_id = e2_tag_q.set_id;
  assign stat_now.qp = e2_qp_q;
  assign stat_now.bits = e2_bits_q;
  assign stat_now.stuff = e2_stuff_q;

  assign len_ready = (e2_take && !(|close_defer)) || len_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_hold_q       <= 1'b0;
      len_hold_data_q  <= '0;
      stat_hold_data_q <= '0;
      close_hold_q     <= '0;
    end else if (e2_take || len_hold_q) begin
      len_hold_q       <= e2_take && (|close_defer);
      len_hold_data_q  <= len_now;
      stat_hold_data_q <= stat_now;
      close_hold_q     <= e2_close_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_smux_len_valid <= 1'b0;
      ec_stat_valid     <= 1'b0;
    end else if (len_ready || ec_smux_len_valid) begin
      ec_smux_len_valid <= len_ready;
      ec_stat_valid     <= len_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_smux_len   <= '0;
      ec_stat_group <= '0;
      len_close_q   <= '0;
    end else if (len_ready) begin
      ec_smux_len   <= len_hold_q ? len_hold_data_q : len_now;
      ec_stat_group <= len_hold_q ? stat_hold_data_q : stat_now;
      len_close_q   <= len_hold_q ? close_hold_q : e2_close_q;
    end
  end

endmodule
