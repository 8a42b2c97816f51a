#!/usr/bin/env bash
set -euo pipefail

out=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

# Install the checker once
if ! command -v rumur >/dev/null; then
  apt-get update
  apt-get install -y rumur
fi

status=0
for model in "$@"; do
  rumur --output "$out/$model.c" "$here/$model.m"
  cc -std=c11 -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread

  # A run past five minutes counts as a failure
  start=$(date +%s)
  if timeout 300 "$out/$model" > "$out/$model.log" 2>&1 && grep -q "No error found" "$out/$model.log"; then
    result=passed
  else
    result=failed
    status=1
  fi
  seconds=$(( $(date +%s) - start ))
  counts=$(grep "rules fired in" "$out/$model.log" | tr -s ' \t' ' ' || true)
  echo "$model: $result,${counts:- no summary}, wall ${seconds} s"
done
exit $status
