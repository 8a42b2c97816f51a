#!/usr/bin/env bash
# Applies each mutant of the given units to a copy of the tree and runs its
# test, or its proof of equivalence.
# Usage: dv/mutants/run.sh JOBS UNIT...
#        dv/mutants/run.sh --row ROW_FILE (one row of the table, from ROW_FILE)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.txt
proved=$root/dv/mutants/proved.txt
work=$root/build/mutants

# Replace line LINE of FILE, which must read OLD, by NEW
apply_py='
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1] != old:
    sys.exit(1)
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
'

run_row() {
  IFS=$'\t' read -r id unit file line class test old new <<<"$1"
  local dir=$work/$id
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/include" "$root/tools" "$root/Makefile" "$dir/"
  rm -rf "$dir/dv/mutants"

  # Apply on the exact line, or report the row as stale
  if ! python3 -c "$apply_py" "$dir/$file" "$line" "$old" "$new"; then
    echo "STALE    $id $unit $file:$line (line changed; row leaves the table)"
    return
  fi

  # Units of the CTR_DRBG engine keep their file lists beside their RTL
  # and take the library whole.
  local sources=(-F "$dir/rtl/$unit.f")
  [ -f "$dir/rtl/$unit.f" ] || sources=(-I"$dir/rtl/include" -F "$dir/rtl/drbg/$unit.f" "$dir"/rtl/lib/*.v)
  if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module "cm_$unit" \
    "${sources[@]}" "$dir"/rtl/sim/*.v >"$dir/build.log" 2>&1; then
    echo "NOBUILD  $id $unit $file:$line (does not build; row leaves the table)"
    return
  fi

  # Proved equivalent by dv/mutants/prove.sh, which runs again on every
  # run; a proof that fails, stays undecided or runs out of time is no proof.
  if grep -q "^$id\b" "$proved" 2>/dev/null; then
    if timeout 1800 bash "$root/dv/mutants/prove.sh" "$id" >"$dir/prove.log" 2>&1; then
      echo "PROVED   $id $unit $file:$line (equivalent, dv/mutants/prove.sh $id)"
    else
      echo "UNPROVED $id $unit $file:$line (dv/mutants/prove.sh $id did not pass: $dir/prove.log)"
    fi
    return
  fi

  local rc=0
  for t in ${test//+/ }; do
    timeout 900 make -C "$dir" --no-print-directory "test-$t" >>"$dir/test.log" 2>&1 || { rc=$?; break; }
  done
  if [ "$rc" -eq 0 ]; then
    if grep -q "^$id\b" "$waivers" 2>/dev/null; then
      echo "WAIVED   $id $unit $file:$line ($test)"
    else
      echo "SURVIVED $id $unit $file:$line ($test)"
    fi
  else
    if [ "$rc" -eq 124 ]; then
      echo "TIMEOUT  $id $unit $file:$line ($test; a wall-clock time-out is no kill)"
    else
      echo "KILLED   $id $unit $file:$line ($test)"
    fi
  fi
}

# ONE ROW
# The run of every row below calls this, one make target per row
if [ "${1-}" = --row ]; then
  run_row "$(cat "$2")"
  exit 0
fi

# EVERY ROW OF THE UNITS
jobs=$1
shift
rm -rf "$work"
mkdir -p "$work/rows"
units_re="^($(IFS='|'; echo "$*"))$"
rows=$(grep -v '^#' "$table" | awk -F'\t' -v re="$units_re" '$2 ~ re')
[ -n "$rows" ] || { echo "no mutant rows for: $*"; exit 1; }

ids=()
while IFS= read -r row; do
  id=${row%%$'\t'*}
  printf '%s\n' "$row" >"$work/rows/$id.tsv"
  ids+=("$id")
done <<<"$rows"
{
  echo "all: ${ids[*]}"
  for id in "${ids[@]}"; do
    printf '%s:\n\t+@bash %s --row %s >%s\n' "$id" "$root/dv/mutants/run.sh" "$work/rows/$id.tsv" "$work/rows/$id.result"
  done
} >"$work/rows.mk"

# Started from a make with job slots, the rows take their slots from it
slots=(-j "$jobs")
[[ "${MAKEFLAGS-}" == *jobserver* ]] && slots=()
make -f "$work/rows.mk" --no-print-directory "${slots[@]}" all
ran=$?

results=$(for id in "${ids[@]}"; do
  if [ -s "$work/rows/$id.result" ]; then
    cat "$work/rows/$id.result"
  else
    echo "NOTRUN   $id (the row gave no result)"
  fi
done)
sort -k2 <<<"$results"
killed=$(grep -c '^KILLED' <<<"$results")
waived=$(grep -c '^WAIVED' <<<"$results")
proven=$(grep -c '^PROVED' <<<"$results")
bad=$(grep -cvE '^(KILLED|WAIVED|PROVED)' <<<"$results")
echo "mutants: $killed killed, $proven proved equivalent, $waived waived, $bad not killed"
[ "$ran" -eq 0 ] && [ "$bad" -eq 0 ]
