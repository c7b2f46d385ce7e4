`verilator_config

// The synchronizer chain is one vector whose last stage drives the block's
// asynchronous resets while each stage feeds the next as data, so the lint
// sees a reset used both ways.
lint_off -rule SYNCASYNCNET -file "*rtl/udc_rst_sync.sv" -match "*'udc_top.u_rst_sync.rst_sync_q'"

// The handshake checker sets its reset-seen flag on this reset and also
// names it in disable iff, which the lint counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/chk/udc_ife_chk.sv" -match "*'udc_top.u_ife.u_ife_chk.checks_rst_n'"

// The history constants serve the index colour history unit, which is not
// built yet; the package names them once for every unit.
lint_off -rule UNUSEDPARAM -file "*rtl/udc_pkg.sv" -match "*History*"

// The loop entry and BP decision latencies serve the history and BP units of
// the predictor, which are not merged yet.
lint_off -rule UNUSEDPARAM -file "*rtl/udc_pkg.sv" -match "*'PredEntryLatency'"
lint_off -rule UNUSEDPARAM -file "*rtl/udc_pkg.sv" -match "*'BpDecLatency'"
