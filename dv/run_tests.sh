#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/.."
ROOT=$(pwd)
CASES=$ROOT/dv/tests/cases
KNOWN=${KNOWN_ISSUES:-$ROOT/dv/tests/known_issues.txt}
JOBS=${JOBS:-$(nproc)}
SEED=${SEED:-1}
TEST_TIMEOUT=${TEST_TIMEOUT:-1500}
INIT_STATE=${INIT_STATE:-2}
[[ $INIT_STATE =~ ^[012]$ ]] || { echo "test: INIT_STATE must be 0, 1 or 2" >&2; exit 2; }

usage() {
  echo "usage: run_tests.sh [--only TEST]... [--rtl DIR] | --key" >&2
  echo "  TEST is a case name, unit, unit/<rc|loop|smux|ich|bp> or model" >&2
  exit 2
}

# The key names the tree, its commit, the contents of every source the tests
# read and the seed. Coverage data is used only under the key it was made with.
tree_key() {
  local commit files
  commit=$(git -C "$ROOT" rev-parse HEAD 2>/dev/null || echo none)
  if git -C "$ROOT" rev-parse --is-inside-work-tree >/dev/null 2>&1; then
    files=$(git -C "$ROOT" ls-files -co --exclude-standard -- rtl dv Makefile)
  else
    files=$(find rtl dv Makefile -type f | sort)
  fi
  printf '%s %s seed %s %s\n' "$ROOT" "$commit" "$SEED" \
    "$(cd "$ROOT" && printf '%s\n' "$files" | xargs -d '\n' sha1sum | sha1sum | cut -d' ' -f1)"
}

only=()
rtl_arg=""
while [[ $# -gt 0 ]]; do
  case $1 in
    --only) [[ $# -ge 2 ]] || usage; only+=("$2"); shift 2 ;;
    --rtl) [[ $# -ge 2 ]] || usage; rtl_arg=$2; shift 2 ;;
    --key) tree_key; exit 0 ;;
    *) usage ;;
  esac
done

BUILD=${BUILD:-build}
case "$BUILD" in
  /*) build_dir=$BUILD ;;
  *) build_dir=$ROOT/$BUILD ;;
esac

# The tests run on a coverage build with the checkers, so one run serves
# make test and make coverage. A plain build (COVERAGE=0) keeps folders of its own.
COVERAGE=${COVERAGE:-1}
suffix=""
[[ $COVERAGE == 1 ]] || suffix=-plain
export COVERAGE

# Another RTL tree builds into folders of its own, named after its path, so
# that runs on different trees never share objects, logs or results.
if [[ -n $rtl_arg ]]; then
  if [[ ! -d $rtl_arg ]]; then
    echo "test: --rtl $rtl_arg is not a directory" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
  RTL=$(cd "$rtl_arg" && pwd)
  key=$(printf '%s' "$RTL" | cksum | cut -d' ' -f1)
  TB=$build_dir/tb-rtl-$key$suffix
  UNIT_BUILD=$build_dir/unit-rtl-$key$suffix
else
  RTL=$ROOT/rtl
  TB=$build_dir/tb$suffix
  UNIT_BUILD=$build_dir/unit$suffix
fi

mkdir -p "$TB/logs" "$TB/frames" "$TB/out" "$TB/lists"
rm -f "$TB"/logs/*.log "$TB"/logs/*.rc "$TB"/logs/*.time "$TB"/logs/*.cpu "$TB"/logs/unit.txt

mapfile -t all_tests < <(find "$CASES" -name '*.case' -printf '%f\n' | sed 's/\.case$//' | sort)

# SELECTION
run_unit=1
run_model=1
unit_only=()
unknown=()
tests=("${all_tests[@]}")
if [[ ${#only[@]} -gt 0 ]]; then
  tests=()
  run_unit=0
  run_model=0
  for name in "${only[@]}"; do
    if [[ -f $CASES/$name.case ]]; then
      [[ " ${tests[*]} " == *" $name "* ]] || tests+=("$name")
    elif [[ $name == unit ]]; then
      run_unit=1
    elif [[ $name == model ]]; then
      run_model=1
    elif [[ $name =~ ^unit/(rc|loop|smux|ich|bp)$ ]]; then
      run_unit=1
      unit_only+=(--only "${name#unit/}")
    else
      unknown+=("$name")
    fi
  done
  # a request for the whole unit set wins over single unit tests
  [[ " ${only[*]} " == *" unit "* ]] && unit_only=()
fi

# COVERAGE DATA
# Every run writes one counter file. A run of every test on this tree leaves
# a stamp with the tree's key, which make coverage checks before it merges.
coverage_dir=$TB/coverage
rm -rf "$coverage_dir"
full_run=0
[[ ${#only[@]} -eq 0 && -z $rtl_arg && $COVERAGE == 1 ]] && full_run=1
if [[ $COVERAGE == 1 ]]; then
  mkdir -p "$coverage_dir"
  export UDC_COVERAGE_DIR=$coverage_dir
fi

# Heavy cases start first so that the parallel runs end together.
order=(tall_picture corpus_8bpp corpus_depths timeline_sweep latency_sweep_content zero_stall_4096 latency_l1024 latency_tools
  corpus_subsampled frames_smaller_d latency_columns_l256
  zero_stall_noise_6bpp latency_line_gap noise_6bpp_permissive latency_noise_start backpressure_long
  backpressure_line_end)
ordered=()
for name in "${order[@]}"; do
  [[ " ${tests[*]} " == *" $name "* ]] && ordered+=("$name")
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

passed=0
failed=0

# One result line; a test on the known-issues list does not count
report() {
  local verdict=$1 name=$2 figures=$3
  if [[ -n ${known[$name]+x} ]]; then
    if [[ $verdict == PASS ]]; then
      printf 'PASS       %-24s %s [listed as a known issue, now passes]\n' "$name" "$figures"
    else
      printf 'KNOWN-FAIL %-24s %s [%s]\n' "$name" "$figures" "${known[$name]}"
    fi
    return
  fi
  printf '%-10s %-24s %s\n' "$verdict" "$name" "$figures"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

# CPU seconds of the children this shell has waited for. The builtin writes
# to a file, because in a pipe it would run in a subshell that has no children.
cpu_seconds() {
  local file
  file=$(mktemp)
  times >"$file"
  tail -1 "$file" | awk '{ split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%.0f\n", u[1] * 60 + u[2] + s[1] * 60 + s[2] }'
  rm -f "$file"
}

# The model's self-test counts as one test and passes only with exit 0 and no failed check.
report_model() {
  local rc counts
  rc=$(cat "$TB/logs/model_test.rc" 2>/dev/null || echo missing)
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$TB/logs/model_test.txt" 2>/dev/null | tail -1)
  if [[ $rc == build ]]; then
    report FAIL model "does not build (see $TB/logs/model_test.txt)"
  elif [[ $rc == 124 ]]; then
    report FAIL model "timed out after $TEST_TIMEOUT s"
  elif [[ -z $counts ]]; then
    report FAIL model "no count of checks (exit $rc, see $TB/logs/model_test.txt)"
  elif [[ $rc == 0 && $counts == *" 0 failed" ]]; then
    report PASS model "(checks: $counts)"
  else
    report FAIL model "(checks: $counts, exit $rc, see $TB/logs/model_test.txt)"
  fi
}

# Every selected test fails with the reason when the flow cannot get as far as
# running it. A model self-test that has started reports its own result.
fail_all() {
  local reason=$1
  [[ -n ${unit_pid:-} ]] && wait "$unit_pid"
  for name in "${ordered[@]}"; do report FAIL "$name" "$reason"; done
  for name in "${unknown[@]}"; do report FAIL "$name" "no such test"; done
  if [[ $run_unit -eq 1 ]]; then report FAIL unit "$reason"; fi
  if [[ -n ${model_pid:-} ]]; then
    wait "$model_pid"
    report_model
  elif [[ $run_model -eq 1 ]]; then
    report FAIL model "$reason"
  fi
  echo "$passed passed, $failed failed"
  exit 1
}

# TOOLS
for tool in verilator ffmpeg g++ make cksum; do
  command -v "$tool" >/dev/null || fail_all "$tool is not on PATH"
done

# FILE LISTS
# The lists name sources relative to the repository root (rtl/...). They are
# read from the tree under test and pointed at it.
for list in udc_top.f chk/udc_chk.f; do
  [[ -f $RTL/$list ]] || fail_all "file list $RTL/$list is missing"
  sed -e "s#^+incdir+rtl\$#+incdir+$RTL#" -e "s#^+incdir+rtl/#+incdir+$RTL/#" -e "s#^rtl/#$RTL/#" \
    "$RTL/$list" >"$TB/lists/$(basename "$list")"
done
missing=$(grep -h -v -e '^[+-]' -e '^//' -e '^#' -e '^[[:space:]]*$' "$TB/lists/udc_top.f" "$TB/lists/udc_chk.f" |
  while read -r file; do [[ -f $file ]] || echo "$file"; done)
[[ -z $missing ]] || fail_all "sources named in the file lists are missing: $(echo $missing)"
[[ -f $RTL/lint_waivers.vlt ]] || fail_all "$RTL/lint_waivers.vlt is missing"

echo "test: RTL from $RTL, build in $TB, $JOBS jobs"
total_start=$SECONDS

# The unit benches build and run beside the harness and its runs.
if [[ $run_unit -eq 1 ]]; then
  (
    unit_start=$SECONDS
    bash "$ROOT/dv/unit/run_unit_tests.sh" --build "$UNIT_BUILD" --jobs "$JOBS" --rtl "$RTL" "${unit_only[@]}" \
      >"$TB/logs/unit.txt" 2>&1
    echo $? >"$TB/logs/unit.rc"
    echo $((SECONDS - unit_start)) >"$TB/logs/unit.time"
  ) &
  unit_pid=$!
fi

# The model's self-test builds in the harness's model folder once the library
# is there, and runs beside the harness.
start_model_test() {
  [[ $run_model -eq 1 ]] || return 0
  (
    model_start=$SECONDS
    if make -s -C "$ROOT/dv/model" BUILD="$TB/model" "$TB/model/test_model" -j "$JOBS" \
      >"$TB/logs/model_test.txt" 2>&1; then
      timeout "$TEST_TIMEOUT" "$TB/model/test_model" >>"$TB/logs/model_test.txt" 2>&1
      echo $? >"$TB/logs/model_test.rc"
    else
      echo build >"$TB/logs/model_test.rc"
    fi
    echo $((SECONDS - model_start)) >"$TB/logs/model_test.time"
  ) &
  model_pid=$!
}

frame_errors=0
if [[ ${#ordered[@]} -gt 0 ]]; then
  # MODEL LIBRARY
  echo "test: building the model library"
  if ! make -s -C "$ROOT/dv/model" BUILD="$TB/model" "$TB/model/libudc_model.a" -j "$JOBS" \
    >"$TB/logs/model_build.txt" 2>&1; then
    tail -20 "$TB/logs/model_build.txt"
    fail_all "model library does not build"
  fi
  start_model_test

  # HARNESS
  # Verilator rewrites every generated file, so files whose text did not change
  # get their old times back and make compiles only what the change touched.
  echo "test: building the harness with Verilator"
  build_start=$SECONDS
  obj=$TB/obj
  mkdir -p "$obj"
  keep=$(mktemp -d)
  trap 'rm -rf "$keep"' EXIT
  find "$obj" -maxdepth 1 -type f \( -name '*.cpp' -o -name '*.h' -o -name '*.mk' \) -exec cp -p {} "$keep/" \;
  verilator_flags=(
    --cc --exe
    --assert --x-assign unique --x-initial unique --x-initial-edge
    --top-module udc_tb_top -Mdir "$obj" -o udc_tb
    "$RTL/lint_waivers.vlt"
    -f "$TB/lists/udc_top.f"
    "$ROOT/dv/tb/udc_tb_top.sv"
    -f "$TB/lists/udc_chk.f"
  )
  for source in "$ROOT"/dv/tb/*.cpp; do
    verilator_flags+=("$source")
  done
  # The coverage build adds the cover points and the dump of the counters at the end of a run.
  if [[ $COVERAGE == 1 ]]; then
    echo "bind udc_tb_top udc_cov_dump u_cov_dump ();" >"$TB/lists/udc_cov_bind.sv"
    verilator_flags+=(
      --coverage-line --coverage-user "$ROOT/dv/cov/udc_cov.vlt"
      "$ROOT/dv/tb/udc_tb_cover.sv" "$ROOT/dv/cov/udc_cov_dump.sv" "$TB/lists/udc_cov_bind.sv"
      "$ROOT/dv/cov/udc_cov_dump.cpp"
    )
  fi
  verilator_flags+=(
    -CFLAGS "-std=c++17 -I$ROOT/dv/model -I$ROOT/dv/tb"
    -LDFLAGS "$TB/model/libudc_model.a"
  )
  if ! (cd "$ROOT" && verilator "${verilator_flags[@]}") >"$TB/logs/verilator_build.txt" 2>&1; then
    grep -E '%Error|error:' "$TB/logs/verilator_build.txt" | head -20
    fail_all "harness does not build (see $TB/logs/verilator_build.txt)"
  fi
  for old in "$keep"/*; do
    [[ -f $old ]] || continue
    new=$obj/$(basename "$old")
    if [[ -f $new ]] && cmp -s "$old" "$new"; then
      touch -r "$old" "$new"
    fi
  done
  rm -f "$obj/udc_tb"
  if ! make -C "$obj" -f Vudc_tb_top.mk -j "$JOBS" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 udc_tb \
    >>"$TB/logs/verilator_build.txt" 2>&1; then
    grep -E '%Error|error:' "$TB/logs/verilator_build.txt" | head -20
    fail_all "harness does not build (see $TB/logs/verilator_build.txt)"
  fi
  echo "test: harness built in $((SECONDS - build_start)) s"

  # FRAMES
  # A frame is generated again whenever its corpus line changes.
  echo "test: generating the corpus frames with ffmpeg"
  while read -r name size pix_fmt graph; do
    [[ -z $name || $name == \#* ]] && continue
    out=$TB/frames/$name.raw
    line="$size $pix_fmt $graph"
    width=${size%x*}
    height=${size#*x}
    case $pix_fmt in
      yuv422p16le) bytes=$((width * height * 4)) ;;
      yuv420p16le) bytes=$((width * height * 2 + 4 * (width / 2) * ((height + 1) / 2))) ;;
      *) bytes=$((width * height * 6)) ;;
    esac
    if [[ -f $out && -f $out.line && "$(cat "$out.line")" == "$line" ]] &&
      [[ $(stat -c %s "$out") -eq $bytes ]]; then
      continue
    fi
    rm -f "$out" "$out.line"
    if ! ffmpeg -nostdin -v error -f lavfi -i "$graph" -frames:v 1 -pix_fmt "$pix_fmt" -f rawvideo -y "$out" \
      >"$TB/logs/frame_$name.txt" 2>&1; then
      echo "test: frame $name failed: $(head -3 "$TB/logs/frame_$name.txt" | tr '\n' ' ')"
      frame_errors=$((frame_errors + 1))
      rm -f "$out"
      continue
    fi
    if [[ $(stat -c %s "$out") -ne $bytes ]]; then
      echo "test: frame $name has the wrong size"
      frame_errors=$((frame_errors + 1))
      rm -f "$out"
      continue
    fi
    printf '%s' "$line" >"$out.line"
  done <"$CASES/corpus.txt"

  # HARNESS SELF-CHECK
  if ! "$obj/udc_tb" --selfcheck --corpus "$CASES/corpus.txt" --frames "$TB/frames" >"$TB/logs/selfcheck.txt" 2>&1; then
    grep -v '^\[' "$TB/logs/selfcheck.txt" | head -20
    fail_all "harness self-check against the model failed"
  fi
  echo "test: harness self-check against the model passed"

  # RUNS
  echo "test: running ${#ordered[@]} tests on $JOBS jobs"
  # INITIAL STATE
  # Flops and RAM words start random (INIT_STATE=2), at zeros (0) or at ones (1). A case
  # named NAME_zeros or NAME_ones runs case NAME from that state, so a difference
  # between the runs shows state that is read before it is written.
  run_one() {
    local name=$1
    local out=$TB/out/$name
    local start=$SECONDS
    local case_name=$name
    local state=$INIT_STATE
    case $name in
      *_zeros) case_name=${name%_zeros} state=0 ;;
      *_ones) case_name=${name%_ones} state=1 ;;
    esac
    mkdir -p "$out"
    timeout "$TEST_TIMEOUT" "$TB/obj/udc_tb" --case "$CASES/$case_name.case" --corpus "$CASES/corpus.txt" \
      --frames "$TB/frames" --out "$out" --seed "$SEED" "+verilator+rand+reset+$state" "+verilator+seed+$SEED" \
      >"$TB/logs/$name.log" 2>&1
    echo $? >"$TB/logs/$name.rc"
    echo $((SECONDS - start)) >"$TB/logs/$name.time"
    cpu_seconds >"$TB/logs/$name.cpu"
  }
  export -f run_one cpu_seconds
  export TB CASES SEED TEST_TIMEOUT INIT_STATE
  run_start=$SECONDS
  printf '%s\n' "${ordered[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one {}'
  echo "test: runs took $((SECONDS - run_start)) s"
else
  start_model_test
fi

# UNIT TESTS AND MODEL SELF-TEST
if [[ $run_unit -eq 1 ]]; then
  wait "$unit_pid"
  echo "test: unit tests took $(cat "$TB/logs/unit.time") s"
fi
if [[ $run_model -eq 1 ]]; then
  wait "$model_pid"
  echo "test: model self-test took $(cat "$TB/logs/model_test.time") s"
fi

# RESULTS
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
  # name the first failed checker assertion
  if [[ $figures == *"checker assertion"* ]]; then
    first_sva=$(grep -m1 '%Error' "$log" | sed 's/^.*%Error: //')
    [[ -n $first_sva ]] && figures="$figures: $first_sva"
  fi
  if [[ $frame_errors -gt 0 && $verdict == PASS ]]; then
    verdict=FAIL
    figures="$figures; $frame_errors corpus frames failed to generate"
  fi
  report "$verdict" "$name" "$figures"
done
for name in "${unknown[@]}"; do report FAIL "$name" "no such test"; done

if [[ $run_model -eq 1 ]]; then report_model; fi

# Each PASS or FAIL line of the unit runner counts as one test.
if [[ $run_unit -eq 1 ]]; then
  unit_rc=$(cat "$TB/logs/unit.rc" 2>/dev/null || echo missing)
  unit_lines=0
  unit_failed=0
  while read -r verdict name figures; do
    name=unit/${name%:}
    unit_lines=$((unit_lines + 1))
    [[ $verdict == PASS ]] || unit_failed=$((unit_failed + 1))
    report "$verdict" "$name" "$figures"
  done < <(grep -E '^(PASS|FAIL) ' "$TB/logs/unit.txt")
  if [[ $unit_lines -eq 0 ]]; then
    report FAIL unit "no unit results (exit $unit_rc, see $TB/logs/unit.txt)"
  elif [[ $unit_rc != 0 && $unit_failed -eq 0 ]]; then
    report FAIL unit "unit runner exit $unit_rc with every line passing (see $TB/logs/unit.txt)"
  fi
fi

echo "test: measurements (make test)"
for name in "${ordered[@]}"; do
  grep -h -e '^MEASURE ' -e '^MODEL ' "$TB/logs/$name.log" 2>/dev/null | sed 's/^MEASURE /  /; s/^MODEL /  model bytes: /'
done
slowest=$(for name in "${ordered[@]}"; do
  [[ -f $TB/logs/$name.time ]] && echo "$(cat "$TB/logs/$name.time") $name"
done | sort -rn | head -6 | awk '{printf "%s%s %s s", (NR > 1 ? ", " : ""), $2, $1}')
[[ -n $slowest ]] && echo "test: slowest runs: $slowest"
run_cpu=$(cat "$TB"/logs/*.cpu 2>/dev/null | awk '{ sum += $1 } END { print sum + 0 }')
echo "test: total $((SECONDS - total_start)) s, harness runs $run_cpu CPU s"

if [[ $full_run -eq 1 ]]; then
  {
    echo "key $(tree_key)"
    echo "files $(find "$coverage_dir" -name '*.dat' | wc -l)"
    echo "result $passed passed, $failed failed"
  } >"$coverage_dir/stamp"
fi

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
