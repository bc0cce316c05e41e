#!/usr/bin/env bash
# =============================================================================
# coverage.sh : merge and check the coverage of one build
# =============================================================================
#
# usage: coverage.sh BUILD OUT_DIR EXCLUDE_FILE COVERAGE_FILE...
#
# Fails when a coverage file or the tool is missing, when the line or branch
# figure is under the target or absent from the summary, or when a cover
# point has no hit.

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
for kind in line branch user; do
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
# separators and ends with its count.
tr '\001\002' '|=' < "$merged" \
  | sed -n "s/.*|t=user|.*|o=\([^|]*\)|.*' 0\$/  not hit: \1/p" | sort -u

[ "$status" -eq 0 ] && echo "PASS: coverage_$build"
exit "$status"
