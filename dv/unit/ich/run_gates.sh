#!/usr/bin/env bash
# Runs the history's netlist from make synth TOP=udc_ich in Icarus, every flop starting unknown.
set -uo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
netlist=${ICH_NETLIST:-$build/syn/udc_ich/udc_ich.v}
out=$build/ich_gates

fail() {
  echo "ICH GATES FAIL: $*"
  exit 1
}

command -v iverilog >/dev/null || fail "iverilog is not on PATH"
[[ -f $netlist ]] || fail "no netlist at $netlist, run make synth TOP=udc_ich first"
mkdir -p "$out/cells"

# CELL MODELS
# The same copy as the top's gate-level check, without timing checks.
models=()
for model in "$cells"/*RVT*.v "$cells/empty.v"; do
  [[ -f $model ]] || fail "no cell model $model"
  copy=$out/cells/$(basename "$model")
  awk -f "$root/dv/gates/cell_filter.awk" "$model" >"$copy" || fail "cannot copy $model"
  models+=("$copy")
done

iverilog -g2012 -o "$out/udc_ich_gates.vvp" -s udc_ich_gates_tb "$root/rtl/udc_pkg.sv" \
  "$here/udc_ich_gates_tb.sv" "$netlist" "${models[@]}" >"$out/iverilog.log" 2>&1 ||
  fail "iverilog stopped, see $out/iverilog.log"

# The run from reset must stay known, and the control run without reset must not.
vvp -n "$out/udc_ich_gates.vvp" >"$out/sim.log" 2>&1 || fail "simulation, see $out/sim.log"
vvp -n "$out/udc_ich_gates.vvp" +no_reset=1 >"$out/control.log" 2>&1 ||
  fail "control run, see $out/control.log"
result=$(grep '^ich gates: [0-9]* candidates' "$out/sim.log")
control=$(grep '^ich gates: [0-9]* candidates' "$out/control.log")
echo "$result"
echo "control run without reset: ${control#ich gates: }"
[[ $result =~ ,\ 0\ unknown ]] || fail "unknown values after reset, see $out/sim.log"
[[ $control =~ ,\ 0\ unknown ]] && fail "the control run without reset saw no unknown value"
[[ $result =~ ^ich\ gates:\ 0\ candidates ]] && fail "no candidate was checked"
echo "ICH GATES PASS: $netlist"
