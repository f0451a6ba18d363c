#!/usr/bin/env bash
# Simulator test runner
# Usage: run_tests.sh LIST OUTDIR
# LIST lines: [kind] name build seed [flags]; kind is unit or top (top when left out);
# flags may hold random-init. TEST_JOBS sets how many tests run at once (default: nproc).
set -u
list=$1
out=$2
jobs=${TEST_JOBS:-$(nproc)}
cache=$out/cache
mkdir -p "$out" "$cache"
source "$(dirname "$0")/../dv/test_lib.sh"
[[ $jobs =~ ^[1-9][0-9]*$ ]] || { echo "bad job count: $jobs"; exit 2; }

# Stop the running tests when interrupted
trap 'stop_tree $$; exit 130' INT TERM

# Read the list
read_test_list "$list"

# Simulate one test and leave its report and outcome beside its log
# Every test keeps one simulation thread, so the cached image of a testbench does not depend on
# how many processors the runner sees. An image that only one test uses is not stored, because
# storing it costs time and nothing reads it again.
run_one() {
  parse_test_line "$1"
  local kind=$TEST_KIND name=$TEST_NAME build=$TEST_BUILD seed=$TEST_SEED
  local tag=$TEST_TAG
  local log="$out/$tag.log" start rc took
  local -a cmd
  if [[ $kind == unit ]]; then
    cmd=(poppy sim -f "dv/unit/$name/files.f" --top "tb_$name" --seed "$seed" +SEED="$seed")
  else
    cmd=(poppy sim -f dv/tb/tb.f --top akg_tb $(build_params "-G " "$build") --seed "$seed" +TEST="$name"
      +SEED="$seed")
    [[ $TEST_FLAGS == *random-init* ]] && cmd+=(--two-state=random:"$seed" --two-state-module akg_slc)
  fi
  cmd+=(--threads 1)
  ((${image_uses[$(image_of "$1")]} > 1)) && cmd+=(--cache "$cache")
  start=$(date +%s)
  timeout 1500 "${cmd[@]}" >"$log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  {
    echo "run $tag"
    report_outcome "$rc" "$took" "$log"
    grep -E '^(MEASURE|make test:)' "$log" | sed 's/^/  /'
  } >"$out/$tag.report"
  echo "$TEST_OUTCOME" >"$out/$tag.outcome"
}

# Name the cached image that a test runs on
image_of() {
  parse_test_line "$1"
  if [[ $TEST_KIND == unit ]]; then
    echo "unit_$TEST_NAME"
  elif [[ $TEST_FLAGS == *random-init* ]]; then
    echo "top_${TEST_BUILD}_random_$TEST_SEED"
  else
    echo "top_$TEST_BUILD"
  fi
}

# Count the tests of each image
declare -A image_uses=()
for line in "${lines[@]}"; do
  image=$(image_of "$line")
  image_uses[$image]=$(( ${image_uses[$image]:-0} + 1 ))
done

# Run the tests a few at a time, in list order
# The first test of each image runs alone among its kind, so that its testbench is built once and
# stored before any other test reads it.
run_pool lines "$jobs" run_one image_of
finish_list "${#lines[@]}"
