#!/usr/bin/env bash
# Draw and run one-line RTL mutants

set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
active=dv/mutants/active_units.txt
waived=dv/mutants/waived.tsv
build_dir=${BUILD_DIR:-build/mutants}
jobs=${JOBS:-$(nproc)}

# Units, their sources (file lists or files) and the test that must catch a fault in them
declare -A unit_list=(
  [client_tx]=rtl/tx/acf_client_tx.f
  [tx_framer]=rtl/tx/acf_tx_framer.f
  [stc_encoder]=rtl/tx/acf_stc_encoder.f
  [line_stage]=rtl/line/acf_line_stage.f
  [ctl]=rtl/ctl/acf_ctl.f
  [frame_aligner]=rtl/rx/acf_frame_aligner.f
  [syn_gen]=rtl/rx/acf_syn_gen.f
  [dec_lane]=rtl/core/acf_dec_lane.f
  [rx_deframer]=rtl/rx/acf_rx_deframer.f
  [client_rx]=rtl/rx/acf_client_rx.f
  [dec_core]="rtl/core/acf_iter_sched.sv rtl/core/acf_dec_core.sv"
  [upd_path]="rtl/core/acf_set_mem.sv rtl/core/acf_lane_read_mux.sv rtl/core/acf_gen_buffer.sv
    rtl/core/acf_accept_group.sv rtl/core/acf_accept_rank.sv rtl/core/acf_accept.sv
    rtl/core/acf_accept_syn_mux.sv rtl/core/acf_accept_fm_mux.sv rtl/core/acf_accept_word_mask.sv
    rtl/core/acf_accept_fm_port.sv rtl/core/acf_accept_pipe.sv
    rtl/core/acf_syn_queue.sv rtl/core/acf_set_write.sv rtl/core/acf_retire_scan.sv
    rtl/core/acf_upd_path.sv"
  [window_mem]="rtl/core/acf_delay_line.sv rtl/core/acf_fm_bank.sv rtl/core/acf_fm_read.sv
    rtl/core/acf_flip_map.sv
    rtl/core/acf_block_table.sv rtl/core/acf_out_seq.sv rtl/core/acf_close_store.sv
    rtl/core/acf_out_merge.sv rtl/core/acf_window_mem.sv"
)
core_tests="dec_core_ratio_1e-3_w2|dec_core_ratio_2e-3_w4|dec_core_burst_640_w6|dec_core_relock|dec_core_wseq_6-2"
declare -A unit_test=(
  [client_tx]="tx_100g|tx_chan_change|tx_inactive"
  [tx_framer]="tx_gcc|tx_400g"
  [stc_encoder]="stc_encoder_model|stc_encoder_galois"
  [line_stage]="tx_err_ratio|tx_err_burst|tx_prbs"
  [ctl]="ctl_regs|ctl_counters|ctl_irq|apb_regs|tx_chan_change"
  [frame_aligner]="frame_aligner_threshold|frame_aligner_loss"
  [syn_gen]="syn_gen_random|syn_gen_encoded"
  [dec_lane]="dec_lane_vectors|dec_lane_random"
  [rx_deframer]="deframer_mode_errors|deframer_gcc_drop|deframer_gcc_srst|deframer_chan_relock|deframer_lomf_directed|deframer_lomf_random|deframer_reset_in_frame"
  [client_rx]="rx_clean_w2|rx_ratio_2e-3_w2"
  [dec_core]=$core_tests
  [upd_path]=$core_tests
  [window_mem]="window_mem_queues|window_mem_dense|window_mem_flush|window_mem_bypass"
)

# List the source files of one unit, packages left out
unit_files() {
  local entry
  for entry in ${unit_list[$1]}; do
    if [[ "$entry" == *.f ]]; then
      cat "$entry"
    else
      echo "$entry"
    fi
  done | grep -v '_pkg.sv$' | grep -v '^rtl/pkg/'
}

# Fixed operator list: pattern and replacement, tried in this order
op_old=(' == ' ' != ' ' && ' ' || ' ' >= ' ' + ' ' - ' ' ^ ' ' & ' "1'b1" "1'b0")
op_new=(' != ' ' == ' ' || ' ' && ' ' > ' ' - ' ' + ' ' | ' ' | ' "1'b0" "1'b1")
control_words='valid|ready|state|_en\b|enable|count|ptr|sof|last|full|empty|start|load|srst|pop|push|hit|sel|lock|drop|flush|fsm|armed|match|busy|run'

draw() {
  if [[ -s "$table" ]]; then
    echo "mutants: $table exists; later draws only add rows, so remove nothing"
  fi
  local candidates
  candidates=$(mktemp)
  for unit in "${!unit_list[@]}"; do
    unit_files "$unit" | while read -r file; do
      grep -n '' "$file" | grep -v -E '^[0-9]+:\s*//' | grep -v -E '^[0-9]+:\s*(input|output|logic|localparam|parameter|typedef)' |
        while IFS= read -r numbered; do
          local number=${numbered%%:*}
          local text=${numbered#*:}
          local old
          for old in "${op_old[@]}"; do
            if [[ "$text" == *"$old"* ]]; then
              printf '%s\t%s\t%s\n' "$unit" "$file" "$number"
              break
            fi
          done
        done
    done
  done | sort > "$candidates"
  local control data id
  control=$(grep -v '^#' "$table" 2>/dev/null | awk -F'\t' '$5 == "control"' | wc -l)
  data=$(grep -v '^#' "$table" 2>/dev/null | awk -F'\t' '$5 == "data"' | wc -l)
  id=$(grep -v '^#' "$table" 2>/dev/null | cut -f1 | tr -d M | sort -n | tail -1)
  id=$((10#${id:-0}))
  shuf --random-source=<(yes arcata) "$candidates" | while IFS=$'\t' read -r unit file number; do
    [[ $((control + data)) -ge 30 ]] && break
    local text class i old new
    if grep -v '^#' "$table" | awk -F'\t' -v f="$file" -v n="$number" '$3 == f && $4 == n' | grep -q .; then
      continue
    fi
    text=$(sed -n "${number}p" "$file")
    if echo "$text" | grep -Eq "$control_words"; then class=control; else class=data; fi
    [[ $class == control && $control -ge 15 ]] && continue
    [[ $class == data && $data -ge 15 ]] && continue
    for i in "${!op_old[@]}"; do
      old=${op_old[$i]}
      new=${op_new[$i]}
      if [[ "$text" == *"$old"* ]]; then
        id=$((id + 1))
        [[ $class == control ]] && control=$((control + 1)) || data=$((data + 1))
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$number" "$class" \
          "$text" "${text/"$old"/"$new"}" "${unit_test[$unit]}" >> "$table"
        break
      fi
    done
  done
  rm -f "$candidates"
  echo "mutants: table has $(grep -v "^#" "$table" | wc -l) rows"
}

# Copy the sources into a folder of the build, so every copy has the same relative paths
make_copy() {
  local copy=$1
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw "$copy/"
}

# Apply one mutant to a copy and run its test
run_row() {
  local id=$1 unit=$2 file=$3 number=$4 class=$5 old=$6 new=$7 test=$8
  local copy="$build_dir/$id"
  local started=$SECONDS
  make_copy "$copy"
  if [[ "$(sed -n "${number}p" "$copy/$file")" != "$old" ]]; then
    echo "GONE $id line $file:$number no longer holds its old text"
    return
  fi
  python3 -c 'import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = new
open(path, "w").write("\n".join(lines))' "$copy/$file" "$number" "$new"
  local rc cpu TIMEFORMAT='%U %S'
  { time (cd "$copy" && BUILD_DIR=build TESTS="$test" JOBS=2 STOP_AT_FAIL=1 dv/scripts/run_tests.sh > run.log 2>&1); } 2> "$copy/run.time"
  rc=$?
  cpu=$(awk '{printf "%d", $1 + $2 + 0.5}' "$copy/run.time")
  echo "$id $((SECONDS - started)) $cpu" >> "$build_dir/cpu.txt"
  if [[ $rc -eq 0 ]]; then
    echo "SURVIVED $id ($unit, $class) against $test in $((SECONDS - started)) s"
    return
  fi
  if grep -q "build of tb_.* failed" "$copy/run.log"; then
    echo "NOBUILD $id ($unit, $class) does not build"
    return
  fi

  # Count a failing test as a catch only when it did not run into the wall-clock time-out
  local name catchers=() timeouts=()
  for name in $(sed -n 's/^run_tests: \([^ ]*\) FAILED in .*/\1/p' "$copy/run.log"); do
    if grep -q 'wall-clock time-out' "$copy/build/logs/$name.log"; then
      timeouts+=("$name")
    else
      catchers+=("$name")
    fi
  done
  if [[ ${#catchers[@]} -gt 0 ]]; then
    echo "KILLED $id ($unit, $class) by ${catchers[*]} in $((SECONDS - started)) s, $cpu s of CPU"
    rm -rf "$copy"
  else
    echo "TIMEOUT $id ($unit, $class) ran into the wall-clock time-out in ${timeouts[*]:-no test}"
  fi
}

# Wait for a verdict of every catching test in a results file, and require a pass
base_verdicts() {
  local file=$1 tests=$2 waited=0 limit=${BASE_WAIT:-3600} name missing failed
  while true; do
    missing=()
    failed=()
    for name in ${tests//|/ }; do
      if ! grep -q " $name [0-9]*\$" "$file" 2> /dev/null; then
        missing+=("$name")
      elif ! grep -q "^PASS - $name [0-9]*\$" "$file"; then
        failed+=("$name")
      fi
    done
    if [[ ${#missing[@]} -eq 0 || $waited -ge $limit ]]; then
      break
    fi
    sleep 10
    waited=$((waited + 10))
  done
  if [[ ${#missing[@]} -gt 0 ]]; then
    echo "mutants: no verdict in $file after $waited s for ${missing[*]}"
    return 1
  fi
  if [[ ${#failed[@]} -gt 0 ]]; then
    echo "mutants: the unmutated sources fail ${failed[*]}"
    return 1
  fi
  echo "mutants: unmutated sources pass $tests in $file"
}

run() {
  local rows selected=() results skipped=0
  mapfile -t rows < <(grep -v '^#' "$table")
  mkdir -p "$build_dir"
  build_dir=$(realpath "$build_dir")
  results="$build_dir/results.txt"
  : > "$results"
  : > "$build_dir/cpu.txt"

  # Share one compiler cache between the copies, with ungrouped C++ so that a
  # mutant recompiles only the generated files it changes
  export CCACHE_DIR=${CCACHE_DIR:-$build_dir/ccache}
  export OUTPUT_GROUPS=0

  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id unit file number class old new test <<< "$row"
    if ! grep -qx "$unit" "$active"; then
      skipped=$((skipped + 1))
      continue
    fi
    if grep -q "^$id"$'\t' "$waived"; then
      echo "mutants: $id waived: $(grep "^$id"$'\t' "$waived" | cut -f2)"
      continue
    fi
    if [[ -n "${MUTANTS:-}" ]] && ! [[ "$id" =~ ^($MUTANTS)$ ]]; then
      continue
    fi
    selected+=("$row")
  done
  if [[ ${#selected[@]} -eq 0 ]]; then
    echo "mutants: no row selected"
    return 1
  fi

  # Start the rows whose tests need the top-level testbench first, because each
  # of them rebuilds it and they take longest
  local heavy=() light=() catching bench
  for row in "${selected[@]}"; do
    catching=$(cut -f8 <<< "$row")
    bench=$(grep -v '^\s*#' dv/tests/tests.txt | awk -v pattern="^($catching)\$" '$1 ~ pattern {print $2}' | sort -u)
    if grep -qx top <<< "$bench"; then
      heavy+=("$row")
    else
      light+=("$row")
    fi
  done
  selected=("${heavy[@]}" "${light[@]}")

  # The catching tests must pass on the unmutated sources, because a test that
  # fails there would count every mutant as caught. Either run them on a copy
  # first, which also fills the cache, or take the verdicts of a test run of the
  # same sources (BASE_RESULTS) and judge them once the mutants are done.
  local tests base_results=${BASE_RESULTS:-}
  tests=$(printf '%s\n' "${selected[@]}" | cut -f8 | tr '|' '\n' | sort -u | paste -sd '|')
  if [[ -z "$base_results" ]]; then
    echo "mutants: running the unmutated sources against $tests"
    make_copy "$build_dir/base"
    if ! (cd "$build_dir/base" && BUILD_DIR=build TESTS="$tests" JOBS="$jobs" dv/scripts/run_tests.sh > run.log 2>&1); then
      grep -E '^run_tests: .*(FAILED|failed)' "$build_dir/base/run.log"
      echo "mutants: the unmutated sources fail their tests, see $build_dir/base/run.log"
      echo "mutants: 0 passed, ${#selected[@]} failed"
      return 1
    fi
    echo "mutants: unmutated sources pass"
  else
    echo "mutants: taking the verdicts of the unmutated sources from $base_results"
  fi

  local parallel=$(( (jobs + 1) / 2 )) running=0
  for row in "${selected[@]}"; do
    IFS=$'\t' read -r id unit file number class old new test <<< "$row"
    echo "mutants: $id ($unit, $class) against $test"
    run_row "$id" "$unit" "$file" "$number" "$class" "$old" "$new" "$test" >> "$results" &
    running=$((running + 1))
    if [[ $running -ge $parallel ]]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
  sort "$results" | sed 's/^/mutants: /'
  local killed survived
  killed=$(grep -c '^KILLED' "$results")
  survived=$(grep -c -v '^KILLED' "$results")
  echo "mutants: $skipped rows of units not yet in the run"
  echo "mutants: the rows took $(awk '{sum += $3} END {print sum + 0}' "$build_dir/cpu.txt") s of CPU, by row in $build_dir/cpu.txt"

  # Judge the unmutated sources by the other test run, waiting for its verdicts
  if [[ -n "$base_results" ]] && ! base_verdicts "$base_results" "$tests"; then
    echo "mutants: the unmutated sources fail their tests or left no verdict, so no catch counts"
    killed=0
    survived=${#selected[@]}
  fi
  echo "mutants: $killed passed, $survived failed"
  [[ $survived -eq 0 && $killed -gt 0 ]]
}

# Prove each waived row equivalent to the original with its SymbiYosys miter
equiv() {
  local rows passed=0 failed=0
  mapfile -t rows < <(grep -v '^#' "$waived" | cut -f1)
  mkdir -p "$build_dir"
  build_dir=$(realpath "$build_dir")
  if ! command -v sby > /dev/null; then
    echo "mutants: sby is not on PATH"
    echo "mutants: 0 passed, ${#rows[@]} failed"
    return 1
  fi
  local id row unit file number class old new test copy module started
  for id in "${rows[@]}"; do
    started=$SECONDS
    row=$(grep "^$id"$'\t' "$table")
    IFS=$'\t' read -r id unit file number class old new test <<< "$row"
    copy="$build_dir/equiv_$id"
    if [[ ! -f "dv/mutants/equiv/$id.sby" ]]; then
      echo "mutants: $id has no equivalence job dv/mutants/equiv/$id.sby"
      failed=$((failed + 1))
      continue
    fi
    make_copy "$copy"
    if [[ "$(sed -n "${number}p" "$copy/$file")" != "$old" ]]; then
      echo "mutants: $id line $file:$number no longer holds its old text"
      failed=$((failed + 1))
      continue
    fi

    # Give the mutated copy of the file its own module name
    module=$(basename "$file" .sv)
    mkdir -p "$copy/mutant"
    python3 -c 'import re, sys
path, number, new, module, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")
lines[number - 1] = new
text = re.sub(r"^module " + module + r"\b", "module " + module + "_mutant", "\n".join(lines), flags=re.M)
open(out, "w").write(text)' "$copy/$file" "$number" "$new" "$module" "$copy/mutant/${module}_mutant.sv"
    echo "mutants: proving $id ($unit) equivalent"
    (cd "$copy/dv/mutants/equiv" && timeout 1200 sby -f "$id.sby" -d "$copy/sby") > "$copy/sby.log" 2>&1
    if grep -q 'DONE (PASS, rc=0)' "$copy/sby.log"; then
      passed=$((passed + 1))
      echo "mutants: $id proved equivalent in $((SECONDS - started)) s"
    else
      failed=$((failed + 1))
      echo "mutants: $id NOT proved, log $copy/sby.log"
      grep -E 'Assert failed|ERROR|DONE' "$copy/sby.log" | head -5
    fi
  done
  echo "mutants: $passed passed, $failed failed"
  [[ $failed -eq 0 && $passed -gt 0 ]]
}

case "${1:-}" in
  draw) draw ;;
  run) run ;;
  equiv) equiv ;;
  *) echo "usage: $0 draw|run|equiv"; exit 2 ;;
esac
