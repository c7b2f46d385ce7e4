#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

build=${BUILD:-build}
case $build in
  /*) ;;
  *) build=$root/$build ;;
esac
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
netlist=${GATES_NETLIST:-$build/syn/udc_top/udc_top.v}
out=$build/gates
timeout=${GATES_TIMEOUT:-14400}

fail() {
  echo "GATES FAIL: $*"
  exit 1
}

for tool in iverilog vvp g++ make; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
[[ -f $netlist ]] || fail "no netlist at $netlist, run make synth TOP=udc_top first"
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [[ -f $model ]] || fail "no cell model $model"
done
mkdir -p "$out/cells"

# CELL MODELS
# Without -gspecify Icarus ignores the specify blocks anyway. The copy also drops the gates
# that only feed the timing checks, which halved the run time of a unit netlist, and keeps
# every function and UDP as the platform has it.
sim_cells=()
for model in "${cell_models[@]}"; do
  copy=$out/cells/$(basename "$model")
  awk -f "$root/dv/gates/cell_filter.awk" "$model" >"$copy" || fail "cannot copy $model"
  sim_cells+=("$copy")
done

# STIMULUS AND EXPECTED OUTPUT FROM THE MODEL
make -s -C dv/model BUILD="$out/model" "$out/model/libudc_model.a" >"$out/model.log" 2>&1 ||
  fail "model build, see $out/model.log"
g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Isw dv/gates/udc_gates_stim.cpp "$out/model/libudc_model.a" \
  -o "$out/udc_gates_stim" >>"$out/model.log" 2>&1 || fail "stimulus generator build, see $out/model.log"
"$out/udc_gates_stim" "$out/stimulus.txt" "$out/expected.txt" || fail "stimulus generator"

# MACRO MODELS
# The netlist instantiates every RAM macro by its platform name, which carries its size.
sed -E -e 's/^(\s*)fakeram7_([0-9]+)x([0-9]+) /\1udc_gates_sram #(.Depth(\2), .Width(\3)) /' \
  -e 's/^(\s*)fakeregfile_([0-9]+)x([0-9]+) /\1udc_gates_regfile #(.Depth(\2), .Width(\3)) /' \
  "$netlist" >"$out/udc_top_sim.v" || fail "cannot copy the netlist"
if grep -qE '^\s*fake(ram|regfile)' "$out/udc_top_sim.v"; then
  fail "macros in $netlist without a model: $(grep -oE '^\s*fake\S+' "$out/udc_top_sim.v" | sort -u | xargs)"
fi
macros=$(grep -cE '^\s*udc_gates_(sram|regfile) ' "$out/udc_top_sim.v")
echo "gates: $netlist, $macros macro instantiations bound to behavioural models"

# SIMULATION
echo "gates: compiling with iverilog"
/usr/bin/time -f "gates: compile %e s, %M KB" iverilog -g2012 -o "$out/udc_gates.vvp" -s udc_gates_tb \
  dv/gates/udc_gates_tb.sv dv/gates/udc_gates_sram.sv dv/gates/udc_gates_regfile.sv \
  "$out/udc_top_sim.v" "${sim_cells[@]}" 2>"$out/iverilog.log"
status=$?
grep -v '^gates:' "$out/iverilog.log" >&2
grep '^gates:' "$out/iverilog.log"
[[ $status -eq 0 ]] || fail "iverilog stopped, see $out/iverilog.log"

echo "gates: running, log in $out/sim.log"
timeout "$timeout" /usr/bin/time -f "gates: run %e s, %M KB" vvp -n "$out/udc_gates.vvp" \
  +stimulus="$out/stimulus.txt" +expected="$out/expected.txt" >"$out/sim.log" 2>&1
status=$?
grep -E '^(gates|GATES)' "$out/sim.log" | grep -vE '^gates: cycle [0-9]+, '
[[ $status -eq 124 ]] && fail "simulation timed out after $timeout s"
[[ $status -eq 0 ]] || fail "vvp stopped with status $status, see $out/sim.log"
grep -q '^GATES PASS' "$out/sim.log" || fail "no pass line in $out/sim.log"
