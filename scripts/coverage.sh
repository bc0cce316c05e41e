#!/usr/bin/env bash
# =============================================================================
# coverage.sh : merge and check the coverage of one build
# =============================================================================
#
# usage: coverage.sh BUILD OUT_DIR EXCLUDE_FILE COVERAGE_FILE...
#
# For a build (small, large) it fails when the line or branch figure is under
# the target. For BUILD points, given the files of both builds, it fails when
# a cover point has no hit in either. It also fails when a coverage file or
# the tool is missing, or a figure is absent from the summary.

set -uo pipefail

build=$1
out_dir=$2
exclude=$3
shift 3

target=90
status=0

fail() {
  echo "FAIL: coverage_$build: $*"
  status=1
}

# ---- Inputs -----------------------------------------------------------------
if ! command -v verilator_coverage > /dev/null; then
  fail "verilator_coverage is not on PATH"
  exit 1
fi
if [ ! -f "$exclude" ]; then
  fail "no exclusion file $exclude"
  exit 1
fi
if [ "$#" -eq 0 ]; then
  fail "no coverage file given"
  exit 1
fi
for file in "$@"; do
  [ -s "$file" ] || fail "missing coverage file $file"
done
[ "$status" -eq 0 ] || exit 1

# ---- Merge and annotate -----------------------------------------------------
mkdir -p "$out_dir"
merged="$out_dir/$build.dat"
summary="$out_dir/$build.summary"
annotate="$out_dir/$build"
rm -rf "$merged" "$summary" "$annotate"

verilator_coverage --write "$merged" "$@" || { fail "merge failed"; exit 1; }
verilator_coverage --write-info "$out_dir/$build.info" "$merged" || fail "lcov export failed"
verilator_coverage --annotate "$annotate" --annotate-min 1 "$merged" > "$summary" 2>&1 \
  || fail "annotation failed"

# ---- Figures ----------------------------------------------------------------
# A summary line reads "  line      : 93.2% (1320/1416)".
echo "Coverage of the $build build, $(grep -c '^coverage_off' "$exclude") exclusions:"
kinds="line branch"
[ "$build" = points ] && kinds=""

for kind in $kinds; do
  counts=$(sed -n "s|^ *$kind *: *[0-9.]*% *( *\([0-9]*\)/ *\([0-9]*\)).*|\1 \2|p" "$summary")
  if [ -z "$counts" ]; then
    fail "no $kind figure in $summary"
    continue
  fi
  read -r hit total <<< "$counts"
  grep "^ *$kind *:" "$summary"
  if [ "$total" -eq 0 ]; then
    fail "no $kind points"
  elif [ "$kind" = user ]; then
    [ "$hit" -eq "$total" ] || fail "$((total - hit)) of $total cover points not hit"
  elif [ $((hit * 100)) -lt $((target * total)) ]; then
    fail "$kind coverage under $target%"
  fi
done

# ---- Cover points not hit ---------------------------------------------------
# Each record of the merged file carries its fields between \001 and \002
# separators and ends with its count. A point of one name can stand in both
# builds and in several instances, and it is hit when any of them is.
if [ "$build" = points ]; then
  tr '\001\002' '|=' < "$merged" \
    | sed -n "s/.*|t=user|.*|o=\([^|]*\)|.*' \([0-9]*\)\$/\1 \2/p" \
    | sort -k1,1 -k2,2nr | awk '!seen[$1]++' > "$out_dir/points.txt"
  names=$(wc -l < "$out_dir/points.txt")
  missed=$(awk '$2 == 0 { print $1 }' "$out_dir/points.txt")
  echo "Cover points hit in either build: $((names - $(echo -n "$missed" | grep -c .))) of $names"
  [ "$names" -gt 0 ] || fail "no cover point found"
  for name in $missed; do
    echo "  not hit: $name"
  done
  [ -z "$missed" ] || fail "$(echo "$missed" | wc -l) cover points not hit"
fi

[ "$status" -eq 0 ] && echo "PASS: coverage_$build"
exit "$status"
