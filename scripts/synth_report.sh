#!/usr/bin/env bash
# =============================================================================
# synth_report.sh : Cells, flops, macros and slack per unit
# =============================================================================
set -euo pipefail

reports=$1
logs=$2

for file in "$reports/synth_stat.txt" "$reports/gy_units.txt" "$reports/gy_unit_sizes.txt" \
  "$logs/1_2_yosys.log" "$logs/gy_sta.log"; do
  test -s "$file" || { echo "missing report: $file"; exit 1; }
done

if grep -n "Error" "$logs/gy_sta.log"; then
  echo "OpenSTA reported an error"
  exit 1
fi

# Totals from the design hierarchy section of the Yosys statistics
awk '
  /=== design hierarchy ===/ { whole = 1 }
  whole && $3 == "cells"     { cells = $1 }
  whole && $3 ~ /^(DFF|ASYNC_DFF|SDF)/ { flops += $1 }
  whole && $3 ~ /^(DHL|DLL)/ { latches += $1 }
  whole && $3 ~ /^fake/      { printf "macro  %-20s %6d\n", $3, $1; macros += $1 }
  END {
    if (cells == "") { print "no cell total in synth_stat.txt"; exit 1 }
    printf "cells  %27d\nflops  %27d\nlatches %25d\nmacros %26d\n", cells, flops, latches, macros
  }' "$reports/synth_stat.txt"

# Worst setup slack per unit, in ps at the slow corner
awk '
  NR == 1 && $1 == "unit"                       { next }
  NF == 4 && $2 ~ /^-?[0-9]+\.[0-9]$/           { printf "slack  %-24s %9s ps  from %s\n", $1, $2, $3; next }
  NF == 2 && $1 == "endpoints" && $2 ~ /^[0-9]+$/ { ends = $2; next }
  { print "unparsed line " NR ": " $0; bad = 1 }
  END { if (bad || ends == "") exit 1; printf "endpoints %23d\n", ends }' "$reports/gy_units.txt"

# Standard cells, flops and macros per unit
awk '
  NR == 1 && $1 == "unit"                       { next }
  NF == 4 && $2 ~ /^[0-9]+$/ && $3 ~ /^[0-9]+$/ && $4 ~ /^[0-9]+$/ {
    printf "size   %-24s %8d cells %7d flops %4d macros\n", $1, $2, $3, $4; next
  }
  { print "unparsed line " NR ": " $0; bad = 1 }
  END { if (bad) exit 1 }' "$reports/gy_unit_sizes.txt"

# Run time and peak memory of each flow step
grep -H "Elapsed time" "$logs"/1_*.log | sed -e 's|^.*/||' -e 's/\[h:\]min:sec//'
