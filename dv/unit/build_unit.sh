#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: build_unit.sh rc|loop|smux|ich|bp RTL_DIR OBJ_DIR MODEL_LIB [JOBS]" >&2
  exit 2
fi
test_name=$1
optional=()
rtl=$(cd "$2" && pwd)
obj=$3
model_lib=$(realpath "$4")
jobs=${5:-2}
unit=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
model_dir=$(cd "$unit/../model" && pwd)

case $test_name in
  rc)
    top=udc_rc_tb
    exe=udc_rc_test
    sources=(udc_pkg.sv udc_rate_seq.sv udc_rc.sv chk/udc_rc_chk.sv)
    bench=("$unit/rc/udc_rc_tb.sv" "$unit/rc/udc_rc_test.cpp")
    ;;
  loop)
    top=udc_loop_tb
    exe=udc_loop_test
    sources=(udc_pkg.sv udc_ram_pkg.sv udc_ram_sp.sv udc_ram_1r1w.sv udc_lbuf_lane.sv udc_lbuf.sv udc_pred_front.sv udc_pred_loop.sv udc_pred.sv
      chk/udc_lbuf_chk.sv chk/udc_lbuf_lane_chk.sv chk/udc_pred_chk.sv)
    bench=("$unit/loop/udc_loop_tb.sv" "$unit/loop/udc_loop_test.cpp")
    ;;
  smux)
    top=udc_mux_tb
    exe=udc_mux_test
    sources=(udc_pkg.sv udc_ram_pkg.sv udc_ram_sp.sv udc_ram_1r1w.sv udc_rate_seq.sv udc_smux_fifo.sv udc_smux.sv
      udc_rbuf_store.sv udc_rbuf_sched.sv udc_rbuf.sv chk/udc_smux_chk.sv chk/udc_rbuf_chk.sv)
    bench=("$unit/smux/udc_mux_tb.sv" "$unit/smux/udc_mux_test.cpp")
    ;;
  ich)
    top=udc_ich_tb
    exe=udc_ich_test
    sources=(udc_pkg.sv udc_ram_sp.sv udc_ram_1r1w.sv)
    optional=(udc_ich*.sv chk/udc_ich*_chk.sv)
    bench=("$unit/ich/udc_ich_tb.sv" "$unit/ich/udc_ich_test.cpp")
    ;;
  bp)
    top=udc_bp_tb
    exe=udc_bp_test
    sources=(udc_pkg.sv udc_ram_sp.sv udc_ram_1r1w.sv)
    optional=(udc_pred_bp*.sv chk/udc_pred_bp*_chk.sv)
    bench=("$unit/bp/udc_bp_tb.sv" "$unit/bp/udc_bp_test.cpp")
    ;;
  *)
    echo "build_unit: unknown test $test_name" >&2
    exit 2
    ;;
esac

# A unit may be split into several files, so its files are taken by name pattern.
# A pattern that matches nothing leaves the top without its module, and the build fails.
files=()
for source in "${sources[@]}"; do
  files+=("$rtl/$source")
done
shopt -s nullglob
for pattern in "${optional[@]}"; do
  for source in "$rtl"/$pattern; do
    files+=("$source")
  done
done
shopt -u nullglob

mkdir -p "$obj"

# Verilator rewrites every generated file, so files whose text did not change
# get their old times back and make compiles only what a change touched.
keep=$(mktemp -d)
trap 'rm -rf "$keep"' EXIT
find "$obj" -maxdepth 1 -type f \( -name '*.cpp' -o -name '*.h' -o -name '*.mk' \) -exec cp -p {} "$keep/" \;

verilator --cc --exe \
  --assert --x-assign unique --x-initial unique \
  --top-module "$top" -Mdir "$obj" -o "$exe" \
  "$rtl/lint_waivers.vlt" "+incdir+$rtl" "${files[@]}" "${bench[@]}" "$unit/common/udc_unit.cpp" \
  -CFLAGS "-std=c++17 -I$model_dir -I$unit/common" \
  -LDFLAGS "$model_lib"

for old in "$keep"/*; do
  [[ -f $old ]] || continue
  new=$obj/$(basename "$old")
  if [[ -f $new ]] && cmp -s "$old" "$new"; then
    touch -r "$old" "$new"
  fi
done

make -C "$obj" -f "V$top.mk" -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 "$exe"
