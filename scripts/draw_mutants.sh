#!/bin/bash
# Draw planted-fault lines for the mutant table
#
# Usage: scripts/draw_mutants.sh COUNT UNIT...
#        scripts/draw_mutants.sh --kinds UNIT...
#        scripts/draw_mutants.sh --sample COUNT RESULTS
# The first form appends COUNT rows, half on control lines and half on datapath lines, drawn
# from the named units' RTL with the first operator list. The second form gives each unit one
# row of every fault kind it lacks (control, arithmetic, boundary, error, parity), then control,
# arithmetic and boundary rows until it holds five, with the kind's own operator list of
# scripts/mutate_line.py. Lines are drawn with shuf from a stream seeded by dv/mutants/draw_seed.
# Existing rows are kept. The third form writes the CI sample: rows that a results file of
# make mutants-all shows killed by their unit's own tests, two per unit, then others until COUNT,
# each in shuf order.
set -euo pipefail
table=dv/mutants/mutants.tsv
seed_file=dv/mutants/draw_seed
header='# Deliberate test bugs. scripts/run_mutants.sh applies each row to a copy of the tree, never to the product.'

if [ ! -f "$table" ]; then
  printf '%s\nid\tunit\tfile\tline\tkind\told\tnew\ttest\n' "$header" >"$table"
fi
seed=$(cat "$seed_file" 2>/dev/null || echo 1)
next_id=$(($(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table") + 1))

# Seeded byte stream for shuf, as the coreutils manual suggests
random_bytes() {
  openssl enc -aes-256-ctr -pass pass:"ntv-mutants-$seed$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

unit_files() {
  grep -v '^-f' "rtl/$1/ntv_$1.f" | grep '\.sv$'
}

# Append one row
add_row() {
  local unit=$1 file=$2 line=$3 kind=$4 old=$5 new=$6
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$unit" "$file" "$line" "$kind" \
    "$(echo "$old" | sed 's/^[[:space:]]*//')" "$(echo "$new" | sed 's/^[[:space:]]*//')" \
    "test-$unit" >>"$table"
  echo "draw: M$next_id $unit $kind $file:$line"
  next_id=$((next_id + 1))
}

# Kinds of a unit's rows, from the text each row changes
unit_kinds() {
  awk -F'\t' -v unit="$1" '$2 == unit { print $6 "\t" $7 }' "$table" |
    while IFS=$'\t' read -r old new; do
      python3 scripts/mutate_line.py --classify "$old" "$new"
    done
}

# Draw one line of a kind from a unit, skipping lines already in the table
draw_kind() {
  local unit=$1 kind=$2 file line old new
  while IFS=$'\t' read -r file line; do
    if awk -F'\t' -v file="$file" -v line="$line" '$3 == file && $4 == line { found = 1 } END { exit !found }' "$table"; then
      continue
    fi
    old=$(sed -n "${line}p" "$file")
    new=$(python3 scripts/mutate_line.py --kind "$kind" "$old")
    [ -z "$new" ] && continue
    add_row "$unit" "$file" "$line" "$kind" "$old" "$new"
    return 0
  done < <(python3 scripts/mutate_line.py --candidates "$kind" $(unit_files "$unit") |
    shuf --random-source=<(random_bytes "-$unit-$kind-$(awk -F"\t" -v unit="$unit" "\$2 == unit" "$table" | wc -l)"))
  echo "draw: $unit has no line of kind $kind"
  return 1
}

if [ "${1:-}" = "--sample" ]; then
  count=$2
  results=$3
  sample=dv/mutants/ci_sample.txt
  killed=$(mktemp)
  # Rows killed by the unit's own target, with their unit
  while read -r id verdict _ how _; do
    [ "$verdict" = KILLED ] || continue
    unit=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
    [ "$how" = "(test-$unit)" ] && printf '%s\t%s\n' "$id" "$unit"
  done <"$results" | shuf --random-source=<(random_bytes "-sample") >"$killed"
  {
    echo "# CI sample of mutants.tsv: rows killed by their unit's own tests, two per unit and then others, drawn by scripts/draw_mutants.sh --sample"
    awk -F'\t' '++taken[$2] <= 2 { print $1 "\t" $2 }' "$killed" >"$killed.first"
    cat "$killed.first"
    grep -v -x -F -f "$killed.first" "$killed" | head -n $((count - $(wc -l <"$killed.first")))
  } >"$sample"
  rm -f "$killed" "$killed.first"
  echo "draw: $(grep -vc '^#' "$sample") rows in $sample"
  exit 0
fi

if [ "${1:-}" = "--kinds" ]; then
  shift
  for unit in "$@"; do
    have=$(unit_kinds "$unit")
    for kind in control arithmetic boundary error parity; do
      grep -qx "$kind" <<<"$have" || draw_kind "$unit" "$kind" || true
    done
    for kind in control arithmetic boundary control arithmetic boundary; do
      [ "$(awk -F'\t' -v unit="$unit" '$2 == unit' "$table" | wc -l)" -ge 5 ] && break
      draw_kind "$unit" "$kind" || true
    done
  done
  echo "draw: $(grep -c '^M' "$table") rows in $table"
  exit 0
fi

count="$1"
shift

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
  done < <(unit_files "$unit")
done >"$candidates"

# Drop lines already in the table
awk -F'\t' 'NR == FNR { if ($1 ~ /^M/) seen[$3 ":" $4] = 1; next } !(($2 ":" $3) in seen)' "$table" "$candidates" >"$candidates.new"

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
    add_row "$unit" "$file" "$line" "$kind" "$old" "$new"
    taken=$((taken + 1))
  done < <(grep -P "\t$kind\$" "$candidates.new" | shuf --random-source=<(random_bytes ""))
done
rm -f "$candidates" "$candidates.new"
echo "draw: $(grep -c '^M' "$table") rows in $table"
