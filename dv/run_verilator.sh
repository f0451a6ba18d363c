#!/usr/bin/env bash
# Verilator test runner
# Usage: run_verilator.sh LIST OUTDIR
# LIST lines: [kind] name build seed [flags]; kind is unit or top (top when left out). Each
# testbench is built once per build.
set -u
list=$1
out=$2
threads=${VERILATOR_THREADS:-2}
mkdir -p "$out"
source "$(dirname "$0")/test_lib.sh"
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
      verilator "${flags[@]}" -f dv/tb/tb.f --top-module akg_tb $(build_params -G "$build") -Mdir "$dir" \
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

start_all=$(date +%s)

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
  record_outcome "$rc" "$took" "$log"
done <"$list"

echo "known failures: $RUNS_KNOWN (listed in the README's known issues)"
echo "run time: $(( $(date +%s) - start_all )) s"
echo "$RUNS_PASSED passed, $RUNS_FAILED failed"
[[ $RUNS_UNKNOWN -eq 0 ]]
