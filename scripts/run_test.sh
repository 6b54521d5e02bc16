#!/bin/sh
# usage: run_test.sh NAME LOG COMMAND...
# runs one compiled test and records PASS or FAIL from its final line
name="$1"
log="$2"
shift 2
mkdir -p "$(dirname "$log")"
"$@" >"$log" 2>&1
status=$?
results="${RESULTS:-build/results.txt}"
mkdir -p "$(dirname "$results")"
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
  echo "PASS $name" | tee -a "$results"
  exit 0
fi
echo "FAIL $name (exit $status, see $log)" | tee -a "$results"
tail -n 20 "$log"
exit 1
