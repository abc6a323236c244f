#!/usr/bin/env bash
# Equivalence of a netlist to its RTL: equiv.sh DIR TOP FILE_LIST NETLIST STAGES
# EQUIV_LIBS, EQUIV_CLOCKS, EQUIV_WALL_S, EQUIV_THREADS and EQUIV_GOLDEN_X come from tools.mk. Exit 0 only
# for a proof.
set -euo pipefail

dir=$1
top=$2
list=$3
netlist=$4
stages=$5
here=$(cd "$(dirname "$0")" && pwd -P)

for file in "$list" "$netlist"; do
  [ -s "$file" ] || { echo "equiv: missing or empty $file"; exit 4; }
done
[ -s "$stages/ladder.txt" ] || { echo "equiv: no stages folder at $stages"; exit 4; }

# The checker refuses links and inputs in its own folder, so copies go one folder below a real path
rm -rf "$dir"
mkdir -p "$dir/in"
dir=$(cd "$dir" && pwd -P)
cp -L "$netlist" "$dir/in/netlist.v"
cp -rL "$stages" "$dir/in/stages"

# Reference
libs=()
for lib in $EQUIV_LIBS; do libs+=(--lib "$lib"); done
gatesyn ref --top "$top" "${libs[@]}" -o "$dir/in/ref.v" --findings "$dir/in/ref.findings" -F "$list" \
  >"$dir/ref.log" 2>&1 || { cat "$dir/ref.log"; echo "equiv: the reference was not written"; exit 4; }

# Under dont_care the log names what the reference leaves open
if [ "${EQUIV_GOLDEN_X:-free}" != free ]; then
  echo "equiv: golden_x: $EQUIV_GOLDEN_X, with these x findings of the reference:"
  grep -E '^(x|z|undriven|full_case|parallel_case|warning) ' "$dir/in/ref.findings" || echo "  none"
fi

# Job
quoted() { local out=""; for word in "$@"; do out+="${out:+, }'$word'"; done; echo "$out"; }
sed -e "s|@TOP@|$top|g" -e "s|@LIBS@|$(quoted $EQUIV_LIBS)|" -e "s|@CLOCKS@|$(quoted $EQUIV_CLOCKS)|" \
  -e "s|@THREADS@|$EQUIV_THREADS|" -e "s|@WALL_S@|$EQUIV_WALL_S|" -e "s|@GOLDEN_X@|${EQUIV_GOLDEN_X:-free}|" \
  "$here/equiv_job.yaml.in" >"$dir/job.yaml"

# Check
cd "$dir"
start=$(date +%s)
status=0
eqcheck --config job.yaml >run.log 2>&1 || status=$?
echo $(($(date +%s) - start)) >wall_seconds.txt
echo "$status" >exit_code.txt
tail -n 20 run.log
case $status in
  0) echo "equiv: $top proved equal to its RTL" ;;
  1) echo "equiv: $top differs from its RTL (exit 1)" ;;
  2) echo "equiv: no answer within the budget (exit 2), which fails" ;;
  *) echo "equiv: the check did not run (exit $status)" ;;
esac
exit "$status"
