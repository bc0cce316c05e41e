#!/bin/sh
# =============================================================================
# run.sh : build and check the Murphi protocol models
# =============================================================================

set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-$model_dir/../build/model}
# A guard against a stuck run. The largest run takes about 135 s alone and
# more than 300 s on a machine shared with layout runs.
time_limit=1200

# ---- Runs -------------------------------------------------------------------
# Name, model, switch constant, its value, and the expected outcome. A run
# that expects an error must report that text, because its switch selects a
# rule that the specification rejects.

runs() {
  cat <<'LIST'
tcp_seq|gy_tcp_seq.m|||pass
tcp_seq_ring_full|gy_tcp_seq.m|RING_LIMIT_FULL|true|ring holds every unacknowledged byte
tcp_seq_grant_range|gy_tcp_seq.m|GRANT_CHECKS_LIMIT|false|segment leaves outside
tcp_seq_probe_outstanding|gy_tcp_seq.m|PROBE_WITHOUT_OUTSTANDING|false|deadlock
session_pipe|gy_session_pipe.m|||pass
session_pipe_back_to_back|gy_session_pipe.m|FORWARD_WRITE_BACK|false|update lost
LIST
}

# ---- Tools ------------------------------------------------------------------

if ! command -v rumur >/dev/null 2>&1 && [ "$(id -u)" -eq 0 ] \
  && command -v apt-get >/dev/null 2>&1; then
  apt-get update >/dev/null && apt-get install -y rumur >/dev/null
fi
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found" >&2
    exit 2
  fi
done
mkdir -p "$build_dir" || exit 2

# ---- Check ------------------------------------------------------------------

passed=0
failed=0
summary="$build_dir/summary.txt"
printf '%-28s %-8s %-10s %10s %12s %8s\n' \
  run expected outcome states rules seconds > "$summary"

while IFS='|' read -r name file switch value expected; do
  source_file="$model_dir/$file"
  model="$build_dir/$name.m"
  log="$build_dir/$name.log"
  rm -f "$build_dir/$name" "$build_dir/$name.c"
  : > "$log"
  outcome=build-error

  # switch constant
  if [ -n "$switch" ]; then
    sed "s/^\( *$switch *:\) *[a-z]*;/\1 $value;/" "$source_file" > "$model"
    if ! grep -q "^ *$switch *: $value;" "$model"; then
      echo "model: $name: switch $switch not found in $file" >&2
      outcome=no-switch
    fi
  else
    cp "$source_file" "$model"
  fi

  # One thread where an error is expected gives the shortest trace.
  threads=2
  if [ "$expected" != pass ]; then
    threads=1
  fi

  # generate, compile and run
  start=$(date +%s)
  if [ "$outcome" = build-error ] \
    && rumur --threads "$threads" --deadlock-detection stuck --pack-state off \
         --output "$build_dir/$name.c" "$model" > "$log" 2>&1 \
    && cc -O2 -mcx16 -pthread -o "$build_dir/$name" "$build_dir/$name.c" \
         >> "$log" 2>&1; then
    timeout "$time_limit" "$build_dir/$name" > "$log" 2>&1
    status=$?
    if [ "$status" -eq 124 ]; then
      outcome=timeout
    elif [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      outcome=pass
    else
      reported=$(sed -n '/error trace for the error/{n;n;p;q;}' "$log")
      if [ -z "$reported" ]; then
        reported=$(grep -m 1 'liveness property' "$log")
      fi
      outcome=error
      if [ "$expected" != pass ]; then
        case "$reported" in
          *"$expected"*) outcome=expected ;;
        esac
      fi
    fi
  fi
  seconds=$(( $(date +%s) - start ))

  count='^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired.*'
  states=$(sed -n "s/$count/\\1/p" "$log" | tail -n 1)
  rules=$(sed -n "s/$count/\\2/p" "$log" | tail -n 1)

  if [ "$expected" = pass ]; then
    expect_word=pass
  else
    expect_word=error
  fi
  if [ "$outcome" = "$expect_word" ] || [ "$outcome" = expected ]; then
    passed=$((passed + 1))
    verdict=ok
  else
    failed=$((failed + 1))
    verdict=FAILED
  fi
  printf '%-28s %-8s %-10s %10s %12s %8s %s\n' "$name" "$expect_word" \
    "$outcome" "${states:--}" "${rules:--}" "$seconds" "$verdict" >> "$summary"
  echo "model: $name: $outcome ($verdict), log in $log"
done <<LIST
$(runs)
LIST

cat "$summary"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
