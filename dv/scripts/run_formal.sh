#!/usr/bin/env bash
# Run the SymbiYosys proofs, or the planted faults that each proof must catch

set -u
cd "$(dirname "$0")/../.."

build_dir=$(realpath -m "${BUILD_DIR:-build/formal}")
mode=${1:-prove}
mkdir -p "$build_dir"
if ! command -v sby > /dev/null; then
  echo "formal: sby is not on PATH"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0

# Say so when no proof is open, rather than fail on an empty list
if [[ "$mode" == prove && "${FORMAL_OPEN:-0}" != 0 ]] && ! grep -q '^[a-z]' dv/formal/open_jobs.txt; then
  echo "formal: dv/formal/open_jobs.txt lists no open proof"
  exit 0
fi

# Prove every job
prove() {
  local job name log
  # Write the small package copies that the acceptance jobs read
  if ! python3 dv/formal/small_pkg.py "$build_dir/small"; then
    echo "formal: dv/formal/small_pkg.py failed"
    echo "formal: $passed passed, 1 failed"
    exit 1
  fi
  export ACF_SMALL_PKG="$build_dir/small"
  for job in dv/formal/*.sby; do
    name=$(basename "$job" .sby)
    log="$build_dir/$name.log"

    # Keep the proofs that have not closed yet out of make formal, and run only them in make formal-open
    if grep -qx "$name" dv/formal/open_jobs.txt; then
      if [[ "${FORMAL_OPEN:-0}" == 0 ]]; then
        echo "formal: $name left out, its proof has not closed (dv/formal/open_jobs.txt, make formal-open)"
        continue
      fi
    elif [[ "${FORMAL_OPEN:-0}" != 0 ]]; then
      continue
    fi
    echo "formal: proving $name"
    # Run from the job's folder, because sby reads its file list relative to it
    (cd dv/formal && timeout 900 sby -f "$name.sby" -d "$build_dir/$name") > "$log" 2>&1
    if grep -q 'DONE (PASS, rc=0)' "$log"; then
      passed=$((passed + 1))
      echo "formal: $name proved ($(grep -o -E 'summary: engine_0 \([^)]*\) returned (PASS|pass for induction)' "$log" |
        head -1 | sed 's/summary: //'), $(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$log") s)"
    else
      failed=$((failed + 1))
      echo "formal: $name FAILED, log $log"
      grep -E 'Assert failed|ERROR|DONE' "$log" | head -5
    fi
  done
}

# Apply each row of faults.tsv to its own copy and expect its job to fail
faults() {
  local rows row job file old new fault depth copy log number=0
  mapfile -t rows < <(grep -v '^#' dv/formal/faults.tsv)
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r job file old new depth fault <<< "$row"
    number=$((number + 1))
    copy="$build_dir/fault_$number"
    log="$copy/sby.log"
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r rtl dv "$copy/"
    if ! python3 -c 'import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old + "\n") != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old + "\n", new + "\n"))' "$copy/$file" "$old" "$new"; then
      failed=$((failed + 1))
      echo "formal: fault $number ($job) FAILED, $file does not hold its old text once"
      continue
    fi

    # Write the small packages from the copy, because a fault can change them
    if ! python3 "$copy/dv/formal/small_pkg.py" "$copy/small" > /dev/null; then
      failed=$((failed + 1))
      echo "formal: fault $number ($job) FAILED, the small packages were not written"
      continue
    fi

    # Look for a trace to the given depth when the proof is by induction, whose
    # base case alone is too short to reach the fault
    if [[ "$depth" != - ]]; then
      python3 -c 'import re, sys
path, depth = sys.argv[1:3]
text = open(path).read()
text = re.sub(r"^mode prove$", "mode bmc", text, flags=re.M)
text = re.sub(r"^depth [0-9]+$", "depth " + depth, text, flags=re.M)
open(path, "w").write(text)' "$copy/dv/formal/$job.sby" "$depth"
    fi
    (cd "$copy/dv/formal" && ACF_SMALL_PKG="$copy/small" timeout 900 sby -f "$job.sby" -d "$copy/sby") > "$log" 2>&1
    if grep -q -E 'DONE \(FAIL|returned FAIL' "$log"; then
      passed=$((passed + 1))
      echo "formal: fault $number caught by $job: $fault ($(grep -o -E 'Assert failed in [^ ]* [^ ]*|failed for induction|returned FAIL' "$log" | head -1))"
      rm -rf "$copy"
    else
      failed=$((failed + 1))
      echo "formal: fault $number NOT caught by $job: $fault, log $log"
      grep -E 'ERROR|DONE' "$log" | head -3
    fi
  done
}

case "$mode" in
  prove) prove ;;
  faults) faults ;;
  *) echo "usage: $0 [prove|faults]"; exit 2 ;;
esac

echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
