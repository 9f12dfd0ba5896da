#!/bin/bash
# Protocol model runs

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-1}
filter=${MODEL_FILTER:-}
mkdir -p "$build"
passed=0
failed=0

# Build one configuration of a model by rewriting its constants
build_model() {
  local model=$1 name=$2
  shift 2
  cp "$root/model/$model.m" "$build/$name.m"
  for setting in "$@"; do
    if ! grep -q "^  ${setting%%=*}: " "$build/$name.m"; then
      echo "model: $name has no constant ${setting%%=*}"
      return 1
    fi
    sed -i "s/^  ${setting%%=*}: .*;/  ${setting%%=*}: ${setting#*=};/" "$build/$name.m"
  done
  rumur --threads "$threads" --deadlock-detection off --pack-state off \
    -s 400000000 "$build/$name.m" -o "$build/$name.c" > /dev/null &&
    gcc -std=c11 -O2 -mcx16 "$build/$name.c" -o "$build/$name" -lpthread
}

# Run one configuration; expect is "pass" or the error text it must report
run_model() {
  local model=$1 name=$2 expect=$3
  shift 3
  if [ -n "$filter" ] && ! [[ $name =~ $filter ]]; then
    return
  fi
  echo "model: $name ($model $*)"
  if ! build_model "$model" "$name" "$@"; then
    echo "model: $name FAILED to build"
    failed=$((failed + 1))
    return
  fi
  local start=$SECONDS
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  local status=$?
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1)
  local verdict=FAILED
  if [ $status -eq 124 ]; then
    echo "model: $name ran past ${limit} s"
  elif [ "$expect" = pass ]; then
    grep -q "No error found" "$build/$name.log" && verdict=ok
  else
    grep -q "$expect" "$build/$name.log" && verdict=ok
  fi
  echo "model: $name $verdict, $states in $((SECONDS - start)) s"
  grep -o 'cover "[^"]*" not hit' "$build/$name.log" | sed "s/^/model: $name /"
  if [ $verdict = ok ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

# Message model, fixed protocol. Configurations with one page use one
# slice, since a slice without translations only delays phase 2.
run_model dz_fence_protocol edits pass NS=1 EDITS=true AD_UPDATES=false REUSE=false
run_model dz_fence_protocol ad_updates pass NS=1 EDITS=false AD_UPDATES=true REUSE=false NM=1
run_model dz_fence_protocol ad_retry pass NS=1 EDITS=true AD_UPDATES=true REUSE=false BUDGET=1
run_model dz_fence_protocol asid_reuse pass NS=1 EDITS=false AD_UPDATES=false REUSE=true
run_model dz_fence_protocol starvation pass NS=1 EDITS=false AD_UPDATES=false REUSE=false \
  FENCE_ALL=false STARVATION=true LIMIT=1 BUDGET=4

# Message model, fence precision rules
run_model dz_fence_protocol leaf_marking pass NS=1 EDITS=true AD_UPDATES=false TWO_LEVEL=true
run_model dz_fence_protocol split pass NS=1 EDITS=true TOP_EDITS=true AD_UPDATES=false \
  TWO_LEVEL=true BUDGET=1
run_model dz_fence_protocol two_pages pass NP=2 EDITS=true EDIT_ONE_PAGE=true AD_UPDATES=false \
  TWO_LEVEL=true BUDGET=1
run_model dz_fence_protocol superpage pass NP=2 INIT_SUPER=true EDITS=true AD_UPDATES=false \
  TWO_LEVEL=true FENCE_ALL=false BUDGET=1
run_model dz_fence_protocol ad_superpage pass NP=2 INIT_SUPER=true EDITS=false AD_UPDATES=true \
  TWO_LEVEL=true FENCE_ALL=false BUDGET=1
run_model dz_fence_protocol held_precise pass NS=1 EDITS=false AD_UPDATES=false REUSE=true \
  TWO_LEVEL=true FENCE_OTHER=true HISTORY=1
run_model dz_fence_protocol gstage_super pass NS=1 GSTAGE=true G_SUPER=true G_EDITS=true \
  EDITS=true AD_UPDATES=false FENCE_ALL=false FENCE_GADDR=true FENCE_GALL=true BUDGET=1
run_model dz_fence_protocol gstage_small pass NS=1 GSTAGE=true G_SUPER=false G_EDITS=true \
  EDITS=true AD_UPDATES=false FENCE_ALL=false FENCE_GADDR=true FENCE_GALL=true BUDGET=1
run_model dz_fence_protocol gstage_return pass NS=1 GSTAGE=true G_SUPER=true G_EDITS=true \
  EDITS=true AD_UPDATES=false FENCE_ALL=false FENCE_GADDR=true FENCE_GALL=true BUDGET=1 \
  G_JUDGE_AT_RETURN=true
run_model dz_fence_protocol probes pass NS=1 EDITS=true AD_UPDATES=false REUSE=false BUDGET=1 \
  PROBES=true
run_model dz_fence_protocol probe_free_slot pass NS=1 EDITS=true AD_UPDATES=false REUSE=false \
  FENCE_ALL=false BUDGET=1 PROBES=true TRACK_OPENED=true
run_model dz_fence_protocol probe_reuse pass NS=1 EDITS=false AD_UPDATES=false REUSE=true \
  BUDGET=1 FENCE_ADDR=false FENCE_ALL=false PROBES=true

# Message model, probe at two pages. These run with one core, whose own
# fences stand for the other core's.
run_model dz_fence_protocol probe_two_pages pass NC=1 NP=2 EDITS=true EDIT_ONE_PAGE=true \
  AD_UPDATES=false BUDGET=2 PROBES=true
run_model dz_fence_protocol probe_superpage pass NC=1 NP=2 INIT_SUPER=true TWO_LEVEL=true \
  EDITS=true AD_UPDATES=false BUDGET=2 PROBES=true

# Message model without each fix: each run must find its counterexample
run_model dz_fence_protocol abandoned_answer "core answered with an abandoned walk" \
  EDITS=false AD_UPDATES=true REUSE=false BUDGET=1 FIX_ABANDON=false
run_model dz_fence_protocol held_request_fill "answer from another root" \
  NS=1 EDITS=false AD_UPDATES=false REUSE=true FIX_HELD_REQUESTS=false
run_model dz_fence_protocol released_context "A/D write from a walk older" \
  EDITS=false AD_UPDATES=true REUSE=false BUDGET=1 FIX_HOLD_CONTEXT=false
run_model dz_fence_protocol no_starvation_guard "slot marked more often" \
  NS=1 EDITS=false AD_UPDATES=false REUSE=false FENCE_ALL=false STARVATION=true LIMIT=1 BUDGET=4 \
  GUARD=false
run_model dz_fence_protocol no_outstanding_mark "A/D write from a walk older" \
  NS=1 EDITS=true AD_UPDATES=true FENCE_ALL=false BUDGET=1 FIX_MARK_OUTSTANDING=false
run_model dz_fence_protocol leaf_size_4k "A/D write from a walk older" \
  NP=2 INIT_SUPER=true EDITS=false AD_UPDATES=true TWO_LEVEL=true FENCE_ALL=false BUDGET=1 \
  FIX_LEAF_SIZE=false
run_model dz_fence_protocol held_only_judged "answer from another root" \
  NS=1 EDITS=false AD_UPDATES=false REUSE=true FIX_JUDGE_WALKING=false
run_model dz_fence_protocol history_forgets "answer from another root" \
  NS=1 EDITS=false AD_UPDATES=false REUSE=true FENCE_ADDR=false FENCE_OTHER=true HISTORY=1 \
  FIX_HISTORY=false
run_model dz_fence_protocol gpa_at_leaf "answer through a G-stage leaf" \
  NS=1 GSTAGE=true G_SUPER=true G_EDITS=true EDITS=false AD_UPDATES=false FENCE_ADDR=false \
  FENCE_ALL=false FENCE_GADDR=true BUDGET=1 FIX_G_START=false
run_model dz_fence_protocol gpa_size_4k "answer through a G-stage leaf" \
  NS=1 GSTAGE=true G_SUPER=true G_EDITS=true EDITS=false AD_UPDATES=false FENCE_ADDR=false \
  FENCE_ALL=false FENCE_GADDR=true BUDGET=1 FIX_G_UNKNOWN_SIZE=false
run_model dz_fence_protocol nested_tlb_4k "answer through a G-stage leaf" \
  NS=1 GSTAGE=true G_SUPER=true G_EDITS=true EDITS=false AD_UPDATES=false FENCE_ADDR=false \
  FENCE_ALL=false FENCE_GADDR=true BUDGET=1 FIX_NTLB_LEAF_SIZE=false
run_model dz_fence_protocol probe_leaves_hold "probe answer for a holding register" \
  NS=1 EDITS=false AD_UPDATES=false REUSE=false BUDGET=1 PROBES=true FIX_PROBE_HOLD=false
run_model dz_fence_protocol probe_unjudged "answer that an acknowledged fence covered" \
  NS=1 EDITS=true AD_UPDATES=false REUSE=false FENCE_ALL=false BUDGET=1 PROBES=true \
  FIX_PROBE_JUDGE=false
run_model dz_fence_protocol probe_ready_full "every accepted request waits" \
  NS=1 EDITS=false AD_UPDATES=false REUSE=false BUDGET=1 PROBES=true FIX_PROBE_OPEN=false

# Pipeline model, fixed pipeline. Two ASIDs with superpages and side steps
# run at one set with single-page fences only.
run_model dz_slice_pipe pipe_one_asid pass NASID=1
run_model dz_slice_pipe pipe_one_fence pass NF=1 SUPERPAGES=false SIDE_FENCES=false
run_model dz_slice_pipe pipe_side pass NSET=1 RANGE_FENCES=false SPACE_FENCES=false

# Pipeline model without each fix
run_model dz_slice_pipe sweep_compare_at_b "lookup younger than a fence hit" \
  NASID=1 SWEEP_COMPARE_AT_C=false
run_model dz_slice_pipe fill_without_bypass "no translation held twice" \
  NASID=1 FILL_BYPASS=false
run_model dz_slice_pipe fence_read_in_write "lookup younger than a fence hit" \
  NF=1 FENCE_READ_IN_WRITE=true
run_model dz_slice_pipe marks_after_step "lookup younger than a fence hit" \
  NASID=1 NF=1 MARKS_AFTER_STEP=true
run_model dz_slice_pipe fence_without_bypass "lookup younger than a fence hit" \
  NASID=1 NF=1 FENCE_BYPASS=false
run_model dz_slice_pipe one_write_cycle "head register waits out at most" \
  NASID=1 NF=1 WAIT_LIMIT=1
run_model dz_slice_pipe side_after_fence "lookup younger than a fence hit" \
  NASID=1 NF=1 SIDE_EPOCH_AFTER=true SIDE_ANSWER_AFTER=true
run_model dz_slice_pipe side_epoch_counts "answer epoch differs" \
  NASID=1 NF=1 SIDE_EPOCH_AFTER=true
run_model dz_slice_pipe side_with_completion "lookup younger than a fence hit" \
  NASID=1 NF=1 SIDE_WITH_COMPLETION=true

echo "model: $passed passed, $failed failed"
[ $failed -eq 0 ]
