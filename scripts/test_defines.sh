#!/usr/bin/env bash
# Top-level tests of one configuration
# usage: scripts/test_defines.sh CONFIG [TEST...]
#
# Prints the DZ_TEST_<name> defines of every test that dv/tb/tests.txt, dv/tb/regress.txt or
# dv/tb/perf_live.txt runs on CONFIG, and of each TEST given, so that make test, make regress and
# make perf-live share one build of each configuration.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
config=$1
shift

# Collect the +test= names of the configuration's list lines
tests=$(cat "$root"/dv/tb/{tests,regress,perf_live}.txt 2>/dev/null |
  awk -v config="$config" '$1 !~ /^#/ && $2 == config {
    for (i = 3; i <= NF; i++) if ($i ~ /^\+test=/) print substr($i, 7)
  }')
tests=$(printf '%s\n' $tests "$@" | grep . | sort -u)
[ -n "$tests" ] || { echo "test_defines: no test runs on configuration $config" >&2; exit 1; }
printf '+define+DZ_TEST_%s\n' $tests | tr '\n' ' ' | sed 's/ $/\n/'
