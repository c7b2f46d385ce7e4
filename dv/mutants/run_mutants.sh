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

# ROW CHECKS
# A line that only moved is followed when its old text occurs exactly once in
# its file. Rows that cannot or need not run get their result here.
declare -A status=() status_detail=() moved=() at_line=()
unit_rows=() top_rows=()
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
  elif [[ ${tests[$i]} == unit/* ]]; then
    unit_rows+=("$i")
  elif [[ $harness_ok -eq 0 ]]; then
    status[$id]=NOT-RUN
    status_detail[$id]="dv/run_tests.sh has no --only/--rtl options yet"
  else
    top_rows+=("$i")
  fi
done

# LANES
# Unit rows and top-level rows run side by side, each lane on its own copy of
# rtl/ with half of the jobs. Verilator and the test runs use one thread for
# most of their time, so a single sequence of rows leaves a core idle.
# The lanes' trees keep their paths and build folders from run to run, so a
# later run compiles only what changed.
rm -rf "$out/base" "$out/results"
mkdir -p "$out/logs" "$out/results"
lane_jobs=$jobs
if [[ ${#unit_rows[@]} -gt 0 && ${#top_rows[@]} -gt 0 ]]; then
  lane_jobs=$(((jobs + 1) / 2))
fi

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

# one result file per row, written by its lane
record() {
  local i=$1 result=$2 detail=$3
  printf '%s\t%s\n' "$result" "$detail" >"$out/results/${ids[$i]}"
  printf '%-4s %-5s %-8s %-18s %-11s %s\n' "${ids[$i]}" "${units[$i]}" "${classes[$i]}" "${tests[$i]}" "$result" "$detail"
}

lane_fail() {
  echo "$2" >"$out/results/lane_$1.fail"
}

declare -A exe=([rc]=udc_rc_test [loop]=udc_loop_test [smux]=udc_mux_test [ich]=udc_ich_test [bp]=udc_bp_test)
model_lib=$out/model/libudc_model.a

run_unit() {
  local work=$1 name=$2 log=$3
  local binary=$work/obj_$name/${exe[$name]}
  local scenario code
  : >"$log"
  for scenario in $("$binary" --list); do
    timeout 300 "$binary" --scenario "$scenario" --seed 1 +verilator+rand+reset+2 +verilator+seed+1 >>"$log" 2>&1
    code=$?
    if [[ $code -ne 0 ]]; then
      grep -q "^FAIL " "$log" || echo "FAIL $name/$scenario: exit $code" >>"$log"
      return 1
    fi
  done
  return 0
}

unit_lane() {
  local work=$out/lane_unit
  local i name needed=() per_build started log result detail
  mkdir -p "$work" "$out/base"
  rm -rf "$work/rtl"
  cp -a rtl "$work/rtl"
  for i in "${unit_rows[@]}"; do
    name=${tests[$i]#unit/}
    [[ " ${needed[*]} " == *" $name "* ]] || needed+=("$name")
  done
  if ! make -s -C dv/model BUILD="$out/model" "$model_lib" -j "$lane_jobs" >"$out/logs/model.txt" 2>&1; then
    lane_fail unit "the model library does not build (see $out/logs/model.txt)"
    return
  fi

  # A unit build left by make test seeds the base build, so that only the
  # generated files that name the tree's path are compiled again.
  for name in "${needed[@]}"; do
    if [[ -d $build_base/unit/$name/obj && ! -d $work/obj_$name ]]; then
      cp -a "$build_base/unit/$name/obj" "$work/obj_$name"
    fi
  done

  # the base builds share the lane's cores
  echo "mutants: base builds of ${needed[*]}"
  per_build=$(((lane_jobs + ${#needed[@]} - 1) / ${#needed[@]}))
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
      lane_fail unit "unit/$name does not build on the unchanged RTL (see $out/logs/base_$name.txt)"
      return
    fi
    if ! run_unit "$work" "$name" "$out/logs/base_${name}_run.txt"; then
      lane_fail unit "unit/$name fails on the unchanged RTL: $(grep -m1 '^FAIL' "$out/logs/base_${name}_run.txt")"
      return
    fi
    cp -a "$work/obj_$name" "$out/base/obj_$name"
  done

  for i in "${unit_rows[@]}"; do
    name=${tests[$i]#unit/}
    started=$SECONDS
    log=$out/logs/${ids[$i]}.txt
    detail=""
    if ! apply_fault "$work/${files[$i]}" "${at_line[${ids[$i]}]}" "${olds[$i]}" "${news[$i]}" >"$log" 2>&1; then
      result=ERROR
      detail="the fault could not be applied: $(tail -1 "$log")"
    else
      rm -rf "$work/obj_$name"
      cp -a "$out/base/obj_$name" "$work/obj_$name"
      if ! bash dv/unit/build_unit.sh "$name" "$work/rtl" "$work/obj_$name" "$model_lib" "$lane_jobs" >"$log" 2>&1; then
        result=BUILD-ERROR
        detail=$(grep -m1 -E '%Error|error:' "$log")
      elif run_unit "$work" "$name" "$log.run"; then
        result=SURVIVED
      else
        result=KILLED
        detail=$(grep -m1 '^FAIL' "$log.run")
      fi
    fi
    cp "$root/${files[$i]}" "$work/${files[$i]}"
    record "$i" "$result" "${detail:+$detail }[$((SECONDS - started)) s]"
  done
}

# Top-level rows run one test of dv/run_tests.sh on the lane's tree, which
# must pass there before any fault is applied. The harness build is keyed by
# the tree's path, so the same path lets a later run start from the last build.
top_lane() {
  local work=$out/work
  local i name needed=() only_args=() started log result detail key
  mkdir -p "$work"
  rm -rf "$work/rtl"
  cp -a rtl "$work/rtl"
  for i in "${top_rows[@]}"; do
    [[ " ${needed[*]} " == *" ${tests[$i]} "* ]] || needed+=("${tests[$i]}")
  done
  # the harness build of make test seeds the first build of this tree
  key=$(printf '%s' "$work/rtl" | cksum | cut -d' ' -f1)
  if [[ -d $build_base/tb/obj && ! -d $out/top/tb-rtl-$key/obj ]]; then
    mkdir -p "$out/top/tb-rtl-$key"
    cp -a "$build_base/tb/obj" "$out/top/tb-rtl-$key/obj"
  fi
  echo "mutants: base runs of ${needed[*]}"
  for name in "${needed[@]}"; do only_args+=(--only "$name"); done
  JOBS=$lane_jobs BUILD="$out/top" bash dv/run_tests.sh "${only_args[@]}" --rtl "$work/rtl" >"$out/logs/base_top.txt" 2>&1
  for name in "${needed[@]}"; do
    if ! grep -qE "^PASS +$name( |\$)" "$out/logs/base_top.txt"; then
      lane_fail top "$name does not pass on the unchanged RTL: $(grep -m1 -E "^[A-Z-]+ +$name( |\$)" "$out/logs/base_top.txt")"
      return
    fi
  done

  for i in "${top_rows[@]}"; do
    name=${tests[$i]}
    started=$SECONDS
    log=$out/logs/${ids[$i]}.txt
    detail=""
    if ! apply_fault "$work/${files[$i]}" "${at_line[${ids[$i]}]}" "${olds[$i]}" "${news[$i]}" >"$log" 2>&1; then
      result=ERROR
      detail="the fault could not be applied: $(tail -1 "$log")"
    else
      JOBS=$lane_jobs BUILD="$out/top" bash dv/run_tests.sh --only "$name" --rtl "$work/rtl" >"$log" 2>&1
      if grep -q "harness does not build" "$log"; then
        result=BUILD-ERROR
        detail="harness does not build with the fault"
      elif grep -qE "^PASS +$name( |\$)" "$log"; then
        result=SURVIVED
      else
        result=KILLED
        detail=$(grep -m1 -E '^(FAIL|KNOWN-FAIL)' "$log")
      fi
    fi
    cp "$root/${files[$i]}" "$work/${files[$i]}"
    record "$i" "$result" "${detail:+$detail }[$((SECONDS - started)) s]"
  done
}

started_all=$SECONDS
[[ ${#unit_rows[@]} -gt 0 ]] && unit_lane &
[[ ${#top_rows[@]} -gt 0 ]] && top_lane &
wait
for lane in unit top; do
  if [[ -f $out/results/lane_$lane.fail ]]; then
    echo "mutants FAIL: $(cat "$out/results/lane_$lane.fail")"
    exit 1
  fi
done

# RESULTS
results=()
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
    detail="its lane wrote no result"
  fi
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
  row=$(printf '%-4s %-5s %-8s %-18s %-11s' "$id" "${units[$i]}" "${classes[$i]}" "${tests[$i]}" "$result")
  results+=("$row ${moved[$id]:-}$detail")
done

echo
echo "mutants: results"
printf '%-4s %-5s %-8s %-18s %-11s %s\n' id unit class test result detail
printf '%s\n' "${results[@]}"
echo "mutants: $counts_killed killed, $counts_survived survived, $counts_equivalent proved equivalent, $counts_waived waived," \
  "$counts_other not run or not built, $counts_skipped not in CI"
echo "mutants: $((SECONDS - started_all)) s on $jobs jobs"
exit $bad
