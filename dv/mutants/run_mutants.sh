#!/usr/bin/env bash
set -uo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
cd "$root" || exit 1
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) out=$BUILD/mutants ;;
  *) out=$root/$BUILD/mutants ;;
esac
jobs=$(nproc)
all=0
only=()

while [[ $# -gt 0 ]]; do
  case $1 in
    --all) all=1; shift ;;
    --only) only+=("$2"); shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    *)
      echo "usage: run_mutants.sh [--all] [--only ID]... [--jobs N]" >&2
      exit 2
      ;;
  esac
done

table=$here/mutants.tsv
ci_list=$here/units_in_ci.txt
waiver_list=$here/waivers.txt
equivalent_list=$here/equivalent.txt
for file in "$table" "$ci_list"; do
  [[ -f $file ]] || { echo "mutants FAIL: $file is missing"; exit 1; }
done

declare -A in_ci=() waived=() proven=()
while read -r unit _; do
  [[ -z $unit || $unit == \#* ]] && continue
  in_ci[$unit]=1
done <"$ci_list"
if [[ -f $waiver_list ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n $reason ]] || { echo "mutants FAIL: waiver $id has no reason"; exit 1; }
    waived[$id]=$reason
  done <"$waiver_list"
fi
# Survivors proved equivalent by eqy are listed with the command that proves them.
if [[ -f $equivalent_list ]]; then
  while IFS=$'\t' read -r id proof; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n $proof ]] || { echo "mutants FAIL: equivalent $id names no proof"; exit 1; }
    proven[$id]=$proof
  done <"$equivalent_list"
fi
if [[ ${#waived[@]} -gt 2 ]]; then
  echo "mutants FAIL: ${#waived[@]} waivers, at most two are allowed"
  exit 1
fi

# Top-level rows need the harness to run one test against another RTL tree.
harness_ok=0
if grep -q -- '--only' dv/run_tests.sh 2>/dev/null && grep -q -- '--rtl' dv/run_tests.sh 2>/dev/null; then
  harness_ok=1
fi

# ROWS
ids=() units=() files=() lines=() classes=() olds=() news=() tests=()
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == id ]] && continue
  [[ -z $id ]] && continue
  ids+=("$id") units+=("$unit") files+=("$file") lines+=("$line") classes+=("$class")
  olds+=("$old") news+=("$new") tests+=("$test")
done <"$table"

selected() {
  local i=$1
  if [[ ${#only[@]} -gt 0 ]]; then
    [[ " ${only[*]} " == *" ${ids[$i]} "* ]]
    return
  fi
  [[ $all -eq 1 || -n ${in_ci[${units[$i]}]+x} ]]
}

# WORK TREE
# Every mutant is built at the same paths as the base build, so that only the
# generated files that the fault changes are compiled again.
work=$out/work
rm -rf "$work" "$out/base"
mkdir -p "$work" "$out/base" "$out/logs"
cp -a rtl "$work/rtl"

needed=()
for i in "${!ids[@]}"; do
  selected "$i" || continue
  case ${tests[$i]} in
    unit/*) name=${tests[$i]#unit/}; [[ " ${needed[*]} " == *" $name "* ]] || needed+=("$name") ;;
  esac
done

declare -A exe=([rc]=udc_rc_test [loop]=udc_loop_test [smux]=udc_mux_test [ich]=udc_ich_test [bp]=udc_bp_test)
model_lib=$out/model/libudc_model.a
if [[ ${#needed[@]} -gt 0 ]]; then
  if ! make -s -C dv/model BUILD="$out/model" "$model_lib" -j "$jobs" >"$out/logs/model.txt" 2>&1; then
    echo "mutants FAIL: the model library does not build (see $out/logs/model.txt)"
    exit 1
  fi
fi

run_unit() {
  local name=$1 log=$2
  local binary=$work/obj_$name/${exe[$name]}
  local scenario status
  : >"$log"
  for scenario in $("$binary" --list); do
    timeout 300 "$binary" --scenario "$scenario" --seed 1 +verilator+rand+reset+2 +verilator+seed+1 >>"$log" 2>&1
    status=$?
    if [[ $status -ne 0 ]]; then
      grep -q "^FAIL " "$log" || echo "FAIL $name/$scenario: exit $status" >>"$log"
      return 1
    fi
  done
  return 0
}

# the base builds share the cores
echo "mutants: base builds of ${needed[*]}"
per_build=$(((jobs + ${#needed[@]} - 1) / (${#needed[@]} > 0 ? ${#needed[@]} : 1)))
for name in "${needed[@]}"; do
  (
    bash dv/unit/build_unit.sh "$name" "$work/rtl" "$work/obj_$name" "$model_lib" "$per_build" \
      >"$out/logs/base_$name.txt" 2>&1
    echo $? >"$out/logs/base_$name.rc"
  ) &
done
wait
for name in "${needed[@]}"; do
  if [[ $(cat "$out/logs/base_$name.rc") != 0 ]]; then
    echo "mutants FAIL: unit/$name does not build on the unchanged RTL (see $out/logs/base_$name.txt)"
    exit 1
  fi
  if ! run_unit "$name" "$out/logs/base_${name}_run.txt"; then
    echo "mutants FAIL: unit/$name fails on the unchanged RTL: $(grep -m1 '^FAIL' "$out/logs/base_${name}_run.txt")"
    exit 1
  fi
  cp -a "$work/obj_$name" "$out/base/obj_$name"
done

# Top-level rows run one test of dv/run_tests.sh on the work tree, which must
# pass there before any fault is applied.
top_needed=()
for i in "${!ids[@]}"; do
  selected "$i" || continue
  case ${tests[$i]} in
    unit/*) ;;
    *) [[ " ${top_needed[*]} " == *" ${tests[$i]} "* ]] || top_needed+=("${tests[$i]}") ;;
  esac
done
if [[ ${#top_needed[@]} -gt 0 && $harness_ok -eq 1 ]]; then
  echo "mutants: base runs of ${top_needed[*]}"
  only_args=()
  for name in "${top_needed[@]}"; do only_args+=(--only "$name"); done
  JOBS=$jobs BUILD="$out/top" bash dv/run_tests.sh "${only_args[@]}" --rtl "$work/rtl" >"$out/logs/base_top.txt" 2>&1
  for name in "${top_needed[@]}"; do
    if ! grep -qE "^PASS +$name( |\$)" "$out/logs/base_top.txt"; then
      echo "mutants FAIL: $name does not pass on the unchanged RTL: $(grep -m1 -E "^[A-Z-]+ +$name( |\$)" "$out/logs/base_top.txt")"
      exit 1
    fi
  done
fi

# MUTANTS
results=()
bad=0
counts_killed=0 counts_survived=0 counts_equivalent=0 counts_waived=0 counts_other=0 counts_skipped=0
for i in "${!ids[@]}"; do
  id=${ids[$i]} file=${files[$i]} line=${lines[$i]} test=${tests[$i]}
  result=""
  detail=""
  moved=""
  # A line that only moved is followed when its old text occurs exactly once in the file.
  if [[ -f $file && "$(sed -n "${line}p" "$file")" != "${olds[$i]}" ]]; then
    mapfile -t hits < <(OLD=${olds[$i]} python3 -c '
import os, sys
lines = open(sys.argv[1], encoding="utf-8").read().split("\n")
print("\n".join(str(n + 1) for n, text in enumerate(lines) if text == os.environ["OLD"]))' "$file")
    if [[ ${#hits[@]} -eq 1 && -n ${hits[0]} ]]; then
      moved="moved from line $line to ${hits[0]}, "
      line=${hits[0]}
    fi
  fi
  if [[ ! -f $file ]] || [[ "$(sed -n "${line}p" "$file")" != "${olds[$i]}" ]]; then
    result=LINE-GONE
    detail="$file:$line no longer holds the old text"
  elif ! selected "$i"; then
    result=NOT-IN-CI
    detail="unit ${units[$i]} is not in units_in_ci.txt"
  elif [[ $test != unit/* && $harness_ok -eq 0 ]]; then
    result=NOT-RUN
    detail="dv/run_tests.sh has no --only/--rtl options yet"
  fi

  if [[ -z $result ]]; then
    started=$SECONDS
    log=$out/logs/$id.txt
    OLD=${olds[$i]} NEW=${news[$i]} python3 - "$work/$file" "$line" >"$log" 2>&1 <<'EOF'
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
with open(path, encoding="utf-8") as handle:
    lines = handle.read().split("\n")
if lines[number - 1] != os.environ["OLD"]:
    sys.exit("old text not found")
lines[number - 1] = os.environ["NEW"]
with open(path, "w", encoding="utf-8") as handle:
    handle.write("\n".join(lines))
EOF
    if [[ $? -ne 0 ]]; then
      result=ERROR
      detail="the fault could not be applied: $(tail -1 "$log")"
    elif [[ $test == unit/* ]]; then
      name=${test#unit/}
      rm -rf "$work/obj_$name"
      cp -a "$out/base/obj_$name" "$work/obj_$name"
      if ! bash dv/unit/build_unit.sh "$name" "$work/rtl" "$work/obj_$name" "$model_lib" "$jobs" >"$log" 2>&1; then
        result=BUILD-ERROR
        detail=$(grep -m1 -E '%Error|error:' "$log")
      elif run_unit "$name" "$log.run"; then
        result=SURVIVED
      else
        result=KILLED
        detail=$(grep -m1 '^FAIL' "$log.run")
      fi
    else
      JOBS=$jobs BUILD="$out/top" bash dv/run_tests.sh --only "$test" --rtl "$work/rtl" >"$log" 2>&1
      if grep -q "harness does not build" "$log"; then
        result=BUILD-ERROR
        detail="harness does not build with the fault"
      elif grep -qE "^PASS +$test( |\$)" "$log"; then
        result=SURVIVED
      else
        result=KILLED
        detail=$(grep -m1 -E '^(FAIL|KNOWN-FAIL)' "$log")
      fi
    fi
    cp "$root/$file" "$work/$file"
    detail="${detail:+$detail }[$((SECONDS - started)) s]"
  fi
  detail="$moved$detail"

  case $result in
    KILLED) counts_killed=$((counts_killed + 1)) ;;
    SURVIVED)
      if [[ -n ${proven[$id]+x} ]]; then
        result=EQUIVALENT
        detail="proved by ${proven[$id]}"
        counts_equivalent=$((counts_equivalent + 1))
      elif [[ -n ${waived[$id]+x} ]]; then
        result=WAIVED
        detail="${waived[$id]}"
        counts_waived=$((counts_waived + 1))
      else
        counts_survived=$((counts_survived + 1))
        bad=1
      fi
      ;;
    NOT-IN-CI) counts_skipped=$((counts_skipped + 1)) ;;
    NOT-RUN | LINE-GONE)
      # only a row that should have run fails the run
      counts_other=$((counts_other + 1))
      if selected "$i"; then bad=1; fi
      ;;
    *) counts_other=$((counts_other + 1)); bad=1 ;;
  esac
  row=$(printf '%-4s %-5s %-8s %-18s %-11s' "$id" "${units[$i]}" "${classes[$i]}" "$test" "$result")
  results+=("$row $detail")
  printf '%s\n' "${results[-1]}"
done

echo
echo "mutants: results"
printf '%-4s %-5s %-8s %-18s %-11s %s\n' id unit class test result detail
printf '%s\n' "${results[@]}"
echo "mutants: $counts_killed killed, $counts_survived survived, $counts_equivalent proved equivalent, $counts_waived waived," \
  "$counts_other not run or not built, $counts_skipped not in CI"
exit $bad
