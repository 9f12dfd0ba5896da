#!/usr/bin/env bash
# Cross-check the reference model against Spike on single-stage and two-stage page-table images
# usage: dv/isa/run.sh [--update]   (--update rewrites the committed cases from the generator)
set -u
update=${1:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
out=build/isa
cases=dv/tests/cases
mkdir -p "$out"
start=$(date +%s)

# Find the tools
spike=$(python3 -c "import riscv, os; print(os.path.join(os.path.dirname(riscv.__file__), 'data', 'bin', 'spike'))" 2>/dev/null)
for tool in riscv64-unknown-elf-gcc dtc verilator; do
  command -v "$tool" >/dev/null || { echo "isa: $tool not found (apt packages gcc-riscv64-unknown-elf, device-tree-compiler)"; echo "isa: 0 passed, 1 failed"; exit 1; }
done
[ -n "$spike" ] && [ -x "$spike" ] || { echo "isa: Spike not found (PyPI package spike)"; echo "isa: 0 passed, 1 failed"; exit 1; }

# Generate the images and the model's answers. The generator is compiled at -O0 in two compile units,
# because it runs for a fraction of a second.
echo "isa: generating cases with the reference model"
verilator --binary --build-jobs 2 -Wno-fatal -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" -Irtl/include \
  dv/model/dz_tb_mem_pkg.sv dv/model/dz_ref_pkg.sv dv/isa/gen_isa_cases.sv --top-module gen_isa_cases \
  -Mdir "$out/gen" >"$out/gen.log" 2>&1 ||
  { tail -20 "$out/gen.log"; echo "isa: 0 passed, 1 failed"; exit 1; }
"$out/gen/Vgen_isa_cases" +image="$out/isa_cases.h" +expect="$out/isa_expected.txt" | grep '^gen_isa_cases'
stale=0
for f in isa_cases.h isa_expected.txt; do
  if [ "$update" = "--update" ]; then
    cp "$out/$f" "$cases/$f"
  elif ! cmp -s "$out/$f" "$cases/$f"; then
    echo "isa: $cases/$f differs from the generator's output (dv/isa/run.sh --update)"
    stale=1
  fi
done

# Build and run the program
echo "isa: building the program"
riscv64-unknown-elf-gcc -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -nostdlib -ffreestanding \
  -fno-builtin -Wl,--no-warn-rwx-segments -I"$out" -T dv/isa/link.ld dv/isa/crt.S dv/isa/main.c \
  -o "$out/isa.elf" || { echo "isa: 0 passed, 1 failed"; exit 1; }
echo "isa: running Spike"
timeout 120 "$spike" --isa=rv64gch_svadu_svnapot_svpbmt "$out/isa.elf" >"$out/spike.out" 2>&1
rc=$?
[ $rc -eq 0 ] || echo "isa: Spike exited with $rc"

# Compare every case: trap cause, data reached, trap value, and for a guest page fault its
# guest-physical address and whether the access was implicit
awk -v stale=$stale -v rc=$rc '
  FNR == NR {
    if ($1 == "T") { cause[$2] = $3; data[$2] = $4; tval[$2] = $5; gpa[$2] = $6; implicit[$2] = $7 }
    next
  }
  /^#/ { next }
  {
    index_ = $1; name = $7; for (i = 8; i <= NF; i++) name = name " " $i
    if (!(index_ in cause)) { print "isa: FAIL " index_ " " name ": no result"; failed++; next }
    want_tval = ($2 == 0) ? "0000000000000000" : $4
    guest = ($2 == 20 || $2 == 21 || $2 == 23)
    want_gpa = guest ? $5 : "0000000000000000"
    want_implicit = guest ? $6 : 0
    if (cause[index_] == $2 && data[index_] == $3 && tval[index_] == want_tval &&
        gpa[index_] == want_gpa && implicit[index_] == want_implicit) { passed++ }
    else {
      printf "isa: FAIL %s %s: model cause %s data %s tval %s gpa/4 %s implicit %s, Spike cause %s data %s tval %s gpa/4 %s implicit %s\n", \
        index_, name, $2, $3, want_tval, want_gpa, want_implicit, cause[index_], data[index_], \
        tval[index_], gpa[index_], implicit[index_]
      failed++
    }
  }
  END {
    if (stale) failed++
    if (rc != 0) failed++
    printf "isa: %d passed, %d failed\n", passed, failed
    exit failed != 0
  }' "$out/spike.out" "$out/isa_expected.txt"
result=$?
echo "isa: took $(($(date +%s) - start)) s"
exit $result
