#!/usr/bin/env bash
# Build the top-level testbench for one configuration and run tests on it.
# usage: dv/tb/run_top.sh CONFIG TEST[,TEST...] [SEED] [extra plusargs...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
config=$1 tests=$2 seed=${3:-1}
shift $(($# < 3 ? $# : 3))
read -r _ opt gargs < <(grep "^$config " dv/tb/configs.txt)
[ -n "${gargs:-}" ] || { echo "run_top: configuration $config is not in dv/tb/configs.txt"; exit 1; }
export OPT_CXX=$opt
bdir=build/top/$config

# Build once per configuration with its listed tests and the ones asked for, again when a source
# is newer
defines=$(scripts/test_defines.sh "$config" ${tests//,/ }) || exit 1
# shellcheck disable=SC2086
scripts/build_sim.sh all "$bdir" tb_top dv/tb/files.f $gargs $defines || exit 1

# Run each test and keep its log
status=0
for test in ${tests//,/ }; do
  log=$bdir/$test.$seed.log
  "$bdir/Vtb_top" +test="$test" +seed="$seed" +verilator+seed+"$seed" "$@" >"$log" 2>&1
  rc=$?
  echo "$config $test seed $seed: $(grep -E "^tb_top $test: [0-9]+ passed" "$log" | tail -1) (exit $rc)"
  [ $rc -eq 0 ] || status=1
done
exit $status
