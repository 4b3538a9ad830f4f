#!/usr/bin/env bash
# Build the testbenches and run the test list

set -u
cd "$(dirname "$0")/../.."

build_dir=${BUILD_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
list=${TEST_LIST:-dv/tests/tests.txt}
filter=${TESTS:-}
time_limit=${TEST_TIME_LIMIT:-900}
# Compile the C++ lightly, because the wide datapaths make -Os builds take minutes.
# Keep loops as loops: unrolling the decoding core's request loops gave about
# 500 MB of C++ and builds of over an hour, against a few minutes without.
verilator_flags=(--binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique
  -O2 --output-split 20000 --unroll-count 1 --unroll-stmts 1
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")

mkdir -p "$build_dir/logs"

# Count lines, branches and covergroup bins unless COVERAGE=0 (the mutants turn
# it off). Toggle coverage is left out, since it adds a counter to every bit.
coverage=${COVERAGE:-1}
if [[ "$coverage" != 0 ]]; then
  verilator_flags+=(--coverage-line --coverage-user)
  mkdir -p "$build_dir/coverage"
  echo "run_tests: line and covergroup coverage on, data in $build_dir/coverage"
fi

# Keep one object per generated file. Verilator otherwise groups the files into
# one per compile job, so a one-line change recompiles a whole group and the
# largest group holds the build up.
verilator_flags+=(--output-groups "${OUTPUT_GROUPS:-0}")

# Cache the C++ compile, so rebuilds after a small change (mutants) are quick
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath "$build_dir")/ccache}
  export CCACHE_NOHASHDIR=1
  verilator_flags+=(-MAKEFLAGS "OBJCACHE=ccache")
  echo "run_tests: compiling through ccache, cache $CCACHE_DIR"
else
  echo "run_tests: ccache not found, compiling without a cache"
fi

# Read the list: name, testbench, known-issue flag, plusargs
mapfile -t entries < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
if [[ -n "$filter" ]]; then
  mapfile -t entries < <(printf '%s\n' "${entries[@]}" | grep -E "^($filter)\s")
fi
if [[ ${#entries[@]} -eq 0 ]]; then
  echo "run_tests: no test selected"
  exit 1
fi

# Build the testbenches, two compile jobs each, and mark each one done
build_one() {
  local bench=$1 compile_jobs=$2
  if verilator "${verilator_flags[@]}" -j "$compile_jobs" --top-module "tb_$bench" \
      -Mdir "$build_dir/tb_$bench" -o "Vtb_$bench" -f "dv/tb/$bench/files.f" \
      > "$build_dir/logs/build_$bench.log" 2>&1; then
    echo "run_tests: built tb_$bench in $(grep -o 'Walltime [0-9.]* s' "$build_dir/logs/build_$bench.log" | head -1)"
  else
    echo "run_tests: build of tb_$bench failed, see $build_dir/logs/build_$bench.log"
    tail -n 20 "$build_dir/logs/build_$bench.log"
  fi
  touch "$build_dir/tb_$bench.done"
}

# Remove the old binaries and marks first, so a failed build never runs stale code
mapfile -t benches < <(printf '%s\n' "${entries[@]}" | awk '{print $2}' | sort -u)
for bench in "${benches[@]}"; do
  rm -f "$build_dir/tb_$bench/Vtb_$bench" "$build_dir/tb_$bench.done"
done

# Start the top-level testbench first with most of the compile jobs, because
# its build is the longest, and build the unit testbenches beside it. The
# builds run in their own process group, so that a stopped list can end them.
echo "run_tests: building ${#benches[@]} testbenches"
build_all() {
  local bench unit_slots=1 running=0 top_jobs=0
  for bench in "${benches[@]}"; do
    if [[ "$bench" == top ]]; then
      top_jobs=$(( jobs > 4 ? jobs - 2 : 2 ))
      build_one top "$top_jobs" &
      unit_slots=0
    fi
  done
  unit_slots=$(( unit_slots + (jobs - top_jobs) / 2 ))
  [[ $unit_slots -lt 1 ]] && unit_slots=1
  for bench in "${benches[@]}"; do
    [[ "$bench" == top ]] && continue
    build_one "$bench" 2 &
    running=$((running + 1))
    if [[ $running -ge $unit_slots ]]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
}
set -m
build_all &
build_pid=$!
set +m

# Order the tests by the durations of an earlier full run. The list runs the
# unit tests first, since their testbenches are ready long before the top-level
# one, and within each group the longest first. A list that stops at its first
# failure runs the shortest first instead. A test without a duration counts as long.
durations=${DURATIONS:-dv/tests/durations.txt}
declare -A seconds_of=()
if [[ -f "$durations" ]]; then
  while read -r name seconds; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    seconds_of[$name]=$seconds
  done < "$durations"
fi
order_key() {
  local name=$1 bench=$2 seconds=${seconds_of[$1]:-100000}
  if [[ -n "${STOP_AT_FAIL:-}" ]]; then
    printf '%08d' "$seconds"
  else
    printf '%d%08d' "$([[ "$bench" == top ]] && echo 1 || echo 0)" "$((99999999 - seconds))"
  fi
}
mapfile -t entries < <(for entry in "${entries[@]}"; do
    read -r name bench _ <<< "$entry"
    printf '%s\t%s\n' "$(order_key "$name" "$bench")" "$entry"
  done | sort -s -k1,1 | cut -f2-)

# Run one test and judge it by exit code and closing line
run_one() {
  local name=$1 bench=$2 known=$3
  shift 3
  local log="$build_dir/logs/$name.log"
  local binary="$build_dir/tb_$bench/Vtb_$bench"
  local verdict=FAIL started
  local coverage_args=()

  # Wait for the testbench, and time the test from its start
  while [[ ! -e "$build_dir/tb_$bench.done" ]]; do
    sleep 5
  done
  started=$SECONDS
  if [[ "$coverage" != 0 ]]; then
    rm -f "$build_dir/coverage/$name.dat"
    coverage_args=(+verilator+coverage+file+"$build_dir/coverage/$name.dat")
  fi
  if [[ -x "$binary" ]]; then
    nice -n 5 timeout "$time_limit" "$binary" +verilator+rand+reset+2 "${coverage_args[@]}" "$@" > "$log" 2>&1
    local rc=$?
    if [[ $rc -eq 124 ]]; then
      echo "run_tests: wall-clock time-out after $time_limit s" >> "$log"
    fi
    if [[ $rc -eq 0 ]] && grep -Eq ': [1-9][0-9]* passed, 0 failed$' "$log"; then
      verdict=PASS
    fi
  else
    echo "no binary for tb_$bench" > "$log"
  fi
  echo "$verdict $known $name $((SECONDS - started))"

  # Stop the list at the first unexpected failure when asked, since one catch decides a mutant
  if [[ -n "${STOP_AT_FAIL:-}" && "$verdict" == FAIL && "$known" != known ]]; then
    exit 255
  fi
}
export -f run_one
export build_dir coverage

run_parallel=$jobs
[[ -n "${STOP_AT_FAIL:-}" ]] && run_parallel=1
results_file="$build_dir/logs/results.txt"
: > "$results_file"
printf '%s\n' "${entries[@]}" | xargs -P "$run_parallel" -L 1 bash -c 'run_one "$@"' _ 2> /dev/null |
  while read -r verdict known name seconds; do
    [[ -z "$verdict" ]] && continue
    echo "$verdict $known $name $seconds" >> "$results_file"
    if [[ "$known" == "known" ]]; then
      if [[ "$verdict" == PASS ]]; then
        echo "run_tests: $name passed in $seconds s but is listed as a known issue"
      else
        echo "run_tests: $name failed in $seconds s, listed as a known issue"
      fi
    elif [[ "$verdict" == PASS ]]; then
      echo "run_tests: $name passed in $seconds s"
    else
      echo "run_tests: $name FAILED in $seconds s, log $build_dir/logs/$name.log"
      tail -5 "$build_dir/logs/$name.log"
    fi
  done

# End the builds that a stopped list no longer needs, and wait for the others
if [[ -n "${STOP_AT_FAIL:-}" ]] && grep -q '^FAIL - ' "$results_file"; then
  kill -- "-$build_pid" 2> /dev/null
fi
wait "$build_pid" 2> /dev/null
build_failed=0
for bench in "${benches[@]}"; do
  if [[ ! -x "$build_dir/tb_$bench/Vtb_$bench" ]]; then
    build_failed=1
  fi
done

# Count the verdicts, and fail a list that left any test without one
passed=$(grep -c '^PASS - ' "$results_file")
failed=$(grep -c '^FAIL - ' "$results_file")
known_passed=$(grep -c '^PASS known ' "$results_file")
known_failed=$(grep -c '^FAIL known ' "$results_file")
if [[ -z "${STOP_AT_FAIL:-}" && $(wc -l < "$results_file") -ne ${#entries[@]} ]]; then
  echo "run_tests: $(wc -l < "$results_file") verdicts for ${#entries[@]} tests"
  failed=$((failed + 1))
fi

echo "run_tests: $known_failed known-issue tests failed, $known_passed passed"
[[ $build_failed -ne 0 ]] && failed=$((failed + 1))
echo "tests: $passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
