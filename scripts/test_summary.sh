#!/usr/bin/env bash
# =============================================================================
# test_summary.sh : count test results against the known issues
# =============================================================================
#
# usage: test_summary.sh RESULT_DIR KNOWN_ISSUES NAME...
#
# Each line of KNOWN_ISSUES names a test and gives the reason, and lines
# starting with # are comments. A listed test that fails does not fail the run.

set -uo pipefail

result_dir=$1
known_file=$2
shift 2

declare -A known=()
if [ -f "$known_file" ]; then
  while read -r name reason; do
    case "$name" in
      '' | '#'*) continue ;;
    esac
    known[$name]=${reason:-no reason given}
  done < "$known_file"
else
  echo "NOTE: $known_file not found, no test is a known issue"
fi

passed=0
failed=0
unexpected=0
for name in "$@"; do
  result=$(cat "$result_dir/$name.result" 2> /dev/null || echo "MISSING")
  if [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
    if [ -n "${known[$name]+set}" ]; then
      echo "KNOWN ISSUE NOW PASSES: $name (${known[$name]})"
    fi
  else
    failed=$((failed + 1))
    if [ "$result" = "MISSING" ]; then
      echo "FAIL: $name (no result recorded)"
    fi
    if [ -n "${known[$name]+set}" ]; then
      echo "KNOWN ISSUE: $name (${known[$name]})"
    else
      unexpected=$((unexpected + 1))
    fi
  fi
done

for name in "${!known[@]}"; do
  case " $* " in
    *" $name "*) ;;
    *) echo "NOTE: known issue $name names no test" ;;
  esac
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
