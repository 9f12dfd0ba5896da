#!/usr/bin/env bash
# Gate-level runs of the synthesized reduced build
# usage: dv/gate/run_gate.sh [NETLIST]
#
# GATE_JOBS sets the C++ jobs of the netlist testbench build (default 4), and GATE_CPUS the
# cores that every step runs on (default 2-7).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
netlist=${1:-build/syn/pnr/results/asap7/pnr/base/1_2_yosys.v}
flow=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
cells=$flow/verilog/stdcell
libs=$flow/lib/NLDM
bdir=build/gate
cpus=${GATE_CPUS:-2-7}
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
  taskset -c "$cpus" yosys -q -l "$log" -c dv/gate/check_cells.tcl >/dev/null 2>&1; then
  result gate_cells "PASS gate_cells ($(grep -E '^check_cells: [0-9]+ cell types' "$log" | tail -1 | cut -d' ' -f2-))"
else
  result gate_cells "FAIL gate_cells (see $log)"
  grep -E 'check_cells|ERROR' "$log" | tail -3
  status=1
fi

# SRAM macro model against the macro's Liberty behavior
echo "gate: SRAM macro model"
log=$results/gate_ram.log
if taskset -c "$cpus" iverilog -g2012 -o "$bdir/ram.vvp" -s tb_gate_ram dv/gate/tb_gate_ram.v \
  syn/fakeram_256x128.v >"$log" 2>&1; then
  taskset -c "$cpus" timeout 600 vvp -n "$bdir/ram.vvp" >>"$log" 2>&1
fi
closing=$(grep -E '^tb_gate_ram: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
  result gate_ram "PASS gate_ram ($closing)"
else
  result gate_ram "FAIL gate_ram (${closing:-no closing line, see $log})"
  status=1
fi

# Reset from unknown state in Icarus, with the cell models as the platform ships them
echo "gate: Icarus reset run"
start=$(date +%s)
taskset -c "$cpus" iverilog -g2012 -o "$bdir/reset.vvp" -Irtl/include -s tb_gate_reset \
  dv/gate/tb_gate_reset.v "$netlist" syn/fakeram_256x128.v \
  "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v >"$bdir/reset_build.log" 2>&1 ||
  { result gate_reset "FAIL gate_reset (build, see $bdir/reset_build.log)"; tail -5 "$bdir/reset_build.log"; finish 1; }
echo "gate: Icarus build took $(($(date +%s) - start)) s"
for mode in unknown_data known_data; do
  log=$results/gate_reset_$mode.log
  plus=""
  [ $mode = known_data ] && plus=+known_data
  start=$(date +%s)
  taskset -c "$cpus" timeout 1200 vvp -n "$bdir/reset.vvp" $plus >"$log" 2>&1
  closing=$(grep -E '^tb_gate_reset: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
    result gate_reset_$mode "PASS gate_reset_$mode ($closing, $(($(date +%s) - start)) s)"
  else
    result gate_reset_$mode "FAIL gate_reset_$mode (${closing:-no closing line})"
    grep -A4 'unknown control' "$log" | head -12
    status=1
  fi
done

# Without reset the same check must fail
log=$results/gate_reset_skipped.log
taskset -c "$cpus" timeout 1200 vvp -n "$bdir/reset.vvp" +skip_reset >"$log" 2>&1
closing=$(grep -E '^tb_gate_reset: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ -n "$closing" ] && ! echo "$closing" | grep -q ' 0 failed'; then
  result gate_reset_skipped "PASS gate_reset_skipped (unknown outputs found without reset: $closing)"
else
  result gate_reset_skipped \
    "FAIL gate_reset_skipped (the check found nothing unknown without reset: ${closing:-no closing line})"
  status=1
fi

# Netlist for Verilator: the cells replaced by their Liberty functions, the units kept
logic=$bdir/netlist_logic.v
if [ ! -f "$logic" ] || [ "$netlist" -nt "$logic" ] || [ dv/gate/cells_to_logic.tcl -nt "$logic" ]; then
  echo "gate: cells of $netlist to logic"
  start=$(date +%s)
  rm -f "$logic"
  DZ_GATE_LIBS="$gate_libs" DZ_GATE_RAM=syn/fakeram_256x128_blackbox.v DZ_GATE_NETLIST="$netlist" \
    DZ_GATE_OUT="$logic" taskset -c "$cpus" yosys -q -l "$bdir/logic.log" -c dv/gate/cells_to_logic.tcl \
    >/dev/null 2>&1 ||
    { result gate_basic "FAIL gate_basic (netlist conversion, see $bdir/logic.log)"; tail -5 "$bdir/logic.log"; finish 1; }
  echo "gate: conversion took $(($(date +%s) - start)) s"
fi

# Top-level testbench on the netlist: the testbench files without the RTL and its checkers.
# The C++ of the converted netlist is about 220 MB. It is compiled without optimization,
# which takes half the time of -O1, and file by file (--output-groups 0). The build would
# otherwise group it into four compile units of about 55 MB, and the compiler ran out of
# memory on one of them.
grep -v -E '^(-f rtl/|-y rtl/|dv/checkers/)' dv/tb/files.f >"$bdir/files.f"
if [ "$logic" -nt "$bdir/top/Vtb_top" ]; then
  rm -rf "$bdir/top"
fi
echo "gate: Verilator build of tb_top on the netlist"
start=$(date +%s)
# shellcheck disable=SC2086
OPT_CXX=-O0 BUILD_JOBS=${GATE_JOBS:-4} taskset -c "$cpus" scripts/build_sim.sh all "$bdir/top" tb_top \
  "$bdir/files.f" $gargs --x-assign unique --x-initial unique -Wno-PINNOTFOUND --output-groups 0 \
  "$logic" syn/fakeram_256x128.v ||
  { result gate_basic "FAIL gate_basic (build)"; finish 1; }
echo "gate: Verilator build took $(($(date +%s) - start)) s"

# Run the top-level tests on the netlist, each checked by the scoreboard as in the RTL runs
while read -r name pargs; do
  log=$results/gate_$name.log
  start=$(date +%s)
  # shellcheck disable=SC2086
  taskset -c "$cpus" timeout 1800 "$bdir/top/Vtb_top" $pargs +verilator+rand+reset+2 >"$log" 2>&1 </dev/null
  rc=$?
  elapsed=$(($(date +%s) - start))
  test=$(echo "$pargs" | sed -n 's/.*+test=\([a-z_0-9]*\).*/\1/p')
  closing=$(grep -E "^tb_top $test: [0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
  if [ $rc -eq 0 ] && [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed' &&
    ! echo "$closing" | grep -q ': 0 passed'; then
    result gate_$name "PASS gate_$name ($closing, $elapsed s)"
  else
    result gate_$name "FAIL gate_$name (${closing:-no closing line}, exit $rc, $elapsed s)"
    tail -10 "$log"
    status=1
  fi
done <<'TESTS'
basic +test=basic +seed=1 +verilator+seed+1
two_stage +test=two_stage +seed=1 +verilator+seed+1
faults +test=faults +seed=1 +verilator+seed+1
ad +test=ad +seed=1 +verilator+seed+1
fences +test=fences +seed=1 +verilator+seed+1
fence_race +test=fence_race +seed=1 +verilator+seed+1
apb +test=apb +seed=1 +verilator+seed+1
reset +test=reset +seed=1 +verilator+seed+1
random +test=random +seed=1 +verilator+seed+1 +sb_window=fence
TESTS
finish $status
