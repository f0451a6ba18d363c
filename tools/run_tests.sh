#!/usr/bin/env bash
# Simulator test runner
# Usage: run_tests.sh LIST OUTDIR
# LIST lines: [kind] name build seed [flags]; kind is unit or top (top when left out);
# flags may hold random-init.
set -u
list=$1
out=$2
known=dv/tests/known_failures.txt
mkdir -p "$out"

declare -A params
params[large]="-G WAYS=16 -G SETS=2048 -G MSHRS=32 -G WBUFS=16 -G PARTS=4"
params[small]="-G WAYS=8 -G SETS=1024 -G MSHRS=16 -G WBUFS=8 -G PARTS=2"

passed=0
failed=0
known_failed=0
unknown_failed=0

# Run each listed test
while read -r kind name build seed flags; do
  [[ -z "${kind:-}" || "$kind" == \#* ]] && continue
  if [[ "$kind" != unit && "$kind" != top ]]; then
    flags="${seed:-}"
    seed=$build
    build=$name
    name=$kind
    kind=top
  fi
  tag="${kind}_${name}_${build}_${seed}"
  log="$out/$tag.log"
  case "$kind" in
    unit) cmd=(poppy sim -f "dv/unit/$name/files.f" --top "tb_$name" --seed "$seed" +SEED="$seed") ;;
    top)
      cmd=(poppy sim -f dv/tb/tb.f --top akg_tb ${params[$build]} --seed "$seed" +TEST="$name" +SEED="$seed")
      [[ "${flags:-}" == *random-init* ]] && cmd+=(--two-state=random:"$seed" --two-state-module akg_slc)
      ;;
    *) echo "unparsed test line: $kind $name $build $seed"; exit 2 ;;
  esac
  echo "run $tag"
  start=$(date +%s)
  timeout 1500 "${cmd[@]}" >"$log" 2>&1
  rc=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  took=$(( $(date +%s) - start ))
  if [[ $rc -eq 0 && -n "$summary" && "$summary" == *" 0 failed"* ]]; then
    passed=$((passed + 1))
    echo "  pass ($took s) $summary"
  else
    failed=$((failed + 1))
    if [[ -f "$known" ]] && grep -qE "^${kind}[[:space:]]+${name}[[:space:]]+${build}([[:space:]]|$)" "$known"; then
      known_failed=$((known_failed + 1))
      echo "  FAIL, known issue ($took s, exit $rc) ${summary:-no summary line}"
    else
      unknown_failed=$((unknown_failed + 1))
      echo "  FAIL ($took s, exit $rc) ${summary:-no summary line}; log $log"
      grep -m 5 -iE 'error|fatal|mismatch|assert' "$log" | sed 's/^/    /'
    fi
  fi
  grep -E '^(MEASURE|make test:)' "$log" | sed 's/^/  /'
done <"$list"

echo "known failures: $known_failed (listed in the README's known issues)"
echo "$passed passed, $failed failed"
[[ $unknown_failed -eq 0 ]]
