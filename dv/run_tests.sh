#!/usr/bin/env bash
# Runs the named tests in parallel and prints one line per test and a total.
# Tests listed under "Failing tests" in the known-issues document may fail
# without failing the suite.
# Usage: dv/run_tests.sh JOBS LOG_FOLDER TEST...
set -u
jobs=$1
logs=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$logs"
rm -f "$logs/results.txt"
known=$(awk '/^Failing tests$/ {on = 1; rules = 0; next}
  on && /^=+$/ {if (++rules == 2) on = 0; next}
  on && /^- ``[a-z0-9_]+``/ {gsub(/^- ``|``.*$/, ""); print}' "$root/doc/known_issues.rst")

# Started from a make with job slots, the runs take their slots from it
slots=(-j "$jobs")
[[ "${MAKEFLAGS-}" == *jobserver* ]] && slots=()
make -C "$root" --no-print-directory "${slots[@]}" TEST_LOGS="$logs" $(printf 'test-log-%s ' "$@")
ran=$?

pass=0
fail=0
xfail=0
for t in $(printf '%s\n' "$@" | sort); do
  read -r verdict took < <(awk -v t="$t" '$2 == t {print $1, $3}' "$logs/results.txt" 2>/dev/null)
  if [ -z "${verdict-}" ]; then
    fail=$((fail + 1))
    echo "FAIL  $t (not run)"
  elif [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    if grep -qx "$t" <<<"$known"; then
      echo "PASS  $t $took s (listed as a known failure; remove it from the list)"
    else
      echo "PASS  $t $took s"
    fi
  elif grep -qx "$t" <<<"$known"; then
    xfail=$((xfail + 1))
    echo "KNOWN $t $took s (log: $logs/$t.log)"
  else
    fail=$((fail + 1))
    echo "FAIL  $t $took s (log: $logs/$t.log)"
    tail -n 20 "$logs/$t.log" | sed 's/^/      /'
  fi
  verdict=
done
[ "$ran" -eq 0 ] || echo "the test make stopped with status $ran"
echo "known failures: $xfail"
echo "$pass passed, $fail failed"
[ "$ran" -eq 0 ] && [ "$fail" -eq 0 ] && [ $((pass + xfail)) -gt 0 ]
