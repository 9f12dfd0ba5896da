#!/usr/bin/env bash
# Parallel testbench builds
# usage: scripts/build_all.sh LIST   (one build a line: TREE|BUILD_DIR|TOP|FILELIST|VERILATOR_ARGS)
#
# Every build is verilated first, several at once. The C++ of all builds then shares one make
# jobserver of BUILD_CORES jobs (default nproc), so that small builds fill the cores while the
# large top-level files compile. A failed build is reported and the others go on.
set -u
list=$1
script=$(cd "$(dirname "$0")" && pwd)/build_sim.sh
cores=${BUILD_CORES:-$(nproc)}
count=$(grep -c . "$list")
start=$(date +%s)
echo "build: $count testbenches on $cores cores"

# Verilate every build, one per core
tr '\n' '\0' <"$list" | xargs -0 -P "$cores" -I{} bash -c '
  IFS="|" read -r tree bdir top flist vargs <<<"{}"
  # shellcheck disable=SC2086
  cd "$tree" && "$1" verilate "$bdir" "$top" "$flist" $vargs' _ "$script"
echo "build: verilated in $(($(date +%s) - start)) s"

# Compile all generated C++ under one jobserver
makefile=$(mktemp)
index=0
while IFS='|' read -r tree bdir top flist vargs; do
  [ -n "$tree" ] || continue
  index=$((index + 1))
  printf 'all: build%d\nbuild%d:\n\t+@cd %s && %s compile %s %s %s %s\n' \
    "$index" "$index" "$tree" "$script" "$bdir" "$top" "$flist" "$vargs" >>"$makefile"
done <"$list"
make -s -k -j "$cores" -f "$makefile" all
rm -f "$makefile"

# Count the models built
built=0
while IFS='|' read -r tree bdir top flist vargs; do
  [ -x "$tree/$bdir/V$top" ] && built=$((built + 1))
done <"$list"
echo "build: $built of $count testbenches built in $(($(date +%s) - start)) s"
