#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/.."
ROOT=$(pwd)
JOBS=${JOBS:-2}
TARGET=${COVERAGE_TARGET:-90}
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) build_dir=$BUILD ;;
  *) build_dir=$ROOT/$BUILD ;;
esac
OUT=$build_dir/coverage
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
# Every case and unit bench runs. The runs take about as long as the coverage
# build, so a subset would save little. Each run writes one counter file into
# the data folder.
rm -rf "$OUT"
mkdir -p "$OUT/data"
echo "coverage: building with coverage and running every test on $JOBS jobs"
COVERAGE=1 UDC_COVERAGE_DIR=$OUT/data JOBS=$JOBS BUILD=$BUILD bash dv/run_tests.sh >"$OUT/tests.txt" 2>&1
tests_rc=$?
grep -E '^(FAIL|KNOWN-FAIL) |passed, ' "$OUT/tests.txt"
[[ $tests_rc == 0 ]] || fail "a test failed (see $OUT/tests.txt)"
echo "coverage: tests took $((SECONDS - start)) s"

# MERGE
mapfile -t data < <(find "$OUT/data" -name '*.dat' | sort)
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
