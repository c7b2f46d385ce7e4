#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/.."
ROOT=$(pwd)
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) TB=$BUILD/tb ;;
  *) TB=$ROOT/$BUILD/tb ;;
esac
CASES=$ROOT/dv/tests/cases
KNOWN=$ROOT/dv/tests/known_issues.txt
JOBS=${JOBS:-$(nproc)}
SEED=${SEED:-1}
TEST_TIMEOUT=${TEST_TIMEOUT:-1500}

mkdir -p "$TB/logs" "$TB/frames" "$TB/out"
rm -f "$TB"/logs/*.log "$TB"/logs/*.rc

mapfile -t tests < <(find "$CASES" -name '*.case' -printf '%f\n' | sed 's/\.case$//' | sort)

# Heavy cases start first so that the parallel runs end together.
order=(corpus_8bpp timeline_sweep zero_stall_4096 latency_l1024 zero_stall_noise_6bpp latency_line_gap
  latency_noise_start backpressure_long backpressure_line_end)
ordered=()
for name in "${order[@]}"; do
  [[ -f $CASES/$name.case ]] && ordered+=("$name")
done
for name in "${tests[@]}"; do
  [[ " ${order[*]} " == *" $name "* ]] || ordered+=("$name")
done

declare -A known
if [[ -f $KNOWN ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done <"$KNOWN"
fi

# Every test fails with the reason when the flow cannot get as far as running it.
fail_all() {
  local reason=$1
  local failed=0
  local passed=0
  for name in "${ordered[@]}"; do
    if [[ -n ${known[$name]+x} ]]; then
      printf 'KNOWN-FAIL %-24s %s (%s)\n' "$name" "$reason" "${known[$name]}"
    else
      printf 'FAIL       %-24s %s\n' "$name" "$reason"
      failed=$((failed + 1))
    fi
  done
  echo "$passed passed, $failed failed"
  exit 1
}

# TOOLS
for tool in verilator ffmpeg g++ make; do
  command -v "$tool" >/dev/null || fail_all "$tool is not on PATH"
done

# MODEL LIBRARY
echo "test: building the model library"
if ! make -s -C "$ROOT/dv/model" BUILD="$TB/model" "$TB/model/libudc_model.a" >"$TB/logs/model_build.txt" 2>&1; then
  tail -20 "$TB/logs/model_build.txt"
  fail_all "model library does not build"
fi

# HARNESS
echo "test: building the harness with Verilator"
verilator_flags=(
  --cc --exe --build -O2 -j "$JOBS"
  --assert --x-assign unique --x-initial unique --x-initial-edge
  --top-module udc_tb_top -Mdir "$TB/obj" -o udc_tb
  "$ROOT/rtl/lint_waivers.vlt"
  -f "$ROOT/rtl/udc_top.f" -f "$ROOT/rtl/chk/udc_chk.f"
  "$ROOT/dv/tb/udc_tb_top.sv"
)
for source in "$ROOT"/dv/tb/*.cpp; do
  verilator_flags+=("$source")
done
verilator_flags+=(
  -CFLAGS "-std=c++17 -I$ROOT/dv/model -I$ROOT/dv/tb"
  -LDFLAGS "$TB/model/libudc_model.a"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
)
build_start=$SECONDS
if ! (cd "$ROOT" && verilator "${verilator_flags[@]}") >"$TB/logs/verilator_build.txt" 2>&1; then
  grep -E '%Error|error:' "$TB/logs/verilator_build.txt" | head -20
  fail_all "harness does not build (see $TB/logs/verilator_build.txt)"
fi
echo "test: harness built in $((SECONDS - build_start)) s"

# FRAMES
echo "test: generating the corpus frames with ffmpeg"
frame_errors=0
while read -r name size pix_fmt graph; do
  [[ -z $name || $name == \#* ]] && continue
  out=$TB/frames/$name.raw
  if ! ffmpeg -nostdin -v error -f lavfi -i "$graph" -frames:v 1 -pix_fmt "$pix_fmt" -f rawvideo -y "$out" \
    >"$TB/logs/frame_$name.txt" 2>&1; then
    echo "test: frame $name failed: $(head -3 "$TB/logs/frame_$name.txt" | tr '\n' ' ')"
    frame_errors=$((frame_errors + 1))
    rm -f "$out"
    continue
  fi
  width=${size%x*}
  height=${size#*x}
  if [[ $(stat -c %s "$out") -ne $((width * height * 6)) ]]; then
    echo "test: frame $name has the wrong size"
    frame_errors=$((frame_errors + 1))
    rm -f "$out"
  fi
done <"$CASES/corpus.txt"

# HARNESS SELF-CHECK
if ! "$TB/obj/udc_tb" --selfcheck --corpus "$CASES/corpus.txt" --frames "$TB/frames" >"$TB/logs/selfcheck.txt" 2>&1; then
  grep -v '^\[' "$TB/logs/selfcheck.txt" | head -20
  fail_all "harness self-check against the model failed"
fi
echo "test: harness self-check against the model passed"

# RUNS
echo "test: running ${#ordered[@]} tests on $JOBS jobs"
run_one() {
  local name=$1
  local out=$TB/out/$name
  mkdir -p "$out"
  timeout "$TEST_TIMEOUT" "$TB/obj/udc_tb" --case "$CASES/$name.case" --corpus "$CASES/corpus.txt" \
    --frames "$TB/frames" --out "$out" --seed "$SEED" +verilator+rand+reset+2 "+verilator+seed+$SEED" \
    >"$TB/logs/$name.log" 2>&1
  echo $? >"$TB/logs/$name.rc"
}
export -f run_one
export TB CASES SEED TEST_TIMEOUT
run_start=$SECONDS
printf '%s\n' "${ordered[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one {}'
echo "test: runs took $((SECONDS - run_start)) s"

# RESULTS
passed=0
failed=0
echo "test: results"
for name in "${ordered[@]}"; do
  log=$TB/logs/$name.log
  rc=$(cat "$TB/logs/$name.rc" 2>/dev/null || echo missing)
  result=$(grep -m1 '^RESULT ' "$log" 2>/dev/null)
  figures=""
  verdict=FAIL
  if [[ -n $result ]]; then
    read -r _ _ verdict figures <<<"$result"
    [[ $rc == 0 && $verdict == PASS ]] || verdict=FAIL
  elif [[ $rc == 124 ]]; then
    figures="timed out after $TEST_TIMEOUT s"
  else
    figures="no result (exit $rc, see $log): $(grep -m1 -iE 'error|abort|fault' "$log" 2>/dev/null)"
  fi
  # name the first checker assertion; those in the first evaluation are random power-up state
  if [[ $figures == *"checker assertion"* ]]; then
    first_sva=$(grep -m1 -E '^\[[1-9][0-9]*\] %Error' "$log" | sed 's/^\[[0-9]*\] %Error: //')
    [[ -n $first_sva ]] && figures="$figures: $first_sva"
  fi
  if [[ $frame_errors -gt 0 && $verdict == PASS ]]; then
    verdict=FAIL
    figures="$figures; $frame_errors corpus frames failed to generate"
  fi
  if [[ -n ${known[$name]+x} ]]; then
    if [[ $verdict == PASS ]]; then
      printf 'PASS       %-24s %s [listed as a known issue, now passes]\n' "$name" "$figures"
    else
      printf 'KNOWN-FAIL %-24s %s [%s]\n' "$name" "$figures" "${known[$name]}"
    fi
    continue
  fi
  printf '%-10s %-24s %s\n' "$verdict" "$name" "$figures"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "test: measurements (make test)"
for name in "${ordered[@]}"; do
  grep -h -e '^MEASURE ' -e '^MODEL ' "$TB/logs/$name.log" 2>/dev/null | sed 's/^MEASURE /  /; s/^MODEL /  model bytes: /'
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
