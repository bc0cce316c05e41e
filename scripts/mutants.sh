#!/usr/bin/env bash
# =============================================================================
# mutants.sh : draw, run and sum up the mutant table
# =============================================================================
#
# usage: mutants.sh draw ROUND CONTROL DATAPATH FILE...
#        mutants.sh rows
#        mutants.sh run ROW WORK_DIR RESULT_DIR
#        mutants.sh equiv ROW WORK_DIR [READ_SLANG_ARGUMENTS...]
#        mutants.sh summary WORK_DIR
#        mutants.sh record WORK_DIR

set -euo pipefail

table=dv/mutants/table.tsv
macro_list=rtl/macro/gy_macro.f
units=dv/mutants/units.txt

# ---- Operators --------------------------------------------------------------
# name, line pattern (grep -E) and substitution (sed -E, first match only), in
# the order they are tried
operators=(
  'invert-cond@^[[:space:]]*(end )?(else )?if \(.*\) begin$@s/if \((.*)\) begin$/if (!(\1)) begin/'
  'and-or@&&@s/&&/||/'
  'and-or@\|\|@s/\|\|/\&\&/'
  'eq-ne@ == @s/ == / != /'
  'eq-ne@ != @s/ != / == /'
  'lt-le@ < @s/ < / <= /'
  'lt-le@ > @s/ > / >= /'
  'lt-le@ >= @s/ >= / > /'
  'one-zero@ [-+] 1([^0-9'"'"']|$)@s/ ([-+]) 1([^0-9'"'"']|$)/ \1 0\2/'
  "flip-bit@1'b1@s/1'b1/1'b0/"
  "flip-bit@1'b0@s/1'b0/1'b1/"
  'swap-ternary@ \? [^?:;()]+ : [^?:;()]+;$@s/ \? ([^?:;()]+) : ([^?:;()]+);$/ ? \2 : \1;/'
  "stuck-zero@^[[:space:]]*(assign )?[a-z_]*(valid|ready|push|pop|kill|en|load|start|fire|req)(_q)? += [^']@s/ = .*;\$/ = '0;/"
  'drop-not@![a-z(]@s/!([a-z(])/\1/'
  'drop-not@~[a-z(]@s/~([a-z(])/\1/'
  'add-sub@ \+ @s/ \+ / - /'
  'add-sub@ - @s/ - / + /'
  'and-xor@ & @s/ & / | /'
  'and-xor@ \^ @s/ \^ / ~^ /'
  'shift@ << @s/ << / >> /'
  'shift@ >> @s/ >> / << /'
)

# Never drawn: comments, declarations, loops, system tasks, assertions,
# generate blocks, reset conditions and unused sinks
skip='^(//|logic|input|output|wire|localparam|parameter|typedef|genvar|int |bit |for |assert)|\$[a-z]|begin :|rst_n|unused'

# Assignment targets named for control
control_words='valid|ready|push|pop|kill|commit|en|enable|load|start|fire|done|req|grant|state|busy|full|empty|stall|hold|sel|select|go|abort|clear|flag|pend|hit|match|drop|refuse'

squeeze() {
  sed -E 's/[[:space:]]+/ /g; s/^ //; s/ $//'
}

field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column }' "$table"
}

unit_of() {
  local name
  name=$(basename "$1" .sv)
  name=${name#gy_}
  name=${name%%_*}
  case "$name" in
    crc) echo mac ;;
    rxcam) echo rxparse ;;
    fifo | rst) echo ram ;;
    *) echo "$name" ;;
  esac
}

# ---- Draw -------------------------------------------------------------------
# Seed stream: SHA-256 of the round's text and a 4-byte counter, 16 KiB
seed_stream() {
  local i
  for i in $(seq 0 511); do
    { printf 'Gauley-TOE mutant draw %s' "$1"; printf '%08x' "$i" | xxd -r -p; } \
      | sha256sum | cut -c1-64 | xxd -r -p
  done
}

draw() {
  local round=$1 want_control=$2 want_datapath=$3
  shift 3
  local list=dv/mutants/candidates$round.txt
  local seed
  seed=$(mktemp)
  seed_stream "$round" > "$seed"
  [ ! -e "$list" ] || { echo "mutants: $list exists, round $round was drawn" >&2; exit 1; }

  # Candidates: a line that an operator applies to and that is not in the table
  local any taken file number text kind
  any=$(for op in "${operators[@]}"; do IFS=@ read -r _ pattern _ <<< "$op"; printf '%s|' "$pattern"; done)
  taken=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $3 ":" $7 }' "$table" | squeeze)
  grep -HnE "${any%|}" "$@" | while IFS=: read -r file number text; do
    text=$(squeeze <<< "$text")
    if [[ $text =~ $skip ]] || grep -qxF -- "$file:$text" <<< "$taken"; then
      continue
    fi
    kind=datapath
    if [[ $text =~ ^(end )?(else )?(if|case|unique case)\  ]] \
      || [[ ${text%%=*} =~ (^|[_.[:space:]])($control_words)(_q|_d|_n|_s[0-9])?([[:space:]]|\[|<|$) ]]; then
      kind=control
    fi
    echo "$file:$number:$kind"
  done > "$list"

  # One shuffle, then the first lines of each kind
  local id control=0 datapath=0
  id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0 } END { print n + 0 }' "$table")
  while IFS=: read -r file number kind; do
    if [ "$kind" = control ] && [ "$control" -ge "$want_control" ]; then continue; fi
    if [ "$kind" = datapath ] && [ "$datapath" -ge "$want_datapath" ]; then continue; fi
    text=$(sed -n "${number}p" "$file" | squeeze)
    for op in "${operators[@]}"; do
      IFS=@ read -r name pattern substitution <<< "$op"
      if grep -qE -- "$pattern" <<< "$text"; then
        break
      fi
    done
    id=$((id + 1))
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\n' "$id" "$(unit_of "$file")" "$file" \
      "$number" "$kind" "$name" "$text" "$(sed -E "$substitution" <<< "$text")" \
      "$(awk -v u="$(unit_of "$file")" '$1 == u { print $2 }' "$units")" >> "$table"
    if [ "$kind" = control ]; then
      control=$((control + 1))
    else
      datapath=$((datapath + 1))
    fi
  done < <(shuf --random-source="$seed" "$list")
  rm -f "$seed"
  echo "round $round: $control control and $datapath datapath rows from $(wc -l < "$list") candidates"
}

# ---- Rows to run ------------------------------------------------------------
# Every row that is not removed and whose unit is in units.txt, as ROW:TEST
rows() {
  awk -F'\t' 'FNR == NR { split($0, unit, " "); ci[unit[1]] = 1; next }
    $1 ~ /^M[0-9]+$/ && ($2 in ci) && $10 !~ /^removed/ { print $1 ":" $9 }' "$units" "$table"
}

# ---- Apply one row ---------------------------------------------------------
# Writes the mutated file to DEST, or prints why the row cannot be applied.
# The formatter realigns columns, so lines are compared with blanks squeezed.
apply() {
  local row=$1 dest=$2 file number old new found indent
  file=$(field "$row" 3)
  number=$(field "$row" 4)
  old=$(field "$row" 7 | squeeze)
  new=$(field "$row" 8)

  found=$(squeeze < "$file" | grep -nxF -- "$old" | cut -d: -f1 || true)
  if [ -z "$found" ]; then
    echo "line-gone"
    return
  fi
  if ! grep -qx "$number" <<< "$found"; then
    if [ "$(wc -l <<< "$found")" -ne 1 ]; then
      echo "line-gone ($(wc -l <<< "$found") identical lines)"
      return
    fi
    number=$found
  fi

  indent=$(sed -n "${number}p" "$file" | grep -oE '^[[:space:]]*' || true)
  text="$indent$new" awk -v n="$number" 'NR == n { print ENVIRON["text"]; next } { print }' \
    "$file" > "$dest"
  [ "$number" = "$(field "$row" 4)" ] || echo "(moved to line $number)"
}

# ---- Run one row on a copy of the tree --------------------------------------
run() {
  local row=$1 work=$2 results=$3
  local copy=$work/$row result=$work/$row.result test note log
  test=$(field "$row" 9)
  log=$copy/build/results/$test
  mkdir -p "$work"
  rm -rf "$copy" "$result"

  if [ "$(cat "$results/$test.result" 2> /dev/null)" != PASS ]; then
    echo "$row not-run $test fails without the mutant" | tee "$result"
    return
  fi

  mkdir -p "$copy"
  cp -r rtl dv scripts Makefile "$copy"
  note=$(apply "$row" "$copy/$(field "$row" 3)")
  if [[ $note == line-gone* ]]; then
    echo "$row $note" | tee "$result"
    return
  fi

  # A lint warning caused by the fault must not stop the build. The model is
  # compiled at -O0 like the unit builds of the tree, so the compiler cache
  # returns every file that the fault leaves unchanged.
  make -C "$copy" BUILD_DIR=build VERILATOR="${VERILATOR:-verilator} -Wno-fatal" \
    OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 PYTHON="${PYTHON:-python3}" "$test" \
    > "$copy/make.log" 2>&1 || true

  if grep -q '^FAIL: .* build, see' "$copy/make.log"; then
    echo "$row no-build $test${note:+ $note}" > "$result"
  elif grep -q "^FAIL: $test (timed out" "$copy/make.log"; then
    echo "$row time-out $test${note:+ $note}" > "$result"
  elif [ "$(cat "$log.result" 2> /dev/null)" = FAIL ]; then
    echo "$row killed $test${note:+ $note}" > "$result"
  elif [ "$(cat "$log.result" 2> /dev/null)" = PASS ]; then
    echo "$row survived $test${note:+ $note}" > "$result"
  else
    echo "$row not-run $test recorded no result" > "$result"
  fi
  [ ! -d "$copy/build" ] || find "$copy/build" -depth -type d -name 'obj*' -exec rm -rf {} +
  cat "$result"
}

# ---- Equivalence of one row with eqy ----------------------------------------
# The mutated module against the original, with the RAM macros as black boxes.
# Further arguments go to read_slang, for example parameters.
equiv() {
  local row=$1 work=$2
  shift 2
  local dir=$work/$row-eqy file module note boxes
  file=$(field "$row" 3)
  module=$(basename "$file" .sv)
  rm -rf "$dir" "$work/$row.equiv"
  mkdir -p "$dir/gate"
  note=$(apply "$row" "$dir/gate/$module.sv")
  if [[ $note == line-gone* ]]; then
    echo "$row $note" | tee "$work/$row.equiv"
    return
  fi

  sed "s|^$file\$|$dir/gate/$module.sv|" rtl/gy_rtl.f > "$dir/gate.f"
  if cmp -s "$file" "$dir/gate/$module.sv" || cmp -s rtl/gy_rtl.f "$dir/gate.f"; then
    echo "$row not-proved, the mutant is not in the gate design" | tee "$work/$row.equiv"
    return
  fi
  boxes=$(ls rtl/macro/fake*.sv | xargs -n1 basename | sed 's/\.sv$//; s/^/--blackboxed-module /' | tr '\n' ' ')
  cat > "$dir/$row.eqy" << END
[gold]
read_slang --ignore-assertions $boxes -f $macro_list -f rtl/gy_rtl.f --top $module $*
prep -top $module

[gate]
read_slang --ignore-assertions $boxes -f $macro_list -f $dir/gate.f --top $module $*
prep -top $module

[strategy sat]
use sat
depth 5
END
  if eqy -f "$dir/$row.eqy" -d "$dir/run" > "$dir/eqy.log" 2>&1 \
    && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    echo "$row equivalent by eqy" | tee "$work/$row.equiv"
  else
    echo "$row not-proved by eqy, see $dir/eqy.log" | tee "$work/$row.equiv"
  fi
}

# ---- Summary ----------------------------------------------------------------
# A survivor passes only as equivalent or waived, and at most two are waived.
summary() {
  local work=$1 row test status result killed=0 accepted=0 failed=0 waived live
  while IFS=: read -r row test; do
    status=$(field "$row" 10)
    result=$(cat "$work/$row.result" 2> /dev/null || echo "$row not-run no result")
    case "$result" in
      "$row killed"*) killed=$((killed + 1)) ;;
      "$row survived"*)
        if [[ $status =~ ^waived: ]] \
          || { [[ $status =~ ^equivalent: ]] && grep -q "^$row equivalent" "$work/$row.equiv" 2> /dev/null; }; then
          accepted=$((accepted + 1))
          result="$result, $status"
        else
          failed=$((failed + 1))
          result="FAIL: $result"
        fi
        ;;
      *)
        failed=$((failed + 1))
        result="FAIL: $result"
        ;;
    esac
    echo "$result"
  done < <(rows)
  waived=$(awk -F'\t' '$10 ~ /^waived:/' "$table" | wc -l)
  if [ "$waived" -gt 2 ]; then
    echo "FAIL: $waived rows are waived, at most two may be"
    failed=$((failed + 1))
  fi
  live=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $10 !~ /^removed/' "$table" | wc -l)
  echo "mutants: $killed killed, $accepted survived as equivalent or waived, $failed failed," \
    "$((live - killed - accepted - failed)) of units not in units.txt not run"
  [ "$killed" -gt 0 ] && [ "$failed" -eq 0 ]
}

# ---- Record -----------------------------------------------------------------
# Results into the status column, except of rows kept as equivalent, waived or
# removed
record() {
  local result row word rest status updated
  updated=$(mktemp)
  for result in "$1"/M*.result; do
    read -r row word rest < "$result"
    case "$word" in
      killed | survived) status="$word: $rest" ;;
      line-gone) status="removed: line gone${rest:+ $rest}" ;;
      no-build) status="removed: no build" ;;
      *) continue ;;
    esac
    if [[ ! $(field "$row" 10) =~ ^(equivalent|waived|removed) ]]; then
      awk -F'\t' -v OFS='\t' -v id="$row" -v status="$status" \
        '$1 == id { $10 = status } { print }' "$table" > "$updated"
      cp "$updated" "$table"
    fi
  done
  rm -f "$updated"
}

# ---- Main -------------------------------------------------------------------
# The whole call sits on one line, so that bash has read it in full before the
# file can change under a long run.
main() {
  local command=${1:-}
  shift || true
  case "$command" in
    draw | rows | run | equiv | summary | record) "$command" "$@" ;;
    *)
      echo "usage: mutants.sh draw|rows|run|equiv|summary|record ..." >&2
      exit 1
      ;;
  esac
}

main "$@"; exit
