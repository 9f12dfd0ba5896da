#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build, all at once
# usage: scripts/lint.sh BUILD...   (a build is a file list rtl/builds/BUILD.f)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=build/lint
rm -rf "$out"
mkdir -p "$out"
expected=$(($# * 2))
echo "lint: $# builds, two tools each, $(nproc) at a time"

# Lint every build with both tools
for build in "$@"; do
  echo "$build verilator"
  echo "$build slang"
done | xargs -P "$(nproc)" -L 1 bash -c '
  build=$1 tool=$2 out=build/lint
  if [ "$tool" = verilator ]; then
    command=(verilator --lint-only -Wall -f "rtl/builds/$build.f" --top-module dz_top)
  else
    command=(slang -q -f "rtl/builds/$build.f" --top dz_top)
  fi
  if "${command[@]}" >"$out/$build.$tool.log" 2>&1; then
    touch "$out/$build.$tool.pass"
    echo "lint $build: $tool passed"
  else
    echo "lint $build: $tool failed"
    tail -20 "$out/$build.$tool.log"
  fi' _

# Count passes; a lint that did not report one is a failure
passed=$(find "$out" -name '*.pass' | wc -l)
echo "lint: $passed passed, $((expected - passed)) failed"
[ "$passed" -eq "$expected" ]
