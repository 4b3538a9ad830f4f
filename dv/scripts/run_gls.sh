#!/usr/bin/env bash
# Gate-level checks of the unit netlists

set -u
cd "$(dirname "$0")/../.."

build_dir=${BUILD_DIR:-build/gls}
syn_dir=${SYN_DIR:-build/synth}
jobs=${JOBS:-3}
test=${GLS_TEST:-rx_clean_w2}
units=${GLS_UNITS:?GLS_UNITS names the units to check}
top_units=${GLS_TOP_UNITS:-$units}
steps=${GLS_STEPS:-x top}
hier_modules=${GLS_HIER:-}
fault_file=${GLS_FAULT_FILE:-}
fault_unit=${GLS_FAULT_UNIT:-}
mapped_params=${GLS_PARAMS:-}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
ram_model=dv/tb/gls/fakeram7_256x256.v
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$build_dir"
results=$build_dir/results.txt
: > "$results"

# Outputs checked for X per unit: those that reach a port of the top or feed
# a counter or status flop of the control unit. Low: must be low in reset.
# High: must be high from the first edge after the unit's own rst_n release.
declare -A known low high
known[acf_ctl]="pready pslverr irq prdata ctl_tx_srst ctl_rx_srst ctl_client_mode ctl_core_w ctl_framer_bdi"
low[acf_ctl]="pready pslverr irq"
high[acf_ctl]="pready"
known[acf_client_tx]="s_client_tready client_ctl_underrun client_ctl_drop_count client_ctl_frame_end"
low[acf_client_tx]="s_client_tready client_ctl_underrun"
known[acf_tx_framer]="s_gcc_tready"
low[acf_tx_framer]="s_gcc_tready"
known[acf_line_stage]="line_ctl_prbs_err"
known[acf_rx_deframer]="m_gcc_tvalid deframer_ctl_frame_start deframer_ctl_gcc_drop deframer_ctl_lomf deframer_ctl_rx_bdi deframer_ctl_bei_valid deframer_ctl_mode_mismatch"
low[acf_rx_deframer]="m_gcc_tvalid deframer_ctl_frame_start deframer_ctl_gcc_drop"
known[acf_client_rx]="m_client_tvalid"
low[acf_client_rx]="m_client_tvalid"
known[acf_iter_sched]="sched_core_flush_early sched_upd_slot sched_upd_issue_valid_early sched_upd_issue_index_early sched_upd_retire sched_upd_clear_early sched_window_close sched_window_clear_early core_ctl_w_in_use"
known[acf_out_seq]="seq_start seq_read_early seq_row_read"
known[acf_block_table]="table_due table_waited"
known[acf_retire_scan]="upd_window_scan"
known[acf_lane_read_mux]="lane_in_valid_q1 lane_in_issue_q1"
known[acf_syn_queue]="queue_occ"
known[acf_gen_buffer]="gen_bank_count"
known[acf_delay_line]="delay_buffer_valid delay_buffer_load"
known[acf_out_merge]="window_ctl_corr_ones window_ctl_corr_zeros window_ctl_adjusting core_ctl_uncorr_valid core_ctl_uncorr_count"
low[acf_out_merge]="core_ctl_uncorr_valid"
known[acf_fm_bank]="bank_state bank_inflight bank_ram_en bank_ram_we"
known[acf_stc_encoder]="encoder_line_word[msb:msb-1]"
low[acf_stc_encoder]="encoder_line_word[msb]"
known[acf_frame_aligner]="align_gen_primer align_ctl_state align_ctl_in_frame align_ctl_lof_event"
low[acf_frame_aligner]="align_gen_primer align_ctl_in_frame align_ctl_lof_event"
known[acf_syn_gen]="gen_upd_write[msb] gen_sched_write_next gen_sched_block_start"
low[acf_syn_gen]="gen_upd_write[msb] gen_sched_block_start"
known[acf_set_mem]="mem_nonzero mem_read_data"
low[acf_set_mem]="mem_nonzero"
known[acf_dec_lane]="lane_out_valid"
low[acf_dec_lane]="lane_out_valid"
known[acf_accept_group]="group_rank_valid_q1"
low[acf_accept_group]="group_rank_valid_q1"
known[acf_accept_rank]="rank_accept_valid_q2"
low[acf_accept_rank]="rank_accept_valid_q2"
known[acf_flip_map]="window_upd_fm_state map_inflight map_ram_en map_ram_we"
known[acf_close_store]="window_upd_cs_free window_upd_cs_rows window_upd_cs_set"

# Write Verilator models of the cells from the Liberty files, since Verilator
# does not take the user-defined primitives of the PDK's Verilog models
cell_models=$build_dir/asap7_cells.v
if [[ ! -s $cell_models ]]; then
  echo "run_gls: writing cell models from Liberty into $cell_models"
  script=$build_dir/cells.ys
  : > "$script"
  for group in AO INVBUF OA SIMPLE; do
    packed=$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz | head -1)
    gzip -dc "$packed" > "$build_dir/$group.lib"
    echo "read_liberty -ignore_miss_func $build_dir/$group.lib" >> "$script"
  done
  seq_lib=$(ls "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | head -1)
  echo "read_liberty -ignore_miss_func $seq_lib" >> "$script"
  echo "write_verilog -noattr $cell_models" >> "$script"
  yosys -q -s "$script" || { echo "run_gls: cell models failed"; exit 1; }
fi

netlist_flags=(-Wno-fatal --x-assign unique --x-initial unique
  -O2 --output-split 20000 --unroll-count 1 --unroll-stmts 1 --output-groups 0
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath "$build_dir")/ccache}
  export CCACHE_NOHASHDIR=1
  netlist_flags+=(-MAKEFLAGS "OBJCACHE=ccache")
fi
verilator_flags=(--binary --timing --assert "${netlist_flags[@]}")

# Box netlists that a unit netlist instantiates, mapped on their own
boxes_of() {
  local module
  for module in $(grep -oE '^  acf_[a-z0-9_]+ ' "$1" | sort -u); do
    echo "$syn_dir/$module/${module}_syn.v"
  done
}

test_args=$(awk -v name="$test" '$1 == name {for (i = 4; i <= NF; i++) printf "%s ", $i}' dv/tests/tests.txt)
[[ -n "$test_args" ]] || { echo "run_gls: no test $test in the list"; exit 1; }

# Run the X check: 0 when it passes, 1 when it reports errors, 2 when it cannot run
x_check() {
  local unit=$1 netlist=$2 dir=$3
  python3 dv/scripts/gls_xcheck_tb.py --netlist "$netlist" --unit "$unit" --known "${known[$unit]}" \
    --low "${low[$unit]:-}" --high "${high[$unit]:-}" --out "$dir/tb_x.v" || return 2
  local boxes=($(boxes_of "$netlist"))
  local models=("${boxes[@]}" "$cells"/*RVT*.v "$cells/empty.v")
  grep -q "^ *fakeram7_256x256 " "$netlist" "${boxes[@]}" && models+=("$ram_model")
  iverilog -g2012 -s tb_gls_x -o "$dir/tb_x.vvp" "$dir/tb_x.v" "$netlist" "${models[@]}" \
    > "$dir/x_build.log" 2>&1 || return 2
  timeout 1800 vvp -n "$dir/tb_x.vvp" > "$dir/x_run.log" 2>&1 || return 2
  grep -q "^tb_gls_x: PASS$" "$dir/x_run.log" && return 0
  grep -q "^tb_gls_x: FAIL$" "$dir/x_run.log" && return 1
  return 2
}

# X checks in Icarus with the PDK's cell models, first on a planted fault: a
# scratch copy of the first netlist with every asynchronous reset and set pin
# tied off must fail
first=1
[[ " $steps " == *" x "* ]] || units_x=""
for unit in ${units_x-$units}; do
  netlist=$syn_dir/$unit/${unit}_syn.v
  dir=$build_dir/$unit
  mkdir -p "$dir"
  if [[ ! -s $netlist || -z "${known[$unit]:-}" ]]; then
    echo "run_gls: $unit has no netlist or no list of checked outputs"
    echo "$unit xcheck FAIL 0" >> "$results"
    continue
  fi
  if [[ $first -eq 1 ]]; then
    first=0
    mkdir -p "$dir/planted"
    sed -E 's/\.(RESETN|SETN)\([^)]*\)/.\1(1'"'"'b1)/' "$netlist" > "$dir/planted/${unit}_syn.v"
    x_check "$unit" "$dir/planted/${unit}_syn.v" "$dir/planted"
    if [[ $? -eq 1 ]]; then
      echo "run_gls: the X check fails $unit with its resets tied off, as it must"
      echo "$unit xcheck_planted PASS 0" >> "$results"
    else
      echo "run_gls: FAIL, the X check did not fail $unit with its resets tied off"
      echo "$unit xcheck_planted FAIL 0" >> "$results"
    fi
  fi
  started=$SECONDS
  verdict=FAIL
  x_check "$unit" "$netlist" "$dir" && verdict=PASS
  echo "run_gls: $unit: X check $verdict in $((SECONDS - started)) s, $(grep -h 'cycles checked' "$dir/x_run.log" 2>/dev/null)"
  echo "$unit xcheck $verdict $((SECONDS - started))" >> "$results"
done

# Instance names of a module in the RTL
instances_of() {
  awk -v module="$1" '$1 == module {want = 1}
    want && match($0, /u_[a-z0-9_]+ \(/) {print substr($0, RSTART, RLENGTH - 2); want = 0}' \
    $(grep -v '^-' rtl/acf.f) | sort -u
}

# Resident memory of a process and all its descendants, in kB
tree_rss() {
  ps -e -o pid=,ppid=,rss= | awk -v root="$1" '{parent[$1] = $2; rss[$1] = $3}
    END {
      for (pid in parent) {
        up = pid
        while (up != root && up in parent && up > 1) up = parent[up]
        if (up == root) total += rss[pid]
      }
      print total + 0
    }'
}

# Run a command into a log, keeping its time in measured_seconds and the
# peak resident memory of its process tree in measured_peak (MB)
measured() {
  local log=$1 started=$SECONDS peak=0 rss
  shift
  "$@" > "$log" 2>&1 &
  local pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    rss=$(tree_rss "$pid")
    ((rss > peak)) && peak=$rss
    sleep 5
  done
  wait "$pid"
  local rc=$?
  measured_seconds=$((SECONDS - started))
  measured_peak=$((peak / 1024))
  return $rc
}

declare -A netlist_of

# Build tb_top with the netlists of the given units in place of their RTL and
# run the test on it: 0 when it passes, 1 when it fails, 2 when it cannot run
top_test() {
  local dir=$1
  shift
  local unit rtl_file netlist module
  local skip=() netlists=() defines=() instances=() swapped=("$@")
  mkdir -p "$dir"
  for unit in "$@"; do
    netlist=${netlist_of[$unit]:-$syn_dir/$unit/${unit}_syn.v}
    rtl_file=$(grep -l -E "^module $unit( |\$|\()" $(grep -v '^-' rtl/acf.f))
    if [[ ! -s $netlist || -z "$rtl_file" ]]; then
      echo "run_gls: $unit has no netlist or no RTL file"
      return 2
    fi
    skip+=("$rtl_file")
    netlists+=("$netlist")
    module=$(instances_of "$unit")
    if [[ -z $module ]]; then
      echo "run_gls: no instance of $unit in the RTL"
      return 2
    fi
    instances+=($module)
    [[ $unit == acf_ctl ]] && defines+=(+define+ACF_GLS_CTL)
  done

  # Add the boxes of the units, mapped on their own
  for netlist in "${netlists[@]}"; do
    for module in $(boxes_of "$netlist"); do
      if [[ ! -s $module ]]; then
        echo "run_gls: no box netlist $module"
        return 2
      fi
      [[ " ${netlists[*]} " == *" $module "* ]] || netlists+=("$module")
      swapped+=("$(basename "$module" _syn.v)")
    done
  done

  # Compile each netlist of GLS_HIER once, as a library that all its instances
  # share. Verilator's --hierarchical cannot do this here, because it
  # elaborates each block with the testbench packages, and their delays are
  # refused with --timing in a library.
  local index lib_dir libs=()
  for module in $hier_modules; do
    for index in "${!netlists[@]}"; do
      netlist=${netlists[$index]}
      grep -q "^module $module(" "$netlist" || continue
      lib_dir=$build_dir/lib/$module
      if [[ ! $lib_dir/lib$module.a -nt $netlist ]]; then
        echo "run_gls: building $module as a library"
        local lib_files=("$netlist" $(boxes_of "$netlist") "$cell_models")
        grep -q "^ *fakeram7_256x256 " "${lib_files[@]}" && lib_files+=("$ram_model")
        rm -rf "$lib_dir"
        mkdir -p "$lib_dir"
        if ! measured "$lib_dir/build.log" verilator --cc --build --lib-create "$module" \
            --top-module "$module" "${netlist_flags[@]}" -j "$jobs" -Mdir "$lib_dir" "${lib_files[@]}"; then
          echo "run_gls: library $module failed after $measured_seconds s, see $lib_dir/build.log"
          return 2
        fi
        echo "run_gls: library $module built in $measured_seconds s at a peak of $measured_peak MB"
      fi
      netlists[$index]=$lib_dir/$module.sv
      libs+=("$(realpath "$lib_dir/lib$module.a")")
    done
  done

  # Declare the parameters that a netlist was mapped with, since the RTL still
  # overrides them, and stop at elaboration if an override differs
  local entry name value
  for entry in $mapped_params; do
    module=${entry%%:*}
    name=${entry#*:}
    value=${name#*=}
    name=${name%%=*}
    for index in "${!netlists[@]}"; do
      netlist=${netlists[$index]}
      grep -q "^module $module *(" "$netlist" || continue
      awk -v module="$module" -v name="$name" -v value="$value" '
        {print}
        $1 == "module" && ($2 == module || index($2, module "(") == 1) {header = 1}
        header && /\);[[:space:]]*$/ {
          printf "  parameter int unsigned %s = %s;\n", name, value
          printf "  if (%s != %s) $error(\"netlist mapped with %s = %s\");\n", name, value, name, value
          header = 0
        }' "$netlist" > "$dir/$(basename "$netlist")"
      netlists[$index]=$dir/$(basename "$netlist")
    done
  done

  # Drop the RTL of the units and the checkers bound into them or reaching
  # inside them, since the netlists keep no internal signal names
  {
    grep -vxF -f <(printf '%s\n' "${skip[@]}") rtl/acf.f
    printf '%s\n' "${netlists[@]}"
    echo "$cell_models"
    grep -q "^ *fakeram7_256x256 " "${netlists[@]}" && echo "$ram_model"
    while read -r line; do
      if [[ -f $line ]] && { grep -qE "^bind ($(IFS='|'; echo "${swapped[*]}")) " "$line" ||
          grep -qE "\<($(IFS='|'; echo "${instances[*]}"))\." "$line"; }; then
        echo "run_gls: leaving out $line" >&2
        [[ $line == */acf_syn_inv_bind.sv ]] && defines+=(+define+ACF_GLS_NO_SYN_INV)
        continue
      fi
      [[ "$line" == "-f rtl/acf.f" ]] || echo "$line"
    done < dv/tb/top/files.f
  } > "$dir/files.f"

  echo "run_gls: building tb_top with the netlists of $*"
  rm -f "$dir/obj/Vtb_top"
  if ! measured "$dir/build.log" verilator "${verilator_flags[@]}" "${defines[@]}" -j "$jobs" \
      --top-module tb_top -Mdir "$dir/obj" -o Vtb_top -f "$dir/files.f" "${libs[@]}"; then
    echo "run_gls: build failed after $measured_seconds s at a peak of $measured_peak MB, see $dir/build.log"
    tail -n 10 "$dir/build.log"
    return 2
  fi
  echo "run_gls: built in $measured_seconds s at a peak of $measured_peak MB, running $test"
  timeout 3600 "$dir/obj/Vtb_top" +verilator+rand+reset+2 $test_args > "$dir/$test.log" 2>&1
  local rc=$?
  grep -E "^tb_top $test: (stored|[0-9]+ passed)" "$dir/$test.log" || tail -n 2 "$dir/$test.log"
  [[ $rc -eq 0 ]] && grep -Eq ': [1-9][0-9]* passed, 0 failed$' "$dir/$test.log" && return 0
  return 1
}

# Top-level test in Verilator with every unit's netlist in the RTL top at once
if [[ " $steps " == *" top "* ]]; then
  started=$SECONDS
  verdict=FAIL
  top_test "$build_dir/top" $top_units && verdict=PASS
  echo "run_gls: all units together: $test $verdict in $((SECONDS - started)) s"
  echo "together $test $verdict $((SECONDS - started))" >> "$results"
fi

# The same with one unit's netlist at a time
if [[ " $steps " == *" each "* ]]; then
  for unit in ${GLS_EACH_UNITS:-$top_units}; do
    started=$SECONDS
    verdict=FAIL
    top_test "$build_dir/$unit/top" "$unit" && verdict=PASS
    echo "run_gls: $unit: $test $verdict in $((SECONDS - started)) s"
    echo "$unit $test $verdict $((SECONDS - started))" >> "$results"
  done
fi

# Planted fault: a scratch copy of one unit's netlist, edited by the sed
# script in GLS_FAULT_FILE and swapped into tb_top alone, must fail the test
if [[ -n $fault_file ]]; then
  started=$SECONDS
  verdict=FAIL
  netlist=$syn_dir/$fault_unit/${fault_unit}_syn.v
  dir=$build_dir/$fault_unit/planted_top
  mkdir -p "$dir"
  if [[ -z $fault_unit || ! -s $netlist || ! -s $fault_file ]]; then
    echo "run_gls: FAIL, the planted fault needs GLS_FAULT_UNIT with a netlist and a sed script"
  elif ! sed -f "$fault_file" "$netlist" > "$dir/${fault_unit}_syn.v" ||
      cmp -s "$netlist" "$dir/${fault_unit}_syn.v"; then
    echo "run_gls: FAIL, $fault_file did not change the netlist of $fault_unit"
  else
    echo "run_gls: planted fault in a copy of $fault_unit:"
    diff "$netlist" "$dir/${fault_unit}_syn.v" | sed 's/^/  /'
    netlist_of[$fault_unit]=$dir/${fault_unit}_syn.v
    top_test "$dir" "$fault_unit"
    case $? in
      1)
        verdict=PASS
        echo "run_gls: $test fails with the planted fault in $fault_unit, as it must"
        ;;
      0) echo "run_gls: FAIL, $test passed with the planted fault in $fault_unit" ;;
      *) echo "run_gls: FAIL, the run with the planted fault in $fault_unit could not run" ;;
    esac
    unset "netlist_of[$fault_unit]"
  fi
  echo "$fault_unit ${test}_planted $verdict $((SECONDS - started))" >> "$results"
fi

# Summary: unit, check, verdict, seconds
echo "run_gls: results"
cat "$results"
! grep -q FAIL "$results"
