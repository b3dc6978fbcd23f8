#!/usr/bin/env bash
# usage: run_tests.sh SIM TEST_LIST
# each list line: NAME PLUSARGS...; a test named in dv/tests/known_failures.list may fail without failing the run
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
  processor=$({ time timeout "$LIMIT" "$SIM" "$@" "${coverage[@]}" >"$LOGDIR/$name.log" 2>&1; } 2>&1)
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

passed=0
failed=0
known_failed=0
while read -r name verdict seconds _; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q "^$name " "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known failure: $name ($(grep "^$name " "$known" | cut -d' ' -f2-))"
    tail -n 3 "$logdir/$name.log"
  else
    failed=$((failed + 1))
    if [ "$verdict" = TIMEOUT ]; then
      echo "FAILED: $name, cut off after $seconds s (log $logdir/$name.log)"
    else
      echo "FAILED: $name (log $logdir/$name.log)"
    fi
    tail -n 20 "$logdir/$name.log"
  fi
done <<<"$results"

echo "slowest: $(sort -k3,3nr <<<"$results" | head -5 | awk '{printf "%s%s %s s (processor %s s)", sep, $1, $3, $4; sep=", "}')"
echo "known failures run and listed: $known_failed"
echo "top-level: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
