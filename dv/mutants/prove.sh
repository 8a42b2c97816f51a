#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the design: the SymbiYosys miter
# dv/mutants/equiv/<id>.sby joins a copy of the RTL with and without the
# mutant under a top of its own (<id>.v) or one shared by its kind of proof
# (prove_*.v). A row with no miter fails.
# With --control, the same miter runs with the planted fault of
# dv/mutants/equiv/<id>.control on top of the mutant. It must not pass, and
# the assertion that opens the comment line of that file must fail.
# Usage: dv/mutants/prove.sh ID [--control]
set -euo pipefail
id=$1
control=${2-}
[ -z "$control" ] || [ "$control" = --control ] || { echo "usage: $0 ID [--control]"; exit 1; }
root=$(cd "$(dirname "$0")/../.." && pwd)
job=$root/dv/mutants/equiv/$id
[ -f "$job.sby" ] || { echo "no miter for $id: $job.sby"; exit 1; }
row=$(grep -P "^$id\t" "$root/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ _ file line _ _ old new <<<"$row"
work=$root/build/prove/$id
[ "$control" = --control ] && work=$work-control

# Replace line LINE of FILE, which must read OLD, by NEW
apply() {
  python3 "$root/dv/mutants/edit_line.py" "$@" || { echo "edit does not match its line: $1:$2"; exit 1; }
}

rm -rf "$work" && mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"
cp -r "$root/rtl" "$work/gate"
apply "$work/gate/${file#rtl/}" "$line" "$old" "$new"
cp "$root"/dv/mutants/equiv/*.v "$root"/dv/mutants/equiv/cm_*.sv "$job.sby" "$work/"
cd "$work"

if [ "$control" != --control ]; then
  sby -f "$id.sby"
  exit
fi

# CONTROL
[ -f "$job.control" ] || { echo "no control for $id: $job.control"; exit 1; }
expect=$(sed -n '1s/^# *\([A-Za-z0-9_]*\):.*/\1/p' "$job.control")
[ -n "$expect" ] || { echo "$job.control names no assertion"; exit 1; }
IFS=$'\t' read -r file line old new < <(grep -v '^#' "$job.control") || { echo "$job.control holds no edit"; exit 1; }
apply "$work/gate/${file#rtl/}" "$line" "$old" "$new"
rc=0
sby -f "$id.sby" || rc=$?
failed=$(grep -oP 'Assert failed in \S+ \K\S+' "$id/logfile.txt" | sort -u | xargs || true)
echo "control of $id: sby returned $rc, failed assertions: ${failed:-none}"
case $rc in
  2 | 4) ;;
  *) echo "control of $id not caught: the miter must fail or stay undecided"; exit 1 ;;
esac
grep -qw "$expect" <<<"$failed" || { echo "control of $id not caught by $expect"; exit 1; }
echo "control of $id caught by $expect"
