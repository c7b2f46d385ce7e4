#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
build=${BUILD:-build}
out=$build/formal
limit=${FORMAL_TIMEOUT:-5400}
cores=$(nproc)
parallel=${FORMAL_JOBS:-$((cores > 3 ? cores / 2 : 1))}
export TMPDIR=/tmp

# Each proof is a harness, its script and a task of that script, longest first. The rate
# controller's induction is split into parts that run side by side, and its bounded tasks stay
# in its script for traces from reset.
proofs=(
  "udc_smux_order prove"
  "udc_smux eager"
)
for part in 61 62 63 53 54 51 52 55 3 1 41 42 43 45 46 47 48 49 2; do
  proofs+=("udc_rc part$part")
done
proofs+=("udc_smux free")

# Properties of a proof: the assertions its model holds once it is built, else every
# assertion and claim of its harness
properties() {
  local model=$out/${1}_$2/model/design_prep.il
  if [[ -f $model ]]; then
    sed -n 's/^ *cell \$assert \\\(.*\)$/\1/p' "$model" | sed 's/\.gen_prove\.claim_p$//' | sort
  else
    grep -oE '^ *[a-z_]+_p :' "dv/formal/$1_formal.sv" | tr -d ' :'
    grep -oE '^ *\) [a-z_]+_p \($' "dv/formal/$1_formal.sv" | tr -d ' ()'
  fi
}

# An option of a task, of one of its tags, or of every task
option() {
  local value tag
  value=$(sed -n "s/^$2: $3 //p" "dv/formal/$1.sby" | head -1)
  for tag in $(awk -v task="$2" '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 }
      on && $1 == task { for (i = 2; i <= NF; i++) print $i }' "dv/formal/$1.sby"); do
    [[ -n $value ]] || value=$(sed -n "s/^$tag: $3 //p" "dv/formal/$1.sby" | head -1)
  done
  [[ -n $value ]] || value=$(sed -n "s/^$3 //p" "dv/formal/$1.sby" | head -1)
  echo "$value"
}

# TOOLS
missing=()
for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla timeout; do
  command -v "$tool" >/dev/null || missing+=("$tool")
done
if [[ ${#missing[@]} -gt 0 ]]; then
  for proof in "${proofs[@]}"; do
    read -r name task <<<"$proof"
    for property in $(properties "$name" "$task"); do
      echo "FAIL $name.$property ($task): ${missing[*]} not on PATH"
    done
  done
  echo "formal FAIL: missing tools"
  exit 1
fi

# PROOFS
# Each proof writes its lines to a file of its own, so proofs can run side by side.
run_proof() {
  local name=$1 task=$2
  local work=$out/${name}_$task
  local log=$out/${name}_$task.log
  local engine mode depth reach start status seconds verdict line property
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "dv/formal/$name.sby")
  mode=$(option "$name" "$task" mode)
  depth=$(option "$name" "$task" depth)
  if [[ $mode == prove ]]; then
    reach="k-induction $engine, k $depth, unbounded"
  else
    reach="bmc $engine, depth $depth"
  fi
  start=$SECONDS
  timeout "$limit" sby -f -d "$work" "dv/formal/$name.sby" "$task" >"$log" 2>&1
  status=$?
  seconds=$((SECONDS - start))

  if [[ $status -eq 124 ]]; then
    verdict="TIMEOUT after $limit s"
  elif grep -q 'DONE (PASS' "$log"; then
    verdict=PASS
  elif grep -q 'DONE (FAIL' "$log"; then
    verdict=FAIL
  elif grep -q 'DONE (UNKNOWN' "$log"; then
    verdict="UNDECIDED (induction failed)"
  else
    verdict=ERROR
  fi

  for property in $(properties "$name" "$task"); do
    if [[ $verdict == PASS ]]; then
      line=PASS
    elif [[ $verdict == FAIL ]] && grep 'failed assertion' "$log" | grep -qF "$property"; then
      line="FAIL counterexample in $work/engine_0"
    else
      line="FAIL $verdict, see $log"
    fi
    printf '%s %s.%s: %s, %s, %s s\n' "${line%% *}" "$name" "$property" "$task" \
      "$reach" "$seconds"
    [[ $line == PASS ]] || echo "  ${line#* }"
  done >"$out/${name}_$task.result"
}

mkdir -p "$out"
for proof in "${proofs[@]}"; do
  read -r name task <<<"$proof"
  rm -f "$out/${name}_$task.result"
  while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
    wait -n
  done
  run_proof "$name" "$task" &
done
wait

failed=0
for proof in "${proofs[@]}"; do
  read -r name task <<<"$proof"
  result=$out/${name}_$task.result
  if [[ -s $result ]]; then
    cat "$result"
    grep -q '^FAIL' "$result" && failed=1
  else
    echo "FAIL $name ($task): no result"
    failed=1
  fi
done

if [[ $failed -ne 0 ]]; then
  echo "formal FAIL"
  exit 1
fi
echo "formal PASS"
