#!/usr/bin/env bash
# Verilator test runner
# Usage: run_verilator.sh LIST OUTDIR
# LIST lines: [kind] name build seed [flags]; kind is unit or top (top when left out). Each
# testbench is built once, and TEST_JOBS builds or tests run at once (default: nproc).
set -u
list=$1
out=$2
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$out"
source "$(dirname "$0")/test_lib.sh"
[[ $jobs =~ ^[1-9][0-9]*$ ]] || { echo "bad job count: $jobs"; exit 2; }
command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 2; }

# Stop the running builds and tests when interrupted
trap 'stop_tree $$; exit 130' INT TERM

start_all=$(date +%s)

# Read the list and the testbenches it needs, the top-level ones first because they build longest
read_test_list "$list"
benches=()
for line in "${lines[@]}"; do
  parse_test_line "$line"
  bench=$(bench_of "$TEST_KIND" "$TEST_NAME" "$TEST_BUILD")
  [[ " ${benches[*]} " == *" $bench "* ]] || benches+=("$bench")
done
mapfile -t benches < <(printf '%s\n' "${benches[@]}" | grep '^top_'; printf '%s\n' "${benches[@]}" | grep -v '^top_')

# Build the testbenches a few at a time
declare -A stamps=()
declare -A build_pid=()
for bench in "${benches[@]}"; do
  [[ -n $bench ]] || continue
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  echo "build $bench"
  build_bench "$bench" "$out/build_$bench.log" &
  build_pid[$bench]=$!
done
for bench in "${!build_pid[@]}"; do
  if wait "${build_pid[$bench]}"; then
    stamps[$bench]=$(bench_stamp "$bench")
  else
    echo "  build of $bench failed, log $out/build_$bench.log"
  fi
done

# Run one test and leave its report, outcome and result beside its log
# The result line (exit code, seconds, testbench fingerprint) lets the coverage run take this run
# as its own.
run_one() {
  parse_test_line "$1"
  local kind=$TEST_KIND name=$TEST_NAME build=$TEST_BUILD seed=$TEST_SEED
  local tag=$TEST_TAG bench rc took start
  local log="$out/$tag.log" dat="$out/$tag.dat"
  bench=$(bench_of "$kind" "$name" "$build")
  rm -f "$dat" "$out/$tag.result"
  if [[ -n ${stamps[$bench]:-} ]]; then
    start=$(date +%s)
    timeout 1500 "$(bench_binary "$bench")" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$dat" >"$log" 2>&1
    rc=$?
    took=$(( $(date +%s) - start ))
    echo "$rc $took ${stamps[$bench]}" >"$out/$tag.result"
  else
    rc=125
    took=0
    echo "testbench $bench did not build" >"$log"
  fi
  {
    echo "run $tag"
    report_outcome "$rc" "$took" "$log"
  } >"$out/$tag.report"
  echo "$TEST_OUTCOME" >"$out/$tag.outcome"
}

# Run the tests a few at a time, in list order
run_pool lines "$jobs" run_one
finish_list "${#lines[@]}" "run time: $(( $(date +%s) - start_all )) s"
