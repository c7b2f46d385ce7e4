#!/usr/bin/env bash
# Proves with yosys's equiv_induct that a unit at COMMIT and in the work tree are the same logic.
# Usage: syn/equiv_unit.sh COMMIT TOP
# A layout row taken at COMMIT stands for the work tree when this passes.
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: syn/equiv_unit.sh COMMIT TOP" >&2
  exit 2
fi
commit=$1
top=$2
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
work=$build/equiv_unit/$top
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

git archive "$commit" rtl | tar -x -C "$work/gold"
cp -a rtl "$work/gate/"

# Both sides read their whole file list, so a package change is seen.
sources() {
  grep -v -e '^[+-]' -e '^//' -e '^#' -e '^[[:space:]]*$' "$work/$1/rtl/udc_top.f" |
    sed "s|^|$work/$1/|" | tr '\n' ' '
}

# Each side is flattened, and its top's public wires are listed for the name match.
{
  for side in gold gate; do
    printf 'read_slang -I %s --top %s %s\n' "$work/$side/rtl" "$top" "$(sources "$side")"
    printf 'prep -top %s\nflatten\nasync2sync\nmemory_map\nopt_clean\n' "$top"
    printf 'rename %s %s\nhierarchy -top %s\n' "$top" "$side" "$side"
    printf 'tee -q -o %s select -list w:*\n' "$work/$side.wires"
    printf 'write_rtlil %s\ndesign -reset\n' "$work/$side.il"
  done
} >"$work/flat.ys"

if ! yosys -q -l "$work/flat.log" "$work/flat.ys" >/dev/null 2>&1; then
  grep -E 'ERROR' "$work/flat.log" | head -20 || true
  echo "equiv $top FAIL: a side did not elaborate (log $work/flat.log)"
  exit 1
fi

# A unit split into parts carries its wires under the part's instance name once flattened.
# A work tree wire loses its first scope when the rest is a wire at COMMIT and the full name
# is not, so the flops on both sides meet by name.
awk '
  FNR == 1 { side++ }
  { sub(/^[^\/]*\//, "") }
  side == 1 { gold[$0] = 1; next }
  { gate[$0] = 1; order[++n] = $0 }
  END {
    for (i = 1; i <= n; i++) {
      name = order[i]
      dot = index(name, ".")
      if (dot == 0 || (name in gold)) continue
      rest = substr(name, dot + 1)
      if (!(rest in gold) || (rest in gate) || (rest in taken)) continue
      taken[rest] = 1
      printf "rename \\%s \\%s\n", name, rest
    }
  }
' "$work/gold.wires" "$work/gate.wires" >"$work/rename.ys"

{
  printf 'read_rtlil %s\nread_rtlil %s\n' "$work/gold.il" "$work/gate.il"
  printf 'cd gate\n'
  cat "$work/rename.ys"
  printf 'cd ..\n'
  printf 'equiv_make gold gate equiv\nhierarchy -top equiv\n'
  printf 'equiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n'
} >"$work/equiv.ys"

if yosys -q -l "$work/yosys.log" "$work/equiv.ys" >/dev/null 2>&1 &&
  grep -q "Equivalence successfully proven" "$work/yosys.log"; then
  echo "equiv $top PASS: $commit and the work tree are equivalent (log $work/yosys.log)"
else
  grep -E 'Unproven|ERROR' "$work/yosys.log" | head -20 || true
  echo "equiv $top FAIL: not proven equivalent (log $work/yosys.log)"
  exit 1
fi
