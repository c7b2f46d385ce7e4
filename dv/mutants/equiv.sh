#!/usr/bin/env bash
# Proves with eqy that a mutant of mutants.tsv leaves its module unchanged.
# Usage: [NOMATCH='net ...'] equiv.sh ID TOP SOURCE... (sources relative to rtl/,
# or a proof wrapper under dv/mutants/, which gold and gate share)
# NOMATCH names internal nets the mutant changes by construction, so eqy
# proves the logic around them instead of the nets themselves.
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
id=$1
top=$2
shift 2
sources="$*"
work=$root/build/equiv_$id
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
