#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: build_unit.sh rc|loop|smux|ich|bp RTL_DIR OBJ_DIR MODEL_LIB [JOBS]" >&2
  exit 2
fi
test_name=$1
rtl=$(cd "$2" && pwd)
obj=$3
model_lib=$(realpath "$4")
jobs=${5:-2}
unit=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
model_dir=$(cd "$unit/../model" && pwd)

case $test_name in
  rc) top=udc_rc_tb exe=udc_rc_test bench=("$unit/common/udc_unit_sets_load.sv" "$unit/rc/udc_rc_tb.sv" "$unit/rc/udc_rc_test.cpp") ;;
  loop) top=udc_loop_tb exe=udc_loop_test bench=("$unit/common/udc_unit_sets_load.sv" "$unit/loop/udc_loop_tb.sv" "$unit/loop/udc_loop_test.cpp") ;;
  smux) top=udc_mux_tb exe=udc_mux_test bench=("$unit/common/udc_unit_sets_load.sv" "$unit/smux/udc_mux_tb.sv" "$unit/smux/udc_mux_test.cpp") ;;
  ich) top=udc_ich_tb exe=udc_ich_test bench=("$unit/ich/udc_ich_tb.sv" "$unit/ich/udc_ich_test.cpp") ;;
  bp) top=udc_bp_tb exe=udc_bp_test bench=("$unit/bp/udc_bp_tb.sv" "$unit/bp/udc_bp_test.cpp") ;;
  *)
    echo "build_unit: unknown test $test_name" >&2
    exit 2
    ;;
esac

# The design's own file lists name every source, so a unit that is split into
# more files needs no change here. Only the hierarchy under the bench top is
# elaborated, and checkers bound to modules outside it stay out.
files=()
for list in "$rtl/udc_top.f" "$rtl/chk/udc_chk.f"; do
  if [[ ! -f $list ]]; then
    echo "build_unit: file list $list is missing" >&2
    exit 1
  fi
  while read -r entry; do
    [[ -z $entry || $entry == +* || $entry == -* || $entry == //* || $entry == \#* ]] && continue
    files+=("$rtl/${entry#rtl/}")
  done <"$list"
done

mkdir -p "$obj"

# COVERAGE
# With COVERAGE=1 the bench counts lines and branches and writes them when it
# is finalized. The dump module is bound to the bench top from a file made here.
coverage=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  cov=$(cd "$unit/../cov" && pwd)
  echo "bind $top udc_cov_dump u_cov_dump ();" >"$obj/udc_cov_bind.sv"
  coverage=(--coverage-line --coverage-user "$cov/udc_cov.vlt" "$cov/udc_cov_dump.sv" "$obj/udc_cov_bind.sv" "$cov/udc_cov_dump.cpp")
fi

# Verilator rewrites every generated file, so files whose text did not change
# get their old times back and make compiles only what a change touched.
keep=$(mktemp -d)
trap 'rm -rf "$keep"' EXIT
find "$obj" -maxdepth 1 -type f \( -name '*.cpp' -o -name '*.h' -o -name '*.mk' \) -exec cp -p {} "$keep/" \;

verilator --cc --exe \
  --assert --x-assign unique --x-initial unique \
  --top-module "$top" -Mdir "$obj" -o "$exe" \
  "$rtl/lint_waivers.vlt" "+incdir+$rtl" "${files[@]}" "${bench[@]}" "$unit/common/udc_unit.cpp" \
  "${coverage[@]}" \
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
