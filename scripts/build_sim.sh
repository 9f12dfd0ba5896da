#!/usr/bin/env bash
# Verilator testbench build
# usage: scripts/build_sim.sh [verilate|compile|all] BUILD_DIR TOP FILELIST [VERILATOR_ARGS...]
#
# Run it from the root of a source tree (a clone or a mutant's copy of rtl/). BUILD_JOBS sets the
# C++ jobs of a standalone build (default 2). Under a make jobserver the compile step takes its jobs
# from the jobserver instead. COVERAGE=1 adds line, branch and covergroup coverage and the bound
# cover modules of dv/cover/. OPT_CXX sets the optimization of the generated C++ (default -O1).
# Where ccache is installed, objects are cached in build/ccache of the clone.
set -u
step=$1 bdir=$2 top=$3 flist=$4
shift 4
script_root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${BUILD_JOBS:-2}
opt=${OPT_CXX:--O1}
exe=$bdir/V$top
mkdir -p "$bdir"

# Hold the build folder against a second caller
exec 9>"$bdir/.lock"
flock 9

# Collect the arguments of this build; the C++ goes into four compile units besides the largest files
# Keep tasks and functions as calls, which halves the generated C++ of the top-level testbench. Every
# RTL task and function takes what it reads as arguments, so a kept call sees the same values.
args=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -fno-inline-funcs-eager
  --build-jobs 4 --output-split 20000 --output-split-cfuncs 20000
  -Irtl/include -Idv/model -Idv/bfm -Idv/tb -Idv/checkers
  --top-module "$top" -Mdir "$bdir" -f "$flist" "$@")
if [ "${COVERAGE:-0}" = 1 ]; then
  args+=(--coverage-line --coverage-user -Idv/cover -f dv/cover/files.f)
fi

# Verilate when the arguments changed or a source is newer than the model
verilate() {
  if [ -f "$bdir/V$top.mk" ] && [ "$(cat "$bdir/args" 2>/dev/null)" = "${args[*]} $opt" ] &&
    [ -z "$(find rtl dv -newer "$bdir/V$top.mk" -name '*.*v*' -print -quit)" ]; then
    return 0
  fi
  echo "verilate $top in $bdir"
  rm -f "$exe"
  verilator "${args[@]}" >"$bdir/verilate.log" 2>&1 ||
    { echo "build_sim: verilation of $top failed (see $bdir/verilate.log)"; tail -20 "$bdir/verilate.log"; return 1; }
  echo "${args[*]} $opt" >"$bdir/args"
}

# Compile the generated C++ with the jobserver's jobs, or BUILD_JOBS outside one
compile() {
  [ -x "$exe" ] && [ "$exe" -nt "$bdir/V$top.mk" ] && return 0
  echo "compile $top in $bdir"
  local parallel=(-j "$jobs") cache=()
  case "${MAKEFLAGS:-}" in *jobserver*) parallel=() ;; esac

  # Share identical objects, such as the Verilator runtime, between builds through ccache
  if command -v ccache >/dev/null; then
    cache=(OBJCACHE=ccache)
    export CCACHE_DIR=${CCACHE_DIR:-$script_root/build/ccache}
    export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  fi
  make -C "$bdir" -f "V$top.mk" "${parallel[@]}" "${cache[@]}" OPT_FAST="$opt" OPT_SLOW=-O0 \
    OPT_GLOBAL="$opt" "V$top" >"$bdir/compile.log" 2>&1 ||
    { echo "build_sim: C++ compile of $top failed (see $bdir/compile.log)"; tail -20 "$bdir/compile.log"; return 1; }
}

case $step in
  verilate) verilate ;;
  compile) compile ;;
  all) verilate && compile ;;
  *)
    echo "build_sim: unknown step $step"
    exit 2
    ;;
esac
