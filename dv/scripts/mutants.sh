#!/usr/bin/env bash
# Draw and run one-line RTL mutants

set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
active=dv/mutants/active_units.txt
build_dir=${BUILD_DIR:-build/mutants}
jobs=${JOBS:-$(nproc)}

# Units, their file lists and the test that must catch a fault in them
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
)
declare -A unit_test=(
  [client_tx]=tx_100g
  [tx_framer]=tx_gcc
  [stc_encoder]=stc_encoder_model
  [line_stage]=tx_err_ratio
  [ctl]=apb_regs
  [frame_aligner]=frame_aligner_threshold
  [syn_gen]=syn_gen_random
  [dec_lane]=dec_lane_vectors
  [rx_deframer]=deframer_mode_errors
  [client_rx]=none
)

# Fixed operator list: pattern and replacement, tried in this order
operators=(
  ' == | != '
  ' != | == '
  ' && | || '
  ' || | && '
  ' >= | > '
  ' + | - '
  ' - | + '
  ' ^ | | '
  ' & | | '
  "1'b1|1'b0"
  "1'b0|1'b1"
)
control_words='valid|ready|state|_en\b|enable|count|ptr|sof|last|full|empty|start|load|srst|pop|push|hit|sel|lock|drop|flush|fsm|armed|match|busy|run'

draw() {
  if [[ -s "$table" ]]; then
    echo "mutants: $table exists; later draws only add rows, so remove nothing"
  fi
  local candidates
  candidates=$(mktemp)
  for unit in "${!unit_list[@]}"; do
    grep -v '_pkg.sv$' "${unit_list[$unit]}" | grep -v '^rtl/pkg/' | while read -r file; do
      grep -n '' "$file" | grep -v -E '^[0-9]+:\s*//' | grep -v -E '^[0-9]+:\s*(input|output|logic|localparam|parameter|typedef)' |
        while IFS= read -r numbered; do
          local number=${numbered%%:*}
          local text=${numbered#*:}
          for op in "${operators[@]}"; do
            if [[ "$text" == *"${op%%|*}"* ]]; then
              printf '%s\t%s\t%s\n' "$unit" "$file" "$number"
              break
            fi
          done
        done
    done
  done | sort > "$candidates"
  local control=0 data=0 id
  id=$(grep -v '^#' "$table" 2>/dev/null | wc -l)
  shuf --random-source=<(yes arcata) "$candidates" | while IFS=$'\t' read -r unit file number; do
    [[ $((control + data)) -ge 30 ]] && break
    local text class op old new
    text=$(sed -n "${number}p" "$file")
    if echo "$text" | grep -Eq "$control_words"; then class=control; else class=data; fi
    [[ $class == control && $control -ge 15 ]] && continue
    [[ $class == data && $data -ge 15 ]] && continue
    for op in "${operators[@]}"; do
      old=${op%%|*}
      new=${op#*|}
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

run() {
  local rows killed=0 survived=0 skipped=0
  mapfile -t rows < <(grep -v '^#' "$table")
  mkdir -p "$build_dir"
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id unit file number class old new test <<< "$row"
    if ! grep -qx "$unit" "$active"; then
      skipped=$((skipped + 1))
      continue
    fi
    local copy="$build_dir/$id"
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r rtl dv "$copy/"
    if [[ "$(sed -n "${number}p" "$copy/$file")" != "$old" ]]; then
      echo "mutants: $id line $file:$number no longer holds its old text"
      survived=$((survived + 1))
      continue
    fi
    python3 -c 'import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = new
open(path, "w").write("\n".join(lines))' "$copy/$file" "$number" "$new"
    echo "mutants: $id ($unit, $class) against $test"
    if (cd "$copy" && BUILD_DIR=build TESTS="$test" JOBS=$jobs dv/scripts/run_tests.sh > run.log 2>&1); then
      echo "mutants: $id SURVIVED"
      survived=$((survived + 1))
    elif grep -q "build of tb_.* failed" "$copy/run.log"; then
      echo "mutants: $id does not build"
      survived=$((survived + 1))
    else
      echo "mutants: $id killed"
      killed=$((killed + 1))
      rm -rf "$copy"
    fi
  done
  echo "mutants: $skipped rows of units not yet in the run"
  echo "mutants: $killed passed, $survived failed"
  [[ $survived -eq 0 ]]
}

case "${1:-}" in
  draw) draw ;;
  run) run ;;
  *) echo "usage: $0 draw|run"; exit 2 ;;
esac
