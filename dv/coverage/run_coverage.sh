#!/usr/bin/env bash
# Line and branch coverage under Verilator
# Usage: run_coverage.sh OUTDIR LIST...
set -u
cd "$(dirname "$0")/../.."

out=${1:?output directory}
shift
lists=("$@")
jobs=${COVERAGE_JOBS:-${TEST_JOBS:-$(nproc)}}
test_timeout=${COVERAGE_TEST_TIMEOUT:-400}
keep_failed=${COVERAGE_KEEP_FAILED:-0}
reuse=${COVERAGE_REUSE:-}
source dv/test_lib.sh

# Check the tools and inputs
for tool in verilator verilator_coverage python3 timeout; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done
[[ ${#lists[@]} -gt 0 ]] || { echo "coverage: no test list given"; exit 1; }
for list in "${lists[@]}"; do
  [[ -f $list ]] || { echo "coverage: missing test list $list"; exit 1; }
done

# Stop the builds and tests this script started when it is interrupted
trap 'stop_tree $$; exit 130' INT TERM

mkdir -p "$out/logs" "$out/data"
rm -f "$out"/data/*.dat "$out"/logs/*.log "$out/results.txt" "$out/merged.dat"
start_all=$(date +%s)

# Read the lists into kind, name, build and seed
kinds=()
names=()
builds=()
seeds=()
for list in "${lists[@]}"; do
  while IFS= read -r line; do
    parse_test_line "$line"
    case $? in
      1) continue ;;
      2) echo "coverage: unparsed line in $list: $line"; exit 1 ;;
    esac
    kinds+=("$TEST_KIND")
    names+=("$TEST_NAME")
    builds+=("$TEST_BUILD")
    seeds+=("$TEST_SEED")
  done <"$list"
done
echo "coverage: ${#kinds[@]} tests from ${lists[*]}"

# Build one testbench and report it
build_one() {
  local bench=$1 log="$out/logs/build_$1.log" started took rc
  started=$(date +%s)
  build_bench "$bench" "$log"
  rc=$?
  took=$(( $(date +%s) - started ))
  if [[ $rc -eq 0 ]]; then
    echo "  built $bench ($took s)"
  else
    echo "  build of $bench FAILED ($took s), log $log"
  fi
  return $rc
}

# Build every testbench the lists need, the top-level ones first because they build longest
benches=()
for i in "${!kinds[@]}"; do
  bench=$(bench_of "${kinds[$i]}" "${names[$i]}" "${builds[$i]}")
  [[ " ${benches[*]} " == *" $bench "* ]] || benches+=("$bench")
done
mapfile -t benches < <(printf '%s\n' "${benches[@]}" | grep '^top_'; printf '%s\n' "${benches[@]}" | grep -v '^top_')
echo "coverage: build ${benches[*]}"
declare -A bench_ok
declare -A stamps
declare -A build_pid
for bench in "${benches[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
  build_one "$bench" &
  build_pid[$bench]=$!
done
build_failed=0
for bench in "${benches[@]}"; do
  if wait "${build_pid[$bench]}"; then
    bench_ok[$bench]=1
    stamps[$bench]=$(bench_stamp "$bench")
  else
    bench_ok[$bench]=0
    build_failed=1
  fi
done

# Copy the Verilator test run's run of a test, when it ran on this very build within this run's limit
# Its plusargs and seed are the ones used here, so it stands for a run of this script.
take_test_run() {
  local tag=$1 bench=$2 log=$3 dat=$4 rc took stamp
  [[ -n $reuse && -f $reuse/$tag.result && -f $reuse/$tag.log ]] || return 1
  read -r rc took stamp <"$reuse/$tag.result" || return 1
  [[ $rc =~ ^[0-9]+$ && $took =~ ^[0-9]+$ && $stamp == "${stamps[$bench]}" ]] || return 1
  ((rc != 124 && took <= test_timeout)) || return 1
  cp "$reuse/$tag.log" "$log" || return 1
  if [[ -f $reuse/$tag.dat ]]; then cp "$reuse/$tag.dat" "$dat" || return 1; fi
  echo "$rc $took"
}

# Run one test into its own coverage file and record the outcome
run_test() {
  local kind=$1 name=$2 build=$3 seed=$4
  local bench tag log dat rc summary status started took taken origin=""
  bench=$(bench_of "$kind" "$name" "$build")
  tag="${kind}_${name}_${build}_${seed}"
  log="$out/logs/$tag.log"
  dat="$out/data/$tag.dat"
  started=$(date +%s)
  if [[ ${bench_ok[$bench]} == 1 ]] && taken=$(take_test_run "$tag" "$bench" "$log" "$dat"); then
    read -r rc took <<<"$taken"
    origin=", from make test"
  elif [[ ${bench_ok[$bench]} == 1 ]]; then
    timeout "$test_timeout" "$(bench_binary "$bench")" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$dat" >"$log" 2>&1
    rc=$?
    took=$(( $(date +%s) - started ))
  else
    echo "testbench $bench did not build" >"$log"
    rc=125
    took=$(( $(date +%s) - started ))
  fi
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ $rc -eq 0 && "$summary" == *" 0 failed" && -s $dat ]]; then
    status=pass
  elif known_failure "$kind" "$name" "$build" "$seed"; then
    status=known
  else
    status=fail
  fi
  [[ $rc -eq 124 ]] && summary="timed out after $test_timeout s"
  echo "$tag $status $kind $build $log $dat" >>"$out/results.txt"
  echo "  $status $tag ($took s, exit $rc$origin) ${summary:-no summary line}"
}

# Run the tests a few at a time
echo "coverage: run tests"
for i in "${!kinds[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
  run_test "${kinds[$i]}" "${names[$i]}" "${builds[$i]}" "${seeds[$i]}" &
done
wait

# Merge the passing runs, per build and in total; a failed run counts only when asked for
echo "coverage: merge"
merge_failed=0
for group in top_large top_small unit; do
  dats=()
  while read -r tag status kind build log dat; do
    [[ $status == pass || ( $keep_failed == 1 && -s $dat ) ]] || continue
    if [[ $group == unit && $kind == unit ]] || [[ $group == "top_$build" && $kind == top ]]; then dats+=("$dat"); fi
  done <"$out/results.txt"
  [[ ${#dats[@]} -gt 0 ]] || continue
  verilator_coverage --write "$out/$group.dat" "${dats[@]}" >"$out/logs/merge_$group.log" 2>&1 \
    || { echo "  merge of $group FAILED, log $out/logs/merge_$group.log"; merge_failed=1; }
done
shopt -s nullglob
groups=("$out"/top_large.dat "$out"/top_small.dat "$out"/unit.dat)
shopt -u nullglob
existing=()
for dat in "${groups[@]}"; do [[ -f $dat ]] && existing+=("$dat"); done
if [[ ${#existing[@]} -gt 0 ]]; then
  verilator_coverage --write "$out/merged.dat" "${existing[@]}" >"$out/logs/merge_total.log" 2>&1 || merge_failed=1
else
  echo "  no passing run to merge"
  merge_failed=1
fi

# Annotate the sources
if [[ -f $out/merged.dat ]]; then
  rm -rf "$out/annotated"
  verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
    >"$out/logs/annotate.log" 2>&1 || { echo "  annotation FAILED"; merge_failed=1; }
fi

# Report lines, branches and cover points
echo "coverage: report"
python3 dv/coverage/coverage_report.py --keep-failed "$keep_failed" --data "$out/merged.dat" --results "$out/results.txt" \
  --exclusions dv/coverage/exclusions.txt --plan dv/test_plan.rst --target 90 | tee "$out/report.txt"
report_rc=${PIPESTATUS[0]}

failed=$(grep -c ' fail ' "$out/results.txt")
known_failed=$(grep -c ' known ' "$out/results.txt")
echo "coverage: $(grep -c ' pass ' "$out/results.txt") passed, $failed failed, $known_failed known failures," \
  "$(( $(date +%s) - start_all )) s"
[[ $build_failed -eq 0 && $failed -eq 0 && $merge_failed -eq 0 && $report_rc -eq 0 ]]
