#!/bin/bash
# Run the planted-fault table against each row's unit test, then the top-level tests
#
# A mutant counts as killed when a test fails, the testbench's cycle watchdog
# included. A build error, a wall-clock limit of the runner or of a test
# script, or a test that writes nothing is not a kill. A row whose line moved
# is found again by its old text. Only units listed in dv/mutants/units.txt
# (units whose own tests pass) run, and MUTANT_SAMPLE names a file of ids to
# run instead of the whole table. A survivor passes only when its row is in
# equivalent.txt and dv/mutants/prove_equivalent.sh proves it in this run, or
# when it is one of at most two rows of waived.txt, each with a reason. Any
# other survivor fails the run. A row that is proved or waived skips the
# top-level tests, which cannot kill it.
set -uo pipefail
table=dv/mutants/mutants.tsv
units_file=dv/mutants/units.txt
waived_file=dv/mutants/waived.txt
equivalent_file=dv/mutants/equivalent.txt
work="${BUILD:-build}/mutants"
jobs="${JOBS:-2}"
timeout_s="${MUTANT_TIMEOUT:-1200}"
only="${MUTANTS:-}"
sample="${MUTANT_SAMPLE:-}"
top_test="${MUTANT_TOP_TEST:-test-top}"
# Failure lines of the project's test scripts
fail_pattern='^FAIL |FAILED$|^[a-z-]+: [^ ]+ failed$|^\[[0-9]+\] %Error: .*Assertion failed'
build_pattern='^[a-z-]+: ([a-z ]+ )?build failed$'

if [ ! -f "$table" ] || [ ! -f "$units_file" ]; then
  echo "mutants: missing $table or $units_file" >&2
  exit 1
fi
if [ -n "$sample" ]; then
  if [ ! -f "$sample" ]; then
    echo "mutants: missing sample file $sample" >&2
    exit 1
  fi
  only="$only $(grep -v '^#' "$sample" | cut -f1 | tr '\n' ' ')"
fi
for tool in verilator slang python3 timeout setsid; do
  if ! command -v "$tool" >/dev/null; then
    echo "mutants: required tool $tool is missing" >&2
    exit 1
  fi
done

# Allow at most two waivers, each a row of the table with a reason
if [ ! -f "$waived_file" ] || [ ! -f "$equivalent_file" ]; then
  echo "mutants: missing $waived_file or $equivalent_file" >&2
  exit 1
fi
waivers=$(grep -v '^#' "$waived_file" | grep -c . || true)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers waivers in $waived_file, at most two are allowed" >&2
  exit 1
fi
while IFS=$'\t' read -r id reason; do
  if ! grep -q "^$id[[:space:]]" "$table" || [ -z "${reason// /}" ]; then
    echo "mutants: waiver $id in $waived_file needs a row of $table and a reason" >&2
    exit 1
  fi
done < <(grep -v '^#' "$waived_file" | grep .)
mkdir -p "$work"
work=$(cd "$work" && pwd)
root=$(pwd)

# Share one compiler cache between the product build and every copy
if command -v ccache >/dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-$root/${BUILD:-build}/ccache}"
  export CCACHE_BASEDIR="${CCACHE_BASEDIR:-$root}"
  export CCACHE_NOHASHDIR=1
fi

# Build the reference model once from the product tree. The model is never
# mutated, and its CABAC table path is absolute, so a copy would otherwise
# compile it again on a cache miss. Every copy gets these objects and binaries.
reference="$work/reference"
echo "mutants: building the reference model in $reference"
if ! make -s -j "$jobs" model BUILD="$reference" JOBS="$jobs" >"$work/reference.log" 2>&1; then
  tail -n 20 "$work/reference.log" >&2
  echo "mutants: reference model build failed" >&2
  exit 1
fi

# Mark every wall-clock expiry of a test script's own timeout command
mkdir -p "$work/bin"
real_timeout=$(command -v timeout)
cat >"$work/bin/timeout" <<EOF
#!/bin/bash
"$real_timeout" "\$@"
status=\$?
if [ \$status -eq 124 ] && [ -n "\${NTV_WALL_MARK:-}" ]; then
  echo "timeout \$*" >>"\$NTV_WALL_MARK"
fi
exit \$status
EOF
chmod +x "$work/bin/timeout"

# Find the drawn text: at its line, else the one line of its file within NEAR lines that holds
# it, else the one line of its file or of its unit folder that holds it. Print GONE when no
# line holds it, and AMBIGUOUS with the lines when several do.
locate() {
  local copy="$1" file="$2" line="$3" old="$4"
  python3 - "$copy" "$file" "$line" "$old" <<'PY'
import glob
import os
import sys

copy, file, line, old = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]
NEAR = 150


def hits(path):
    try:
        lines = open(os.path.join(copy, path)).read().split("\n")
    except OSError:
        return []
    return [n + 1 for n, text in enumerate(lines) if text.strip() == old.strip()]


def answer(path, found):
    if len(found) == 1:
        print(path, found[0])
    else:
        print("AMBIGUOUS", " ".join(f"{path}:{n}" for n in found[:6]))
    sys.exit(0)


found = hits(file)
near = [n for n in found if abs(n - line) <= NEAR]
if line in found:
    print(file, line)
    sys.exit(0)
if near:
    answer(file, near)
if found:
    answer(file, found)
unit_dir = os.path.dirname(file)
others = []
for path in sorted(glob.glob(os.path.join(copy, unit_dir, "*.sv"))):
    relative = os.path.relpath(path, copy)
    others += [(relative, n) for n in hits(relative)]
if len(others) == 1:
    print(*others[0])
elif others:
    print("AMBIGUOUS", " ".join(f"{p}:{n}" for p, n in others[:6]))
else:
    print("GONE")
PY
}

# Run one make target in the copy; stop it at its first failing case. Print its status.
run_test() {
  local copy="$1" target="$2" log="$3" mark="$4"
  (cd "$copy" && PATH="$work/bin:$PATH" NTV_WALL_MARK="$mark" \
    exec setsid timeout "$timeout_s" make "$target" BUILD=build JOBS=1 >"$log" 2>&1) &
  local runner=$!
  local status=
  while kill -0 "$runner" 2>/dev/null; do
    if grep -Eq "$fail_pattern" "$log" 2>/dev/null && ! grep -Eq "$build_pattern" "$log"; then
      sleep 1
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
  kill -KILL -- "-$runner" 2>/dev/null
  echo "$status"
}

# Name the outcome of one test run
verdict_of() {
  local status="$1" log="$2" mark="$3" target="$4"
  if [ ! -s "$log" ]; then
    echo "NORUN ($target wrote nothing)"
  elif [ "$status" -eq 124 ]; then
    echo "TIMEOUT ($target passed the runner's ${timeout_s} s limit)"
  elif [ -s "$mark" ]; then
    echo "TIMEOUT ($target hit its own wall-clock limit: $(head -n 1 "$mark"))"
  elif grep -Eq "$build_pattern" "$log"; then
    echo "NOBUILD ($target did not build)"
  elif [ "$status" -ne 0 ]; then
    echo "KILLED ($target)"
  else
    echo "SURVIVED"
  fi
}

run_one() {
  local id="$1" unit="$2" file="$3" line="$4" old="$5" new="$6" test="$7"
  [ -n "$id" ] || return
  local copy="$work/$id"
  local log="$work/$id.log"
  local mark="$work/$id.wall"
  rm -rf "$copy" "$mark"
  mkdir -p "$copy"

  # Leave the build folder out of the copy, or a copy inside the tree would copy itself
  local build_dir="${build#./}"
  build_dir="${build_dir%/}"
  tar -C "$root" --exclude=./build --exclude="./$build_dir" --exclude=./.git -cf - . |
    tar -C "$copy" -xf -

  # Give the copy the prebuilt model, newer than its sources, so make keeps it
  mkdir -p "$copy/build/shared"
  cp -pR "$reference/shared/model" "$copy/build/shared/model"

  # Apply the fault where the drawn text is now
  local place where at started=$SECONDS
  place=$(locate "$copy" "$file" "$line" "$old")
  if [ "$place" = GONE ]; then
    echo "$id GONE $file:$line (line gone: the drawn text is no longer in rtl/$unit)"
    rm -rf "$copy"
    return
  fi
  if [[ "$place" == AMBIGUOUS* ]]; then
    echo "$id AMBIGUOUS $file:$line (the drawn text is on several lines: ${place#AMBIGUOUS })"
    rm -rf "$copy"
    return
  fi
  read -r where at <<<"$place"
  if [ "$where:$at" != "$file:$line" ]; then
    echo "mutants: $id moved from $file:$line to $where:$at" >&2
  fi
  python3 - "$copy/$where" "$at" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if ! (cd "$copy" && slang -f rtl/ntv_top.f --top ntv_top -q >/dev/null 2>&1); then
    echo "$id NOBUILD $where:$at (the fault does not compile)"
    rm -rf "$copy"
    return
  fi

  # Run the unit's test, then prove a listed survivor, or else run the top-level tests
  local status verdict
  status=$(run_test "$copy" "$test" "$log" "$mark")
  verdict=$(verdict_of "$status" "$log" "$mark" "$test")
  if [ "$verdict" = SURVIVED ] && grep -q "^$id[[:space:]]" "$equivalent_file"; then
    if MUTANTS="$id" BUILD="$build" dv/mutants/prove_equivalent.sh >"$work/$id.prove.log" 2>&1; then
      verdict="PROVED ($test passed; dv/mutants/prove_equivalent.sh proved the row equivalent)"
    else
      verdict="SURVIVED ($test passed; the equivalence proof failed, see $work/$id.prove.log)"
    fi
  elif [ "$verdict" = SURVIVED ] && grep -q "^$id[[:space:]]" "$waived_file"; then
    verdict="SURVIVED ($test; waived, so the top-level tests were skipped)"
  elif [ "$verdict" = SURVIVED ]; then
    status=$(run_test "$copy" "$top_test" "$log.top" "$mark")
    verdict=$(verdict_of "$status" "$log.top" "$mark" "$top_test")
    [ "$verdict" = SURVIVED ] && verdict="SURVIVED ($test and $top_test)"
  fi
  echo "$id ${verdict%% *} $where:$at ${verdict#* } $((SECONDS - started)) s"

  # Remove the copy once the last process of the stopped test has exited
  rm -rf "$copy" 2>/dev/null || {
    sleep 2
    rm -rf "$copy"
  }
}
export -f run_one locate run_test verdict_of
build="${BUILD:-build}"
export work root reference timeout_s fail_pattern build_pattern top_test equivalent_file waived_file build

echo "mutants: units $(tr '\n' ' ' <"$units_file")"
echo "mutants: $jobs in parallel, ${timeout_s} s limit each"
results="$work/results.txt"
grep '^M[0-9]' "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  if [ -n "$only" ] && ! grep -qw "$id" <<<"$only"; then
    continue
  fi
  if grep -qx "$unit" "$units_file"; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -r -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$results"

killed=$(grep -c ' KILLED ' "$results" || true)
proved=$(grep -c ' PROVED ' "$results" || true)
total=$(grep -c . "$results" || true)
waived=0
bad=0
while read -r id verdict rest; do
  case "$verdict" in
    KILLED | PROVED) ;;
    GONE | NOBUILD)
      echo "mutants: $id $verdict, its row leaves the table: $rest"
      total=$((total - 1))
      ;;
    SURVIVED)
      if grep -q "^$id[[:space:]]" "$waived_file"; then
        echo "mutants: $id survived and is waived: $(grep "^$id[[:space:]]" "$waived_file" | cut -f2-)"
        waived=$((waived + 1))
      else
        echo "mutants: $id survived, neither killed, proved nor waived: $rest"
        bad=$((bad + 1))
      fi
      ;;
    *)
      echo "mutants: $id $verdict: $rest"
      bad=$((bad + 1))
      ;;
  esac
done <"$results"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $bad failed"
if [ "$total" -eq 0 ]; then
  echo "mutants: no mutant ran" >&2
  exit 1
fi
[ "$bad" -eq 0 ]
