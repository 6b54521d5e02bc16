#!/bin/sh
# usage: run_proof.sh NAME WORKDIR SBYFILE [TASK]
# runs one proof and appends PASS or FAIL with its kind, depth and time to $FORMAL_RESULTS.
# anything but a PASS from sby is a FAIL, including an error, a time-out and an unknown result.
name="$1"
work="$2"
sby_file="$3"
task="$4"
results="${FORMAL_RESULTS:?FORMAL_RESULTS is not set}"
mkdir -p "$(dirname "$work")" "$(dirname "$results")"
start=$(date +%s)
${SBY:-sby} -f -d "$work" "$sby_file" $task >"$work.log" 2>&1
seconds=$(( $(date +%s) - start ))
status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
config="$work/config.sby"
mode=$(awk '$1 == "mode" {print $2}' "$config" 2>/dev/null)
depth=$(awk '$1 == "depth" {print $2}' "$config" 2>/dev/null)
engine=$(awk '/^\[engines\]/ {getline; print $1, $2}' "$config" 2>/dev/null)
case "$mode:$engine" in
  prove:abc\ pdr) kind="unbounded, abc pdr" ;;
  prove:smtbmc*) kind="unbounded, k-induction depth ${depth:-20}, ${engine#smtbmc }" ;;
  bmc:*) kind="bounded, depth ${depth:-20}, ${engine#smtbmc }" ;;
  *) kind="unknown mode" ;;
esac
if [ "$status" = "PASS" ]; then
  line="PASS $name ($kind, ${seconds} s)"
else
  failed=$(grep -o 'failed assertion [^ ]*' "$work/logfile.txt" 2>/dev/null | sed 's/failed assertion //' |
    sort -u | tr '\n' ' ' | sed 's/ $//')
  line="FAIL $name (${status:-no status}, $kind, ${seconds} s${failed:+, failed: $failed}, see $work.log)"
fi
echo "$line" | tee -a "$results"
[ "$status" = "PASS" ]
