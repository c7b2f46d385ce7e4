#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
build=${BUILD:-build}
out=$build/formal
limit=${FORMAL_TIMEOUT:-1200}
export TMPDIR=/tmp

# Each proof is a harness, its script and a task of that script.
proofs=(
  "udc_rc free"
  "udc_rc eager"
  "udc_smux free"
  "udc_smux eager"
)

properties() {
  grep -oE '^ *[a-z_]+_p :' "dv/formal/$1_formal.sv" | tr -d ' :'
}

# An option of a task, or of every task
option() {
  local value
  value=$(sed -n "s/^$2: $3 //p" "dv/formal/$1.sby" | head -1)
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
    for property in $(properties "$name"); do
      echo "FAIL $name.$property ($task): ${missing[*]} not on PATH"
    done
  done
  echo "formal FAIL: missing tools"
  exit 1
fi

# PROOFS
mkdir -p "$out"
failed=0
for proof in "${proofs[@]}"; do
  read -r name task <<<"$proof"
  work=$out/${name}_$task
  log=$out/${name}_$task.log
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "dv/formal/$name.sby")
  mode=$(option "$name" "$task" mode)
  depth=$(option "$name" "$task" depth)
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
  else
    verdict=ERROR
  fi

  for property in $(properties "$name"); do
    if [[ $verdict == PASS ]]; then
      line=PASS
    elif [[ $verdict == FAIL ]] && grep -q "failed assertion .*\b$property\b" "$log"; then
      line="FAIL (counterexample in $work/engine_0)"
    else
      line="FAIL ($verdict)"
    fi
    printf '%s %s.%s: %s, %s, depth %s, %s s\n' "${line%% *}" "$name" "$property" "$task" \
      "$mode $engine" "$depth" "$seconds"
    [[ $line == PASS ]] || echo "  ${line#* }"
  done
  [[ $verdict == PASS ]] || failed=1
done

if [[ $failed -ne 0 ]]; then
  echo "formal FAIL"
  exit 1
fi
echo "formal PASS"
