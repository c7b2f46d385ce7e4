#!/usr/bin/env bash
set -uo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
cd "$root" || exit 1
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) build_base=$BUILD ;;
  *) build_base=$root/$BUILD ;;
esac
out=$build_base/mutants
jobs=${JOBS:-$(nproc)}
SEED=${SEED:-1}
TEST_TIMEOUT=${TEST_TIMEOUT:-1500}
UNIT_TIMEOUT=${UNIT_TIMEOUT:-300}
EQUIV_TIMEOUT=${EQUIV_TIMEOUT:-1800}
export BUILD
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

# ROW CHECKS
# A line that only moved is followed when its old text occurs exactly once in
# its file. Rows that cannot or need not run get their result here.
declare -A status=() status_detail=() moved=() at_line=()
run_rows=()
for i in "${!ids[@]}"; do
  id=${ids[$i]} file=${files[$i]} line=${lines[$i]}
  if [[ -f $file && "$(sed -n "${line}p" "$file")" != "${olds[$i]}" ]]; then
    mapfile -t hits < <(OLD=${olds[$i]} python3 -c '
import os, sys
lines = open(sys.argv[1], encoding="utf-8").read().split("\n")
print("\n".join(str(n + 1) for n, text in enumerate(lines) if text == os.environ["OLD"]))' "$file")
    if [[ ${#hits[@]} -eq 1 && -n ${hits[0]} ]]; then
      moved[$id]="moved from line $line to ${hits[0]}, "
      line=${hits[0]}
    fi
  fi
  at_line[$id]=$line
  if [[ ! -f $file ]] || [[ "$(sed -n "${line}p" "$file")" != "${olds[$i]}" ]]; then
    status[$id]=LINE-GONE
    status_detail[$id]="$file:$line no longer holds the old text"
  elif ! selected "$i"; then
    status[$id]=NOT-IN-CI
    status_detail[$id]="unit ${units[$i]} is not in units_in_ci.txt"
  else
    run_rows+=("$i")
  fi
done

# JOBS
# Background jobs of this shell other than the proofs
sem_wait() {
  while [[ $(jobs -rp | grep -cvx "${proofs_pid:-none}") -ge $1 ]]; do
    wait -n
  done
}
wait_jobs() {
  local pid
  for pid in $(jobs -p); do
    [[ $pid == "${proofs_pid:-none}" ]] || wait "$pid"
  done
}
kill_proofs() {
  kill "$proofs_pid" 2>/dev/null
  wait "$proofs_pid" 2>/dev/null
}

# BUILDS WITH A MUTANT SELECT
# Every build target (the top-level harness or one unit bench) gets its own
# copy of rtl/ in which each of its rows' lines chooses between its old and new
# text on UDC_MUTANT, so that one build serves all of them. A row whose line
# the rewriter does not take, or whose target's select build fails, gets a
# copy and a build of its own. The copies keep their paths from run to run, so
# a later run compiles only what changed.
started_all=$SECONDS
rm -rf "$out/results" "$out/logs" "$out/runs"
mkdir -p "$out/logs" "$out/results" "$out/runs"

declare -A target_of=() number_of=() mode=() why=()
targets=()
for i in "${run_rows[@]}"; do
  id=${ids[$i]}
  target=top
  [[ ${tests[$i]} == unit/* ]] && target=${tests[$i]#unit/}
  target_of[$id]=$target
  [[ " ${targets[*]} " == *" $target "* ]] || targets+=("$target")
  if [[ $id =~ ^m0*([0-9]+)$ ]]; then
    number_of[$id]=${BASH_REMATCH[1]}
  else
    mode[$id]=single
    why[$id]="the id carries no number for the select"
  fi
done

apply_fault() {
  OLD=$3 NEW=$4 python3 -c '
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
with open(path, encoding="utf-8") as handle:
    lines = handle.read().split("\n")
if lines[number - 1] != os.environ["OLD"]:
    sys.exit("old text not found")
lines[number - 1] = os.environ["NEW"]
with open(path, "w", encoding="utf-8") as handle:
    handle.write("\n".join(lines))' "$1" "$2"
}

declare -A exe=([rc]=udc_rc_test [loop]=udc_loop_test [smux]=udc_mux_test [ich]=udc_ich_test [bp]=udc_bp_test)
model_lib=$out/model/libudc_model.a
top_key=$(printf '%s' "$out/top/rtl" | cksum | cut -d' ' -f1)
top_tb=$out/top/build/tb-rtl-$top_key-plain

# One copy per target, with the select lines of its rows
make_copy() {
  local target=$1 rewrite=$2 i id
  rm -rf "$out/$target/rtl"
  mkdir -p "$out/$target"
  cp -a rtl "$out/$target/rtl"
  : >"$out/$target/rows.tsv"
  for i in "${run_rows[@]}"; do
    id=${ids[$i]}
    [[ ${target_of[$id]} == "$target" && -n ${number_of[$id]+x} ]] || continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${number_of[$id]}" "${files[$i]}" "${at_line[$id]}" "${olds[$i]}" \
      "${news[$i]}" >>"$out/$target/rows.tsv"
  done
  [[ $rewrite == 1 ]] || : >"$out/$target/rows.tsv"
  python3 "$here/select_mutants.py" --rtl "$out/$target/rtl" --rows "$out/$target/rows.tsv" >"$out/$target/select.txt"
}

# Builds a target's copy and runs its tests with no mutant selected, which
# must pass. Writes the seconds of the unit bench's run to base.time.
base_build() {
  local target=$1 share=$2 i name needed=() only_args=() start=$SECONDS
  local log=$out/logs/base_$target.txt
  if [[ $target == top ]]; then
    for i in "${run_rows[@]}"; do
      name=${tests[$i]}
      [[ ${target_of[${ids[$i]}]} == top && " ${needed[*]} " != *" $name "* ]] && needed+=("$name")
    done
    for name in "${needed[@]}"; do only_args+=(--only "$name"); done
    COVERAGE=0 JOBS=$share BUILD="$out/top/build" bash dv/run_tests.sh "${only_args[@]}" --rtl "$out/top/rtl" >"$log" 2>&1
    if grep -q "harness does not build" "$log"; then
      echo "build" >"$out/$target/base.rc"
      return
    fi
    for name in "${needed[@]}"; do
      if ! grep -qE "^PASS +$name( |\$)" "$log"; then
        echo "fail $name: $(grep -m1 -E "^[A-Z-]+ +$name( |\$)" "$log")" >"$out/$target/base.rc"
        return
      fi
    done
  else
    if ! bash dv/unit/build_unit.sh "$target" "$out/$target/rtl" "$out/$target/obj" "$model_lib" "$share" >"$log" 2>&1; then
      echo "build" >"$out/$target/base.rc"
      return
    fi
    start=$SECONDS
    if ! run_unit "$out/$target/obj/${exe[$target]}" 0 "$out/logs/base_${target}_run.txt"; then
      echo "fail unit/$target: $(grep -m1 '^FAIL' "$out/logs/base_${target}_run.txt")" >"$out/$target/base.rc"
      return
    fi
  fi
  echo $((SECONDS - start)) >"$out/$target/base.time"
  echo "pass" >"$out/$target/base.rc"
}

# Every scenario of a unit bench until the first failure: 0 when all pass,
# 1 on a failure, 2 when a scenario hit the wall-clock limit.
run_unit() {
  local binary=$1 select=$2 log=$3 scenario code
  : >"$log"
  for scenario in $("$binary" --list); do
    UDC_MUTANT=$select timeout "$UNIT_TIMEOUT" "$binary" --scenario "$scenario" --seed "$SEED" \
      +verilator+rand+reset+2 "+verilator+seed+$SEED" >>"$log" 2>&1
    code=$?
    if [[ $code -eq 124 ]]; then
      echo "TIMEOUT $scenario after $UNIT_TIMEOUT s" >>"$log"
      return 2
    elif [[ $code -ne 0 ]]; then
      grep -q "^FAIL " "$log" || echo "FAIL $scenario: exit $code" >>"$log"
      return 1
    fi
  done
  return 0
}

# One top-level test on a harness binary: the same as a run of dv/run_tests.sh
run_top() {
  local tb=$1 name=$2 select=$3 log=$4 code
  mkdir -p "$log.out"
  UDC_MUTANT=$select timeout "$TEST_TIMEOUT" "$tb/obj/udc_tb" --case "dv/tests/cases/$name.case" \
    --corpus dv/tests/cases/corpus.txt --frames "$tb/frames" --out "$log.out" --seed "$SEED" \
    +verilator+rand+reset+2 "+verilator+seed+$SEED" >"$log" 2>&1
  code=$?
  if [[ $code -eq 124 ]]; then
    echo "TIMEOUT $name after $TEST_TIMEOUT s" >>"$log"
    return 2
  fi
  [[ $code -eq 0 ]] && grep -qE "^RESULT +$name +PASS" "$log"
}

if [[ ${#run_rows[@]} -gt 0 ]]; then
  echo "mutants: ${#run_rows[@]} rows on ${#targets[@]} builds, $jobs jobs"
  for target in "${targets[@]}"; do
    make_copy "$target" 1
    while IFS=$'\t' read -r id how detail; do
      if [[ $how == select ]]; then
        mode[$id]=select
      else
        mode[$id]=single
        why[$id]=$detail
      fi
    done <"$out/$target/select.txt"
  done
  if ! make -s -C dv/model BUILD="$out/model" "$model_lib" -j "$jobs" >"$out/logs/model.txt" 2>&1; then
    echo "mutants FAIL: the model library does not build (see $out/logs/model.txt)"
    exit 1
  fi
fi

# PROOFS
# The proofs of the rows listed as equivalent run beside the builds, each
# under EQUIV_TIMEOUT. A proof that fails, times out or cannot run fails the step.
proof_ids=()
for i in "${run_rows[@]}"; do
  [[ -n ${proven[${ids[$i]}]+x} ]] && proof_ids+=("${ids[$i]}")
done
run_proof() {
  local id=$1 proof=$2 log=$out/logs/$1.proof.txt start=$SECONDS code
  EQY_JOBS=1 timeout "$EQUIV_TIMEOUT" bash -c "$proof" >"$log" 2>&1
  code=$?
  if [[ $code -eq 0 ]] && grep -q "^equiv $id PASS" "$log"; then
    printf 'PASS\t%s [%s s]\n' "$(grep -m1 "^equiv $id PASS" "$log" | sed 's/ (log .*//')" $((SECONDS - start))
  elif [[ $code -eq 124 ]]; then
    printf 'FAIL\ttimed out after %s s (see %s)\n' "$EQUIV_TIMEOUT" "$log"
  else
    printf 'FAIL\texit %s: %s (see %s)\n' "$code" "$(grep -m1 -E 'FAIL|ERROR|rror' "$log")" "$log"
  fi >"$out/results/$id.proof"
}
proof_workers=$(((jobs + 3) / 4))
(
  for id in "${proof_ids[@]}"; do
    sem_wait "$proof_workers"
    run_proof "$id" "${proven[$id]}" &
  done
  wait
) &
proofs_pid=$!

# BASE BUILDS
# The targets build side by side, the harness with half of the jobs.
if [[ ${#run_rows[@]} -gt 0 ]]; then
  half=$(((jobs + 1) / 2))
  for pass in select plain; do
    pending=()
    for target in "${targets[@]}"; do
      if [[ $pass == select ]]; then
        pending+=("$target")
      elif [[ $(cat "$out/$target/base.rc") == build ]]; then
        # the select build failed, so every row of the target gets its own build
        echo "mutants: the select build of $target failed (see $out/logs/base_$target.txt), one build per row"
        cp "$out/logs/base_$target.txt" "$out/logs/base_${target}_select.txt"
        while IFS=$'\t' read -r id how _; do
          [[ $how == select ]] && { mode[$id]=single; why[$id]="the select build of $target failed"; }
        done <"$out/$target/select.txt"
        make_copy "$target" 0
        pending+=("$target")
      fi
    done
    [[ ${#pending[@]} -gt 0 ]] || continue
    echo "mutants: base builds and runs of ${pending[*]}"
    for target in "${pending[@]}"; do
      [[ $target == top ]] || continue
      base_build top "$half" &
    done
    for target in "${pending[@]}"; do
      [[ $target == top ]] && continue
      sem_wait $((half + 1))
      base_build "$target" 1 &
    done
    wait_jobs
  done
  for target in "${targets[@]}"; do
    base=$(cat "$out/$target/base.rc")
    if [[ $base == build ]]; then
      echo "mutants FAIL: $target does not build on the unchanged RTL (see $out/logs/base_$target.txt)"
      kill_proofs
      exit 1
    elif [[ $base != pass ]]; then
      echo "mutants FAIL: ${base#fail } on the unchanged RTL"
      kill_proofs
      exit 1
    fi
  done
fi

# MUTANT RUNS
# One job per row, the rows with a build of their own first, then the rest by
# the base time of their test, longest first.
run_row() {
  local i=$1 id=${ids[$1]} target=${target_of[${ids[$1]}]} started=$SECONDS
  local log=$out/runs/$id.txt select=0 tb binary result detail code work
  if [[ ${mode[$id]} == select ]]; then
    select=${number_of[$id]}
    tb=$top_tb
    binary=$out/$target/obj/${exe[$target]:-}
  else
    work=$out/single/$id
    rm -rf "$work/rtl"
    mkdir -p "$work"
    cp -a rtl "$work/rtl"
    if ! apply_fault "$work/${files[$i]}" "${at_line[$id]}" "${olds[$i]}" "${news[$i]}" >"$log" 2>&1; then
      record "$i" ERROR "the fault could not be applied: $(tail -1 "$log")"
      return
    fi
    if [[ $target == top ]]; then
      COVERAGE=0 JOBS=1 BUILD="$work/build" bash dv/run_tests.sh --only "${tests[$i]}" --rtl "$work/rtl" >"$log" 2>&1
      if grep -q "harness does not build" "$log"; then
        record "$i" BUILD-ERROR "harness does not build with the fault [$((SECONDS - started)) s]"
        return
      fi
      tb=$work/build/tb-rtl-$(printf '%s' "$work/rtl" | cksum | cut -d' ' -f1)-plain
    else
      [[ -d $work/obj || ! -d $out/$target/obj ]] || cp -a "$out/$target/obj" "$work/obj"
      if ! bash dv/unit/build_unit.sh "$target" "$work/rtl" "$work/obj" "$model_lib" 1 >"$log" 2>&1; then
        record "$i" BUILD-ERROR "$(grep -m1 -E '%Error|error:' "$log") [$((SECONDS - started)) s]"
        return
      fi
      binary=$work/obj/${exe[$target]}
    fi
  fi
  if [[ $target == top ]]; then
    run_top "$tb" "${tests[$i]}" "$select" "$log.run"
    code=$?
    detail=$(grep -m1 -E '^RESULT |^TIMEOUT ' "$log.run")
  else
    run_unit "$binary" "$select" "$log.run"
    code=$?
    detail=$(grep -m1 -E '^FAIL |^TIMEOUT ' "$log.run")
  fi
  case $code in
    0) result=SURVIVED detail="" ;;
    1) result=KILLED ;;
    *) result=TIMEOUT ;;
  esac
  [[ ${mode[$id]} == single ]] && detail="${detail:+$detail, }own build: ${why[$id]}"
  record "$i" "$result" "${detail:+$detail }[$((SECONDS - started)) s]"
}

# one result file per row
record() {
  local i=$1 result=$2 detail=$3
  printf '%s\t%s\n' "$result" "$detail" >"$out/results/${ids[$i]}"
  printf '%-4s %-5s %-8s %-18s %-11s %s\n' "${ids[$i]}" "${units[$i]}" "${classes[$i]}" "${tests[$i]}" "$result" "$detail"
}

if [[ ${#run_rows[@]} -gt 0 ]]; then
  order=()
  for i in "${run_rows[@]}"; do
    id=${ids[$i]}
    if [[ ${mode[$id]} == single ]]; then
      weight=1000000
    elif [[ ${target_of[$id]} == top ]]; then
      weight=$(cat "$top_tb/logs/${tests[$i]}.time" 2>/dev/null || echo 0)
    else
      weight=$(cat "$out/${target_of[$id]}/base.time")
    fi
    order+=("$weight $i")
  done
  echo "mutants: runs on $jobs jobs"
  for entry in $(printf '%s\n' "${order[@]}" | sort -k1,1nr -k2,2n | awk '{ print $2 }'); do
    sem_wait "$jobs"
    run_row "$entry" &
  done
  wait_jobs
fi
wait "$proofs_pid"
# RESULTS
results=()
proofs_failed=()
bad=0
counts_killed=0 counts_survived=0 counts_equivalent=0 counts_waived=0 counts_other=0 counts_skipped=0
for i in "${!ids[@]}"; do
  id=${ids[$i]}
  if [[ -n ${status[$id]+x} ]]; then
    result=${status[$id]}
    detail=${status_detail[$id]}
  elif [[ -f $out/results/$id ]]; then
    IFS=$'\t' read -r result detail <"$out/results/$id"
  else
    result=NOT-RUN
    detail="its run wrote no result"
  fi
  proof=""
  if [[ -n ${proven[$id]+x} && -z ${status[$id]+x} ]]; then
    if [[ -f $out/results/$id.proof ]]; then
      IFS=$'\t' read -r proof proof_detail <"$out/results/$id.proof"
    else
      proof=FAIL proof_detail="the proof wrote no result"
    fi
    if [[ $proof != PASS ]]; then
      proofs_failed+=("$id: ${proven[$id]}: $proof_detail")
      bad=1
    fi
  fi
  case $result in
    KILLED)
      counts_killed=$((counts_killed + 1))
      [[ -n $proof ]] && detail="$detail; listed as equivalent, proof $proof"
      ;;
    SURVIVED)
      if [[ $proof == PASS ]]; then
        result=EQUIVALENT
        detail="proved by ${proven[$id]}: $proof_detail"
        counts_equivalent=$((counts_equivalent + 1))
      elif [[ -n $proof ]]; then
        result=NOT-PROVED
        detail="the proof of equivalent.txt failed: $proof_detail"
        counts_survived=$((counts_survived + 1))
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
  row=$(printf '%-4s %-5s %-8s %-18s %-11s' "$id" "${units[$i]}" "${classes[$i]}" "${tests[$i]}" "$result")
  results+=("$row ${moved[$id]:-}$detail")
done

echo
echo "mutants: results"
printf '%-4s %-5s %-8s %-18s %-11s %s\n' id unit class test result detail
printf '%s\n' "${results[@]}"
echo "mutants: $counts_killed killed, $counts_survived survived, $counts_equivalent proved equivalent, $counts_waived waived," \
  "$counts_other not run or not built, $counts_skipped not in CI"
for failure in "${proofs_failed[@]}"; do
  echo "mutants FAIL: proof of $failure"
done
echo "mutants: $((SECONDS - started_all)) s on $jobs jobs"
exit $bad
