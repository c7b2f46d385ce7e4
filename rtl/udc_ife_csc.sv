// Input beat register and colour transform of the front end.
module udc_ife_csc
  import udc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  udc_cfg_sets_t               cfg_sets,
    input  logic                        ife_csc_valid,
    input  logic                        ife_csc_pad,
    input  logic                        ife_csc_set_id,
    input  logic          [   ColW-1:0] ife_csc_col,
    input  logic          [InBeatW-1:0] ife_csc_data,
    output logic                        csc_deal_valid_q2,
    output logic          [   ColW-1:0] csc_deal_col_q2,
    output udc_pixel_t    [BeatPix-1:0] csc_deal_pix_q2
);

  typedef udc_in_pixel_t [BeatPix-1:0] in_beat_t;

  logic                         valid_q1;
  logic                         pad_q1;
  logic                         set_id_q1;
  logic           [   ColW-1:0] col_q1;
  in_beat_t                     beat_q1;

  // verilator lint_off UNUSEDSIGNAL
  udc_cfg_t                     cfg_q1;
  // verilator lint_on UNUSEDSIGNAL
  logic                         ycbcr_q1;
  udc_in_sample_t               sample_mask;
  udc_in_sample_t               pad_sample;
  udc_sample_t                  chroma_offset;
  udc_pixel_t     [BeatPix-1:0] pix_d2;

  // INPUT BEAT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1  <= 1'b0;
      pad_q1    <= 1'b0;
      set_id_q1 <= 1'b0;
      col_q1    <= '0;
    end else if (ife_csc_valid || valid_q1) begin
      valid_q1  <= ife_csc_valid;
      pad_q1    <= ife_csc_pad;
      set_id_q1 <= ife_csc_set_id;
      col_q1    <= ife_csc_col;
    end
  end

  // Padding beats leave the data register alone and take their samples below.
  always_ff @(posedge clk) begin
    if (ife_csc_valid && !ife_csc_pad) begin
      beat_q1 <= in_beat_t'(ife_csc_data);
    end
  end

  // SAMPLE PREPARATION
  assign cfg_q1        = cfg_sets[set_id_q1];
  assign ycbcr_q1      = cfg_q1.ycbcr;
  assign sample_mask   = udc_in_sample_t'((InSampleW + 1)'(1) << cfg_q1.bpc) - 1'b1;
  assign pad_sample    = udc_in_sample_t'((InSampleW + 1)'(1) << (cfg_q1.bpc - 1'b1));
  assign chroma_offset = udc_sample_t'(1) << cfg_q1.bpc;

  // COLOUR TRANSFORM
  // t and Y are formed as halved sums, which equal the lifting steps
  // B + (Co >> 1) and t + (Cg >> 1) and save two adders of depth.
  always_comb begin
    for (int unsigned pix = 0; pix < BeatPix; pix++) begin
      udc_in_pixel_t in_pix;
      udc_sample_t   red;
      udc_sample_t   green;
      udc_sample_t   blue;
      udc_sample_t   half_sum;

      for (int unsigned comp = 0; comp < NumComp; comp++) begin
        in_pix[comp] = pad_q1 ? pad_sample : (beat_q1[pix][comp] & sample_mask);
      end

      red      = udc_sample_t'(in_pix[0]);
      green    = udc_sample_t'(in_pix[1]);
      blue     = udc_sample_t'(in_pix[2]);
      half_sum = (red + blue) >> 1;

      if (ycbcr_q1) begin
        for (int unsigned comp = 0; comp < NumComp; comp++) begin
          pix_d2[pix][comp] = udc_sample_t'(in_pix[comp]);
        end
      end else begin
        pix_d2[pix][0] = (green + half_sum) >> 1;
        pix_d2[pix][1] = red + chroma_offset - blue;
        pix_d2[pix][2] = green + chroma_offset - half_sum;
      end
    end
  end

  // TRANSFORM REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csc_deal_valid_q2 <= 1'b0;
      csc_deal_col_q2   <= '0;
    end else if (valid_q1 || csc_deal_valid_q2) begin
      csc_deal_valid_q2 <= valid_q1;
      csc_deal_col_q2   <= col_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      csc_deal_pix_q2 <= pix_d2;
    end
  end

endmodule
