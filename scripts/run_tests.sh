#!/usr/bin/env bash
# usage: run_tests.sh SIM TEST_LIST
# each list line: NAME PLUSARGS...; a test named in dv/tests/known_failures.list may fail without failing the run
set -uo pipefail
sim=$1
list=$2
known=dv/tests/known_failures.list
logdir=$(dirname "$sim")/logs
mkdir -p "$logdir"

run_one() {
  local name=$1
  shift
  if timeout 600 "$SIM" "$@" >"$LOGDIR/$name.log" 2>&1; then
    echo "$name PASS"
  else
    echo "$name FAIL"
  fi
}
export -f run_one
export SIM=$sim LOGDIR=$logdir

results=$(grep -v -e '^#' -e '^\s*$' "$list" | xargs -P "$(nproc)" -L 1 bash -c 'run_one "$@"' _)

passed=0
failed=0
known_failed=0
while read -r name verdict; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q "^$name " "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known failure: $name ($(grep "^$name " "$known" | cut -d' ' -f2-))"
    tail -n 3 "$logdir/$name.log"
  else
    failed=$((failed + 1))
    echo "FAILED: $name (log $logdir/$name.log)"
    tail -n 20 "$logdir/$name.log"
  fi
done <<<"$results"

echo "known failures run and listed: $known_failed"
echo "top-level: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
