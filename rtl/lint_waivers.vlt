`verilator_config

// Properties are disabled on the reset that also clears flops
// asynchronously, and Verilator counts disable iff as a synchronous use.
// The last reset synchronizer stage also feeds the next stage on purpose.
lint_off -rule SYNCASYNCNET -file "*" -match "*synchronous and async: '*rst*'"

// The history constants serve the index colour history unit, which is not
// built yet; the package names them once for every unit.
lint_off -rule UNUSEDPARAM -file "*rtl/udc_pkg.sv" -match "*History*"
