#!/usr/bin/env bash
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD_DIR:-$(mktemp -d -t edg_model.XXXXXX)}
limit=${MODEL_TIME_LIMIT:-300}
only=${MODEL_ONLY:-.}
threads=${MODEL_THREADS:-0}
jobs=${MODEL_JOBS:-$(nproc)}
mkdir -p "$build"

for tool in rumur cc timeout nproc; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

failed=0
summary=""

# build_case MODEL NAME DEADLOCK EXPECT [CONSTANT=VALUE ...]
# expect is "pass" or an extended regular expression for the error the run
# must report. Such runs use one thread, so that the verifier finds a
# shortest trace and prints the same one every time. A failed build leaves
# its reason in NAME.build_error.
build_case() {
  local model=$1 name=$2 deadlock=$3 expect=$4
  shift 4
  local source=$build/$name.m log=$build/$name.log assignment key value
  local thread_option=(--threads "$threads")
  [ "$expect" = pass ] || thread_option=(--threads 1)
  rm -f "$build/$name.build_error" "$build/$name"

  cp "$here/$model" "$source"
  for assignment in "$@"; do
    key=${assignment%%=*}
    value=${assignment#*=}
    if ! grep -Eq "^  $key: [0-9]+;" "$source"; then
      echo "constant $key not found" > "$build/$name.build_error"
      return 1
    fi
    sed -i -E "s/^  $key: [0-9]+;/  $key: $value;/" "$source"
  done

  if ! rumur --colour off "${thread_option[@]}" --deadlock-detection "$deadlock" --output "$build/$name.c" "$source" > "$log" 2>&1 \
    || ! cc -O2 -mcx16 -std=c11 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
    echo "build error (see $log)" > "$build/$name.build_error"
    return 1
  fi
}

# run_case NAME EXPECT
run_case() {
  local name=$1 expect=$2
  local log=$build/$name.log status=0 explored

  if [ -e "$build/$name.build_error" ] || [ ! -x "$build/$name" ]; then
    summary+="  $name: FAIL, $(cat "$build/$name.build_error" 2> /dev/null || echo "no verifier built")"$'\n'
    return 1
  fi

  timeout "$limit" "$build/$name" >> "$log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    summary+="  $name: FAIL, time-out after $limit s"$'\n'
    return 1
  fi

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
    summary+="  $name: FAIL, $(grep -Eim1 'failed|deadlock|not hit|error' "$log" | sed 's/^[[:space:]]*//'), $explored"$'\n'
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
# The verifiers are built in parallel, then run one at a time, so that each
# run has the machine to itself.
run_model() {
  local model=$1 cases=$2 bad=0 start=$SECONDS name deadlock expect constants index
  local names=() expects=()
  summary=""
  while IFS=';' read -r name deadlock expect constants; do
    [ -z "$name" ] && continue
    [[ $name =~ $only ]] || continue
    names+=("$name")
    expects+=("$expect")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n || true
    done
    # shellcheck disable=SC2086
    build_case "$model" "$name" "$deadlock" "$expect" $constants &
  done <<< "$cases"
  wait || true

  if [ "${#names[@]}" -eq 0 ]; then
    summary+="  no case of $model matches MODEL_ONLY"$'\n'
    bad=1
  fi
  for index in "${!names[@]}"; do
    run_case "${names[$index]}" "${expects[$index]}" || bad=1
  done

  if [ "$bad" -eq 0 ]; then
    echo "$model: PASS ($((SECONDS - start)) s, logs in $build)"
  else
    echo "$model: FAIL ($((SECONDS - start)) s, logs in $build)"
    failed=1
  fi
  printf '%s' "$summary"
}

# every model runs the cases of the file beside it with the same name and
# the suffix .cases; a model without that file fails
for model_file in "$here"/*.m; do
  model=$(basename "$model_file")
  cases_file=$here/${model%.m}.cases
  if [ ! -f "$cases_file" ]; then
    echo "$model: FAIL, no case file ${model%.m}.cases"
    failed=1
    continue
  fi
  run_model "$model" "$(grep -v '^#' "$cases_file")"
done
exit "$failed"
