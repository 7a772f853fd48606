#!/usr/bin/env bash
# Draw RTL lines for mutation and pick a fault for each
#
# Usage: draw_mutants.sh COUNT [SEED]
# Appends COUNT rows to dv/mutants/mutants.tsv, half on control lines and half
# on datapath lines, drawn with shuf across the seven units. Rows already in the
# table are never redrawn or removed.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
count=${1:?count}
seed=${2:-20261220}
table=dv/mutants/mutants.tsv
units="tx rbuf rx lrsm rrsm init csr"

# Fixed operator list: old token, new token
operators=$'==\t!=\n!=\t==\n&&\t||\n||\t&&\n >= \t > \n > \t >= \n < \t <= \n + 1\t + 2\n - 1\t - 2\n1\'b1\t1\'b0\n1\'b0\t1\'b1\n ~\t \n & \t | \n | \t & \n ^ \t & '

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# List candidate lines as unit, file, line, class
candidates=$(mktemp)
for unit in $units; do
  for file in rtl/tlr_${unit}.v rtl/tlr_${unit}_*.v; do
    [ -f "$file" ] || continue
    awk -v file="$file" -v unit="$unit" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(wire|reg|input|output|localparam|parameter|integer|genvar|`include|module|endmodule)/ { next }
      /(==|!=|&&|\|\|| >= | > | < | \+ 1| - 1|1.b1|1.b0| ~| & | \| | \^ )/ {
        class = ($0 ~ /(if \(|case|\?|==|!=|&&|\|\|| >= | > | < )/) ? "control" : "data"
        printf "%s\t%s\t%d\t%s\n", unit, file, NR, class
      }' "$file"
  done
done > "$candidates"

[ -f "$table" ] || printf '# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL by make mutants, never to the product.\n# id\tfile\tline\tclass\told\tnew\ttest\tanchor\n' > "$table"
next_id=$(awk -F'\t' '!/^#/ { n = substr($1, 2) + 0; if (n > last) last = n } END { print last + 0 }' "$table")

# Find the lines of the rows already drawn, which edits since their draw may have moved
taken=$(mktemp)
python3 scripts/mutant_lines.py | awk -F'\t' '$3 != "gone" { print $2 "\t" $3 }' > "$taken"

# Draw half control and half data lines, skipping lines already drawn
half=$(( count / 2 ))
drawn=$(mktemp)
for class in control data; do
  want=$half
  [ "$class" = data ] && want=$(( count - half ))
  [ "$want" -gt 0 ] || continue
  awk -F'\t' -v class="$class" '$4 == class' "$candidates" \
    | while IFS=$'\t' read -r unit file line cls; do
        grep -qxF "$file"$'\t'"$line" "$taken" || printf '%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$cls"
      done \
    | shuf --random-source=<(random_source "$seed-$class") -n "$want" >> "$drawn" || true
done

# Pick the first operator of the fixed list that applies to each line
while IFS=$'\t' read -r unit file line class; do
  text=$(sed -n "${line}p" "$file")
  applicable=$(printf '%s\n' "$operators" | while IFS=$'\t' read -r old new; do
    case "$text" in *"$old"*) printf '%s\t%s\n' "$old" "$new" ;; esac
  done)
  [ -n "$applicable" ] || continue
  pick=$(printf '%s\n' "$applicable" | shuf --random-source=<(random_source "$seed-$file-$line") -n 1)
  old=${pick%%$'\t'*}
  new=${pick#*$'\t'}
  old_line=$(printf '%s' "$text" | sed 's/^[[:space:]]*//')
  new_line=$(printf '%s' "$old_line" | awk -v o="$old" -v n="$new" '{ i = index($0, o); print substr($0, 1, i - 1) n substr($0, i + length(o)) }')
  anchor=$(python3 scripts/mutant_lines.py --anchor "$file" "$line")
  next_id=$(( next_id + 1 ))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s%s\n' "$next_id" "$file" "$line" "$class" "$old_line" "$new_line" "unit_$unit" \
    "${anchor:+$'\t'$anchor}" >> "$table"
  echo "draw: M$(printf '%02d' $next_id) $file:$line ($class)"
done < "$drawn"
rm -f "$candidates" "$drawn" "$taken"
python3 scripts/mutant_lines.py > /dev/null
echo "draw: table $table now holds $(grep -vc '^#' "$table") rows"
