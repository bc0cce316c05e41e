#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : Sign-off figures of one laid-out unit
# =============================================================================
set -euo pipefail

reports=$1
logs=$2

fail() {
  echo "FAIL: $*"
  exit 1
}

for file in "$reports/6_gy_signoff.rpt" "$logs/5_2_route.json" "$logs/5_2_route.log" \
  "$logs/6_report.json"; do
  test -s "$file" || fail "missing report $file"
done

# Last value of a metric in a flow JSON file
metric() {
  local value
  value=$(grep -o "\"$1\": *[-+0-9.e]*" "$2" | tail -n 1 | awk '{print $2}')
  test -n "$value" || fail "no $1 in $2"
  echo "$value"
}

cells=$(metric finish__design__instance__count__stdcell "$logs/6_report.json")
area=$(metric finish__design__instance__area__stdcell "$logs/6_report.json")
drc=$(metric detailedroute__route__drc_errors "$logs/5_2_route.json")

if grep -n "unrouted" "$logs/5_2_route.log"; then
  fail "unrouted nets"
fi
test "$drc" = 0 || fail "$drc router DRC violations"

# Worst slack per corner and check. Every line of the report must be placed,
# and all four sections must hold a slack.
awk -v cells="$cells" -v area="$area" -v drc="$drc" '
  $1 == "routed" && NF == 2        { routed = $2; next }
  $1 == "corner" && NF == 3        { section = $2 " " $3; next }
  $1 == "Group" && $2 == "Slack"   { next }
  /^-+$/ || NF == 0                { next }
  NF == 2 && $2 ~ /^-?[0-9]+\.[0-9]+$/ && section != "" {
    if (!(section in worst) || $2 + 0 < worst[section]) worst[section] = $2 + 0
    next
  }
  { print "FAIL: unparsed line " NR ": " $0; bad = 1 }
  END {
    if (bad) exit 1
    if (routed != "1") { print "FAIL: design_is_routed gave " routed; exit 1 }
    split("WC max,WC min,BC max,BC min", sections, ",")
    for (i = 1; i <= 4; i++) {
      if (!(sections[i] in worst)) { print "FAIL: no slack for " sections[i]; exit 1 }
      if (worst[sections[i]] < 0) { print "FAIL: " sections[i] " slack " worst[sections[i]]; bad = 1 }
    }
    printf "cells %d  area %.1f um2  setup WC %.1f ps  hold BC %.1f ps  (setup BC %.1f, hold WC %.1f)  DRC %d\n",
      cells, area, worst["WC max"], worst["BC min"], worst["BC max"], worst["WC min"], drc
    if (bad) exit 1
  }' "$reports/6_gy_signoff.rpt"
