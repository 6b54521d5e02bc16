#!/bin/sh
# usage: run_sim.sh NAME LOG COMMAND...
# runs one assertion testbench to its end and appends PASS or FAIL to $FORMAL_RESULTS.
# the error limit is raised so that every failing assertion is listed, and any error fails it.
name="$1"
log="$2"
shift 2
results="${FORMAL_RESULTS:?FORMAL_RESULTS is not set}"
"$@" +verilator+error+limit+100000 >"$log" 2>&1
status=$?
failed=$(grep -o 'Assertion failed in [^:]*' "$log" | sed 's/.*\.//' | sort -u | tr '\n' ' ' | sed 's/ $//')
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '%Error' "$log"; then
  echo "PASS $name (Verilator, concurrent assertions)" | tee -a "$results"
  exit 0
fi
echo "FAIL $name (exit $status${failed:+, failed: $failed}, see $log)" | tee -a "$results"
exit 1
