#!/usr/bin/env bash
# Synthesis run and timing summary
set -euo pipefail
cd "$(dirname "$0")/.."

fail() {
  echo "synth: FAIL: $*"
  exit 1
}

# Check the settings from tools/synth.mk
for name in SYNTH_TOP SYNTH_BUILD SYNTH_DIR SYNTH_PARAMS SYNTH_FILE_LIST SYNTH_INCLUDE \
  SYNTH_DEFINES SYNTH_RESET SYNTH_SDC SYNTH_CELL_LIBS SYNTH_MACRO_LIBS SYNTH_DONT_USE \
  SYNTH_THREADS; do
  [[ -n "${!name:-}" ]] || fail "$name is not set"
done
command -v gatesyn >/dev/null || fail "gatesyn is not on PATH"
[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set"
for file in $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS "$SYNTH_FILE_LIST" "$SYNTH_SDC"; do
  [[ -f "$file" ]] || fail "missing input $file"
done

# Find the top's source in the file list
top_file=$(grep -E "(^|/)${SYNTH_TOP}\.s?v$" "$SYNTH_FILE_LIST" | head -n 1 || true)
[[ -n "$top_file" && -f "$top_file" ]] || fail "$SYNTH_TOP is not in $SYNTH_FILE_LIST"

# Keep the build parameters that the top declares
# A unit taken as the top declares only some of the slice's parameters.
header=$(awk -v top="$SYNTH_TOP" '
  $0 ~ "^module " top "([^A-Za-z0-9_]|$)" { on = 1 }
  on { print }
  on && /^[[:space:]]*\)[[:space:]]*\(/ { exit }
' "$top_file")
params=()
for assignment in $SYNTH_PARAMS; do
  if grep -qE "parameter[[:space:]]+${assignment%%=*}([^A-Za-z0-9_]|$)" <<<"$header"; then
    params+=("$assignment")
  fi
done
export SYNTH_TOP_PARAMS="${params[*]}"

# Start from an empty output folder
rm -rf "$SYNTH_DIR"
mkdir -p "$SYNTH_DIR"
echo "$SYNTH_TOP_PARAMS" >"$SYNTH_DIR/params.txt"
log="$SYNTH_DIR/synth.log"
record="$SYNTH_DIR/run.json"
export TMPDIR=/tmp

echo "synth: $(gatesyn --version | head -n 1)"
echo "synth: $SYNTH_TOP, build $SYNTH_BUILD (${SYNTH_TOP_PARAMS:-default parameters}), output in $SYNTH_DIR"

# Run synthesis and the report step
start=$(date +%s)
set +e
gatesyn --run-record "$record" tools/synth.tcl 2>&1 | tee "$log" | grep --line-buffered '^synth: '
status=${PIPESTATUS[0]}
set -e
echo "synth: gatesyn ended with status $status after $(($(date +%s) - start)) s"

# Show the tool's errors and warnings
grep -E '^(ERROR|Warning):' "$log" | sort | uniq -c | sort -rn | head -n 20 || true

summary="$SYNTH_DIR/summary.txt"
if [[ $status -ne 0 ]]; then
  tail -n 20 "$log"
  fail "synthesis did not finish (status $status, see $log)"
fi
[[ -s "$summary" ]] || fail "no summary was written (see $log)"
grep -q '^result: ' "$summary" || fail "the summary has no result line"

# Add the tool's own estimate of the layout
estimate=$(grep -E '^Note: \[FLOW-040\] ' "$log" | tail -n 1 || true)
[[ -n "$estimate" ]] || fail "the log has no layout estimate (FLOW-040)"
echo "estimate: ${estimate#*\] }" >>"$summary"
cat "$summary"

# Fail on a clock that the path report or the estimate misses
grep -q '^result: setup met' "$summary" || exit 1
[[ "$estimate" == *" is met "* ]] || fail "the layout estimate misses the clock"
