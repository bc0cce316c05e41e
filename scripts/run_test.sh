#!/usr/bin/env bash
# =============================================================================
# run_test.sh : run one test command and record PASS or FAIL
# =============================================================================
#
# usage: run_test.sh NAME RESULT_DIR TIME_LIMIT COMMAND [ARGUMENTS...]
#
# A test passes only when its command exits with status 0 within the time
# limit, prints the line "PASS: NAME" and prints no line starting "FAIL".

set -uo pipefail

name=$1
result_dir=$2
time_limit=$3
shift 3

mkdir -p "$result_dir"
log="$result_dir/$name.log"
result="$result_dir/$name.result"
rm -f "$result"

start=$SECONDS
timeout "$time_limit" "$@" > "$log" 2>&1
status=$?
elapsed=$((SECONDS - start))

if [ "$status" -eq 124 ]; then
  reason="timed out after $time_limit s"
elif [ "$status" -ne 0 ]; then
  reason="exit status $status"
elif grep -q '^FAIL' "$log"; then
  reason="$(grep -m1 '^FAIL' "$log")"
elif ! grep -qx "PASS: $name" "$log"; then
  reason="no PASS line"
else
  reason=""
fi

if [ -z "$reason" ]; then
  echo "PASS" > "$result"
  echo "PASS: $name ($elapsed s)"
else
  echo "FAIL" > "$result"
  echo "FAIL: $name ($reason, $elapsed s, log $log)"
fi
exit 0
