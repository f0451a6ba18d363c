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
lines=()
while IFS= read -r line; do
  parse_test_line "$line"
  case $? in
    1) continue ;;
    2) echo "unparsed test line: $line"; exit 2 ;;
  esac
  lines+=("$line")
done <"$list"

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
# stored before any other test reads it. Should it fail, the next one of the image takes its place.
declare -A image_state=()
declare -A running_tag=()
declare -A running_image=()
waiting=("${!lines[@]}")
while ((${#waiting[@]} > 0 || ${#running_tag[@]} > 0)); do
  if ((${#running_tag[@]} < jobs)); then
    picked=-1
    for position in "${!waiting[@]}"; do
      index=${waiting[$position]}
      image=$(image_of "${lines[$index]}")
      state=${image_state[$image]:-}
      if [[ $state == ready || -z $state ]]; then
        picked=$position
        break
      fi
    done
    if ((picked >= 0)); then
      index=${waiting[$picked]}
      unset "waiting[$picked]"
      waiting=("${waiting[@]}")
      image=$(image_of "${lines[$index]}")
      [[ -z ${image_state[$image]:-} ]] && image_state[$image]=building
      parse_test_line "${lines[$index]}"
      rm -f "$out/$TEST_TAG".{report,outcome}
      run_one "${lines[$index]}" &
      running_tag[$!]=$TEST_TAG
      running_image[$!]=$image
      continue
    fi
  fi

  # Wait for a test to finish and report it
  finished=
  if ! wait -n -p finished && [[ -z $finished ]]; then
    echo "runner: lost track of ${#running_tag[@]} running tests"
    exit 2
  fi
  [[ -n ${running_tag[$finished]:-} ]] || continue
  finish_one "${running_tag[$finished]}"
  image=${running_image[$finished]}
  if [[ ${image_state[$image]} == building ]]; then
    if [[ $(cat "$out/${running_tag[$finished]}.outcome" 2>/dev/null) == pass ]]; then
      image_state[$image]=ready
    else
      unset "image_state[$image]"
    fi
  fi
  unset "running_tag[$finished]" "running_image[$finished]"
done

echo "known failures: $RUNS_KNOWN (listed in the README's known issues)"
echo "$RUNS_PASSED passed, $RUNS_FAILED failed"
if ((RUNS_PASSED + RUNS_FAILED != ${#lines[@]})); then
  echo "runner: $((RUNS_PASSED + RUNS_FAILED)) of ${#lines[@]} tests reported"
  exit 2
fi
[[ $RUNS_UNKNOWN -eq 0 ]]
