#!/bin/bash
# Draw planted-fault lines for the mutant table
#
# Usage: scripts/draw_mutants.sh COUNT UNIT...
# Appends COUNT new rows, half on control lines and half on datapath lines,
# drawn with shuf from the named units' RTL. Existing rows are kept.
set -euo pipefail
count="$1"
shift
table=dv/mutants/mutants.tsv
seed_file=dv/mutants/draw_seed

if [ ! -f "$table" ]; then
  printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
fi
seed=$(cat "$seed_file" 2>/dev/null || echo 1)
next_id=$(($(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table") + 1))

# Seeded byte stream for shuf, as the coreutils manual suggests
random_bytes() {
  openssl enc -aes-256-ctr -pass pass:"ntv-mutants-$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# List candidate lines: statements with an operator the fault list can change
candidates=$(mktemp)
for unit in "$@"; do
  while read -r file; do
    awk -v unit="$unit" -v file="$file" '
      /^[[:space:]]*\/\// { next }
      /assert|assume|cover|\$display|\$error|\$fatal|localparam|parameter|typedef|import|input|output/ { next }
      /(==|!=|<=|>=|&&|\|\||[^<]<[^<=]|[^>]>[^>=]| \+ | - |1'"'"'b[01]|!)/ {
        kind = ($0 ~ /(if|case|state|valid|ready|busy|done|full|empty|count|ptr|last|first|req|grant|ack)/) ? "control" : "data"
        printf "%s\t%s\t%d\t%s\n", unit, file, NR, kind
      }' "$file"
  done < <(grep -v '^-f' "rtl/$unit/ntv_$unit.f" | grep '\.sv$')
done > "$candidates"

# Drop lines already in the table
awk -F'\t' 'NR == FNR { if (FNR > 1) seen[$3 ":" $4] = 1; next } !(($2 ":" $3) in seen)' "$table" "$candidates" > "$candidates.new"

# Shuffle each kind once; take lines in that order until half the count has a fault
half=$((count / 2))
for kind in control data; do
  want=$half
  [ "$kind" = data ] && want=$((count - half))
  taken=0
  while IFS=$'\t' read -r unit file line _; do
    [ "$taken" -ge "$want" ] && break
    old=$(sed -n "${line}p" "$file")
    # Pick the fault from the fixed operator list, first match on the line
    new=$(python3 scripts/mutate_line.py "$old")
    [ -z "$new" ] && continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$unit" "$file" "$line" "$kind" \
      "$(echo "$old" | sed 's/^[[:space:]]*//')" "$(echo "$new" | sed 's/^[[:space:]]*//')" "test-$unit" >> "$table"
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done < <(grep -P "\t$kind\$" "$candidates.new" | shuf --random-source=<(random_bytes))
done
rm -f "$candidates" "$candidates.new"
echo "draw: $(($(wc -l < "$table") - 1)) rows in $table"
