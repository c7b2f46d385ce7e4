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
platform=$flow_home/platforms/asap7
out=$build/gates_rtl
timeout=${GATES_TIMEOUT:-3600}
read -r -a units <<<"${GATES_UNITS:-}"

fail() {
  echo "GATES RTL FAIL: $*"
  exit 1
}

for tool in yosys iverilog vvp g++ make python3; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
mkdir -p "$out/cells"

# ELABORATED RTL
# Icarus cannot read the sources, so Yosys writes them out elaborated. Flops with
# an enable become a flop and a mux and small memories become flops, as in
# synthesis, and the macros stay black boxes.
cat >"$out/rtl.tcl" <<TCL
yosys -import
read_liberty -lib $(echo "$platform"/lib/NLDM/fakeram7_*.lib "$platform"/lib/NLDM/fakeregfile_*.lib)
read_slang -D SYNTHESIS -D UDC_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  -f rtl/udc_top.f --top udc_top
hierarchy -check -top udc_top
yosys proc
opt_clean
memory -nomap
memory_map
dffunmap
bwmuxmap
opt_clean
write_verilog -noattr $out/udc_top_rtl.v
TCL
yosys -q -l "$out/yosys.log" -c "$out/rtl.tcl" >/dev/null 2>&1 || fail "yosys, see $out/yosys.log"

# UNIT NETLISTS
# Every instance of a unit in GATES_UNITS takes the netlist of make synth TOP=<unit>.
nets=()
for unit in "${units[@]}"; do
  netlist=$build/syn/$unit/$unit.v
  [[ -f $netlist ]] || fail "no netlist at $netlist, run make synth TOP=$unit first"
  nets+=("$netlist")
done
python3 - "$out/udc_top_rtl.v" "$out/udc_top_mixed.v" "${units[@]}" <<'PY' || fail "unit substitution"
import re
import sys

source, target, units = sys.argv[1], sys.argv[2], sys.argv[3:]
text = open(source).read()
for unit in units:
    definition = re.compile(r"^module \\" + re.escape(unit) + r"\$\S+ \(.*?^endmodule\n", re.S | re.M)
    text, dropped = definition.subn("", text)
    text, instances = re.subn(r"^(\s*)\\" + re.escape(unit) + r"\$\S+(\s+)", r"\1" + unit + r"\2", text,
                              flags=re.M)
    if instances == 0:
        sys.exit(f"no instance of {unit}")
    print(f"gates rtl: {unit} netlist in {instances} instances")
open(target, "w").write(text)
PY

# CELL AND MACRO MODELS
# As in the netlist run, the cell models lose their specify blocks and timing gates.
for model in "$platform"/verilog/stdcell/*RVT*.v "$platform/verilog/stdcell/empty.v"; do
  awk -f "$root/dv/gates/cell_filter.awk" "$model" >"$out/cells/$(basename "$model")" || fail "cannot copy $model"
done
sim=()
for file in "$out/udc_top_mixed.v" "${nets[@]}"; do
  copy=$out/sim_$(basename "$file")
  sed -E -e 's/^(\s*)\\?fakeram7_([0-9]+)x([0-9]+) /\1udc_gates_sram #(.Depth(\2), .Width(\3)) /' \
    -e 's/^(\s*)\\?fakeregfile_([0-9]+)x([0-9]+) /\1udc_gates_regfile #(.Depth(\2), .Width(\3)) /' \
    "$file" >"$copy" || fail "cannot copy $file"
  sim+=("$copy")
done

# STIMULUS
make -s -C dv/model BUILD="$out/model" "$out/model/libudc_model.a" >"$out/model.log" 2>&1 ||
  fail "model build, see $out/model.log"
g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Isw dv/gates/udc_gates_stim.cpp "$out/model/libudc_model.a" \
  -o "$out/udc_gates_stim" >>"$out/model.log" 2>&1 || fail "stimulus generator build, see $out/model.log"
"$out/udc_gates_stim" "$out/stimulus.txt" "$out/expected.txt" || fail "stimulus generator"

# SIMULATION
/usr/bin/time -f "gates rtl: compile %e s, %M KB" iverilog -g2012 -o "$out/udc_gates.vvp" -s udc_gates_tb \
  dv/gates/udc_gates_tb.sv dv/gates/udc_gates_sram.sv dv/gates/udc_gates_regfile.sv "${sim[@]}" \
  "$out"/cells/*.v 2>"$out/iverilog.log"
status=$?
grep '^gates rtl:' "$out/iverilog.log"
[[ $status -eq 0 ]] || fail "iverilog stopped, see $out/iverilog.log"
timeout "$timeout" vvp -n "$out/udc_gates.vvp" +stimulus="$out/stimulus.txt" +expected="$out/expected.txt" \
  >"$out/sim.log" 2>&1
status=$?
grep -E '^(gates|GATES)' "$out/sim.log" | grep -vE '^gates: cycle [0-9]+, ' | head -40
[[ $status -eq 124 ]] && fail "simulation timed out after $timeout s"
[[ $status -eq 0 ]] || fail "vvp stopped with status $status, see $out/sim.log"
grep -q '^GATES PASS' "$out/sim.log" || fail "no pass line in $out/sim.log"
