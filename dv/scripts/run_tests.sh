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

# Order the tests by the durations of an earlier full run, the longest first.
# A list that stops at its first failure runs the unit tests first and the
# shortest first instead, so that a catch needs no top-level testbench. A test
# without a duration counts as long.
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
    printf '%d%08d' "$([[ "$bench" == top ]] && echo 1 || echo 0)" "$seconds"
  else
    printf '%08d' "$((99999999 - seconds))"
  fi
}
mapfile -t entries < <(for entry in "${entries[@]}"; do
    read -r name bench _ <<< "$entry"
    printf '%s\t%s\n' "$(order_key "$name" "$bench")" "$entry"
  done | sort -s -k1,1 | cut -f2-)

# Build the unit testbenches in the order of the total time of their tests
declare -A bench_seconds=()
for entry in "${entries[@]}"; do
  read -r name bench _ <<< "$entry"
  bench_seconds[$bench]=$(( ${bench_seconds[$bench]:-0} + ${seconds_of[$name]:-100000} ))
done
mapfile -t benches < <(for bench in "${!bench_seconds[@]}"; do
    printf '%d\t%08d\t%s\n' "$([[ "$bench" == top ]] && echo 0 || echo 1)" \
      "$((99999999 - ${bench_seconds[$bench]}))" "$bench"
  done | sort | cut -f3)

# Remove the old binaries first, so a failed build never runs stale code
for bench in "${benches[@]}"; do
  rm -f "$build_dir/tb_$bench/Vtb_$bench"
done
results_file="$build_dir/logs/results.txt"
cpu_file="$build_dir/logs/cpu.txt"
: > "$results_file"
: > "$cpu_file"

# Build one testbench and report its wall and CPU seconds
build_one() {
  local bench=$1 compile_jobs=$2 started=$SECONDS rc cpu TIMEFORMAT='%U %S'
  { time verilator "${verilator_flags[@]}" -j "$compile_jobs" --top-module "tb_$bench" \
      -Mdir "$build_dir/tb_$bench" -o "Vtb_$bench" -f "dv/tb/$bench/files.f" \
      > "$build_dir/logs/build_$bench.log" 2>&1; } 2> "$build_dir/logs/build_$bench.time"
  rc=$?
  cpu=$(awk '{printf "%d", $1 + $2 + 0.5}' "$build_dir/logs/build_$bench.time")
  echo "build tb_$bench $((SECONDS - started)) $cpu" >> "$cpu_file"
  if [[ $rc -eq 0 && -x "$build_dir/tb_$bench/Vtb_$bench" ]]; then
    echo "run_tests: built tb_$bench in $((SECONDS - started)) s, $cpu s of CPU"
  else
    echo "run_tests: build of tb_$bench failed, see $build_dir/logs/build_$bench.log"
    tail -n 20 "$build_dir/logs/build_$bench.log"
    return 1
  fi
}

# Run one test, judge it by exit code and closing line, and keep its verdict
run_one() {
  local name=$1 bench=$2 known=$3
  shift 3
  local log="$build_dir/logs/$name.log"
  local binary="$build_dir/tb_$bench/Vtb_$bench"
  local verdict=FAIL started=$SECONDS rc cpu=0 TIMEFORMAT='%U %S'
  local coverage_args=()
  if [[ "$coverage" != 0 ]]; then
    rm -f "$build_dir/coverage/$name.dat"
    coverage_args=(+verilator+coverage+file+"$build_dir/coverage/$name.dat")
  fi
  if [[ -x "$binary" ]]; then
    { time nice -n 5 timeout "$time_limit" "$binary" +verilator+rand+reset+2 "${coverage_args[@]}" "$@" \
        > "$log" 2>&1; } 2> "$build_dir/logs/$name.time"
    rc=$?
    cpu=$(awk '{printf "%d", $1 + $2 + 0.5}' "$build_dir/logs/$name.time")
    if [[ $rc -eq 124 ]]; then
      echo "run_tests: wall-clock time-out after $time_limit s" >> "$log"
    fi
    if [[ $rc -eq 0 ]] && grep -Eq ': [1-9][0-9]* passed, 0 failed$' "$log"; then
      verdict=PASS
    fi
  else
    echo "no binary for tb_$bench" > "$log"
  fi
  echo "test $name $((SECONDS - started)) $cpu" >> "$cpu_file"
  echo "$verdict $known $name $((SECONDS - started))" > "$build_dir/logs/$name.verdict"
}

# Print and keep the verdict of one finished test
report_one() {
  local name=$1 verdict known seconds
  if ! read -r verdict known name seconds < "$build_dir/logs/$name.verdict"; then
    verdict=FAIL known=- seconds=0
    echo "run_tests: $name left no verdict" >> "$build_dir/logs/$name.log"
  fi
  rm -f "$build_dir/logs/$name.verdict"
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
    [[ -n "${STOP_AT_FAIL:-}" ]] && stopped=1
  fi
}

# Share the cores between builds and tests. The top-level testbench starts
# first with most of the compile jobs, because its build and tests are the
# critical path, and the unit testbenches are built beside it. A test takes a
# slot only once its testbench is built. A list that stops at its first
# failure runs one test at a time and builds a testbench only when the next
# test needs it.
declare -A bench_state=() pid_kind=() pid_name=()
for bench in "${benches[@]}"; do
  bench_state[$bench]=waiting
done
top_jobs=$(( jobs > 4 ? jobs - 2 : 2 ))
pending=("${entries[@]}")
echo "run_tests: ${#entries[@]} tests on ${#benches[@]} testbenches, $jobs jobs"
running_tests=0 building_top=0 building_units=0 stopped=0

start_build() {
  local bench=$1 compile_jobs=2
  [[ "$bench" == top ]] && compile_jobs=$top_jobs
  echo "run_tests: building tb_$bench with $compile_jobs compile jobs"
  bench_state[$bench]=building
  set -m
  build_one "$bench" "$compile_jobs" &
  set +m
  pid_kind[$!]=build
  pid_name[$!]=$bench
  if [[ "$bench" == top ]]; then
    building_top=1
  else
    building_units=$((building_units + 1))
  fi
}

# Start the builds that the free cores allow
start_builds() {
  local bench name load
  if [[ -n "${STOP_AT_FAIL:-}" ]]; then
    [[ $((building_top + building_units + running_tests)) -gt 0 || ${#pending[@]} -eq 0 ]] && return
    read -r name bench _ <<< "${pending[0]}"
    [[ "${bench_state[$bench]}" == waiting ]] && start_build "$bench"
    return
  fi
  [[ "${bench_state[top]:-}" == waiting ]] && start_build top
  for bench in "${benches[@]}"; do
    [[ "${bench_state[$bench]}" == waiting ]] || continue
    load=$(( building_top * top_jobs + building_units ))
    [[ $building_units -ge 1 && $load -ge $jobs ]] && break
    start_build "$bench"
  done
}

# Start the longest pending tests whose testbench is built, or in a list that
# stops at its first failure the next test once the one before has passed
start_test() {
  local name=$1 bench=$2 known=$3 plusargs
  read -r -a plusargs <<< "$4"
  run_one "$name" "$bench" "$known" "${plusargs[@]}" &
  pid_kind[$!]=test
  pid_name[$!]=$name
  running_tests=$((running_tests + 1))
}
start_tests() {
  local entry name bench known rest kept=()
  if [[ -n "${STOP_AT_FAIL:-}" ]]; then
    [[ $running_tests -gt 0 || ${#pending[@]} -eq 0 ]] && return
    read -r name bench known rest <<< "${pending[0]}"
    [[ "${bench_state[$bench]}" == building || "${bench_state[$bench]}" == waiting ]] && return
    start_test "$name" "$bench" "$known" "$rest"
    pending=("${pending[@]:1}")
    return
  fi
  for entry in "${pending[@]}"; do
    read -r name bench known rest <<< "$entry"
    if [[ $(( running_tests + building_top * top_jobs + building_units )) -lt $jobs ]] &&
        [[ "${bench_state[$bench]}" == built || "${bench_state[$bench]}" == failed ]]; then
      start_test "$name" "$bench" "$known" "$rest"
    else
      kept+=("$entry")
    fi
  done
  pending=("${kept[@]}")
}

while true; do
  if [[ $stopped -eq 0 ]]; then
    start_builds
    start_tests
  fi
  [[ ${#pid_kind[@]} -eq 0 ]] && break
  finished=
  wait -n -p finished
  rc=$?
  [[ -z "$finished" || -z "${pid_kind[$finished]:-}" ]] && continue
  kind=${pid_kind[$finished]}
  name=${pid_name[$finished]}
  unset "pid_kind[$finished]" "pid_name[$finished]"
  if [[ "$kind" == build ]]; then
    if [[ "$name" == top ]]; then
      building_top=0
    else
      building_units=$((building_units - 1))
    fi
    if [[ $rc -eq 0 ]]; then
      bench_state[$name]=built
    else
      bench_state[$name]=failed
    fi
  else
    running_tests=$((running_tests - 1))
    report_one "$name"
  fi

  # End the builds that a stopped list no longer needs
  if [[ $stopped -ne 0 ]]; then
    for pid in "${!pid_kind[@]}"; do
      [[ "${pid_kind[$pid]}" == build ]] && kill -- "-$pid" 2> /dev/null
    done
  fi
done

build_failed=0
for bench in "${benches[@]}"; do
  if [[ "${bench_state[$bench]}" == failed ]]; then
    build_failed=1
  fi
done
total_cpu=$(awk '{sum += $4} END {print sum + 0}' "$cpu_file")
echo "run_tests: $(grep -c '^build ' "$cpu_file") builds and $(grep -c '^test ' "$cpu_file") tests took $total_cpu s of CPU, by item in $cpu_file"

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
