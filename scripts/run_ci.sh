#!/bin/bash
# Continuous integration stages
#
# Lint runs first because it is quick and a lint failure makes the rest moot.
# Test, elab, mutants and formal then run side by side, each with its own share of the
# cores, and every line they print carries the stage name. CI_PARALLEL=0 runs
# them one after another instead, for a machine with little memory.
set -uo pipefail
cd "$(dirname "$0")/.."

make_cmd=${MAKE:-make}
build=${BUILD:-build}
cores=${CORES:-$(nproc)}
parallel=${CI_PARALLEL:-1}
logs="$build/ci"
mkdir -p "$logs"

# Share the cores: elab is one thread, tests build with two threads each
if [ "$parallel" = 1 ]; then
  test_jobs=$(((cores + 1) / 2))
  mutant_jobs=$(((cores - test_jobs) > 1 ? cores - test_jobs - 1 : 1))
else
  test_jobs=$(((cores + 1) / 2))
  mutant_jobs=$test_jobs
fi

# Run one stage, print its lines with the stage name, record its time and status
stage() {
  local name=$1
  shift
  local start
  start=$(date +%s)
  "$@" 2>&1 | sed -u "s/^/$name| /"
  local status=${PIPESTATUS[0]}
  local took=$(($(date +%s) - start))
  echo "$name $status $took" >"$logs/$name.status"
  echo "ci: $name took $took s, status $status"
  return "$status"
}

rm -f "$logs"/*.status
ci_start=$(date +%s)
echo "ci: $cores cores, parallel $parallel, test -j$test_jobs, $mutant_jobs mutants at a time"

# Lint first
if ! stage lint "$make_cmd" --no-print-directory lint BUILD="$build"; then
  echo "ci: lint failed"
  exit 1
fi

# Start the other stages
test_cmd=("$make_cmd" --no-print-directory -j"$test_jobs" -O test BUILD="$build" JOBS=2)
elab_cmd=("$make_cmd" --no-print-directory elab BUILD="$build")
mutant_cmd=("$make_cmd" --no-print-directory mutants BUILD="$build" JOBS="$mutant_jobs")
formal_cmd=("$make_cmd" --no-print-directory formal BUILD="$build" JOBS=2)
if [ "$parallel" = 1 ]; then
  stage test "${test_cmd[@]}" &
  stage elab "${elab_cmd[@]}" &
  stage mutants "${mutant_cmd[@]}" &
  stage formal "${formal_cmd[@]}" &
  wait
else
  stage test "${test_cmd[@]}"
  stage elab "${elab_cmd[@]}"
  stage mutants "${mutant_cmd[@]}"
  stage formal "${formal_cmd[@]}"
fi

# Report every stage, a missing status is a failure
failed=0
for name in test elab mutants formal; do
  if [ ! -s "$logs/$name.status" ]; then
    echo "ci: $name left no status"
    failed=1
    continue
  fi
  read -r _ status took <"$logs/$name.status"
  echo "ci: $name status $status in $took s"
  [ "$status" -eq 0 ] || failed=1
done
echo "ci: total $(($(date +%s) - ci_start)) s"
exit "$failed"
