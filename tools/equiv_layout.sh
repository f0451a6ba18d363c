#!/usr/bin/env bash
# Equivalence of one routed unit
# Usage: equiv_layout.sh UNIT SYNTH_DIR LAYOUT_NETLIST OUT_DIR
set -euo pipefail
cd "$(dirname "$0")/.."

unit=$1
synth_dir=$2
netlist=$3
out=$4
wall=${EQUIV_WALL_S:-1800}
threads=${EQUIV_THREADS:-3}

fail() {
  echo "equiv $unit: FAIL: $*"
  exit 1
}

# Check the inputs
command -v gatesyn >/dev/null || fail "gatesyn is not on PATH"
command -v eqcheck >/dev/null || fail "eqcheck is not on PATH"
[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set"
[[ -s "$netlist" ]] || fail "no routed netlist $netlist (run make pnr first)"
[[ -d "$synth_dir/stages" ]] || fail "no synthesis stages in $synth_dir (run make pnr first)"
[[ -f "$synth_dir/params.txt" ]] || fail "no parameter record in $synth_dir"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=()
for model in syn/macros/*.v; do
  macro_libs+=("$lib_dir/$(basename "$model" .v).lib")
done
for file in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [[ -f "$file" ]] || fail "missing library $file"
done

# Place the inputs one folder below the run folder
# The checker refuses links and inputs in its own folder, so everything is copied.
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$synth_dir/stages" "$out/in/stages"
libs=()
for file in "${cell_libs[@]}" "${macro_libs[@]}"; do
  cp "$file" "$out/in/"
  libs+=("in/$(basename "$file")")
done

# Write the reference from the RTL
params=()
for assignment in $(cat "$synth_dir/params.txt"); do
  params+=(-G "$assignment")
done
echo "equiv $unit: writing the reference (${params[*]:-default parameters})"
gatesyn ref --top "$unit" "${params[@]}" -D AKG_SRAM_MACROS -I rtl -f rtl/akg_slc.f \
  $(printf -- '--lib %s ' "${macro_libs[@]}") --findings "$out/in/findings.txt" \
  -o "$out/in/ref.v" >"$out/ref.log" 2>&1 || { tail -n 20 "$out/ref.log"; fail "the reference was not written"; }

# Take the x of the reference as free where the findings name it
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt"; then
  echo "equiv $unit: the reference holds x or unknown cases:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt" | sed 's/^/  /' | head -n 20
  golden_x=dont_care
fi

# Write the job
lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $wall
report_json: report.json
log_file: eqcheck.log
EOF

# Prove the routed netlist against the reference
echo "equiv $unit: checking $(basename "$netlist") against the RTL, at most $wall s"
start=$(date +%s)
set +e
(cd "$out" && timeout $((wall + 300)) eqcheck --config job.yaml >run.log 2>&1)
status=$?
set -e
took=$(($(date +%s) - start))
case $status in
  0) echo "equiv $unit: pass, equivalent ($took s)" ;;
  1) fail "not equivalent ($took s, see $out/run.log)" ;;
  2) fail "no answer within the budget ($took s, see $out/run.log)" ;;
  124) fail "wall-clock time-out ($took s)" ;;
  *) tail -n 20 "$out/run.log"; fail "the check did not run (status $status, see $out/run.log)" ;;
esac
