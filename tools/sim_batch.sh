#!/usr/bin/env bash
# One simulator build, many runs: sim_batch.sh OUT LIST [compile words...]
# LIST rows are "name seed words...". Each run leaves OUT/name.log and OUT/name.rc (124 for a timeout).
set -euo pipefail

out=$1
list=$2
shift 2
jobs=${SIM_JOBS:-$(nproc)}
timeout=${SIM_TIMEOUT:-600}

mkdir -p "$out"
rm -rf "$out/batch"
lanes="$out/lanes.txt"
awk 'NF { printf "--seed %s", $2; for (i = 3; i <= NF; i++) printf " %s", $i; print "" }' "$list" >"$lanes"

status=0
poppy batch --plain "$@" --lanes "$lanes" --out "$out/batch" -j "$jobs" --timeout "$timeout" \
  >"$out/batch.log" 2>&1 || status=$?

row=0
while read -r name _; do
  [ -n "$name" ] || continue
  dir="$out/batch/rows/$row"
  cat "$dir/stdout" "$dir/stderr" >"$out/$name.log" 2>/dev/null || cat "$out/batch.log" >"$out/$name.log"
  record=$(awk -v row="$row" '$1 == row { $1 = ""; print }' "$out/batch/records.txt" 2>/dev/null || true)
  case "$record" in
    *"EXIT status="*) rc=${record##*status=} ;;
    *timeout*) rc=124 ;;
    *) rc=125 ;;
  esac
  echo "$rc" >"$out/$name.rc"
  # A row's file writes land in its own folder, so put them where the testbench meant them
  [ ! -d "$dir/files" ] || cp -r "$dir/files/." .
  [ ! -d "$dir/root" ] || cp -r "$dir/root/." /
  row=$((row + 1))
done <"$list"

# A failed build leaves no rows behind, so its log goes to every run
if [ "$status" -ne 0 ] && grep -q ", 0 compiles" "$out/batch.log"; then
  for rc_file in "$out"/*.rc; do echo 126 >"$rc_file"; done
fi
exit 0
