rtl/chk/udc_handshake_chk.sv
rtl/chk/udc_cfg_chk.sv
rtl/chk/udc_ife_chk.sv
rtl/chk/udc_lbuf_chk.sv
rtl/chk/udc_lbuf_lane_chk.sv
rtl/chk/udc_pred_chk.sv
rtl/chk/udc_ich_chk.sv
rtl/chk/udc_ich_store_chk.sv
rtl/chk/udc_pred_bp_chk.sv
rtl/chk/udc_rc_chk.sv
rtl/chk/udc_ec_chk.sv
rtl/chk/udc_smux_chk.sv
rtl/chk/udc_rbuf_chk.sv
rtl/chk/udc_pkt_chk.sv
rtl/chk/udc_stat_chk.sv
