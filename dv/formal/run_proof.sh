#!/usr/bin/env bash
# Run one proof and print its result line
set -u
name=$1
out=$2
limit=${3:-600}
sby_file=dv/formal/$name.sby

mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby_file")
mkdir -p "$out"

# Run the proof under a wall-clock limit
echo "start $name ($mode, $engine)"
start=$(date +%s)
(cd dv/formal && TMPDIR=/tmp timeout "$limit" sby -f "$name.sby" -d "../../$out/$name") >"$out/$name.log" 2>&1
rc=$?
took=$(( $(date +%s) - start ))

# Map the exit code to a result
case $rc in
  0) result=pass ;;
  2) result=FAIL ;;
  4) result=UNDECIDED ;;
  8 | 124) result=TIMEOUT ;;
  *) result=ERROR ;;
esac
if [[ $rc -eq 0 && $mode == prove ]]; then
  bound=unbounded
else
  bound="depth $depth"
fi

printf '%-12s %-9s %-16s %-10s %5d s\n' "$name" "$result" "$engine" "$bound" "$took"
if [[ $rc -ne 0 ]]; then
  grep -E 'failed assertion|ERROR|Unexpected' "$out/$name.log" | head -n 3 | sed 's/^/    /'
  exit 1
fi
