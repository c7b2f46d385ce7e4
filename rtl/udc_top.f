+incdir+rtl
rtl/udc_ram_pkg.sv
rtl/udc_pkg.sv
rtl/udc_rst_sync.sv
rtl/udc_ram_sp.sv
rtl/udc_ram_1r1w.sv
rtl/udc_rate_seq.sv
rtl/udc_cfg_regs.sv
rtl/udc_cfg_derive.sv
rtl/udc_cfg.sv
rtl/udc_ife_csc.sv
rtl/udc_ife_deal.sv
rtl/udc_ife.sv
rtl/udc_lbuf_lane.sv
rtl/udc_lbuf.sv
rtl/udc_pred_bp_pkg.sv
rtl/udc_pred_bp_search.sv
rtl/udc_pred_bp_decide.sv
rtl/udc_pred_bp.sv
rtl/udc_pred_front.sv
rtl/udc_pred_loop.sv
rtl/udc_pred.sv
rtl/udc_ich_pkg.sv
rtl/udc_ich_match.sv
rtl/udc_ich_window.sv
rtl/udc_ich_select.sv
rtl/udc_ich_store.sv
rtl/udc_ich.sv
rtl/udc_rc_pkg.sv
rtl/udc_rc_set.sv
rtl/udc_rc.sv
rtl/udc_ec_packer.sv
rtl/udc_ec.sv
rtl/udc_smux_fifo.sv
rtl/udc_smux.sv
rtl/udc_rbuf_store.sv
rtl/udc_rbuf_sched.sv
rtl/udc_rbuf.sv
rtl/udc_core_port.sv
rtl/udc_slice_core.sv
rtl/udc_pkt.sv
rtl/udc_stat.sv
rtl/udc_top.sv
