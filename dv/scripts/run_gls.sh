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
known[acf_iter_sched]="sched_core_flush_early sched_upd_slot sched_upd_issue_valid_early sched_upd_issue_index_early sched_upd_retire sched_upd_retire_early sched_window_close sched_window_clear_early core_ctl_w_in_use"
known[acf_out_seq]="seq_start seq_read_early"
known[acf_block_table]="table_due table_waited"
known[acf_retire_scan]="upd_window_scan"
known[acf_lane_read_mux]="lane_in_valid_q1 lane_in_issue_q1"
known[acf_syn_queue]="queue_occ"
known[acf_gen_buffer]="gen_bank_count"
known[acf_delay_line]="delay_buffer_valid delay_buffer_load"
known[acf_out_merge]="window_ctl_corr_ones window_ctl_corr_zeros window_ctl_adjusting core_ctl_uncorr_valid core_ctl_uncorr_count"
low[acf_out_merge]="core_ctl_uncorr_valid"
known[acf_fm_bank]="bank_state bank_inflight bank_ram_en bank_ram_we"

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

verilator_flags=(--binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique
  -O2 --output-split 20000 --unroll-count 1 --unroll-stmts 1 --output-groups 0
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath "$build_dir")/ccache}
  export CCACHE_NOHASHDIR=1
  verilator_flags+=(-MAKEFLAGS "OBJCACHE=ccache")
fi
test_args=$(awk -v name="$test" '$1 == name {for (i = 4; i <= NF; i++) printf "%s ", $i}' dv/tests/tests.txt)
[[ -n "$test_args" ]] || { echo "run_gls: no test $test in the list"; exit 1; }

# Run the X check: 0 when it passes, 1 when it reports errors, 2 when it cannot run
x_check() {
  local unit=$1 netlist=$2 dir=$3
  python3 dv/scripts/gls_xcheck_tb.py --netlist "$netlist" --unit "$unit" --known "${known[$unit]}" \
    --low "${low[$unit]:-}" --high "${high[$unit]:-}" --out "$dir/tb_x.v" || return 2
  local models=("$cells"/*RVT*.v "$cells/empty.v")
  grep -q "^ *fakeram7_256x256 " "$netlist" && models+=("$ram_model")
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

# Build tb_top with the netlists of the given units in place of their RTL and
# run the test on it: 0 when it passes, 1 when it fails, 2 when it cannot run
top_test() {
  local dir=$1
  shift
  local unit rtl_file netlist
  local skip=() netlists=() defines=()
  mkdir -p "$dir"
  for unit in "$@"; do
    netlist=$syn_dir/$unit/${unit}_syn.v
    rtl_file=$(grep -l -E "^module $unit( |\$|\()" $(grep -v '^-' rtl/acf.f))
    if [[ ! -s $netlist || -z "$rtl_file" ]]; then
      echo "run_gls: $unit has no netlist or no RTL file"
      return 2
    fi
    skip+=("$rtl_file")
    netlists+=("$netlist")
    [[ $unit == acf_ctl ]] && defines=(+define+ACF_GLS_CTL)
  done

  # Drop the RTL of the units and the checkers bound into them
  {
    grep -vxF -f <(printf '%s\n' "${skip[@]}") rtl/acf.f
    printf '%s\n' "${netlists[@]}"
    echo "$cell_models"
    grep -q "^ *fakeram7_256x256 " "${netlists[@]}" && echo "$ram_model"
    while read -r line; do
      if [[ -f $line ]] && grep -qE "^bind ($(IFS='|'; echo "$*")) " "$line"; then
        continue
      fi
      [[ "$line" == "-f rtl/acf.f" ]] || echo "$line"
    done < dv/tb/top/files.f
  } > "$dir/files.f"

  echo "run_gls: building tb_top with the netlists of $*"
  rm -f "$dir/obj/Vtb_top"
  if ! verilator "${verilator_flags[@]}" "${defines[@]}" -j "$jobs" --top-module tb_top \
      -Mdir "$dir/obj" -o Vtb_top -f "$dir/files.f" > "$dir/build.log" 2>&1; then
    echo "run_gls: build failed, see $dir/build.log"
    tail -n 10 "$dir/build.log"
    return 2
  fi
  echo "run_gls: built in $((SECONDS - started)) s, running $test"
  timeout 3600 "$dir/obj/Vtb_top" +verilator+rand+reset+2 $test_args > "$dir/$test.log" 2>&1
  local rc=$?
  tail -n 2 "$dir/$test.log"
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

# Summary: unit, check, verdict, seconds
echo "run_gls: results"
cat "$results"
! grep -q FAIL "$results"
