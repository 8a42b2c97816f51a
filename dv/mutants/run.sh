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

# The simulator's forms of a failed check and of a compile error
. "$root/tools/sim_report.sh"

# Judges the log of the test that stopped: prints KILLED, NOBUILD or NOCHECK
# and the line that shows why. A kill needs a failed check of the simulator
# ($error, $fatal, an assertion or the watchdog), or a post-run check script
# that exits with 1 and no traceback. A compile error that names the mutated
# file before the run prints anything means the copy does not build.
judge_py='
import os, re, sys
log, test, copy, post_line, mutated, check_failed, build_error, build_note = sys.argv[1:]
lines = open(log, errors="replace").read().replace(copy + "/", "").splitlines()
stop = re.compile(r"\[Makefile:(\d+): test-" + re.escape(test) + r"\] (.*)")
stops = [m for m in map(stop.search, lines) if m]

# Output of the recipe line that failed, the last one make echoed
starts = [i for i, l in enumerate(lines) if l.startswith(f"cd build/{test} && ")]
first = starts[-1] + 1 if starts else 0
step = [l for l in lines[first:] if not l.startswith("make")]
last = step[-1] if step else "no output"

def verdict(word, line):
    print(word, line[:180])
    sys.exit()

if not stops:
    verdict("NOCHECK", last)
if stops[-1].group(1) == post_line:
    if stops[-1].group(2) == "Error 1" and not any(l.startswith("Traceback") for l in step):
        verdict("KILLED", next((l for l in step if "fail" in l.lower()), last))
    verdict("NOCHECK", last)
ran = False
for line in step:
    if re.match(check_failed, line):
        verdict("KILLED", line)
    error = re.match(build_error, line)
    if error and not ran and os.path.normpath(error.group(1)) == mutated:
        verdict("NOBUILD", line)
    ran = ran or not re.match(build_note + r"|\s|$", line)
verdict("NOCHECK", last)
'

run_row() {
  IFS=$'\t' read -r id unit file line class test old new <<<"$1"
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/include" "$root/tools" "$root/Makefile" "$dir/"
  rm -rf "$dir/dv/mutants"

  # Apply on the exact line, or report the row as stale
  if ! python3 "$root/dv/mutants/edit_line.py" "$dir/$file" "$line" "$old" "$new"; then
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
  # The control then runs the same miter with a fault planted beside the
  # mutant, and a control that is not caught leaves the proof without weight.
  if grep -q "^$id\b" "$proved" 2>/dev/null; then
    if ! timeout 1800 bash "$root/dv/mutants/prove.sh" "$id" >"$dir/prove.log" 2>&1; then
      echo "UNPROVED $id $unit $file:$line (dv/mutants/prove.sh $id did not pass: $dir/prove.log)"
    elif ! timeout 1800 bash "$root/dv/mutants/prove.sh" "$id" --control >"$dir/control.log" 2>&1; then
      echo "UNPROVED $id $unit $file:$line (the control of the proof was not caught, so it could not fail: $dir/control.log)"
    else
      echo "PROVED   $id $unit $file:$line (equivalent, dv/mutants/prove.sh $id, control caught)"
    fi
    return
  fi

  # Every test must exist in the copy's Makefile
  local known=" $(make -s -C "$dir" --no-print-directory list-tests) "
  for t in ${test//+/ }; do
    if [[ $known != *" $t "* ]]; then
      echo "NOTEST   $id $unit $file:$line (no test $t)"
      return
    fi
  done

  local rc=0 failed
  for t in ${test//+/ }; do
    timeout 900 make -C "$dir" --no-print-directory "test-$t" >"$dir/$t.log" 2>&1 || rc=$?
    cat "$dir/$t.log" >>"$dir/test.log"
    [ "$rc" -eq 0 ] || { failed=$t; break; }
  done
  if [ "$rc" -eq 0 ]; then
    if grep -q "^$id\b" "$waivers" 2>/dev/null; then
      echo "WAIVED   $id $unit $file:$line ($test)"
    else
      echo "SURVIVED $id $unit $file:$line ($test)"
    fi
    return
  fi
  if [ "$rc" -eq 124 ]; then
    echo "TIMEOUT  $id $unit $file:$line ($failed; a wall-clock time-out is no kill)"
    return
  fi

  # A kill needs a failed check in the log of the test that stopped
  local post_line verdict why
  # The recipe line of test-% that runs the post-run check
  post_line=$(grep -nF '$($*.post)' "$dir/Makefile" | cut -d: -f1)
  read -r verdict why < <(python3 -c "$judge_py" "$dir/$failed.log" "$failed" "$dir" "$post_line" "$file" \
    "$SIM_CHECK_FAILED" "$SIM_BUILD_ERROR" "$SIM_BUILD_NOTE")
  case $verdict in
    KILLED) echo "KILLED   $id $unit $file:$line ($failed: $why)" ;;
    NOBUILD) echo "NOBUILD  $id $unit $file:$line ($failed does not build in the simulator, row leaves the table: $why)" ;;
    *) echo "NOCHECK  $id $unit $file:$line ($failed stopped without a failed check: $why)" ;;
  esac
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
