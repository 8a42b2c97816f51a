#!/usr/bin/env bash
set -u
jobs=$1
build=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$build/coverage
logs=$out/logs
rm -rf "$out"
mkdir -p "$logs"
find "$build" -path "$build/vl-*/*/coverage.dat" -delete
start=$(date +%s)

# BUILD AND RUN
if ! make -C "$root" --no-print-directory -j "$jobs" cov-tests BUILD="$build"; then
  echo "coverage: a bench did not build"
  exit 1
fi
results=$(sort -k2 "$logs/results.txt")
echo "$(grep -c '^PASS' <<<"$results") tests passed under Verilator, $(grep -c '^FAIL' <<<"$results") failed"
for t in $(awk '$1 == "FAIL" {print $2}' <<<"$results"); do
  echo "FAIL  $t (log: $logs/$t.log; its counts are included)"
done
echo "benches built and tests run in $(($(date +%s) - start)) s"

# MERGE AND REPORT
mapfile -t data < <(find "$build" -path "$build/vl-*/*/coverage.dat" | sort)
if [ "${#data[@]}" -eq 0 ]; then
  echo "coverage: no test wrote coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" || exit 1
python3 "$root/dv/coverage/report.py" "$out/merged.dat" --root "$root" \
  --exclusions "$root/dv/coverage/exclusions.txt" \
  --covers $(grep -l 'cover property' "$root"/dv/checkers/*.sv) --out "$out" \
  --runs "${data[@]}"
status=$?
echo "coverage run took $(($(date +%s) - start)) s"
exit $status
