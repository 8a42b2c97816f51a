#!/usr/bin/env bash
# Runs the named tests in parallel and prints one line per test and a total.
# Tests listed under "Failing tests" in the known-issues document may fail
# without failing the suite.
set -u
jobs=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
logs=$root/build/logs
mkdir -p "$logs"
known=$(awk '/^Failing tests$/ {on = 1; rules = 0; next}
  on && /^=+$/ {if (++rules == 2) on = 0; next}
  on && /^- ``[a-z0-9_]+``/ {gsub(/^- ``|``.*$/, ""); print}' "$root/doc/known_issues.rst")

run_one() {
  local t=$1 verdict=FAIL start=$SECONDS
  make -C "$root" --no-print-directory "test-$t" >"$logs/$t.log" 2>&1 && verdict=PASS
  echo "$verdict $t $((SECONDS - start))"
}
export -f run_one
export root logs

results=$(printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
pass=0
fail=0
xfail=0
while read -r verdict t took; do
  [ -z "$t" ] && continue
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    if grep -qx "$t" <<<"$known"; then
      echo "PASS  $t $took s (listed as a known failure; remove it from the list)"
    else
      echo "PASS  $t $took s"
    fi
  elif grep -qx "$t" <<<"$known"; then
    xfail=$((xfail + 1))
    echo "KNOWN $t $took s (log: build/logs/$t.log)"
  else
    fail=$((fail + 1))
    echo "FAIL  $t $took s (log: build/logs/$t.log)"
    tail -n 20 "$logs/$t.log" | sed 's/^/      /'
  fi
done < <(sort -k2 <<<"$results")
echo "known failures: $xfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ $((pass + xfail)) -gt 0 ]
