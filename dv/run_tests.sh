#!/usr/bin/env bash
# Runs the test targets side by side, gathers their PASS and FAIL lines and prints one total.
# A failing test named in dv/known_failures.txt is reported but does not fail
# the run. A target that ends without any result line counts as a failure.
set -u

known_file="$(dirname "$0")/known_failures.txt"
log_dir="build/test"
jobs="${JOBS:-$(nproc)}"
mkdir -p "$log_dir"

# RUN
if [ "$#" -eq 0 ]; then
  echo "FAIL no targets to run"
  echo "${SUMMARY:-test}: 0 passed, 1 failed"
  exit 1
fi
logs=()
for target in "$@"; do
  rm -f "$log_dir/$target.log" "$log_dir/$target.status"
  logs+=("$log_dir/$target.log")
done
make --no-print-directory -j "$jobs" "${logs[@]}"

# COLLECT
passed=0
failed=0
known=0
failed_names=()
known_names=()

for target in "$@"; do
  log="$log_dir/$target.log"
  status=$(cat "$log_dir/$target.status" 2> /dev/null || echo "none")
  echo "=== $target"
  grep -E '^(PASS|FAIL) ' "$log" 2> /dev/null || true
  target_pass=$(grep -cE '^PASS ' "$log" 2> /dev/null || true)
  passed=$((passed + target_pass))
  target_results=$target_pass
  while read -r name; do
    [ -z "$name" ] && continue
    target_results=$((target_results + 1))
    if grep -qE "^${name}([[:space:]]|$)" "$known_file" 2> /dev/null; then
      known=$((known + 1))
      known_names+=("$name")
    else
      failed=$((failed + 1))
      failed_names+=("$name")
    fi
  done < <(grep -E '^FAIL ' "$log" 2> /dev/null | awk '{print $2}')
  target_fail_lines=$(grep -cE '^FAIL ' "$log" 2> /dev/null || true)
  if [ "$target_results" -eq 0 ] || { [ "$status" != 0 ] && [ "$target_fail_lines" -eq 0 ]; }; then
    echo "FAIL $target ended with status $status and no failing test named, see $log"
    tail -n 20 "$log" 2> /dev/null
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
echo "${SUMMARY:-test}: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
