#!/usr/bin/env bash
# Gate-level runs of the synthesized reduced build
# usage: dv/gate/run_gate.sh [NETLIST]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
netlist=${1:-build/syn/pnr/results/asap7/pnr/base/1_2_yosys.v}
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
bdir=build/gate
results=${RESULTS_DIR:-build/results}
mkdir -p "$bdir" "$results"
status=0

if [ ! -f "$netlist" ]; then
  echo "FAIL gate: no netlist at $netlist (run make -C syn synth-pnr)"
  exit 1
fi
echo "gate: netlist $netlist"

# Parameters of the reduced build, shared by the netlist and the testbench
gargs=$(grep '^-G' rtl/builds/pnr.f | tr '\n' ' ')

# Reset from unknown state in Icarus, with the cell models as the platform ships them
echo "gate: Icarus reset run"
iverilog -g2012 -o "$bdir/reset.vvp" -Irtl/include -s tb_gate_reset \
  dv/gate/tb_gate_reset.v "$netlist" syn/fakeram_256x128.v \
  "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v >"$bdir/reset_build.log" 2>&1 ||
  { echo "FAIL gate_reset (build, see $bdir/reset_build.log)"; tail -5 "$bdir/reset_build.log"; exit 1; }
for mode in unknown_data known_data; do
  log=$results/gate_reset_$mode.log
  plus=""
  [ $mode = known_data ] && plus=+known_data
  timeout 1200 vvp -n "$bdir/reset.vvp" $plus >"$log" 2>&1
  closing=$(grep -E '^tb_gate_reset: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
    echo "PASS gate_reset_$mode ($closing)" | tee "$results/gate_reset_$mode.res"
  else
    echo "FAIL gate_reset_$mode (${closing:-no closing line})" | tee "$results/gate_reset_$mode.res"
    grep -A4 'unknown control' "$log" | head -12
    status=1
  fi
done

# Without reset the same check must fail
log=$results/gate_reset_skipped.log
timeout 1200 vvp -n "$bdir/reset.vvp" +skip_reset >"$log" 2>&1
closing=$(grep -E '^tb_gate_reset: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ -n "$closing" ] && ! echo "$closing" | grep -q ' 0 failed'; then
  echo "PASS gate_reset_skipped (unknown outputs found without reset: $closing)" |
    tee "$results/gate_reset_skipped.res"
else
  echo "FAIL gate_reset_skipped (the check found nothing unknown without reset: ${closing:-no closing line})" |
    tee "$results/gate_reset_skipped.res"
  status=1
fi

# Netlist for Verilator: the cells replaced by their Liberty functions, the units kept
logic=$bdir/netlist_logic.v
if [ ! -f "$logic" ] || [ "$netlist" -nt "$logic" ]; then
  echo "gate: cells of $netlist to logic"
  libs=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
  DZ_GATE_LIBS="$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
    $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" \
    DZ_GATE_RAM=syn/fakeram_256x128_blackbox.v DZ_GATE_NETLIST="$netlist" DZ_GATE_OUT="$logic" \
    nice -n 10 yosys -q -l "$bdir/logic.log" -c dv/gate/cells_to_logic.tcl >/dev/null 2>&1 ||
    { echo "FAIL gate_basic (netlist conversion, see $bdir/logic.log)"; tail -5 "$bdir/logic.log"; exit 1; }
fi

# Top-level test against the netlist: the testbench files without the RTL and its checkers
grep -v -E '^(-f rtl/|-y rtl/|dv/checkers/)' dv/tb/files.f >"$bdir/files.f"
if [ ! -x "$bdir/top/Vtb_top" ] || [ "$logic" -nt "$bdir/top/Vtb_top" ]; then
  echo "gate: Verilator build of tb_top on the netlist"
  # shellcheck disable=SC2086
  nice -n 10 verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -j 2 -O1 \
    --output-split 20000 --output-split-cfuncs 20000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --x-assign unique --x-initial unique -Irtl/include -Idv/model -Idv/bfm -Idv/tb \
    --top-module tb_top -Mdir "$bdir/top" $gargs -f "$bdir/files.f" \
    "$logic" syn/fakeram_256x128.v >"$bdir/top_build.log" 2>&1 ||
    { echo "FAIL gate_basic (build, see $bdir/top_build.log)"; tail -5 "$bdir/top_build.log"; exit 1; }
fi
log=$results/gate_basic.log
timeout 1800 "$bdir/top/Vtb_top" +test=basic +seed=1 +verilator+seed+1 +verilator+rand+reset+2 >"$log" 2>&1
rc=$?
closing=$(grep -E '^tb_top basic: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ $rc -eq 0 ] && [ -n "$closing" ] && echo "$closing" | grep -q ' 0 failed'; then
  echo "PASS gate_basic ($closing)" | tee "$results/gate_basic.res"
else
  echo "FAIL gate_basic (${closing:-no closing line, exit $rc})" | tee "$results/gate_basic.res"
  tail -10 "$log"
  status=1
fi
exit $status
