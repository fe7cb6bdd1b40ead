#!/usr/bin/env bash
# runs every test suite and sums their "N passed, N failed" lines
set -uo pipefail
build=${1:-build}
jobs=${2:-$(nproc)}
logs="$build/logs"
mkdir -p "$logs"

suites=(check-regs-header test-crypto test-keystore test-ingress test-optarb test-wrv test-search test-top)

# Every suite has its own build folder, so all of them run at once. The two top-level models build
# side by side at full priority while the unit suites run niced. The op table and arbiter suite is
# as long as the top level, because its testbench compiles to one C++ function of some 80,000
# lines and its two seeds run one after the other, so it keeps full priority too.
run_suite() {
  case "$1" in
    test-top)
      make -s -j2 tb-build BUILD="$build" JOBS=$(((jobs + 1) / 2)) && make -s test-top BUILD="$build" JOBS="$jobs"
      ;;
    test-optarb)
      make -s -j3 "$1" BUILD="$build" JOBS=2
      ;;
    *)
      nice -n 10 make -s -j3 "$1" BUILD="$build" JOBS=2
      ;;
  esac
}

# each suite's processor time (user and system, its children included) goes to a file of its own
declare -A pids
for suite in "${suites[@]}"; do
  (
    TIMEFORMAT='%U %S'
    { time run_suite "$suite" >"$logs/$suite.log" 2>&1; } 2>"$logs/$suite.cpu"
  ) &
  pids[$suite]=$!
done

total_pass=0
total_fail=0
status=0

for suite in "${suites[@]}"; do
  log="$logs/$suite.log"
  if wait "${pids[$suite]}"; then
    rc=0
  else
    rc=$?
  fi
  summary=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "$suite: no result line (exit $rc), counted as one failure; log in $log"
    tail -n 20 "$log"
    total_fail=$((total_fail + 1))
    status=1
    continue
  fi
  pass=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$summary")
  fail=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$summary")
  seconds=$(awk '{ printf "%.0f", $1 + $2 }' "$logs/$suite.cpu" 2>/dev/null)
  echo "$suite: $pass passed, $fail failed, ${seconds:-?} processor seconds"
  grep -E '^known issue|^fixed, remove' "$log" || true
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  if [ "$rc" -ne 0 ] || [ "$fail" -ne 0 ]; then
    status=1
    grep -E 'FAIL|Error|error' "$log" | head -n 20
  fi
done

echo "$total_pass passed, $total_fail failed"
exit $status
