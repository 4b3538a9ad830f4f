#!/usr/bin/env bash
# Run the SymbiYosys proofs

set -u
cd "$(dirname "$0")/../.."

build_dir=$(realpath -m "${BUILD_DIR:-build/formal}")
mkdir -p "$build_dir"
if ! command -v sby > /dev/null; then
  echo "formal: sby is not on PATH"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for job in dv/formal/*.sby; do
  name=$(basename "$job" .sby)
  log="$build_dir/$name.log"
  # Run from the job's folder, because sby reads its file list relative to it
  (cd dv/formal && timeout 600 sby -f "$name.sby" -d "$build_dir/$name") > "$log" 2>&1
  if grep -q 'DONE (PASS, rc=0)' "$log"; then
    passed=$((passed + 1))
    echo "formal: $name proved ($(grep -o 'engine_0 ([^)]*) returned PASS' "$log" | head -1))"
  else
    failed=$((failed + 1))
    echo "formal: $name FAILED, log $log"
    grep -E 'Assert failed|ERROR|DONE' "$log" | head -5
  fi
done

# Plant each fault of the table in a scratch copy of its file and rerun its
# proof on the copy, which must then fail on an assertion
caught=0
while IFS=$'\t' read -r fault job file old new; do
  [[ -z "$fault" || "$fault" == \#* ]] && continue
  scratch="$build_dir/faults/$fault"
  copy="$scratch/$(basename "$file")"
  log="$scratch/sby.log"
  rm -rf "$scratch"
  mkdir -p "$scratch"

  # Replace the line, which must occur exactly once
  if ! OLD="$old" NEW="$new" python3 -c '
import os, sys
text = open(sys.argv[1]).read()
old = os.environ["OLD"] + "\n"
if text.count(old) != 1:
    sys.exit(1)
open(sys.argv[2], "w").write(text.replace(old, os.environ["NEW"] + "\n"))
' "$file" "$copy"; then
    failed=$((failed + 1))
    echo "formal: planted fault $fault FAILED, its line is not found once in $file"
    continue
  fi

  # Point the proof at the copy
  sed "s|^\.\./\.\./$file\$|$copy|" "dv/formal/$job.sby" > "$scratch/$job.sby"
  if ! grep -qxF "$copy" "$scratch/$job.sby"; then
    failed=$((failed + 1))
    echo "formal: planted fault $fault FAILED, $job.sby does not read $file"
    continue
  fi
  (cd dv/formal && timeout 600 sby -f "$scratch/$job.sby" -d "$scratch/run") < /dev/null > "$log" 2>&1
  if grep -q 'DONE (FAIL, rc=2)' "$log" && grep -q 'Assert failed' "$log"; then
    caught=$((caught + 1))
    echo "formal: planted fault $fault caught by $job ($(grep -o 'Assert failed in [^:]*: [^ ]*' "$log" | head -1))"
  else
    failed=$((failed + 1))
    echo "formal: planted fault $fault FAILED, $job did not fail on an assertion, log $log"
    grep -E 'ERROR|DONE' "$log" | head -5
  fi
done < dv/formal/faults.tsv

echo "formal: $caught planted faults caught"
echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
