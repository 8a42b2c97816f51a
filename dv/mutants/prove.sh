#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the design: the SymbiYosys miter
# dv/mutants/equiv/<id>.sby with its top <id>.v joins a copy of the RTL with
# and without the mutant. A row with no miter fails.
# Usage: dv/mutants/prove.sh ID
set -euo pipefail
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
job=$root/dv/mutants/equiv/$id
[ -f "$job.sby" ] && [ -f "$job.v" ] || { echo "no miter for $id: $job.sby and $job.v"; exit 1; }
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
cp "$root"/dv/mutants/equiv/cm_*.sv "$job.sby" "$job.v" "$work/"
cd "$work"
sby -f "$id.sby"
