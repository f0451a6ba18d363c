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
lines=()
benches=()
while IFS= read -r line; do
  parse_test_line "$line"
  case $? in
    1) continue ;;
    2) echo "unparsed test line: $line"; exit 2 ;;
  esac
  lines+=("$line")
  bench=$(bench_of "$TEST_KIND" "$TEST_NAME" "$TEST_BUILD")
  [[ " ${benches[*]} " == *" $bench "* ]] || benches+=("$bench")
done <"$list"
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

# Wait for one test to finish, then print and count it
reap_one() {
  local finished=
  wait -n -p finished
  [[ -n $finished ]] || { echo "runner: lost track of the running tests"; exit 2; }
  [[ -n ${running_tag[$finished]:-} ]] || return 0
  finish_one "${running_tag[$finished]}"
  unset "running_tag[$finished]"
}

# Run the tests a few at a time, in list order
declare -A running_tag=()
for line in "${lines[@]}"; do
  while ((${#running_tag[@]} >= jobs)); do reap_one; done
  parse_test_line "$line"
  tag=$TEST_TAG
  rm -f "$out/$tag.report" "$out/$tag.outcome"
  run_one "$line" &
  running_tag[$!]=$tag
done
while ((${#running_tag[@]} > 0)); do reap_one; done

echo "known failures: $RUNS_KNOWN (listed in the README's known issues)"
echo "run time: $(( $(date +%s) - start_all )) s"
echo "$RUNS_PASSED passed, $RUNS_FAILED failed"
if ((RUNS_PASSED + RUNS_FAILED != ${#lines[@]})); then
  echo "runner: $((RUNS_PASSED + RUNS_FAILED)) of ${#lines[@]} tests reported"
  exit 2
fi
[[ $RUNS_UNKNOWN -eq 0 ]]
