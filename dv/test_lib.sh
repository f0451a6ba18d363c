# Test list helpers shared by the test runners
# Source this file; it defines functions only.

# Print a build's top-level parameters, each behind the given option prefix
build_params() {
  local prefix=$1 build=$2 pair
  local -a pairs
  case "$build" in
    large) pairs=(WAYS=16 SETS=2048 MSHRS=32 WBUFS=16 PARTS=4) ;;
    small) pairs=(WAYS=8 SETS=1024 MSHRS=16 WBUFS=8 PARTS=2) ;;
    *) return 1 ;;
  esac
  for pair in "${pairs[@]}"; do printf '%s%s ' "$prefix" "$pair"; done
}

# Split one list line into TEST_KIND, TEST_NAME, TEST_BUILD, TEST_SEED and TEST_FLAGS, and name its
# run TEST_TAG
# A line is "[unit|top] name build seed [flags]", top when the kind is left out. Returns 1 for
# a blank or comment line and 2 for a line that does not parse.
parse_test_line() {
  local -a words
  read -r -a words <<<"$1"
  [[ ${#words[@]} -eq 0 || ${words[0]} == \#* ]] && return 1
  if [[ ${words[0]} != unit && ${words[0]} != top ]]; then words=(top "${words[@]}"); fi
  TEST_KIND=${words[0]}
  TEST_NAME=${words[1]:-}
  TEST_BUILD=${words[2]:-}
  TEST_SEED=${words[3]:-}
  TEST_FLAGS="${words[*]:4}"
  TEST_TAG="${TEST_KIND}_${TEST_NAME}_${TEST_BUILD}_${TEST_SEED}"
  [[ -n $TEST_NAME && $TEST_SEED =~ ^[0-9]+$ ]] && build_params "" "$TEST_BUILD" >/dev/null || return 2
}

# Read a test list into the array lines, leaving out blank and comment lines
# A line that does not parse ends the runner with exit code 2.
read_test_list() {
  local line
  lines=()
  while IFS= read -r line; do
    parse_test_line "$line"
    case $? in
      1) continue ;;
      2) echo "unparsed test line: $line"; exit 2 ;;
    esac
    lines+=("$line")
  done <"$1"
}

# Tell whether a test is listed as a known failure: kind, name, build and an optional seed
# A line whose fourth word is a number names that one seed, and any other line every seed.
known_failure() {
  local known=dv/tests/known_failures.txt seed=${4:-}
  local -a words
  [[ -f $known ]] || return 1
  while read -r -a words; do
    [[ ${#words[@]} -ge 3 && ${words[0]} == "$1" && ${words[1]} == "$2" && ${words[2]} == "$3" ]] || continue
    [[ ${words[3]:-} =~ ^[0-9]+$ && ${words[3]} != "$seed" ]] && continue
    return 0
  done <"$known"
  return 1
}

# Set TEST_OUTCOME to pass, known or fail for a finished run, and TEST_SUMMARY from its log
# A pass needs exit 0 and a closing "N passed, 0 failed" line.
test_outcome() {
  local rc=$1 log=$2 kind=$3 name=$4 build=$5 seed=${6:-}
  TEST_SUMMARY=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  if [[ $rc -eq 0 && $TEST_SUMMARY == *" 0 failed"* ]]; then
    TEST_OUTCOME=pass
  elif known_failure "$kind" "$name" "$build" "$seed"; then
    TEST_OUTCOME=known
  else
    TEST_OUTCOME=fail
  fi
}

# Print the outcome of one run and set TEST_OUTCOME
report_outcome() {
  local rc=$1 took=$2 log=$3
  test_outcome "$rc" "$log" "$TEST_KIND" "$TEST_NAME" "$TEST_BUILD" "$TEST_SEED"
  case $TEST_OUTCOME in
    pass)
      echo "  pass ($took s) $TEST_SUMMARY"
      ;;
    known)
      echo "  FAIL, known issue ($took s, exit $rc) ${TEST_SUMMARY:-no summary line}"
      ;;
    *)
      echo "  FAIL ($took s, exit $rc) ${TEST_SUMMARY:-no summary line}; log $log"
      grep -m 5 -iE 'error|fatal|mismatch|assert|target missed' "$log" | sed 's/^/    /'
      ;;
  esac
}

# Add one outcome to the totals RUNS_PASSED, RUNS_FAILED, RUNS_KNOWN and RUNS_UNKNOWN
count_outcome() {
  case $1 in
    pass)
      RUNS_PASSED=$((RUNS_PASSED + 1))
      ;;
    known)
      RUNS_FAILED=$((RUNS_FAILED + 1))
      RUNS_KNOWN=$((RUNS_KNOWN + 1))
      ;;
    *)
      RUNS_FAILED=$((RUNS_FAILED + 1))
      RUNS_UNKNOWN=$((RUNS_UNKNOWN + 1))
      ;;
  esac
}

# Stop a process and everything it started, leaving the caller itself running
stop_tree() {
  local child
  for child in $(ps -o pid= --ppid "$1"); do stop_tree "$child"; done
  [[ $1 == "$$" ]] || kill "$1" 2>/dev/null
}

RUNS_PASSED=0
RUNS_FAILED=0
RUNS_KNOWN=0
RUNS_UNKNOWN=0

# Verilator testbenches, shared by the Verilator test run and the coverage run
# Both runs use the one coverage build, so that a test run under make test is the same run that
# make coverage would make. Toggle coverage stays off, because it swamps the data and the target
# covers lines and branches.
BENCH_DIR=${BENCH_DIR:-build/bench}
BENCH_FLAGS=(--cc --exe --build --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl --build-jobs 1 -O2
  -CFLAGS "-O1" --x-assign unique --x-initial unique --coverage-line --coverage-user)

# Name the testbench that runs a test: top_BUILD or unit_NAME
bench_of() {
  if [[ $1 == top ]]; then echo "top_$3"; else echo "unit_$2"; fi
}

# Print the binary of a testbench
bench_binary() {
  if [[ $1 == top_* ]]; then echo "$BENCH_DIR/obj_$1/Vakg_tb"; else echo "$BENCH_DIR/obj_$1/Vtb_${1#unit_}"; fi
}

# Build one testbench into BENCH_DIR, logging to the given file
# Verilator skips an unchanged model and make an unchanged object, so a rebuild costs little. The
# lock keeps two runs from building the same testbench at once.
build_bench() {
  local bench=$1 log=$2 dir="$BENCH_DIR/obj_$1" top unit
  local -a sources
  mkdir -p "$BENCH_DIR"
  if [[ $bench == top_* ]]; then
    top=akg_tb
    sources=(-f dv/tb/tb.f $(build_params -G "${bench#top_}"))
  else
    unit=${bench#unit_}
    top=tb_$unit
    [[ -f dv/unit/$unit/files.f ]] || { echo "missing dv/unit/$unit/files.f" >"$log"; return 1; }
    sources=(-f "dv/unit/$unit/files.f")
  fi
  flock "$dir.lock" verilator "${BENCH_FLAGS[@]}" -CFLAGS -DCOVERAGE_TOP="V$top" dv/coverage/coverage_main.cpp \
    "${sources[@]}" --top-module "$top" -Mdir "$dir" >"$log" 2>&1 && [[ -x $(bench_binary "$bench") ]]
}

# Print a fingerprint of a testbench binary, which tells whether a run was made on this build
bench_stamp() {
  cksum <"$(bench_binary "$1")" | cut -d ' ' -f 1,2
}

# Print and count one finished test of the list in "$out"; a test that left no outcome failed
finish_one() {
  local tag=$1 outcome
  outcome=$(cat "$out/$tag.outcome" 2>/dev/null)
  if [[ -f $out/$tag.report && -n $outcome ]]; then
    cat "$out/$tag.report"
  else
    echo "run $tag"
    echo "  FAIL (runner) no outcome; log $out/$tag.log"
    outcome=fail
  fi
  count_outcome "$outcome"
}

# Run the list lines of the named array, up to JOBS at a time in list order
# Usage: run_pool ARRAY JOBS COMMAND [GROUP]
# COMMAND runs one list line and leaves its report and outcome in "$out". With GROUP, a function
# that names the group of a line, the first test of each group runs before the others of that
# group start, and should it fail, the next one of the group takes its place.
run_pool() {
  local -n pool_lines=$1
  local jobs=$2 command=$3 group_of=${4:-}
  local -a waiting=() groups=()
  local -A group_state=() running_tag=() running_group=()
  local index position picked group finished

  # Name the group of every line once
  for index in "${!pool_lines[@]}"; do
    groups[index]=
    [[ -n $group_of ]] && groups[index]=$("$group_of" "${pool_lines[index]}")
  done

  waiting=("${!pool_lines[@]}")
  while ((${#waiting[@]} > 0 || ${#running_tag[@]} > 0)); do
    # Start the first waiting test whose group is not still on its first test
    if ((${#running_tag[@]} < jobs)); then
      picked=-1
      for position in "${!waiting[@]}"; do
        group=${groups[${waiting[position]}]}
        if [[ -z $group_of || ${group_state[$group]:-} != first ]]; then
          picked=$position
          break
        fi
      done
      if ((picked >= 0)); then
        index=${waiting[picked]}
        waiting=("${waiting[@]:0:picked}" "${waiting[@]:picked+1}")
        group=${groups[index]}
        [[ -n $group_of && -z ${group_state[$group]:-} ]] && group_state[$group]=first
        parse_test_line "${pool_lines[index]}"
        rm -f "$out/$TEST_TAG".{report,outcome}
        "$command" "${pool_lines[index]}" &
        running_tag[$!]=$TEST_TAG
        running_group[$!]=$group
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
    group=${running_group[$finished]}
    if [[ -n $group_of && ${group_state[$group]:-} == first ]]; then
      if [[ $(cat "$out/${running_tag[$finished]}.outcome" 2>/dev/null) == pass ]]; then
        group_state[$group]=open
      else
        unset "group_state[$group]"
      fi
    fi
    unset "running_tag[$finished]" "running_group[$finished]"
  done
}

# Print the totals of a list of the given length and return the runner's exit code
# Further arguments are printed as lines between the known failures and the totals.
finish_list() {
  local total=$1
  shift
  echo "known failures: $RUNS_KNOWN (listed in the README's known issues)"
  (($# > 0)) && printf '%s\n' "$@"
  echo "$RUNS_PASSED passed, $RUNS_FAILED failed"
  if ((RUNS_PASSED + RUNS_FAILED != total)); then
    echo "runner: $((RUNS_PASSED + RUNS_FAILED)) of $total tests reported"
    return 2
  fi
  ((RUNS_UNKNOWN == 0))
}
