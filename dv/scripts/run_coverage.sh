#!/usr/bin/env bash
# Merge the coverage of the test run and check it

set -u
cd "$(dirname "$0")/../.."

test_dir=${TEST_BUILD_DIR:-build/test}
build_dir=${BUILD_DIR:-build/coverage}
exclusions=${EXCLUSIONS:-dv/coverage/exclusions.txt}
limit=${COVERAGE_LIMIT:-90}

mkdir -p "$build_dir"
results="$test_dir/logs/results.txt"

# Require the verdicts of a test run
if [[ ! -s "$results" ]]; then
  echo "coverage: no test results in $results, run make test first"
  exit 1
fi

# Require a data file from every test that passed
missing=0
data_files=()
while read -r verdict known name seconds; do
  data="$test_dir/coverage/$name.dat"
  if [[ -s "$data" ]]; then
    data_files+=("$data")
  elif [[ "$verdict" == PASS ]]; then
    echo "coverage: $name passed but left no coverage data"
    missing=1
  else
    echo "coverage: $name failed and left no coverage data, so its lines are not counted"
  fi
done < "$results"
if [[ ${#data_files[@]} -eq 0 ]]; then
  echo "coverage: no coverage data in $test_dir/coverage, was the test run built with COVERAGE=0?"
  exit 1
fi
echo "coverage: merging ${#data_files[@]} data files"

# Merge the tests into one file
if ! verilator_coverage --write "$build_dir/merged.dat" "${data_files[@]}"; then
  echo "coverage: verilator_coverage could not merge the data"
  exit 1
fi

# Count the RTL lines and branches, and read the covergroup bins and cover properties
python3 dv/scripts/coverage_report.py \
  --data "$build_dir/merged.dat" \
  --exclusions "$exclusions" \
  --limit "$limit" \
  --rtl-data "$build_dir/rtl.dat" \
  --missed "$build_dir/missed.txt" \
  --bins "$build_dir/bins.txt" \
  --covers "$build_dir/covers.txt" \
  --tests "${data_files[@]}" \
  --sources rtl/acf.f | tee "$build_dir/summary.txt"
status=${PIPESTATUS[0]}

# Annotate the RTL sources, marking every point hit fewer than once
rm -rf "$build_dir/annotated"
if ! verilator_coverage --annotate "$build_dir/annotated" --annotate-min 1 "$build_dir/rtl.dat" > /dev/null; then
  echo "coverage: annotation failed"
  status=1
fi
echo "coverage: table in $build_dir/summary.txt, missed points in $build_dir/missed.txt,"
echo "coverage: bins in $build_dir/bins.txt, cover properties and their tests in $build_dir/covers.txt,"
echo "coverage: annotated sources in $build_dir/annotated"

if [[ $missing -ne 0 ]]; then
  status=1
fi
if [[ $status -eq 0 ]]; then
  echo "coverage: passed"
else
  echo "coverage: FAILED"
fi
exit "$status"
