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

echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
