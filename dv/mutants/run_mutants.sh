#!/usr/bin/env bash
# Mutant run
# Usage: run_mutants.sh [ID...]
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
out=${MUTANT_OUT:-build/mutants}
runner=${MUTANT_RUNNER:-tools/run_tests.sh}
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-240}
max_waivers=2

for tool in git perl timeout tar; do
  command -v "$tool" >/dev/null || { echo "mutants: missing tool $tool"; exit 1; }
done
[[ -f $table ]] || { echo "mutants: missing $table"; exit 1; }
[[ -x $runner ]] || { echo "mutants: missing test runner $runner"; exit 1; }
start_all=$(date +%s)
mkdir -p "$out"

# Stop the copies' runs when interrupted
stop_tree() {
  local child
  for child in $(ps -o pid= --ppid "$1"); do stop_tree "$child"; done
  [[ $1 == "$$" ]] || kill "$1" 2>/dev/null
}
trap 'stop_tree $$; exit 130' INT TERM

# Read the table
ids=()
declare -A unit file line old new class test
while IFS=$'\t' read -r f_id f_unit f_file f_line f_old f_new f_class f_test rest; do
  [[ -z $f_id || $f_id == \#* || $f_id == id ]] && continue
  if [[ -z ${f_test:-} || -n ${rest:-} || ! $f_line =~ ^[0-9]+$ ]]; then
    echo "mutants: unparsed row $f_id in $table"
    exit 1
  fi
  if (($# > 0)) && [[ " $* " != *" $f_id "* ]]; then continue; fi
  ids+=("$f_id")
  unit[$f_id]=$f_unit file[$f_id]=$f_file line[$f_id]=$f_line
  old[$f_id]=$f_old new[$f_id]=$f_new class[$f_id]=$f_class test[$f_id]=$f_test
done <"$table"
((${#ids[@]} > 0)) || { echo "mutants: no rows to run"; exit 1; }

# Read the waivers
declare -A waived
waiver_count=0
if [[ -f $waivers ]]; then
  while read -r w_id w_reason; do
    [[ -z ${w_id:-} || $w_id == \#* ]] && continue
    [[ -n ${w_reason:-} ]] || { echo "mutants: waiver $w_id has no reason"; exit 1; }
    waived[$w_id]=$w_reason
    waiver_count=$((waiver_count + 1))
  done <"$waivers"
fi
if ((waiver_count > max_waivers)); then
  echo "mutants: $waiver_count waivers, at most $max_waivers are allowed"
  exit 1
fi

# Copy the tracked tree into one folder
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z | tar --null -cf - -T - | tar -xf - -C "$1"
}

# Classify one run from the runner's output and the test log
classify() {
  local dir=$1 rc=$2 log
  log=$(ls "$dir"/out/*.log 2>/dev/null | head -n 1)
  if ((rc == 124)) || grep -q 'exit 124' "$dir/runner.txt"; then
    echo time-out
  elif grep -q '^  pass (' "$dir/runner.txt" && grep -qE '^1 passed, 0 failed' "$dir/runner.txt"; then
    echo survived
  elif [[ -z $log ]] || ! grep -q '^  FAIL' "$dir/runner.txt"; then
    echo unparsed
  elif grep -qE '^(ERROR|FATAL): |^[0-9]+ passed, [1-9][0-9]* failed' "$log"; then
    echo killed
  elif grep -qE '^[^ ]+:[0-9]+: error: ' "$log"; then
    echo no-build
  else
    echo unparsed
  fi
}

# Run every distinct test once on an unchanged copy
base=$out/base
make_copy "$base"
for id in "${ids[@]}"; do echo "${test[$id]}"; done | sort -u >"$base/tests.txt"
echo "mutants: baseline of $(wc -l <"$base/tests.txt") tests"
(cd "$base" && timeout "$limit" "$runner" tests.txt out >runner.txt 2>&1)
base_rc=$?
if ((base_rc != 0)) || ! grep -qE "^$(wc -l <"$base/tests.txt") passed, 0 failed" "$base/runner.txt"; then
  echo "mutants: the unchanged tree fails its tests, see $base/runner.txt"
  exit 1
fi

# Apply one mutant to its copy and run its test
run_one() {
  local id=$1 dir=$out/$1 rc result at
  make_copy "$dir"

  # Apply the change where the old text is, else report the line gone
  at=$(OLD=${old[$id]} NEW=${new[$id]} LINE=${line[$id]} perl -e '
    my $path = shift;
    open(my $fh, "<", $path) or do { print "gone\n"; exit };
    my @lines = <$fh>;
    close $fh;
    my $at = $ENV{LINE};
    my $same = sub { my $text = $lines[$_[0] - 1]; chomp $text; $text eq $ENV{OLD} };
    if ($at > @lines || !$same->($at)) {
      my @found = grep { $same->($_) } 1 .. @lines;
      if (@found != 1) { print "gone\n"; exit }
      $at = $found[0];
    }
    $lines[$at - 1] = "$ENV{NEW}\n";
    open($fh, ">", $path) or die;
    print $fh @lines;
    print "$at\n";
  ' "$dir/${file[$id]}")
  if [[ $at == gone ]]; then
    echo "line-gone" >"$dir/result"
    echo "mutants: $id line gone"
    return
  fi
  echo "$at" >"$dir/applied_line"

  echo "${test[$id]}" >"$dir/tests.txt"
  (cd "$dir" && timeout "$limit" "$runner" tests.txt out >runner.txt 2>&1)
  rc=$?
  result=$(classify "$dir" "$rc")
  echo "$result" >"$dir/result"
  echo "mutants: $id $result"
}

# Report one finished mutant
report() {
  local id=$1 result where=""
  result=$(cat "$out/$id/result" 2>/dev/null || echo unparsed)
  [[ -f $out/$id/applied_line ]] && [[ $(cat "$out/$id/applied_line") != "${line[$id]}" ]] &&
    where=", line moved to $(cat "$out/$id/applied_line")"
  printf '%-4s %-8s %-8s %-10s %s:%s, %s%s\n' "$id" "${unit[$id]}" "${class[$id]}" "$result" \
    "${file[$id]}" "${line[$id]}" "${test[$id]}" "$where"
}

# Run the mutants a few at a time
echo "mutants: ${#ids[@]} mutants, $jobs at a time, $limit s each at most"
running=0
for id in "${ids[@]}"; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  run_one "$id" &
  running=$((running + 1))
done
wait

# List every mutant and its result
for id in "${ids[@]}"; do
  report "$id"
  [[ $(cat "$out/$id/result" 2>/dev/null) == survived && -n ${waived[$id]:-} ]] &&
    echo "     waived: ${waived[$id]}"
done | tee "$out/results.txt"

# Count the results
count() { grep -cE "^\S+ +\S+ +\S+ +$1 " "$out/results.txt"; }
killed=$(count killed)
survived=$(count survived)
no_build=$(count no-build)
gone=$(count line-gone)
timed_out=$(count time-out)
unparsed=$((${#ids[@]} - killed - survived - no_build - gone - timed_out))
unwaived=0
for id in "${ids[@]}"; do
  [[ $(cat "$out/$id/result" 2>/dev/null) == survived && -z ${waived[$id]:-} ]] && unwaived=$((unwaived + 1))
done

took=$(($(date +%s) - start_all))
echo "mutants: $gone line gone, $timed_out time-out, $unparsed unparsed, $unwaived survivors not waived, $took s"
echo "$killed killed, $survived survived, $no_build no build"

status=0
((unwaived > 0)) && { echo "mutants: FAIL, a survivor is not waived"; status=1; }
((timed_out > 0)) && { echo "mutants: FAIL, a mutant ran out of time"; status=1; }
((unparsed > 0)) && { echo "mutants: FAIL, a result could not be read"; status=1; }
((no_build + gone > 0)) && echo "mutants: rows that do not build or whose line is gone leave the table, and draw.sh --add refills it"
exit $status
