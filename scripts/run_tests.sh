#!/usr/bin/env bash
# Build every testbench once, then run the unit and top-level tests in parallel
# usage: scripts/run_tests.sh [--coverage] [--top-list FILE] [--no-unit] [FILTER]
#
# A unit tests.txt line is NAME PLUSARGS..., a top-level list line is NAME CONFIG PLUSARGS....
# --coverage builds with coverage into build/cov/ and keeps each run's coverage data.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
jobs=${JOBS:-$(nproc)}
top_list=dv/tb/tests.txt
units=1 filter="" out=build
while [ $# -gt 0 ]; do
  case $1 in
    --coverage) export COVERAGE=1 out=build/cov ;;
    --top-list) top_list=$2 && shift ;;
    --no-unit) units=0 ;;
    *) filter=$1 ;;
  esac
  shift
done
export RESULTS_DIR=${RESULTS_DIR:-$root/build/results}
rm -rf "$RESULTS_DIR"
mkdir -p "$RESULTS_DIR"
if [ "${COVERAGE:-0}" = 1 ]; then
  export COVERAGE_DIR=$root/$out/data
  rm -rf "$COVERAGE_DIR"
  mkdir -p "$COVERAGE_DIR"
fi
mkdir -p "$out"
list=$out/test_jobs.txt
: >"$list"

# Collect top-level tests, the default configuration first because its tests run longest. Each
# configuration is built with the tests that any list runs on it.
declare -A defines_of
if [ -f "$top_list" ]; then
  while read -r name config pargs; do
    case "$name" in '' | '#'*) continue ;; esac
    read -r _ opt gargs < <(grep "^$config " dv/tb/configs.txt)
    [ -n "${gargs:-}" ] || { echo "run_tests: configuration $config of $name is not in dv/tb/configs.txt"; exit 1; }
    [ -n "${defines_of[$config]:-}" ] || defines_of[$config]=$(scripts/test_defines.sh "$config") || exit 1
    echo "top_$name|$out/top/$config|tb_top|dv/tb/files.f|$gargs ${defines_of[$config]}|$opt|$pargs" >>"$list"
  done < <(grep ' default ' "$top_list"; grep -v ' default ' "$top_list")
fi

# Collect unit tests, whose short runs let their C++ be compiled at -O0
for dir in dv/unit/*/; do
  [ $units = 1 ] || break
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] && [ -f "$dir/tests.txt" ] || continue
  while read -r name pargs; do
    case "$name" in '' | '#'*) continue ;; esac
    echo "unit_${unit}_$name|$out/unit/$unit|tb_$unit|${dir}files.f||-O0|$pargs" >>"$list"
  done <"$dir/tests.txt"
done

if [ -n "$filter" ]; then
  grep -E "^[^|]*$filter" "$list" >"$list.tmp"
  mv "$list.tmp" "$list"
fi
[ -s "$list" ] || { echo "run_tests: no test matches '$filter'"; echo "test: 0 passed, 1 failed"; exit 1; }

# Build each testbench the tests need, once
cut -d'|' -f2-6 "$list" | awk '!seen[$0]++' | sed "s#^#$root|#" >"$out/builds.txt"
scripts/build_all.sh "$out/builds.txt"

# Run the tests
start=$(date +%s)
echo "test: running $(wc -l <"$list") tests with $jobs jobs"
tr '\n' '\0' <"$list" | xargs -0 -P "$jobs" -I{} bash -c '
  IFS="|" read -r name bdir top flist gargs opt pargs <<<"{}"
  scripts/run_sim.sh "$name" "$bdir/V$top" "$pargs" "${TEST_SECONDS:-600}" >/dev/null 2>&1
  [ -f "$RESULTS_DIR/$name.res" ] || echo "FAIL $name (no result)" >"$RESULTS_DIR/$name.res"
  cat "$RESULTS_DIR/$name.res"
'
echo "test: ran in $(($(date +%s) - start)) s"
scripts/summary.sh
