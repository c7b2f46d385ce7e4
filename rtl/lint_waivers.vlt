`verilator_config

// The synchronizer chain is one vector whose last stage drives the block's
// asynchronous resets while each stage feeds the next as data, so the lint
// sees a reset used both ways.
lint_off -rule SYNCASYNCNET -file "*rtl/udc_rst_sync.sv" -match "*'udc_top.u_rst_sync.rst_sync_q'"

// The handshake checker sets its reset-seen flag on this reset and also
// names it in disable iff, which the lint counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/chk/udc_ife_chk.sv" -match "*'udc_top.u_ife.u_ife_chk.checks_rst_n'"
