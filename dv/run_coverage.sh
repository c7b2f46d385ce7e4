#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/.."
ROOT=$(pwd)
JOBS=${JOBS:-$(nproc)}
FROM_TEST=${COVERAGE_FROM_TEST:-0}
TARGET=${COVERAGE_TARGET:-90}
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) build_dir=$BUILD ;;
  *) build_dir=$ROOT/$BUILD ;;
esac
OUT=$build_dir/coverage
DATA=$build_dir/tb/coverage
start=$SECONDS

fail() {
  echo "coverage FAIL: $1"
  exit 1
}

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
for file in dv/cov/cover_points.txt dv/cov/exclusions.txt dv/cov/cov_summary.py; do
  [[ -f $file ]] || fail "$file is missing"
done

# TESTS
# make test builds with coverage and leaves one counter file per run and a
# stamp with the key of the tree it ran on. Data under another key is stale.
# With COVERAGE_FROM_TEST=1 (CI) missing or stale data fails, and otherwise
# the tests run here when no fresh data is there.
rm -rf "$OUT"
mkdir -p "$OUT"
check_data() {
  local key files
  [[ -f $DATA/stamp ]] || { echo "no stamp in $DATA"; return 1; }
  key=$(bash dv/run_tests.sh --key) || { echo "the tree key could not be made"; return 1; }
  [[ $(sed -n 's/^key //p' "$DATA/stamp") == "$key" ]] || { echo "the data in $DATA is from another tree, commit or seed"; return 1; }
  files=$(find "$DATA" -name '*.dat' | wc -l)
  [[ $files -gt 0 && $(sed -n 's/^files //p' "$DATA/stamp") == "$files" ]] ||
    { echo "$DATA holds $files counter files, the stamp names $(sed -n 's/^files //p' "$DATA/stamp")"; return 1; }
}
if reason=$(check_data); then
  echo "coverage: counter files of make test ($(sed -n 's/^result //p' "$DATA/stamp"))"
elif [[ $FROM_TEST == 1 ]]; then
  fail "no fresh data from make test: $reason"
else
  echo "coverage: $reason, running every test on $JOBS jobs"
  JOBS=$JOBS BUILD=$BUILD bash dv/run_tests.sh >"$OUT/tests.txt" 2>&1
  grep -E '^(FAIL|KNOWN-FAIL) |passed, ' "$OUT/tests.txt"
  reason=$(check_data) || fail "$reason"
  echo "coverage: tests took $((SECONDS - start)) s"
fi
[[ $(sed -n 's/^result //p' "$DATA/stamp") == *" 0 failed" ]] ||
  fail "a test failed in the run that wrote the data ($(sed -n 's/^result //p' "$DATA/stamp"))"

# MERGE
mapfile -t data < <(find "$DATA" -name '*.dat' | sort)
[[ ${#data[@]} -gt 0 ]] || fail "no coverage data was written"
verilator_coverage --write "$OUT/merged.dat" "${data[@]}" >"$OUT/merge.txt" 2>&1 ||
  fail "verilator_coverage could not merge ${#data[@]} files (see $OUT/merge.txt)"
echo "coverage: merged ${#data[@]} runs"

# FIGURES
python3 dv/cov/cov_summary.py --root "$ROOT" --data "$OUT/merged.dat" --exclusions dv/cov/exclusions.txt \
  --points dv/cov/cover_points.txt --out "$OUT" --target "$TARGET" | tee "$OUT/summary.txt"
summary_rc=${PIPESTATUS[0]}
echo "coverage: annotated sources in $OUT/annotate, total $((SECONDS - start)) s"
exit "$summary_rc"
