#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 1 || $1 == -* ]]; then
  echo "usage: syn/synth.sh <top> [NAME[=VALUE] | -DNAME[=VALUE] | -GPARAM=VALUE]..." >&2
  exit 2
fi
top=$1
shift

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

build=${BUILD:-build}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow_home/platforms/asap7
lib_dir=$platform/lib/NLDM
out=$(mkdir -p "$build/syn/$top" && cd "$build/syn/$top" && pwd)
filelist=${SYN_FILELIST:-rtl/udc_top.f}

for tool in yosys sta; do
  command -v "$tool" >/dev/null || { echo "SYNTH FAIL: $tool is not on PATH" >&2; exit 1; }
done
[[ -d $lib_dir ]] || { echo "SYNTH FAIL: no ASAP7 platform at $platform" >&2; exit 1; }
[[ -f $filelist ]] || { echo "SYNTH FAIL: no file list $filelist" >&2; exit 1; }

# DEFINES AND PARAMETERS
slang_args=()
for arg in "$@"; do
  case $arg in
    -D?*) slang_args+=(-D "${arg#-D}") ;;
    -G?*) slang_args+=(-G "${arg#-G}") ;;
    -*) echo "SYNTH FAIL: unknown option $arg" >&2; exit 2 ;;
    *) slang_args+=(-D "$arg") ;;
  esac
done

# LIBRARIES
# Slow corner, regular threshold voltage, as the platform's WC corner.
std_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=("$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib)
for lib in "${std_libs[@]}" "${macro_libs[@]}"; do
  [[ -f $lib ]] || { echo "SYNTH FAIL: missing library $lib" >&2; exit 1; }
done

export SYN_TOP=$top
export SYN_OUT=$out
export SYN_FILELIST=$filelist
export SYN_SLANG_ARGS="${slang_args[*]}"
export SYN_FLOW_HOME=$flow_home
export SYN_PERIOD=1876
export SYN_STD_LIBS="${std_libs[*]}"
export SYN_MACRO_LIBS="${macro_libs[*]}"
export SYN_DFF_LIB=${std_libs[3]}
export SYN_SDC=$root/syn/udc.sdc

# abc hangs on a long TMPDIR when TERM is unset or dumb.
export TMPDIR=/tmp

# SYNTHESIS
echo "synth: $top ${slang_args[*]}"
if ! yosys -q -l "$out/yosys.log" -c syn/synth.tcl; then
  echo "SYNTH FAIL: yosys stopped, see $out/yosys.log" >&2
  exit 1
fi

# TIMING
if ! sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1; then
  echo "SYNTH FAIL: sta stopped, see $out/sta.log" >&2
  exit 1
fi
if grep -q '^Error' "$out/sta.log"; then
  grep '^Error' "$out/sta.log" >&2
  echo "SYNTH FAIL: sta reported errors, see $out/sta.log" >&2
  exit 1
fi

setup=$(awk '/^SETUP/ {s = 1} s && /^worst slack/ {print $NF; exit}' "$out/sta.log")
tns=$(awk '/^SETUP/ {s = 1} s && /^tns/ {print $NF; exit}' "$out/sta.log")
hold=$(awk '/^HOLD/ {s = 1} s && /^worst slack/ {print $NF; exit}' "$out/sta.log")
# With the slice core kept, the design hierarchy section counts every instance.
cells=$(awk '/^=== design hierarchy ===/ {h = 1}
  /cells$/ && (h || !c) {n = $1; c = 1; if (h) exit}
  END {print n}' "$out/stat.txt")
area=$(awk '/Chip area/ {a = $NF} END {print a}' "$out/stat.txt")
core_cells=$(awk '/^=== udc_slice_core ===/ {s = 1} s && /cells$/ {print $1; exit}' "$out/stat.txt")
core_count=$(awk '/^=== design hierarchy ===/ {exit} /^=== / {s = 0} /^=== udc_top ===/ {s = 1}
  s && $NF == "udc_slice_core" {print $1; exit}' "$out/stat.txt")
if [[ -n ${SYN_UNITS:-} ]]; then
  cells=$(awk -v top="$top" '$1 == top {print $2}' "$out/units.txt")
  area=$(awk -v top="$top" '$1 == top {print $4}' "$out/units.txt")
fi
if [[ $top != udc_slice_core && -n $core_cells && -z $core_count ]]; then
  echo "SYNTH FAIL: udc_slice_core is kept but its instances are not counted, see $out/stat.txt" >&2
  exit 1
fi
if [[ -z $setup || -z $hold || ! $cells =~ ^[0-9]+$ ]]; then
  echo "SYNTH FAIL: no timing or cell count found, see $out/sta.log and $out/stat.txt" >&2
  exit 1
fi

echo "synth: $top cells $cells area ${area:-?} um^2"
if [[ $top != udc_slice_core && -n $core_cells && -z ${SYN_UNITS:-} ]]; then
  echo "synth: udc_slice_core mapped once with $core_cells cells, ${core_count:-?} instances counted above"
fi
if [[ -n ${SYN_UNITS:-} ]]; then
  echo "synth: cells and flops per module, with its submodules (hierarchy kept)"
  sort -k2 -nr "$out/units.txt" | awk '{printf "synth:   %-44s %7d %6d\n", $1, $2, $3}'
fi
echo "synth: $top worst setup slack $setup ps (tns ${tns:-?}), worst hold slack $hold ps"
echo "synth: netlist $out/$top.v, paths in $out/setup.rpt"
if [[ -n ${SYN_UNITS:-} ]]; then
  echo "SYNTH UNITS: cells counted; the timing above is of the unflattened netlist and is not judged"
  exit 0
fi
# The target keeps 15% of the period for wires, which this run does not see.
target=$(((SYN_PERIOD * 15 + 99) / 100))
if awk -v s="$setup" 'BEGIN {exit !(s < 0)}'; then
  echo "SYNTH FAIL: $top misses 1876 ps by ${setup#-} ps"
  exit 1
fi
if awk -v s="$hold" 'BEGIN {exit !(s < 0)}'; then
  echo "SYNTH FAIL: $top violates hold by ${hold#-} ps"
  exit 1
fi
if awk -v s="$setup" -v t="$target" 'BEGIN {exit !(s < t)}'; then
  echo "SYNTH FAIL: $top setup slack $setup ps is under the $target ps kept for wires"
  exit 1
fi
echo "SYNTH PASS: $top meets 1876 ps with $setup ps of the $target ps kept for wires"
