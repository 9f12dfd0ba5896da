#!/usr/bin/env bash
# Parallel testbench builds
# usage: scripts/build_all.sh LIST   (one build a line: TREE|BUILD_DIR|TOP|FILELIST|VERILATOR_ARGS|CXX_OPT)
#
# Every build verilates and then compiles its C++ under one make jobserver of BUILD_CORES jobs
# (default nproc). Builds start in list order, so list the largest first. Verilation of one build
# overlaps the C++ of the others, and small builds fill the cores while the large files compile.
# A failed build is reported and the others go on.
set -u
list=$1
script=$(cd "$(dirname "$0")" && pwd)/build_sim.sh
cores=${BUILD_CORES:-$(nproc)}
count=$(grep -c . "$list")
start=$(date +%s)
echo "build: $count testbenches on $cores cores"

# Write one make target per build
makefile=$(mktemp)
index=0
targets=""
while IFS='|' read -r tree bdir top flist vargs opt; do
  [ -n "$tree" ] || continue
  index=$((index + 1))
  targets="$targets build$index"
  printf 'build%d:\n\t+@cd %s && export OPT_CXX=%s && %s verilate %s %s %s %s && %s compile %s %s %s %s\n' \
    "$index" "$tree" "${opt:--O1}" "$script" "$bdir" "$top" "$flist" "$vargs" \
    "$script" "$bdir" "$top" "$flist" "$vargs" >>"$makefile"
done <"$list"
printf 'all:%s\n' "$targets" >>"$makefile"

# Build everything under one jobserver
make -s -k -j "$cores" -f "$makefile" all
rm -f "$makefile"

# Count the models built
built=0
while IFS='|' read -r tree bdir top flist vargs opt; do
  [ -x "$tree/$bdir/V$top" ] && built=$((built + 1))
done <"$list"
echo "build: $built of $count testbenches built in $(($(date +%s) - start)) s"
