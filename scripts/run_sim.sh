#!/usr/bin/env bash
# Run one built testbench and judge it by its closing line
# usage: scripts/run_sim.sh NAME EXECUTABLE "PLUSARGS" [TIMEOUT_S]
# With COVERAGE_DIR set, the run writes its coverage data to COVERAGE_DIR/NAME.dat.
set -u
name=$1 exe=$2 pargs=$3 limit=${4:-600}
root=$(cd "$(dirname "$0")/.." && pwd)
results=${RESULTS_DIR:-$root/build/results}
mkdir -p "$results"
log=$results/$name.log
[ -x "$exe" ] || { echo "FAIL $name (build)" | tee "$results/$name.res"; exit 1; }
extra=""
[ -n "${COVERAGE_DIR:-}" ] && extra="+verilator+coverage+file+$COVERAGE_DIR/$name.dat"

# Run with a wall-clock limit
echo "run $name"
# shellcheck disable=SC2086
timeout "$limit" "$exe" $pargs $extra >"$log" 2>&1
rc=$?

# Judge by the exit code and the last closing line
closing=$(grep -E '^[A-Za-z_0-9 .<>=-]*: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ $rc -eq 0 ] && [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
  echo "PASS $name ($closing)" | tee "$results/$name.res"
else
  [ $rc -eq 124 ] && closing="wall-clock time-out after ${limit}s"
  [ -z "$closing" ] && closing="no closing line, exit $rc"
  echo "FAIL $name ($closing)" | tee "$results/$name.res"
  tail -15 "$log"
  exit 1
fi
