#!/usr/bin/env bash
# Gate-level runs of the synthesized reduced build
# usage: dv/gate/run_gate.sh [NETLIST]
#
# GATE_JOBS sets the C++ jobs of the netlist testbench builds (default 4), and GATE_CPUS, when set,
# the cores that every step runs on (for example 2-7).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
netlist=${1:-build/syn/pnr/results/asap7/pnr/base/1_2_yosys.v}
flow=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
cells=$flow/verilog/stdcell
libs=$flow/lib/NLDM
bdir=build/gate

# Run a command on the cores of GATE_CPUS, or on any core
pin() {
  if [ -n "${GATE_CPUS:-}" ]; then
    taskset -c "$GATE_CPUS" "$@"
  else
    "$@"
  fi
}
results=${RESULTS_DIR:-build/results}
mkdir -p "$bdir" "$results"
status=0
passed=0
failed=0

# Report one result line, keep it and count it
result() {
  echo "$2" | tee "$results/$1.res"
  case $2 in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
}

# Print the totals and stop
finish() {
  echo "gate: $passed passed, $failed failed"
  exit "$1"
}

if [ ! -f "$netlist" ]; then
  result gate_netlist "FAIL gate_netlist (no netlist at $netlist, run make -C syn synth-pnr)"
  finish 1
fi
newer=$(find rtl \( -name '*.v*' -o -name '*.f' \) -newer "$netlist" -print -quit)
if [ -n "$newer" ]; then
  result gate_netlist "FAIL gate_netlist ($newer is newer than $netlist, run make -C syn synth-pnr again)"
  finish 1
fi
echo "gate: netlist $netlist"

# Liberty files of the cells, as synthesis mapped them
gate_libs="$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

# Parameters of the reduced build, shared by the netlist and the testbench
gargs=$(grep '^-G' rtl/builds/pnr.f | tr '\n' ' ')

# Top-level tests on the netlist, each with its plusargs, and only these compiled into its testbench
gate_tests='basic
two_stage
faults
ad
fences
fence_race
apb
reset
random +sb_window=fence'
gate_defines=$(awk '{ printf "+define+DZ_TEST_%s ", $1 }' <<<"$gate_tests")

# Compare the Liberty function of every cell type in the netlist with its Verilog model.
# The models are cut out of the platform files without their timing blocks, and the
# flip-flops, whose models are user-defined primitives, are listed apart.
echo "gate: cell functions against the cell models"
grep -oE '^ +[A-Za-z0-9]+_ASAP7_75t_R ' "$netlist" | tr -d ' ' | sort -u >"$bdir/cells_used.txt"
awk 'NR == FNR { used[$1] = 1; next }
  /^module / { name = $2; sub(/\(.*/, "", name); keep = (name in used); text = "" }
  keep && /^[ \t]*specify/ { skip = 1 }
  keep && !skip { text = text $0 "\n" }
  keep && /^[ \t]*endspecify/ { skip = 0 }
  keep && /^endmodule/ {
    if (text ~ /altos_/) print name > flops; else printf "%s", text > models
    keep = 0
  }' flops="$bdir/cells_flops.txt" models="$bdir/cells_models.v" \
  "$bdir/cells_used.txt" "$cells"/asap7sc7p5t_*_RVT_*.v
touch "$bdir/cells_flops.txt" "$bdir/cells_models.v"
found=$( (grep -oE '^module [A-Za-z0-9_]+' "$bdir/cells_models.v" | cut -d' ' -f2; cat "$bdir/cells_flops.txt") | sort -u)
missing=$(comm -23 "$bdir/cells_used.txt" <(echo "$found"))
log=$results/gate_cells.log
if [ -n "$missing" ]; then
  result gate_cells "FAIL gate_cells (no model for $(echo $missing))"
  status=1
elif DZ_GATE_LIBS="$gate_libs" DZ_GATE_USED="$bdir/cells_used.txt" DZ_GATE_FLOPS="$bdir/cells_flops.txt" \
  DZ_GATE_MODELS="$bdir/cells_models.v" DZ_GATE_WORK="$bdir" \
  pin yosys -q -l "$log" -c dv/gate/check_cells.tcl >/dev/null 2>&1; then
  result gate_cells "PASS gate_cells ($(grep -E '^check_cells: [0-9]+ cell types' "$log" | tail -1 | cut -d' ' -f2-))"
else
  result gate_cells "FAIL gate_cells (see $log)"
  grep -E 'check_cells|ERROR' "$log" | tail -3
  status=1
fi

# SRAM macro model against the macro's Liberty behavior
echo "gate: SRAM macro model"
log=$results/gate_ram.log
if pin iverilog -g2012 -o "$bdir/ram.vvp" -s tb_gate_ram dv/gate/tb_gate_ram.v \
  syn/fakeram_256x128.v >"$log" 2>&1; then
  pin timeout 600 vvp -n "$bdir/ram.vvp" >>"$log" 2>&1
fi
closing=$(grep -E '^tb_gate_ram: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
  result gate_ram "PASS gate_ram ($closing)"
else
  result gate_ram "FAIL gate_ram (${closing:-no closing line, see $log})"
  status=1
fi

# Build the reset testbench in Icarus on one netlist, with the cell models as the platform ships them
build_reset() {
  pin iverilog -g2012 -o "$2" -Irtl/include -s tb_gate_reset \
    dv/gate/tb_gate_reset.v "$1" syn/fakeram_256x128.v syn/fakeram7_256x34.v \
    "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v >"$3" 2>&1
}

# Run the reset testbench with the given plusargs and print its closing line
run_reset() {
  local vvp=$1 log=$2
  shift 2
  pin timeout 1200 vvp -n "$vvp" "$@" >"$log" 2>&1
  grep -E '^tb_gate_reset: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1
}

# Reset from unknown state
echo "gate: Icarus reset run"
start=$(date +%s)
build_reset "$netlist" "$bdir/reset.vvp" "$bdir/reset_build.log" ||
  { result gate_reset "FAIL gate_reset (build, see $bdir/reset_build.log)"; tail -5 "$bdir/reset_build.log"; finish 1; }
echo "gate: Icarus build took $(($(date +%s) - start)) s"
for mode in unknown_data known_data; do
  log=$results/gate_reset_$mode.log
  plus=()
  [ $mode = known_data ] && plus=(+known_data)
  start=$(date +%s)
  closing=$(run_reset "$bdir/reset.vvp" "$log" "${plus[@]}")
  if [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
    result gate_reset_$mode "PASS gate_reset_$mode ($closing, $(($(date +%s) - start)) s)"
  else
    result gate_reset_$mode "FAIL gate_reset_$mode (${closing:-no closing line})"
    grep -A4 'unknown control' "$log" | head -12
    status=1
  fi
done

# Without reset the same check must fail
closing=$(run_reset "$bdir/reset.vvp" "$results/gate_reset_skipped.log" +skip_reset)
if [ -n "$closing" ] && ! echo "$closing" | grep -q ' 0 failed'; then
  result gate_reset_skipped "PASS gate_reset_skipped (unknown outputs found without reset: $closing)"
else
  result gate_reset_skipped \
    "FAIL gate_reset_skipped (the check found nothing unknown without reset: ${closing:-no closing line})"
  status=1
fi

# Replace the cells of one netlist by their Liberty functions, keeping the units, unless
# the result is newer than the netlist and the script
to_logic() {
  local source=$1 out=$2
  [ -f "$out" ] && [ "$out" -nt "$source" ] && [ "$out" -nt dv/gate/cells_to_logic.tcl ] && return 0
  echo "gate: cells of $source to logic"
  local begin=$(date +%s)
  rm -f "$out"
  DZ_GATE_LIBS="$gate_libs" DZ_GATE_RAM="syn/fakeram_256x128_blackbox.v syn/fakeram7_256x34_blackbox.v" DZ_GATE_NETLIST="$source" \
    DZ_GATE_OUT="$out" pin yosys -q -l "${out%.v}.log" -c dv/gate/cells_to_logic.tcl \
    >/dev/null 2>&1 || { tail -5 "${out%.v}.log"; return 1; }
  echo "gate: conversion took $(($(date +%s) - begin)) s"
}

# Build the top-level testbench on one converted netlist, without the RTL and its checkers.
# The C++ of the converted netlist is about 220 MB. It is compiled without optimization,
# which takes half the time of -O1, and file by file (--output-groups 0). The build would
# otherwise group it into four compile units of about 55 MB, and the compiler ran out of
# memory on one of them.
build_top() {
  local source=$1 dir=$2
  grep -v -E '^(-f rtl/|-y rtl/|dv/checkers/)' dv/tb/files.f >"$bdir/files.f"
  # Start again from an empty folder for a new netlist, but let an unfinished compile of the
  # same one go on
  if [ "$source" -nt "$dir/Vtb_top.mk" ]; then
    rm -rf "$dir"
  fi
  echo "gate: Verilator build of tb_top on $source"
  local begin=$(date +%s)
  # shellcheck disable=SC2086
  OPT_CXX=-O0 BUILD_JOBS=${GATE_JOBS:-4} pin scripts/build_sim.sh all "$dir" tb_top \
    "$bdir/files.f" $gargs $gate_defines --x-assign unique --x-initial unique -Wno-PINNOTFOUND --output-groups 0 \
    "$source" syn/fakeram_256x128.v syn/fakeram7_256x34.v || return 1
  echo "gate: Verilator build took $(($(date +%s) - begin)) s"
}

# Run one top-level test on a netlist build and print its closing line; the exit code is the test's
run_top() {
  local dir=$1 log=$2 test=$3
  shift 3
  pin timeout 1800 "$dir/Vtb_top" +test="$test" +seed=1 +verilator+seed+1 "$@" \
    +verilator+rand+reset+2 >"$log" 2>&1 </dev/null
  local code=$?
  grep -E "^tb_top $test: [0-9]+ passed, [0-9]+ failed" "$log" | tail -1
  return $code
}

# Top-level tests on the netlist, each checked by the scoreboard as in the RTL runs
logic=$bdir/netlist_logic.v
to_logic "$netlist" "$logic" ||
  { result gate_basic "FAIL gate_basic (netlist conversion, see ${logic%.v}.log)"; finish 1; }
build_top "$logic" "$bdir/top" || { result gate_basic "FAIL gate_basic (build)"; finish 1; }
while read -r test plus; do
  log=$results/gate_$test.log
  start=$(date +%s)
  # shellcheck disable=SC2086
  closing=$(run_top "$bdir/top" "$log" "$test" $plus)
  rc=$?
  elapsed=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed' &&
    ! echo "$closing" | grep -q ': 0 passed'; then
    result gate_$test "PASS gate_$test ($closing, $elapsed s)"
  else
    result gate_$test "FAIL gate_$test (${closing:-no closing line}, exit $rc, $elapsed s)"
    tail -10 "$log"
    status=1
  fi
done <<<"$gate_tests"

# Deliberate test bug: plant one fault in a copy of the netlist, which must make the reset
# run and the basic test fail. The product netlist is left as it is.
echo "gate: planted netlist fault"
fault=$bdir/fault
mkdir -p "$fault"
if [ ! -f "$fault/netlist.v" ] || [ "$netlist" -nt "$fault/netlist.v" ] ||
  [ dv/gate/plant_fault.py -nt "$fault/netlist.v" ]; then
  rm -f "$fault/netlist.v"
  python3 dv/gate/plant_fault.py "$netlist" "$fault/netlist.v" ||
    { result gate_fault "FAIL gate_fault (fault not planted)"; finish 1; }
fi
caught=""
missed=""

# Run the reset check on the faulty copy
start=$(date +%s)
if build_reset "$fault/netlist.v" "$fault/reset.vvp" "$fault/reset_build.log"; then
  closing=$(run_reset "$fault/reset.vvp" "$results/gate_fault_reset.log")
  if [ -n "$closing" ] && ! echo "$closing" | grep -q ' 0 failed'; then
    caught="$caught reset ($closing, $(($(date +%s) - start)) s)"
  else
    missed="$missed reset (${closing:-no closing line})"
  fi
else
  missed="$missed reset (build, see $fault/reset_build.log)"
fi

# Run the basic test on the faulty copy. Only a closing line with failed checks counts, so
# that a crash or a run stopped at its time limit is not taken for a catch. The watchdog is
# cut to 50,000 cycles, because the netlist runs about 100 cycles a second and the default
# watchdog would outlast the time limit; basic takes under 1,000 cycles on the product netlist.
if to_logic "$fault/netlist.v" "$fault/netlist_logic.v" && build_top "$fault/netlist_logic.v" "$fault/top"; then
  start=$(date +%s)
  closing=$(run_top "$fault/top" "$results/gate_fault_basic.log" basic +watchdog=50000)
  rc=$?
  if [ $rc -ne 0 ] && [ -n "$closing" ] && ! echo "$closing" | grep -q ' 0 failed$'; then
    caught="$caught basic ($closing, exit $rc, $(($(date +%s) - start)) s)"
  else
    missed="$missed basic (${closing:-no closing line}, exit $rc)"
    tail -5 "$results/gate_fault_basic.log"
  fi
else
  missed="$missed basic (conversion or build)"
fi
if [ -z "$missed" ]; then
  result gate_fault "PASS gate_fault (fault caught by$caught)"
else
  result gate_fault "FAIL gate_fault (fault not caught by$missed; caught by${caught:- none})"
  status=1
fi
finish $status
