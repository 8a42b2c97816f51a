#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the design, with eqy for a job in
# dv/mutants/equiv/<id>.eqy, a SymbiYosys miter for <id>.sby, or both.
# Usage: dv/mutants/prove.sh ID [JOBS]
set -euo pipefail
id=$1
jobs=${2:-4}
root=$(cd "$(dirname "$0")/../.." && pwd)
row=$(grep -P "^$id\t" "$root/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ _ file line _ _ old new <<<"$row"
work=$root/build/prove/$id
rm -rf "$work" && mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"
cp -r "$root/rtl" "$work/gate"
python3 - "$work/gate/${file#rtl/}" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1] != old:
    sys.exit("row does not match its line")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY
cp "$root"/dv/mutants/equiv/cm_*.sv "$work/"
cd "$work"
if [ -f "$root/dv/mutants/equiv/$id.sby" ]; then
  cp "$root/dv/mutants/equiv/$id.sby" "$root/dv/mutants/equiv/$id.v" "$work/"
  sby -f "$id.sby"
fi
if [ -f "$root/dv/mutants/equiv/$id.eqy" ]; then
  cp "$root/dv/mutants/equiv/$id.eqy" "$work/job.eqy"
  eqy -j "$jobs" -f job.eqy
fi
