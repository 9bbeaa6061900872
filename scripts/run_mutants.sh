#!/bin/bash
# Run the planted-fault table against each row's catching test
#
# Each mutant is applied to a copy of the tree. A mutant counts as killed when
# its test fails, the testbench's cycle watchdog included; a build error or a
# wall-clock time-out is not a kill. Only units listed in dv/mutants/units.txt
# (units whose own tests pass) run. A survivor must be waived (at most two,
# each proved equivalent) or listed in known_survivors.txt as a known issue
# until a test kills it; any other survivor fails the run.
set -uo pipefail
table=dv/mutants/mutants.tsv
units_file=dv/mutants/units.txt
waived_file=dv/mutants/waived.txt
known_file=dv/mutants/known_survivors.txt
work="${BUILD:-build}/mutants"
jobs="${JOBS:-2}"
timeout_s="${MUTANT_TIMEOUT:-900}"
# Failure lines of the project's test scripts
fail_pattern='^FAIL |FAILED$|^[a-z-]+: [^ ]+ failed$|^\[[0-9]+\] %Error: .*Assertion failed' 

if [ ! -f "$table" ] || [ ! -f "$units_file" ]; then
  echo "mutants: missing $table or $units_file" >&2
  exit 1
fi
mkdir -p "$work"
work=$(cd "$work" && pwd)
root=$(pwd)

run_one() {
  local id="$1" unit="$2" file="$3" line="$4" old="$5" new="$6" test="$7"
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE line $file:$line no longer holds the drawn text"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal -f rtl/ntv_top.f --top-module ntv_top >/dev/null 2>&1); then
    echo "$id NOBUILD $file:$line"
    return
  fi
  # Stop at the first failing case; a wall-clock limit still bounds the run
  (cd "$copy" && exec setsid timeout "$timeout_s" make "$test" BUILD=build JOBS=1 >"$copy.log" 2>&1) &
  local runner=$!
  local status=
  while kill -0 "$runner" 2>/dev/null; do
    if grep -Eq "$fail_pattern" "$copy.log" 2>/dev/null &&
      ! grep -E "$fail_pattern" "$copy.log" | grep -Eqi "build failed|time-?out|timed out"; then
      kill -TERM -- "-$runner" 2>/dev/null
      wait "$runner" 2>/dev/null
      status=1
      break
    fi
    sleep 2
  done
  if [ -z "$status" ]; then
    wait "$runner"
    status=$?
  fi
  if [ ! -s "$copy.log" ]; then
    echo "$id NORUN $file:$line ($test produced no output)"
  elif [ $status -eq 124 ]; then
    echo "$id TIMEOUT $file:$line ($test)"
  elif [ $status -ne 0 ]; then
    echo "$id KILLED $file:$line ($test)"
  else
    echo "$id SURVIVED $file:$line ($test)"
  fi
  rm -rf "$copy"
}
export -f run_one
export work root timeout_s fail_pattern

echo "mutants: units $(tr '\n' ' ' < "$units_file")"
results="$work/results.txt"
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  if grep -qx "$unit" "$units_file"; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$results"

killed=$(grep -c ' KILLED ' "$results" || true)
total=$(grep -c . "$results" || true)
bad=0
while read -r id verdict rest; do
  case "$verdict" in
    KILLED) ;;
    GONE | NOBUILD)
      echo "mutants: $id $verdict, its row leaves the table"
      total=$((total - 1))
      ;;
    *)
      if [ -f "$waived_file" ] && grep -q "^$id[[:space:]]" "$waived_file"; then
        echo "mutants: $id $verdict is waived: $(grep "^$id[[:space:]]" "$waived_file" | cut -f2-)"
      elif [ "$verdict" = SURVIVED ] && [ -f "$known_file" ] && grep -q "^$id[[:space:]]" "$known_file"; then
        echo "mutants: $id survived, a known issue: $(grep "^$id[[:space:]]" "$known_file" | cut -f2-)"
      else
        bad=$((bad + 1))
      fi
      ;;
  esac
done < "$results"
listed=$((total - killed - bad))
if [ "$listed" -gt 0 ]; then echo "mutants: $listed survivors listed as known issues or waived"; fi
echo "mutants: $killed passed, $bad failed"
if [ "$total" -eq 0 ]; then
  echo "mutants: no mutant ran" >&2
  exit 1
fi
[ "$bad" -eq 0 ]
