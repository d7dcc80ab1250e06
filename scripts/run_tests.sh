#!/usr/bin/env bash
# Run every test suite and total the results
set -uo pipefail
cd "$(dirname "$0")/.."
export BSP_ROOT=$PWD
logs=${TEST_LOGS:-build/test}
mkdir -p "$logs"

# Suites: name and command; each prints PASS/FAIL lines and a closing "N passed, N failed". The
# top-level tests share one queue, one worker per core. The macros suite builds its own testbench
# on the macro tiles that are taped out and runs a short list on it
top_jobs=${TOP_JOBS:-$(nproc)}
build_jobs=$(( $(nproc) / 2 > 2 ? $(nproc) / 2 : 2 ))
suites=(
  "macros|make -s -f dv/tests.mk run TB_DIR=build/tb-macros TB_DEFINES=BSP_ASAP7_MACROS TB_COVERAGE= TB_LIST=dv/tests/list_macros.txt TB_JOBS=2"
  "unit_cpl|make -s -f dv/unit/cpl/unit.mk run"
  "unit_sched|make -s -f dv/unit/sched/unit.mk run"
  "unit_xlat|make -s -f dv/unit/xlat/unit.mk run"
  "top|make -s -f dv/tests.mk run TB_JOBS=$top_jobs"
)

known=dv/known_issues.txt
passed=0
failed=0
known_failed=0

# Start the unit suites, build the top-level testbench once, then start its queue
declare -A pids
declare -A starts
built=unknown
for entry in "${suites[@]}"; do
  name=${entry%%|*}
  command=${entry#*|}
  if [ $built = unknown ] && [[ $name == top* ]]; then
    echo "test: building the top-level testbench"
    build_start=$SECONDS
    if make -s -f dv/tests.mk tb-build TB_BUILD_JOBS=$build_jobs >"$logs/top_build.log" 2>&1; then
      built=yes
      echo "test: top-level build took $((SECONDS - build_start)) s"
    else
      built=no
      echo "test: top-level build failed, see $logs/top_build.log"
      tail -n 20 "$logs/top_build.log"
    fi
  fi
  # A shard without a testbench prints no result line and counts as failed
  if [[ $name == top* ]] && [ $built = no ]; then
    command=false
  fi
  echo "test: starting suite $name"
  starts[$name]=$SECONDS
  $command >"$logs/$name.log" 2>&1 &
  pids[$name]=$!
done

for entry in "${suites[@]}"; do
  name=${entry%%|*}
  log=$logs/$name.log
  wait "${pids[$name]}"
  status=$?
  echo "test: suite $name finished with exit $status after $((SECONDS - starts[$name])) s"
  grep -E '^Test time ' "$log" || true
  grep -E '^(PASS|FAIL) ' "$log" || true
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "FAIL $name: suite printed no result line (exit $status), see $log"
    tail -n 20 "$log"
    failed=$((failed + 1))
    continue
  fi
  while read -r line; do
    test_name=$(echo "$line" | awk '{print $2}' | tr -d ':')
    if grep -qE "^${test_name}[[:space:]]" "$known" 2>/dev/null; then
      known_failed=$((known_failed + 1))
    else
      failed=$((failed + 1))
    fi
  done < <(grep -E '^FAIL ' "$log")
  passed=$((passed + $(grep -cE '^PASS ' "$log")))
  if [ "$status" -ne 0 ] && ! grep -qE '^FAIL ' "$log"; then
    echo "FAIL $name: suite exited with $status and no failing test, see $log"
    failed=$((failed + 1))
  fi
done

echo "test: $known_failed failing tests are listed known issues (dv/known_issues.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
