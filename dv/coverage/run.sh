#!/usr/bin/env bash
set -u
jobs=$1
build=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$build/coverage
logs=$out/logs
rm -rf "$out"
mkdir -p "$logs"
find "$build" -path "$build/vl-*/*/coverage.dat" -delete 2>/dev/null
start=$(date +%s)
status=0

# Tests listed under "Failing tests" in the known-issues document may fail
known=$(awk '/^Failing tests$/ {on = 1; rules = 0; next}
  on && /^=+$/ {if (++rules == 2) on = 0; next}
  on && /^- ``[a-z0-9_]+``/ {gsub(/^- ``|``.*$/, ""); print}' "$root/doc/known_issues.rst")

mapfile -t plan < <(make -C "$root" -s --no-print-directory cov-list BUILD="$build")
if [ "${#plan[@]}" -eq 0 ]; then
  echo "coverage: no tests to run"
  exit 1
fi

# BUILD AND RUN
# Started from a make with job slots, the builds and runs take their slots from it
slots=(-j "$jobs")
[[ "${MAKEFLAGS-}" == *jobserver* ]] && slots=()
TIMEFORMAT="benches built and tests run in %R s, with %U s user and %S s system CPU time"
time {
  make -C "$root" --no-print-directory -k "${slots[@]}" cov-builds BUILD="$build"
  built=$?
  make -C "$root" --no-print-directory -k "${slots[@]}" cov-tests BUILD="$build"
}
if [ $? -ne 0 ] || [ "$built" -ne 0 ]; then
  echo "coverage: a bench did not build"
  status=1
fi

# RESULTS
pass=0
fail=0
xfail=0
unrun=()
data=()
for entry in "${plan[@]}"; do
  read -r t bench <<<"$entry"
  verdict=$(awk -v t="$t" '$2 == t {print $1}' "$logs/results.txt" 2>/dev/null)
  if [ -z "$verdict" ]; then
    unrun+=("$t")
    status=1
    continue
  fi
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    grep -qx "$t" <<<"$known" && echo "PASS  $t (listed as a known failure; remove it from the list)"
  elif grep -qx "$t" <<<"$known"; then
    xfail=$((xfail + 1))
    echo "KNOWN $t (log: $logs/$t.log)"
  else
    fail=$((fail + 1))
    echo "FAIL  $t (log: $logs/$t.log)"
    tail -n 20 "$logs/$t.log" | sed 's/^/      /'
    status=1
  fi
  dat=$build/vl-$bench/$t/coverage.dat
  if [ -s "$dat" ]; then
    data+=("$dat")
  else
    echo "coverage: $t wrote no coverage data"
    status=1
  fi
done
[ "${#unrun[@]}" -gt 0 ] && echo "not run, because their benches did not build: ${unrun[*]}"
echo "under Verilator: $pass passed, $fail failed, $xfail known failures, ${#unrun[@]} not run"
echo "longest runs: $(sort -k3,3nr "$logs/results.txt" 2>/dev/null | head -n 6 | awk '{printf "%s %s s, ", $2, $3}')"

# MERGE AND REPORT
# Companion runs of a pre step add their counts too.
mapfile -t extra < <(find "$build" -path "$build/vl-*/*/coverage.dat" | sort)
mapfile -t data < <(printf '%s\n' "${data[@]}" "${extra[@]}" | sort -u)
if [ "${#data[@]}" -eq 0 ] || [ -z "${data[0]}" ]; then
  echo "coverage: no test wrote coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" || exit 1
python3 "$root/dv/coverage/report.py" "$out/merged.dat" --root "$root" \
  --exclusions "$root/dv/coverage/exclusions.txt" --plan "$root/doc/test_plan.rst" \
  --covers $(grep -l 'cover property' "$root"/dv/checkers/*.sv) --out "$out" \
  --tests $(make -C "$root" -s --no-print-directory list-tests) --runs "${data[@]}" || status=1
echo "coverage run took $(($(date +%s) - start)) s"
exit $status
