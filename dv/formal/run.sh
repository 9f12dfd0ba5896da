#!/usr/bin/env bash
# Run every SymbiYosys proof and its reachability covers.
# usage: run.sh [--mutants]
#   A proof line is "PROOF SBY_FILE TASK" in dv/formal/proofs.txt. With --mutants each row of
#   dv/formal/mutants.txt is applied to a copy of rtl/ and its proof must fail.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
export TMPDIR=/tmp
out=$root/build/formal
mkdir -p "$out"
passed=0
failed=0

# Print one line for a finished sby run and count it
report() {
  local name=$1 dir=$2 want=$3 seconds=$4
  local status
  status=$(grep -oE 'DONE \([A-Z]+' "$dir/logfile.txt" 2>/dev/null | tail -1 | cut -d'(' -f2)
  [ -z "$status" ] && status=ERROR
  if [ "$status" = "$want" ]; then
    passed=$((passed + 1))
    echo "formal $name: ok ($status, ${seconds}s)"
  else
    failed=$((failed + 1))
    echo "formal $name: FAILED (${status}, wanted ${want}, ${seconds}s, see $dir)"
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
    timeout "${FORMAL_TIMEOUT:-900}" sby -f -d "$dir" "$(basename "$sby")" "$task" >/dev/null 2>&1)
  report "$name" "$dir" "$want" $(($(date +%s) - start))
}

if [ "${1:-}" = "--mutants" ]; then
  while IFS=$'\t' read -r id proof sby task file old new; do
    case "$id" in '' | '#'*) continue ;; esac
    copy=$(mktemp -d /tmp/dz_formal_mutant.XXXXXX)
    mkdir -p "$copy/dv"
    cp -r rtl "$copy/rtl"
    cp -r dv/formal dv/checkers "$copy/dv/"
    count=$(grep -cF -- "$old" "$copy/$file")
    if [ "$count" != 1 ]; then
      failed=$((failed + 1))
      echo "formal mutant $id: FAILED (old text found $count times in $file)"
    else
      OLD="$old" NEW="$new" perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy/$file"
      run_sby "mutant_${id}_$proof" "$sby" "$task" "$copy" FAIL
    fi
    rm -rf "$copy"
  done <dv/formal/mutants.txt
  echo "formal mutants: $passed passed, $failed failed"
else
  while read -r name sby task want; do
    case "$name" in '' | '#'*) continue ;; esac
    run_sby "$name" "$sby" "$task" "$root" "$want"
  done <dv/formal/proofs.txt
  echo "formal: $passed passed, $failed failed"
fi
[ "$failed" = 0 ]
