#!/usr/bin/env bash
set -uo pipefail

unit=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$unit/../.." && pwd)
rtl=$root/rtl
build=$root/build/unit
seed=1
jobs=$(nproc)
only=()

while [[ $# -gt 0 ]]; do
  case $1 in
    --rtl) rtl=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --only) only+=("$2"); shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    *)
      echo "usage: run_unit_tests.sh [--rtl DIR] [--build DIR] [--only rc|loop|smux|ich|bp]... [--seed N] [--jobs N]" >&2
      exit 2
      ;;
  esac
done

tests=(rc loop smux ich bp)
[[ ${#only[@]} -gt 0 ]] && tests=("${only[@]}")
declare -A exe=([rc]=udc_rc_test [loop]=udc_loop_test [smux]=udc_mux_test [ich]=udc_ich_test [bp]=udc_bp_test)
mkdir -p "$build/logs"
rtl=$(cd "$rtl" && pwd)

# Every scenario of a test fails with the reason when the test cannot be built.
fail_test() {
  local test_name=$1 reason=$2
  echo "FAIL $test_name: $reason"
}

for tool in verilator g++ make; do
  if ! command -v "$tool" >/dev/null; then
    for test_name in "${tests[@]}"; do fail_test "$test_name" "$tool is not on PATH"; done
    echo "unit: 0 passed, ${#tests[@]} failed"
    exit 1
  fi
done

# MODEL
start=$SECONDS
if ! make -s -C "$root/dv/model" BUILD="$build/model" "$build/model/libudc_model.a" -j "$jobs" \
  >"$build/logs/model.txt" 2>&1; then
  tail -20 "$build/logs/model.txt"
  for test_name in "${tests[@]}"; do fail_test "$test_name" "model library does not build"; done
  echo "unit: 0 passed, ${#tests[@]} failed"
  exit 1
fi

# TESTBENCHES
# The builds share the jobs, at most one build per job at a time.
per_build=$(((jobs + ${#tests[@]} - 1) / ${#tests[@]}))
build_one() {
  bash "$unit/build_unit.sh" "$1" "$rtl" "$build/$1/obj" "$build/model/libudc_model.a" "$per_build" \
    >"$build/logs/build_$1.txt" 2>&1
  echo $? >"$build/logs/build_$1.rc"
}
export -f build_one
export unit rtl build per_build
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'build_one {}'
times >"$build/logs/build_cpu.txt"
echo "unit: built in $((SECONDS - start)) s"

# RUNS
passed=0
failed=0
run_list=$build/logs/runs.txt
: >"$run_list"
for test_name in "${tests[@]}"; do
  if [[ $(cat "$build/logs/build_$test_name.rc") != 0 ]]; then
    grep -m5 -E '%Error|error:' "$build/logs/build_$test_name.txt"
    fail_test "$test_name" "testbench does not build (see $build/logs/build_$test_name.txt)"
    failed=$((failed + 1))
    continue
  fi
  binary=$build/$test_name/obj/${exe[$test_name]}
  for scenario in $("$binary" --list); do
    echo "$test_name $scenario $binary" >>"$run_list"
  done
done

run_one() {
  local test_name=$1 scenario=$2 binary=$3
  local log=$BUILD_DIR/logs/${test_name}_$scenario.log
  timeout "$UNIT_TIMEOUT" "$binary" --scenario "$scenario" --seed "$SEED" +verilator+rand+reset+2 "+verilator+seed+$SEED" \
    >"$log" 2>&1
  echo $? >"$log.rc"
}
export -f run_one
export BUILD_DIR=$build SEED=$seed UNIT_TIMEOUT=${UNIT_TIMEOUT:-300}
start=$SECONDS
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$run_list"

while read -r test_name scenario _; do
  log=$build/logs/${test_name}_$scenario.log
  rc=$(cat "$log.rc" 2>/dev/null || echo missing)
  verdict=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  if [[ $rc == 0 && $verdict == PASS* ]]; then
    echo "$verdict"
    passed=$((passed + 1))
  else
    if [[ $verdict == FAIL* ]]; then
      echo "$verdict"
    elif [[ $rc == 124 ]]; then
      echo "FAIL $test_name/$scenario: timed out after $UNIT_TIMEOUT s"
    else
      echo "FAIL $test_name/$scenario: exit $rc without a verdict: $(grep -m1 -iE 'error|abort' "$log")"
    fi
    failed=$((failed + 1))
  fi
done <"$run_list"
times >"$build/logs/run_cpu.txt"
echo "unit: runs took $((SECONDS - start)) s"
echo "unit: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
