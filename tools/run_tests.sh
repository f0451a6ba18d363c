#!/usr/bin/env bash
# Simulator test runner
# Usage: run_tests.sh LIST OUTDIR
# LIST lines: [kind] name build seed [flags]; kind is unit or top (top when left out);
# flags may hold random-init.
set -u
list=$1
out=$2
mkdir -p "$out"
source "$(dirname "$0")/../dv/test_lib.sh"

# Run each listed test
while IFS= read -r line; do
  parse_test_line "$line"
  case $? in
    1) continue ;;
    2) echo "unparsed test line: $line"; exit 2 ;;
  esac
  kind=$TEST_KIND name=$TEST_NAME build=$TEST_BUILD seed=$TEST_SEED
  tag="${kind}_${name}_${build}_${seed}"
  log="$out/$tag.log"
  if [[ $kind == unit ]]; then
    cmd=(poppy sim -f "dv/unit/$name/files.f" --top "tb_$name" --seed "$seed" +SEED="$seed")
  else
    cmd=(poppy sim -f dv/tb/tb.f --top akg_tb $(build_params "-G " "$build") --seed "$seed" +TEST="$name"
      +SEED="$seed")
    [[ $TEST_FLAGS == *random-init* ]] && cmd+=(--two-state=random:"$seed" --two-state-module akg_slc)
  fi
  echo "run $tag"
  start=$(date +%s)
  timeout 1500 "${cmd[@]}" >"$log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  record_outcome "$rc" "$took" "$log"
  grep -E '^(MEASURE|make test:)' "$log" | sed 's/^/  /'
done <"$list"

echo "known failures: $RUNS_KNOWN (listed in the README's known issues)"
echo "$RUNS_PASSED passed, $RUNS_FAILED failed"
[[ $RUNS_UNKNOWN -eq 0 ]]
