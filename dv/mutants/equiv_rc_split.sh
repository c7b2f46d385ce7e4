#!/usr/bin/env bash
# Proves that the split of the rate controller into udc_rc_pkg, udc_rc_set and
# udc_rc left udc_rc unchanged, against the sources of the commit before it.
# Usage: equiv_rc_split.sh [SPLIT_COMMIT] (the commit that made the split)
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
split=${1:-$(git -C "$root" log --format=%H --diff-filter=A -- rtl/udc_rc_set.sv | tail -1)}
work=$root/build/equiv_rc_split
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

# SOURCES
gold_files=(udc_pkg.sv udc_rate_seq.sv udc_rc.sv)
gate_files=(udc_pkg.sv udc_rate_seq.sv udc_rc_pkg.sv udc_rc_set.sv udc_rc.sv)
for file in "${gold_files[@]}"; do
  git -C "$root" show "$split^:rtl/$file" >"$work/gold/$file"
done
for file in "${gate_files[@]}"; do
  cp "$root/rtl/$file" "$work/gate/$file"
done

# PROOF
# The moved set registers keep their names in udc_rc, where the instance's
# outputs drive set_q and derived_q, so equiv_make matches them after the
# flatten. equiv_induct then assumes every matched net equal in the cycles
# before the one it proves.
{
  for side in gold gate; do
    if [[ $side == gold ]]; then files=("${gold_files[@]}"); else files=("${gate_files[@]}"); fi
    printf 'read_slang --top udc_rc %s\n' "$(printf "$work/$side/%s " "${files[@]}")"
    printf 'prep -top udc_rc\nflatten\nasync2sync\nmemory_map\nopt_clean\n'
    printf 'rename udc_rc %s\ndesign -stash %s\n' "$side" "$side"
  done
  printf 'design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n'
  printf 'equiv_make gold gate equiv\nhierarchy -top equiv\n'
  printf 'equiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n'
} >"$work/split.ys"

if yosys -q -l "$work/yosys.log" "$work/split.ys" >/dev/null 2>&1 &&
  grep -q "Equivalence successfully proven" "$work/yosys.log"; then
  echo "equiv rc split PASS: udc_rc after ${split:0:12} equals the one before (log $work/yosys.log)"
else
  grep -E 'Unproven|ERROR' "$work/yosys.log" | head -20
  echo "equiv rc split FAIL: equiv_induct did not prove equivalence (log $work/yosys.log)"
  exit 1
fi
