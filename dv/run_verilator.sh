#!/usr/bin/env bash
# Verilator test runner
# Usage: run_verilator.sh LIST OUTDIR
# LIST lines: [kind] name build seed [flags]; kind is unit or top (top when left out). Each
# testbench is built once per build.
set -u
list=$1
out=$2
known=dv/tests/known_failures.txt
threads=${VERILATOR_THREADS:-2}
mkdir -p "$out"

declare -A params
params[large]="-GWAYS=16 -GSETS=2048 -GMSHRS=32 -GWBUFS=16 -GPARTS=4"
params[small]="-GWAYS=8 -GSETS=1024 -GMSHRS=16 -GWBUFS=8 -GPARTS=2"
flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl --build-jobs "$threads" -O2
  -CFLAGS "-O1" --x-assign unique --x-initial unique)

# Build a testbench once and return its binary
build() {
  local kind=$1 name=$2 build=$3
  local dir bin
  if [[ $kind == top ]]; then
    dir="$out/obj_top_$build"
    bin="$dir/Vakg_tb"
    if [[ ! -x $bin ]]; then
      echo "build top testbench ($build)" >&2
      verilator "${flags[@]}" -f dv/tb/tb.f --top-module akg_tb ${params[$build]} -Mdir "$dir" \
        >"$out/build_top_$build.log" 2>&1 || { echo "  build failed, log $out/build_top_$build.log" >&2; return 1; }
    fi
  else
    dir="$out/obj_unit_$name"
    bin="$dir/Vtb_$name"
    if [[ ! -x $bin ]]; then
      echo "build unit testbench $name" >&2
      verilator "${flags[@]}" -f "dv/unit/$name/files.f" --top-module "tb_$name" -Mdir "$dir" \
        >"$out/build_unit_$name.log" 2>&1 || { echo "  build failed, log $out/build_unit_$name.log" >&2; return 1; }
    fi
  fi
  echo "$bin"
}

passed=0
failed=0
known_failed=0
unknown_failed=0
start_all=$(date +%s)

# Run each listed test
while read -r kind name build seed rest; do
  [[ -z "${kind:-}" || "$kind" == \#* ]] && continue
  if [[ "$kind" != unit && "$kind" != top ]]; then
    seed=$build
    build=$name
    name=$kind
    kind=top
  fi
  if [[ -z "${params[$build]:-}" || ! "${seed:-}" =~ ^[0-9]+$ ]]; then
    echo "unparsed test line: $kind $name $build ${seed:-}"
    exit 2
  fi
  tag="${kind}_${name}_${build}_${seed}"
  log="$out/$tag.log"
  echo "run $tag"
  if bin=$(build "$kind" "$name" "$build"); then
    start=$(date +%s)
    timeout 1500 "$bin" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
    rc=$?
    took=$(( $(date +%s) - start ))
  else
    rc=125
    took=0
    : >"$log"
  fi
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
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
done <"$list"

echo "known failures: $known_failed (listed in the README's known issues)"
echo "run time: $(( $(date +%s) - start_all )) s"
echo "$passed passed, $failed failed"
[[ $unknown_failed -eq 0 ]]
