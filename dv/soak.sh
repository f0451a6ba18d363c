#!/usr/bin/env bash
# Soak run of hostile_mix
# Usage: soak.sh RUNNER OUTDIR; SOAK_SEEDS seeds per build (default 100) from SOAK_FIRST (default 1)
set -u
runner=$1
out=$2
seeds=${SOAK_SEEDS:-100}
first=${SOAK_FIRST:-1}
builds=(large small)
source "$(dirname "$0")/test_lib.sh"
[[ $seeds =~ ^[1-9][0-9]*$ && $first =~ ^[0-9]+$ ]] || { echo "bad seed range: $seeds from $first"; exit 2; }
mkdir -p "$out"

# Write the list, large build first
list=$out/list.txt
: >"$list"
for build in "${builds[@]}"; do
  for ((seed = first; seed < first + seeds; seed++)); do echo "hostile_mix $build $seed" >>"$list"; done
done
echo "soak: hostile_mix, seeds $first to $((first + seeds - 1)) in each build, ${TEST_JOBS:-$(nproc)} at a time"

# Run the list, which prints each run as it finishes
"$runner" "$list" "$out"

# Sum up by outcome, naming every failing seed
passed=0
failed=0
known=()
failing=()
for build in "${builds[@]}"; do
  for ((seed = first; seed < first + seeds; seed++)); do
    outcome=$(cat "$out/top_hostile_mix_${build}_$seed.outcome" 2>/dev/null)
    case $outcome in
      pass) passed=$((passed + 1)) ;;
      known)
        failed=$((failed + 1))
        known+=("$build $seed")
        ;;
      *)
        failed=$((failed + 1))
        failing+=("$build $seed")
        ;;
    esac
  done
done
echo "soak: $((passed + failed)) runs of hostile_mix"
((${#known[@]} > 0)) && printf 'known failure: hostile_mix %s\n' "${known[@]}"
((${#failing[@]} > 0)) && printf 'FAIL: hostile_mix %s\n' "${failing[@]}"
echo "$passed passed, $failed failed"
((${#failing[@]} == 0))
