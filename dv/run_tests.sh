#!/usr/bin/env bash
# Runs each test target, gathers its PASS and FAIL lines and prints one total.
# A failing test named in dv/known_failures.txt is reported but does not fail
# the run. A target that ends without any result line counts as a failure.
set -u

known_file="$(dirname "$0")/known_failures.txt"
log_dir="build/test"
mkdir -p "$log_dir"

passed=0
failed=0
known=0
failed_names=()
known_names=()

for target in "$@"; do
  log="$log_dir/$target.log"
  echo "=== $target"
  make --no-print-directory "$target" > "$log" 2>&1
  status=$?
  grep -E '^(PASS|FAIL) ' "$log" || true
  target_pass=$(grep -cE '^PASS ' "$log" || true)
  passed=$((passed + target_pass))
  target_results=$target_pass
  while read -r name; do
    [ -z "$name" ] && continue
    target_results=$((target_results + 1))
    if grep -qE "^${name}([[:space:]]|$)" "$known_file" 2>/dev/null; then
      known=$((known + 1))
      known_names+=("$name")
    else
      failed=$((failed + 1))
      failed_names+=("$name")
    fi
  done < <(grep -E '^FAIL ' "$log" | awk '{print $2}')
  target_fail_lines=$(grep -cE '^FAIL ' "$log" || true)
  if [ "$target_results" -eq 0 ] || { [ "$status" -ne 0 ] && [ "$target_fail_lines" -eq 0 ]; }; then
    echo "FAIL $target ended with status $status and no failing test named, see $log"
    tail -n 20 "$log"
    failed=$((failed + 1))
    failed_names+=("$target")
  fi
done

if [ "$known" -gt 0 ]; then
  echo "known failures (README known issues): ${known_names[*]}"
fi
if [ "$failed" -gt 0 ]; then
  echo "failing: ${failed_names[*]}"
fi
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
