#!/usr/bin/env bash
# Checks that udc_pred_bp at two commits behaves the same from reset, run by hand and not by make formal.
# The newer side must be the unit as one module (6b9d930, the last before its split into parts).
set -uo pipefail

old=${1:-ae444cd}
new=${2:-6b9d930}
tasks=${3:-prove cover}
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
cd "$root"
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
limit=${EQUIV_TIMEOUT:-3600}
export TMPDIR=/tmp

# SOURCES
stage() {
  local work=$1
  rm -rf "$work"
  mkdir -p "$work/old" "$work/new" "$work/src"
  git archive "$old" rtl | tar -x -C "$work/old" || return 1
  git archive "$new" rtl | tar -x -C "$work/new" || return 1

  # One package serves both sides, so it must not differ.
  if ! cmp -s "$work/old/rtl/udc_pkg.sv" "$work/new/rtl/udc_pkg.sv"; then
    echo "udc_pkg.sv differs between $old and $new" >&2
    return 1
  fi

  cp "$work/new/rtl/udc_pkg.sv" "$work/new/rtl/udc_pred_bp.sv" "$work/src/"
  sed 's/^module udc_pred_bp$/module udc_pred_bp_old/' "$work/old/rtl/udc_pred_bp.sv" \
    >"$work/src/udc_pred_bp_old.sv"
  grep -q '^module udc_pred_bp_old$' "$work/src/udc_pred_bp_old.sv" || return 1
  cp "$here/udc_pred_bp_equiv.sv" "$here/udc_pred_bp_equiv.sby" "$work/src/"
}

# RUNS
failed=0
for task in $tasks; do
  work=$build/pred_bp_equiv/$task
  if ! stage "$work"; then
    echo "equiv udc_pred_bp $old -> $new, task $task: ERROR (sources)"
    failed=1
    continue
  fi

  start=$SECONDS
  (cd "$work/src" && timeout "$limit" sby -f -d "$work/sby" udc_pred_bp_equiv.sby "$task") \
    >"$work/sby.log" 2>&1
  status=$?
  seconds=$((SECONDS - start))

  if [[ $status -eq 124 ]]; then
    verdict="UNDECIDED (time-out after $limit s)"
  elif grep -q 'DONE (PASS' "$work/sby.log"; then
    verdict=PASS
  elif grep -q 'DONE (FAIL' "$work/sby.log"; then
    verdict="FAIL (trace in $work/sby/engine_0)"
  elif grep -q 'DONE (UNKNOWN' "$work/sby.log"; then
    verdict="UNDECIDED (induction failed)"
  else
    verdict="ERROR (see $work/sby.log)"
  fi
  echo "equiv udc_pred_bp $old -> $new, task $task: $verdict, $seconds s"
  [[ $verdict == PASS ]] || failed=1
done
exit $failed
