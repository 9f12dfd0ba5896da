#!/usr/bin/env bash
# Run every SymbiYosys proof and its reachability covers.
# usage: run.sh [--deep] [--mutants]
#   A proof line is "PROOF SBY_FILE TASK STATUS GROUP" in dv/formal/proofs.txt. Without --deep the
#   proofs of group ci run, with it those of group deep. With --mutants each row of
#   dv/formal/mutants.txt whose proof is in that group is applied to a copy of the tree and its proof
#   must fail. FORMAL_JOBS runs that many proofs at once (default 2). FORMAL_TIMEOUT limits each run
#   (default 900 s, or 3600 s with --deep).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
export TMPDIR=/tmp
out=$root/build/formal
jobs=${FORMAL_JOBS:-2}
mkdir -p "$out"
results=$(mktemp "$out/results.XXXXXX")

# Print one line for a finished sby run and record its verdict
report() {
  local name=$1 dir=$2 want=$3 seconds=$4
  local status
  status=$(grep -oE 'DONE \([A-Z]+' "$dir/logfile.txt" 2>/dev/null | tail -1 | cut -d'(' -f2)
  [ -z "$status" ] && status=ERROR
  if [ "$status" = "$want" ]; then
    echo "formal $name: ok ($status, ${seconds}s)" | tee -a "$results"
  else
    echo "formal $name: FAILED (${status}, wanted ${want}, ${seconds}s, see $dir)" | tee -a "$results"
  fi
}

# Run one task of one sby file in a given source root
run_sby() {
  local name=$1 sby=$2 task=$3 src=$4 want=$5
  local dir=$out/$name
  local start
  start=$(date +%s)
  rm -rf "$dir"
  (cd "$src/$(dirname "$sby")" &&
    timeout "$limit" sby -f -d "$dir" "$(basename "$sby")" "$task" >/dev/null 2>&1)
  report "$name" "$dir" "$want" $(($(date +%s) - start))
}

# Apply one deliberate bug to a copy of the tree and run its proof, which must fail
run_mutant() {
  local id=$1 proof=$2 sby=$3 task=$4 file=$5 old=$6 new=$7
  local copy count
  copy=$(mktemp -d /tmp/dz_formal_mutant.XXXXXX)
  mkdir -p "$copy/dv"
  cp -r rtl "$copy/rtl"
  cp -r dv/formal dv/checkers "$copy/dv/"
  count=$(grep -cF -- "$old" "$copy/$file")
  if [ "$count" != 1 ]; then
    echo "formal mutant $id: FAILED (old text found $count times in $file)" | tee -a "$results"
  else
    OLD="$old" NEW="$new" perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy/$file"
    run_sby "mutant_${id}_$proof" "$sby" "$task" "$copy" FAIL
  fi
  rm -rf "$copy"
}

# Keep at most the given number of runs going
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

group=ci
label="formal"
limit=${FORMAL_TIMEOUT:-900}
if [ "${1:-}" = "--deep" ]; then
  group=deep
  label="formal deep"
  limit=${FORMAL_TIMEOUT:-3600}
  shift
fi

# Name the proofs of the chosen group
group_proofs=" "
while read -r name sby task want proof_group; do
  case "$name" in '' | '#'*) continue ;; esac
  [ "${proof_group:-ci}" = "$group" ] && group_proofs="$group_proofs$name "
done <dv/formal/proofs.txt

if [ "${1:-}" = "--mutants" ]; then
  label="$label mutants"
  while IFS=$'\t' read -r id proof sby task file old new; do
    case "$id" in '' | '#'*) continue ;; esac
    case "$group_proofs" in *" $proof "*) ;; *) continue ;; esac
    throttle
    run_mutant "$id" "$proof" "$sby" "$task" "$file" "$old" "$new" &
  done <dv/formal/mutants.txt
else
  while read -r name sby task want proof_group; do
    case "$name" in '' | '#'*) continue ;; esac
    [ "${proof_group:-ci}" = "$group" ] || continue
    throttle
    run_sby "$name" "$sby" "$task" "$root" "$want" &
  done <dv/formal/proofs.txt
fi
wait
passed=$(grep -c ': ok (' "$results")
failed=$(grep -c ': FAILED (' "$results")
rm -f "$results"
echo "$label: $passed passed, $failed failed"
[ "$failed" = 0 ] && [ "$passed" -gt 0 ]
