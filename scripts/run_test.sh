#!/bin/sh
# usage: run_test.sh NAME LOG COMMAND...
# runs one compiled test and records its result from the final line.
# a test named in dv/known_failures.txt that fails is recorded as XFAIL and
# does not fail the run, because it stands in the known-issues list.
name="$1"
log="$2"
shift 2
mkdir -p "$(dirname "$log")"
"$@" >"$log" 2>&1
status=$?
results="${RESULTS:-build/results.txt}"
mkdir -p "$(dirname "$results")"
known=0
if [ -f dv/known_failures.txt ] && grep -qx "$name" dv/known_failures.txt; then
  known=1
fi
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
  if [ $known -eq 1 ]; then
    echo "XPASS $name (listed as a known failure)" | tee -a "$results"
  else
    echo "PASS $name" | tee -a "$results"
  fi
  exit 0
fi
if [ $known -eq 1 ]; then
  echo "XFAIL $name (known issue, see $log)" | tee -a "$results"
  exit 0
fi
echo "FAIL $name (exit $status, see $log)" | tee -a "$results"
tail -n 20 "$log"
exit 1
