#!/usr/bin/env bash
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD_DIR:-$(mktemp -d -t edg_model.XXXXXX)}
limit=${MODEL_TIME_LIMIT:-300}
only=${MODEL_ONLY:-.}
mkdir -p "$build"

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

failed=0
summary=""

# run_case MODEL NAME DEADLOCK EXPECT [CONSTANT=VALUE ...]
# expect is "pass" or an extended regular expression for the error the run
# must report. Such runs use one thread, so that the verifier finds a
# shortest trace and prints the same one every time.
run_case() {
  local model=$1 name=$2 deadlock=$3 expect=$4
  shift 4
  local source=$build/$name.m log=$build/$name.log status=0 assignment key value
  local threads=()
  [ "$expect" = pass ] || threads=(--threads 1)

  cp "$here/$model" "$source"
  for assignment in "$@"; do
    key=${assignment%%=*}
    value=${assignment#*=}
    if ! grep -Eq "^  $key: [0-9]+;" "$source"; then
      summary+="  $name: FAIL, constant $key not found"$'\n'
      return 1
    fi
    sed -i -E "s/^  $key: [0-9]+;/  $key: $value;/" "$source"
  done

  if ! rumur --colour off "${threads[@]}" --deadlock-detection "$deadlock" --output "$build/$name.c" "$source" > "$log" 2>&1 \
    || ! cc -O2 -mcx16 -std=c11 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
    summary+="  $name: FAIL, build error (see $log)"$'\n'
    return 1
  fi

  timeout "$limit" "$build/$name" >> "$log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    summary+="  $name: FAIL, time-out after $limit s"$'\n'
    return 1
  fi

  local explored
  explored=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$log" | tail -n 1 || true)
  if [ -z "$explored" ]; then
    summary+="  $name: FAIL, no result line in $log"$'\n'
    return 1
  fi

  if [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      summary+="  $name: pass, $explored"$'\n'
      return 0
    fi
    summary+="  $name: FAIL, $(grep -Eim1 'failed|deadlock|error' "$log" | sed 's/^[[:space:]]*//'), $explored"$'\n'
    return 1
  fi

  if [ "$status" -ne 0 ] && grep -Eq -- "$expect" "$log"; then
    summary+="  $name: counterexample found as expected ($expect), $explored"$'\n'
    return 0
  fi
  summary+="  $name: FAIL, expected \"$expect\" not reported, $explored"$'\n'
  return 1
}

# run_model MODEL CASES: every case of one model, one result line
run_model() {
  local model=$1 cases=$2 bad=0 count=0 start=$SECONDS name deadlock expect constants
  summary=""
  while IFS=';' read -r name deadlock expect constants; do
    [ -z "$name" ] && continue
    [[ $name =~ $only ]] || continue
    count=$((count + 1))
    # shellcheck disable=SC2086
    run_case "$model" "$name" "$deadlock" "$expect" $constants || bad=1
  done <<< "$cases"
  if [ "$count" -eq 0 ]; then
    summary+="  no case of $model matches MODEL_ONLY"$'\n'
    bad=1
  fi
  if [ "$bad" -eq 0 ]; then
    echo "$model: PASS ($((SECONDS - start)) s, logs in $build)"
  else
    echo "$model: FAIL ($((SECONDS - start)) s, logs in $build)"
    failed=1
  fi
  printf '%s' "$summary"
}

# name; deadlock detection; pass or expected error; constants
hazard_cases="
hazard_live_4x2;stuttering;pass;
hazard_strict_4x2;stuttering;pass;STRICT_ORDER=1
hazard_live_6x3;stuttering;pass;ENTRIES=6 LINES=3
hazard_strict_6x3;stuttering;pass;ENTRIES=6 LINES=3 STRICT_ORDER=1
hazard_no_h1_mask;stuttering;pass;H1_MASK_COMPLETING=0
hazard_no_h2_priority;stuttering;entry linked twice;H2_PRIORITY=0
hazard_no_requalify;stuttering;waiting entry has exactly one predecessor;H2_REQUALIFY=0
hazard_no_dr2_fix;stuttering;waiting entry has exactly one predecessor;H1_MASK_COMPLETING=0 H2_REQUALIFY=0
hazard_no_dr2_fix_h1_cycle;stuttering;waiting entry has exactly one predecessor;H1_MASK_COMPLETING=0 H2_REQUALIFY=0 H2_CYCLE_COMPLETION=0
hazard_mask_only_h1_cycle;stuttering;pass;H2_REQUALIFY=0 H2_CYCLE_COMPLETION=0
"

messages_cases="
messages_replay;stuck;pass;
messages_replay_3_lines;stuck;pass;LINES=3
messages_replay_shared_entry;stuck;pass;TRACKERS=3
messages_release;stuck;pass;EXTENT_RELEASE=1
messages_shared_slots;stuck;deadlock;SPLIT_SHARES=0
messages_ingress_uncounted;stuck;(read share|write data slots|header queue) overflow;COUNT_INGRESS=0
messages_epoch_at_check;stuck;access under a released extent;EXTENT_RELEASE=1 EPOCH_AT_LOOKUP=0
"

run_model edg_hazard.m "$hazard_cases"
run_model edg_messages.m "$messages_cases"
exit "$failed"
