#!/bin/sh
# Protocol model runs

build=${1:-build/model}
threads=${MODEL_THREADS:-2}
only=${MODEL_RUNS:-}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"

# Each run: name, model, deadlock check, expected result, constant overrides.
# The runs after l2_window drop a rule of the specification and must find its counterexample.
runs="
msg_core isl_msg stuck pass STASH=false WINDOWS=false FILL_ERRORS=false BUDGET=5
msg_stash isl_msg stuck pass WINDOWS=false COMMITS=false FILL_ERRORS=false BUDGET=5
msg_stash_errors isl_msg stuck pass WINDOWS=false BUDGET=3
msg_stash_window isl_msg stuck pass COMMITS=false FILL_ERRORS=false PARTIAL_STASH=false BUDGET=4 CONFIG_BUDGET=2
msg_window isl_msg stuck pass STASH=false FILL_ERRORS=false COMMITS=false BUDGET=4 CONFIG_BUDGET=3
pipe_base isl_pipe stuttering pass STASH=false
pipe_stash isl_pipe stuttering pass PARTIAL_STASH=false
pipe_stash_partial isl_pipe stuttering pass BUDGET=3
pipe_unique isl_pipe stuttering pass READ_UNIQUE=true STASH=false
pipe_pf isl_pipe stuttering pass PREFETCH=true PARTIAL_STASH=false
pipe_pf_unique isl_pipe stuttering pass PREFETCH=true READ_UNIQUE=true PARTIAL_STASH=false BUDGET=3
pipe_pf_partial isl_pipe stuttering pass PREFETCH=true BUDGET=3
range_base isl_range stuck pass
l2_base isl_msg stuck pass L2_STASH=true WAYS=1 WINDOWS=false COMMITS=false FILL_ERRORS=false BUDGET=3
l2_two_offers isl_msg stuck pass L2_STASH=true WAYS=1 WINDOWS=false COMMITS=false FILL_ERRORS=false PARTIAL_STASH=false OFFERS=2 BUDGET=3
l2_window isl_msg stuck pass L2_STASH=true WAYS=1 COMMITS=false FILL_ERRORS=false PARTIAL_STASH=false STASH_WINDOW_LINE_ONLY=true BUDGET=3 CONFIG_BUDGET=2
msg_no_drain isl_msg stuck tracked_copy_left_by_recall STASH=false FILL_ERRORS=false COMMITS=false BUDGET=4 DRAIN_WAIT=false
msg_stash_early_ack isl_msg stuck core_holds_data_older_than_an_acknowledged_stash WINDOWS=false COMMITS=false FILL_ERRORS=false BUDGET=3 STASH_ACK_AT_LAST_ANSWER=false
msg_partial_one_pass isl_msg stuck partial_stash_merged_over_stale_data WINDOWS=false COMMITS=false FILL_ERRORS=false BUDGET=3 PARTIAL_RECALL_FIRST=false
pipe_no_wake isl_pipe stuttering deadlock STASH=false WAKE_IN_FLIGHT=false
pipe_no_direct_wake isl_pipe stuttering deadlock PARTIAL_STASH=false BUDGET=3 DIRECT_WAKE_PARKED=false DIRECT_WAKE_IN_FLIGHT=false
pipe_no_direct_flight_wake isl_pipe stuttering deadlock PARTIAL_STASH=false BUDGET=3 DIRECT_WAKE_IN_FLIGHT=false
pipe_pf_no_holder isl_pipe stuttering inclusion_of_tracked_copies PREFETCH=true PARTIAL_STASH=false BUDGET=3 PF_INSTALL_TARGETS=false
pipe_pf_merge_late isl_pipe stuttering merge_landed_after_the_first_beat_was_steered PREFETCH=true PARTIAL_STASH=false BUDGET=3 PF_MERGE_TO_FIRST_BEAT=false
pipe_pf_install_kept isl_pipe stuttering fill_data_older_than_a_stash PREFETCH=true PARTIAL_STASH=false BUDGET=3 PF_CANCEL_FILL=false
range_no_barrier isl_range stuck dataless_grant_to_a_core_without_a_copy BARRIER=false BUDGET=3
range_no_settle isl_range stuck no_tracked_copy_after_the_range_recall SETTLE=false BUDGET=3
l2_no_accept_rule isl_msg stuck accepted_offer_stands_for_a_ReadShared L2_STASH=true WAYS=1 WINDOWS=false COMMITS=false FILL_ERRORS=false PARTIAL_STASH=false BUDGET=3 ACCEPT_RULE=false
"

results="$build/results.txt"
: > "$results"

echo "$runs" | while read -r name model mode expect overrides; do
  [ -z "$name" ] && continue
  if [ -n "$only" ] && ! echo " $only " | grep -q " $name "; then
    continue
  fi

  # Apply the run's constants to a copy of the model
  cp "$here/$model.m" "$build/$name.m"
  for setting in $overrides; do
    key=${setting%=*}
    value=${setting#*=}
    sed -i "s/^  $key: .*;/  $key: $value;/" "$build/$name.m"
  done

  # Generate and compile the checker
  echo "model $name: generating and compiling"
  if ! rumur --threads "$threads" --deadlock-detection "$mode" --pack-state off --scalarset-schedules off \
      -s 1073741824 "$build/$name.m" -o "$build/$name.c" ||
    ! cc -O2 -mcx16 "$build/$name.c" -o "$build/$name" -lpthread; then
    echo "model $name: FAIL (does not build)"
    echo fail >> "$results"
    continue
  fi

  # Check it within five minutes
  echo "model $name: checking"
  start=$(date +%s)
  timeout 300 "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$build/$name.log" | tail -1)
  error=$(grep -m1 -A2 'error trace for' "$build/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ -z "$error" ]; then
    error=$(grep -m1 'not hit' "$build/$name.log" | sed 's/^[[:space:]]*//')
  fi
  wanted=$(echo "$expect" | tr '_' ' ')

  if [ $status -eq 124 ]; then
    echo "model $name: FAIL (over 300 s)"
    echo fail >> "$results"
  elif [ "$expect" = pass ] && [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "model $name: PASS ($states, $seconds s)"
    grep "^[[:space:]]*cover " "$build/$name.log" | sed "s/^[[:space:]]*/  /"
    echo pass >> "$results"
  elif [ "$expect" != pass ] && echo "$error" | grep -q "$wanted"; then
    echo "model $name: PASS (found the expected counterexample: $error)"
    echo pass >> "$results"
  else
    echo "model $name: FAIL ($error), see $build/$name.log"
    echo fail >> "$results"
  fi
done

passed=$(grep -c pass "$results")
failed=$(grep -c fail "$results")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
