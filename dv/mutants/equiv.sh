#!/usr/bin/env bash
# Proves with eqy that a mutant of mutants.tsv leaves its module unchanged.
# Usage: [NOMATCH='net ...'] [BLACKLIST='net ...'] equiv.sh ID TOP SOURCE...
# Sources are relative to rtl/, or a proof wrapper under dv/mutants/ that gold
# and gate share. NOMATCH names internal nets the mutant changes by
# construction, so eqy proves the logic around them instead of the nets.
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
id=$1
top=$2
shift 2
sources="$*"
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
work=$build/equiv_$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

IFS=$'\t' read -r _ _ file _ _ old new _ < <(grep -P "^$id\t" "$here/mutants.tsv")
cp -a "$root/rtl/." "$work/gold/"
cp -a "$root/rtl/." "$work/gate/"
OLD=$old NEW=$new python3 - "$work/gate/${file#rtl/}" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path, encoding="utf-8").read().split("\n")
hits = [n for n, text in enumerate(lines) if text == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit("old text of the mutant found %d times" % len(hits))
lines[hits[0]] = os.environ["NEW"]
open(path, "w", encoding="utf-8").write("\n".join(lines))
PY
if cmp -s "$work/gold/${file#rtl/}" "$work/gate/${file#rtl/}"; then
  echo "equiv $id FAIL: the mutant was not applied"
  exit 1
fi

source_path() {
  if [[ $2 == dv/* ]]; then
    printf '%s ' "$root/$2"
  else
    printf '%s ' "$work/$1/$2"
  fi
}

# UNMATCHED REGISTERS
# eqy starts a register it cannot match from a free value, so a register that
# the mutant changes by construction fails its first cycle even when the
# outputs agree from reset on. BLACKLIST names such nets, and the proof then
# uses yosys's equiv_induct directly, which assumes every matched net equal in
# the cycles before the one it proves. METHOD=induct takes the same path with
# nothing blacklisted, which proves a large module in one process where eqy
# runs thousands of partitions.
if [[ -n ${BLACKLIST:-} || ${METHOD:-} == induct ]]; then
  printf '%s\n' ${BLACKLIST:-} >"$work/blacklist.txt"
  {
    for side in gold gate; do
      printf 'read_slang --top %s %s\n' "$top" "$(for s in $sources; do source_path "$side" "$s"; done)"
      printf 'prep -top %s\nflatten\nasync2sync\nmemory_map\nopt_clean\n' "$top"
      printf 'rename %s %s\ndesign -stash %s\n' "$top" "$side" "$side"
    done
    printf 'design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n'
    if [[ -n ${BLACKLIST:-} ]]; then
      printf 'equiv_make -blacklist %s gold gate equiv\nhierarchy -top equiv\n' "$work/blacklist.txt"
    else
      printf 'equiv_make gold gate equiv\nhierarchy -top equiv\n'
    fi
    printf 'equiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n'
  } >"$work/$id.ys"
  if yosys -q -l "$work/yosys.log" "$work/$id.ys" >/dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$work/yosys.log"; then
    echo "equiv $id PASS: gold and gate $top are equivalent (equiv_induct, log $work/yosys.log)"
  else
    grep -E 'Unproven|ERROR' "$work/yosys.log" | head -20
    echo "equiv $id FAIL: equiv_induct did not prove equivalence (log $work/yosys.log)"
    exit 1
  fi
  exit 0
fi

cat >"$work/$id.eqy" <<EQY
[options]
splitnets on

[gold]
read_slang --top $top $(for s in $sources; do source_path gold "$s"; done)
prep -top $top
memory_map

[gate]
read_slang --top $top $(for s in $sources; do source_path gate "$s"; done)
prep -top $top
memory_map

$(if [[ -n ${NOMATCH:-} ]]; then printf '[match *]\n'; for n in $NOMATCH; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$n" "$n"; done; printf '\n'; fi)
[strategy sat]
use sat
depth ${EQY_DEPTH:-2}

[strategy sby]
use sby
depth ${EQY_DEPTH:-2}
engine smtbmc bitwuzla
EQY

cd "$work"
if eqy -f "$id.eqy" -j "${EQY_JOBS:-2}" >"$work/eqy.log" 2>&1 && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "equiv $id PASS: gold and gate $top are equivalent (log $work/eqy.log)"
else
  tail -20 "$work/eqy.log"
  echo "equiv $id FAIL: eqy did not prove equivalence (log $work/eqy.log)"
  exit 1
fi
