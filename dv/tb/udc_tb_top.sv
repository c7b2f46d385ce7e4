// Testbench wrapper of udc_top that brings the observation points of every slice core out to ports.
module udc_tb_top
  import udc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // register access
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    // pixel input
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [InBeatW-1:0] s_axis_tdata,
    input logic s_axis_tuser,
    input logic s_axis_tlast,
    // compressed output
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [OutDataW-1:0] m_axis_tdata,
    output logic [OutBytes-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic m_axis_tuser,
    output logic irq,
    // reconstruction write of every core
    output logic [NumCores-1:0] obs_rec_valid,
    output logic [NumCores-1:0] obs_rec_set_id,
    output logic [NumCores-1:0] obs_rec_frame_first,
    output logic [NumCores-1:0] obs_rec_frame_last,
    output logic [NumCores-1:0] obs_rec_slice_first,
    output logic [NumCores-1:0] obs_rec_slice_last,
    output logic [NumCores-1:0] obs_rec_line_first,
    output logic [NumCores-1:0] obs_rec_line_last,
    output logic [NumCores-1:0] obs_rec_first_line,
    output logic [NumCores-1:0][1:0] obs_rec_chroma_lines,
    output logic [NumCores-1:0][GroupW-1:0] obs_rec_group,
    output logic [NumCores-1:0][LineW-1:0] obs_rec_line,
    output logic [NumCores-1:0][1:0] obs_rec_last_pix,
    output logic [NumCores-1:0][NumComp-1:0] obs_rec_comp,
    output udc_pixel_t [NumCores-1:0][GroupPix-1:0] obs_rec_pix,
    // coded group of every core
    output logic [NumCores-1:0] obs_coded_valid,
    output logic [NumCores-1:0] obs_coded_slice_first,
    output logic [NumCores-1:0] obs_coded_frame_first,
    output logic [NumCores-1:0][GroupW-1:0] obs_coded_group,
    output logic [NumCores-1:0][LineW-1:0] obs_coded_line,
    output logic [NumCores-1:0][1:0] obs_coded_mode,
    output logic [NumCores-1:0] obs_coded_flat,
    output logic [NumCores-1:0][QpW-1:0] obs_coded_qp,
    output logic [NumCores-1:0] obs_coded_bp_use,
    output logic [NumCores-1:0] obs_coded_bp_repeat,
    output logic [NumCores-1:0][BpVectorW-1:0] obs_coded_bp_vector_code,
    output logic [NumCores-1:0][GroupPix-1:0][HistoryIndexW-1:0] obs_coded_ich_index,
    output logic [NumCores-1:0][NumComp-1:0] obs_coded_unit_present,
    output logic [NumCores-1:0][NumComp-1:0][WidthW-1:0] obs_coded_width,
    output logic [NumCores-1:0][NumComp-1:0][WidthW-1:0] obs_coded_prefix,
    output logic [NumCores-1:0][NumComp-1:0][GroupPix-1:0][ResidualW-1:0] obs_coded_value,
    output logic [NumCores-1:0][SizeW-1:0] obs_coded_size
);

  udc_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
  );

  // OBSERVATION POINTS
  for (genvar core = 0; core < NumCores; core++) begin : g_obs
    udc_gtag_t   rec_tag;
    udc_cgroup_t coded;

    assign rec_tag                        = u_dut.g_core[core].u_core.pred_lbuf_wr_tag;
    assign coded                          = u_dut.g_core[core].u_core.pred_ec_group;

    assign obs_rec_valid[core]            = u_dut.g_core[core].u_core.pred_lbuf_wr_valid;
    assign obs_rec_pix[core]              = u_dut.g_core[core].u_core.pred_lbuf_wr_pix;
    assign obs_rec_set_id[core]           = rec_tag.set_id;
    assign obs_rec_frame_first[core]      = rec_tag.frame_first;
    assign obs_rec_frame_last[core]       = rec_tag.frame_last;
    assign obs_rec_slice_first[core]      = rec_tag.slice_first;
    assign obs_rec_slice_last[core]       = rec_tag.slice_last;
    assign obs_rec_line_first[core]       = rec_tag.line_first;
    assign obs_rec_line_last[core]        = rec_tag.line_last;
    assign obs_rec_first_line[core]       = rec_tag.first_line;
    assign obs_rec_chroma_lines[core]     = rec_tag.chroma_lines;
    assign obs_rec_group[core]            = rec_tag.group;
    assign obs_rec_line[core]             = rec_tag.line;
    assign obs_rec_last_pix[core]         = rec_tag.last_pix;
    assign obs_rec_comp[core]             = u_dut.g_core[core].u_core.pred_lbuf_wr_comp;

    assign obs_coded_valid[core]          = u_dut.g_core[core].u_core.pred_ec_group_valid;
    assign obs_coded_slice_first[core]    = coded.tag.slice_first;
    assign obs_coded_frame_first[core]    = coded.tag.frame_first;
    assign obs_coded_group[core]          = coded.tag.group;
    assign obs_coded_line[core]           = coded.tag.line;
    assign obs_coded_mode[core]           = coded.mode;
    assign obs_coded_flat[core]           = coded.flat;
    assign obs_coded_qp[core]             = coded.qp;
    assign obs_coded_bp_use[core]         = coded.bp.use_bp;
    assign obs_coded_bp_repeat[core]      = coded.bp.repeat_vector;
    assign obs_coded_bp_vector_code[core] = coded.bp.vector_code;
    assign obs_coded_ich_index[core]      = coded.ich_index;
    assign obs_coded_unit_present[core]   = coded.unit_present;
    assign obs_coded_width[core]          = coded.width;
    assign obs_coded_prefix[core]         = coded.prefix;
    assign obs_coded_value[core]          = coded.value;
    assign obs_coded_size[core]           = coded.size;
  end

endmodule
