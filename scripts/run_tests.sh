#!/usr/bin/env bash
# runs every test suite and sums their "N passed, N failed" lines
set -uo pipefail
build=${1:-build}
logs="$build/logs"
mkdir -p "$logs"

suites=(check-regs-header test-crypto test-keystore test-ingress test-optarb test-wrv test-top)
total_pass=0
total_fail=0
status=0

for suite in "${suites[@]}"; do
  log="$logs/$suite.log"
  if make -s "$suite" BUILD="$build" >"$log" 2>&1; then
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
  echo "$suite: $pass passed, $fail failed"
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
