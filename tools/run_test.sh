#!/usr/bin/env bash
# Run and judge one test

set -u
if [ $# -lt 8 ] || [ "$7" != "--" ]; then
  echo "usage: run_test.sh NAME BUILD_STATUS LOG RESULT LIMIT FAIL_REGEX -- COMMAND..." >&2
  exit 2
fi

name=$1
build_status=$2
log=$3
result=$4
limit=$5
fail_regex=$6
shift 7

# Skip the run when the testbench did not build
if [ "$(head -n 1 "$build_status" 2>/dev/null)" != ok ]; then
  verdict="build-error: $(head -n 1 "$build_status" 2>/dev/null || echo 'no build status')"
  echo "$verdict" > "$result"
  echo "FAIL  $name: $verdict"
  exit 0
fi

# Run with a wall-clock limit
echo "start $name"
start=$(date +%s)
timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))

# Judge exit status, error messages and the closing line
first_error=$(grep -E -m 1 -- "$fail_regex" "$log")
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  verdict="time-out after $limit s"
elif [ -n "$first_error" ]; then
  verdict="failed: $first_error"
elif [ $status -ne 0 ]; then
  verdict="failed: exit status $status"
elif grep -q -x 'TEST FAILED' "$log"; then
  verdict="failed: TEST FAILED"
elif ! grep -q -x 'TEST PASSED' "$log"; then
  verdict="failed: no TEST PASSED line"
else
  verdict="passed"
fi
echo "$verdict" > "$result"

if [ "$verdict" = passed ]; then
  echo "PASS  $name ($elapsed s)"
else
  echo "FAIL  $name ($elapsed s): $verdict"
  echo "      log: $log"
fi
