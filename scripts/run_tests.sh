#!/usr/bin/env bash
# run_tests.sh [BUILD [JOBS]]
# Builds every test model, runs every test suite and sums their "N passed, N failed" lines
set -uo pipefail
build=${1:-build}
jobs=${2:-$(nproc)}
logs="$build/logs"
cpu="$build/cpu"
mkdir -p "$logs" "$cpu"

suites=(check-regs-header test-crypto test-keystore test-ingress test-optarb test-wrv test-search test-top)
for suite in "${suites[@]}"; do
  rm -f "$cpu/$suite.txt" "$logs/$suite.rc"
done
rm -f "$build"/cov/dat/*.dat

# One make builds every model, so that its job server bounds the verilator and compiler jobs of
# all of them together. A model that does not build fails its suite below.
scripts/cpu_time.sh "$cpu/models.txt" make -s -k -j"$jobs" test-models BUILD="$build" \
  >"$logs/models.log" 2>&1

# The runs share one queue of $jobs slots, the longest first: the long top-level tests, the op
# table and search suites, the minimal build, the other unit suites and then the short top-level
# tests. Every run is a single process, so the queue never holds more processes than slots.
make -s test-top-prepare BUILD="$build"
top_runs=$(make -s test-top-list BUILD="$build")
long_top=$(make -s print-DV_TESTS_FIRST BUILD="$build" | wc -w)
{
  head -n "$long_top" <<<"$top_runs" | sed 's/^/test-top /'
  for suite in test-optarb test-search; do echo "$suite"; done
  tail -n +"$((long_top + 1))" <<<"$top_runs" | grep '^minimal ' | sed 's/^/test-top /'
  for suite in test-keystore test-crypto test-wrv test-ingress check-regs-header; do echo "$suite"; done
  tail -n +"$((long_top + 1))" <<<"$top_runs" | grep -v '^minimal ' | sed 's/^/test-top /'
} >"$logs/queue.txt"

# a top-level line runs one test, a unit line its whole suite; each adds its processor time to its
# suite's figure
run_line() {
  local suite=$1
  shift
  if [ "$suite" = test-top ]; then
    scripts/cpu_time.sh "$cpu/$suite.txt" scripts/run_top_test.sh "$build/dv" "$build/cov/dat" "$@" \
      >/dev/null
  else
    scripts/cpu_time.sh "$cpu/$suite.txt" make -s "$suite" BUILD="$build" >"$logs/$suite.log" 2>&1 ||
      echo $? >"$logs/$suite.rc"
  fi
}
export -f run_line
export build cpu logs
xargs -P "$jobs" -L 1 bash -c 'run_line "$@"' run_line <"$logs/queue.txt"
make -s test-top-report BUILD="$build" >"$logs/test-top.log" 2>&1 || echo $? >"$logs/test-top.rc"

total_pass=0
total_fail=0
status=0

for suite in "${suites[@]}"; do
  log="$logs/$suite.log"
  summary=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  seconds=$(awk '{ total += $1 + $2 } END { printf "%.0f", total }' "$cpu/$suite.txt" 2>/dev/null)
  if [ -z "$summary" ]; then
    echo "$suite: no result line, counted as one failure; log in $log"
    tail -n 20 "$log" 2>/dev/null
    total_fail=$((total_fail + 1))
    status=1
    continue
  fi
  pass=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$summary")
  fail=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$summary")
  echo "$suite: $pass passed, $fail failed, ${seconds:-?} processor seconds"
  grep -E '^known issue|^fixed, remove' "$log" || true
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  if [ "$fail" -ne 0 ] || [ -e "$logs/$suite.rc" ]; then
    status=1
    grep -E 'FAIL|Error|error' "$log" | head -n 20
  fi
done

# a unit suite whose model did not build has no result line above; the build errors are here
if grep -q 'Error' "$logs/models.log"; then
  grep -E 'Error' "$logs/models.log" | head -n 20
  status=1
fi

echo "$total_pass passed, $total_fail failed"
exit $status
