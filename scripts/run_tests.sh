#!/usr/bin/env bash
# usage: run_tests.sh SIM TEST_LIST
# each list line: NAME PLUSARGS...; a test named in dv/tests/known_failures.list may fail on its listed check
# TEST_LIMIT sets the seconds each test may run and TEST_JOBS the tests run at once
# TEST_LOGS names the log folder (beside SIM by default), and TEST_COVERAGE a folder for each
# test's coverage file when SIM was built with coverage
set -uo pipefail
sim=$1
list=$2
known=dv/tests/known_failures.list
logdir=${TEST_LOGS:-$(dirname "$sim")/logs}
mkdir -p "$logdir"
if [ -n "${TEST_COVERAGE:-}" ]; then
  mkdir -p "$TEST_COVERAGE"
fi

# each result line: name, verdict, wall seconds and processor seconds
run_one() {
  local name=$1
  shift
  local start=$SECONDS
  local verdict=PASS
  local coverage=()
  local status
  local processor
  local TIMEFORMAT='%0U %0S'
  if [ -n "$COVERAGE" ]; then
    coverage=("+verilator+coverage+file+$COVERAGE/$name.dat")
  fi
  # every run starts from its own random initial state, fixed by the test's name
  local reset_seed=$(( $(cksum <<<"$name" | cut -d' ' -f1) % 1000000 + 1 ))
  processor=$({ time timeout "$LIMIT" "$SIM" "$@" "${coverage[@]}" +verilator+rand+reset+2 \
    "+verilator+seed+$reset_seed" >"$LOGDIR/$name.log" 2>&1; } 2>&1)
  status=$?
  case $status in
    0) ;;
    124) verdict=TIMEOUT ;;
    *) verdict=FAIL ;;
  esac
  echo "$name $verdict $((SECONDS - start)) $(awk '{print $1 + $2}' <<<"$processor")"
}
export -f run_one
export SIM=$sim LOGDIR=$logdir LIMIT=${TEST_LIMIT:-600} COVERAGE=${TEST_COVERAGE:-}

results=$(grep -v -e '^#' -e '^\s*$' "$list" | xargs -P "${TEST_JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$@"' _)
echo "$results" >"$logdir/results.txt"

# a listed test that left no result line failed
for name in $(grep -v -e '^#' -e '^\s*$' "$list" | cut -d' ' -f1); do
  grep -q "^$name " "$logdir/results.txt" || echo "$name FAIL 0 0" >>"$logdir/results.txt"
done

# a listed test must fail on its listed check, and anything else fails the run
status=0
python3 "$(dirname "$0")/known_list.py" judge "$logdir/results.txt" "$logdir" || status=1
results=$(cat "$logdir/results.txt")
passed=$(grep -c ' PASS ' <<<"$results")
failed=$(grep -c -v -e ' PASS ' -e ' KNOWN ' <<<"$results")

echo "slowest: $(sort -k3,3nr <<<"$results" | head -5 | awk '{printf "%s%s %s s (processor %s s)", sep, $1, $3, $4; sep=", "}')"
echo "top-level: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$status" -eq 0 ]
