#!/usr/bin/env bash
# Unit equivalence against an earlier revision
# Usage: equiv.sh REVISION OUTDIR BUILD UNIT...
set -uo pipefail
cd "$(dirname "$0")/.."

fail() {
  echo "equiv: FAIL: $*"
  exit 1
}

(($# >= 4)) || fail "usage: equiv.sh REVISION OUTDIR BUILD UNIT..."
revision=$1
out=$2
build=$3
shift 3
threads=${EQUIV_THREADS:-3}
budget=${EQUIV_BUDGET:-7200}
mode=${EQUIV_MODE:-replace}
reset=${EQUIV_RESET-rst_n=0}
constants=${EQUIV_CONST:-}

for tool in gatesyn eqcheck git tar; do
  command -v "$tool" >/dev/null || fail "missing tool $tool"
done
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
source dv/test_lib.sh
build_params "" "$build" >/dev/null || fail "unknown build '$build'"
read -r -a build_pairs <<<"$(build_params "" "$build")"
git rev-parse --verify -q "$revision^{commit}" >/dev/null || fail "unknown revision '$revision'"

# Use the slow corner's RVT cells, as synthesis does
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for file in "${libs[@]}"; do [[ -f $file ]] || fail "missing library $file"; done
lib_args=()
for file in "${libs[@]}"; do lib_args+=(--lib "$file"); done

# Keep the RAM wrappers as boxes, so they are compared at their pins
boxes=(--blackbox akg_ram_1r1w --blackbox akg_ram_sp --boxes-by-parameters)

# Unpack the golden revision beside the output
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
golden=$out/golden
rm -rf "$golden"
mkdir -p "$golden"
git archive "$revision" rtl | tar -x -C "$golden" || fail "cannot unpack $revision"
echo "equiv: golden is $(git rev-parse --short "$revision"), candidate is the working tree, build $build, mode $mode${reset:+, reset $reset}"

# List a tree's sources
sources_of() {
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$1/rtl/akg_slc.f" | sed "s#^#$1/#"
}

# Keep the build parameters that a unit declares
params_of() {
  local root=$1 unit=$2 pair header
  header=$(awk -v top="$unit" '
    $0 ~ "^module " top "([^A-Za-z0-9_]|$)" { on = 1 }
    on { print }
    on && /^[[:space:]]*\)[[:space:]]*\(/ { exit }
  ' "$root/rtl/$unit.v")
  [[ -n $header ]] || return 1
  for pair in "${build_pairs[@]}"; do
    grep -qE "parameter[[:space:]]+${pair%%=*}([^A-Za-z0-9_]|$)" <<<"$header" && printf -- '-G %s ' "$pair"
  done
  return 0
}

# Prove one unit
prove() {
  local unit=$1 dir=$out/$1 start rc verdict
  local -a golden_params candidate_params golden_files candidate_files
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir/in"
  read -r -a golden_params <<<"$(params_of "$golden" "$unit")" || { echo "equiv: $unit: not in the golden tree"; return 1; }
  read -r -a candidate_params <<<"$(params_of "$PWD" "$unit")" || { echo "equiv: $unit: not in the working tree"; return 1; }
  mapfile -t golden_files < <(sources_of "$golden")
  mapfile -t candidate_files < <(sources_of "$PWD")

  echo "equiv: $unit: writing the golden reference"
  if ! gatesyn ref --top "$unit" "${boxes[@]}" -I"$golden/rtl" "${golden_params[@]}" \
    --findings "$dir/in/golden.findings" -o "$dir/in/golden.v" "${golden_files[@]}" >"$dir/ref.log" 2>&1; then
    echo "equiv: $unit: FAIL, the golden reference was not written (see $dir/ref.log)"
    return 1
  fi

  echo "equiv: $unit: synthesizing the candidate"
  if ! TMPDIR=/tmp gatesyn --top "$unit" "${lib_args[@]}" --threads "$threads" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --same-polarity --reset rst_n "${boxes[@]}" --stages "$dir/in/stages" -I"$PWD/rtl" "${candidate_params[@]}" \
    -o "$dir/in/candidate.v" "${candidate_files[@]}" >"$dir/synth.log" 2>&1; then
    echo "equiv: $unit: FAIL, synthesis of the candidate failed (see $dir/synth.log)"
    return 1
  fi

  # Write the job with the inputs one folder below the working folder
  {
    echo "input_paths:"
    echo "  - ['in/golden.v', 'in/golden.v.boxes']"
    echo "  - ['in/candidate.v', 'in/golden.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    local first=1 file
    for file in "${libs[@]}"; do
      ((first)) || printf ", "
      printf "'%s'" "$file"
      first=0
    done
    echo "]"
    echo "mode: $mode"
    if [[ -n $reset ]]; then
      echo "reset: {${reset//=/: }}"
      echo "reset_cycles: 1"
    fi
    [[ -n $constants ]] && echo "constants: {${constants//=/: }}"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
    echo "report_json: 'report.json'"
  } >"$dir/job.yaml"

  echo "equiv: $unit: checking, at most $budget s"
  (cd "$dir" && timeout $((budget + 300)) eqcheck --config job.yaml >eqcheck.log 2>&1)
  rc=$?
  verdict=$(grep -o 'Verdict: .*' "$dir/eqcheck.log" | tail -n 1)
  echo "equiv: $unit: ${verdict:-no verdict} ($(($(date +%s) - start)) s)"
  if ((rc != 0)); then
    echo "equiv: $unit: FAIL (exit $rc, see $dir/eqcheck.log)"
    return 1
  fi
  return 0
}

failed=0
for unit in "$@"; do
  prove "$unit" || failed=$((failed + 1))
done
echo "equiv: $(($# - failed)) of $# units proved equivalent"
((failed == 0))
