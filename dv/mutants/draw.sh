#!/usr/bin/env bash
# Draws COUNT one-line faults in UNIT's RTL and appends them to the mutant table.
# Usage: dv/mutants/draw.sh UNIT COUNT TEST [SEED]
# CLASS=data or CLASS=control draws from one class only, to keep the table
# half control over all units.
set -euo pipefail
unit=$1
count=$2
test=$3
seed=${4:-$unit}
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
cd "$root"

# Fixed operator list: pattern and replacement, first match in the line
operators=(
  ' == @@ != '
  ' != @@ == '
  ' && @@ || '
  ' || @@ && '
  ' < @@ <= '
  ' >= @@ > '
  ' + @@ - '
  ' - @@ + '
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  '(!@@('
  ' & @@ | '
  ' | @@ & '
  '~@@'
)

control_re='(\bif\b|\bcase\b|state|valid|ready|busy|done|_en\b|\bok\b|take|grant|gnt|req)'
code_re=" == | != | && | \|\| | < | >= | \+ | - |1'b1|1'b0|\(!| & | \| |~"

rng() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null; }

# Units of the CTR_DRBG engine share rtl/drbg, one file prefix each
files=$(ls rtl/"$unit"/*.v 2>/dev/null || ls rtl/drbg/cm_"$unit"*.v)
candidates=$(grep -HnE "$code_re" $files |
  grep -vE ':[0-9]+:\s*(//|localparam|parameter|input|output|wire\s*\[|reg\s*\[|`|for\s*\()' || true)
control=$(grep -E "$control_re" <<<"$candidates" || true)
data=$(grep -vE "$control_re" <<<"$candidates" || true)
n_control=$(((count + 1) / 2))
case ${CLASS:-} in
  data) n_control=0 ;;
  control) n_control=$count ;;
esac
n_data=$((count - n_control))
picked=$( (shuf -n "$n_control" --random-source=<(rng "$seed-c") <<<"$control"
  shuf -n "$n_data" --random-source=<(rng "$seed-d") <<<"$data") | grep -v '^$' || true)

[ -f "$table" ] || printf '# Deliberate test bugs: one-line RTL faults, each applied to a copy of the RTL and run against its test.\n# id\tunit\tfile\tline\tclass\ttest\told\tnew\n' >"$table"
next=$(($(grep -vc '^#' "$table" || true) + 1))

while IFS= read -r hit; do
  file=${hit%%:*}
  rest=${hit#*:}
  line=${rest%%:*}
  old=${rest#*:}
  class=data
  grep -qE "$control_re" <<<"$old" && class=control
  new=
  for op in $(printf '%s\n' "${!operators[@]}" | shuf --random-source=<(rng "$seed-$file-$line")); do
    pat=${operators[$op]%%@@*}
    rep=${operators[$op]#*@@}
    if [[ "$old" == *"$pat"* ]]; then
      new=${old/"$pat"/"$rep"}
      break
    fi
  done
  [ -n "$new" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$class" "$test" "$old" "$new" >>"$table"
  next=$((next + 1))
done <<<"$picked"
