#!/usr/bin/env bash
# run_top_test.sh DV_BUILD COVERAGE_DATA CONFIGURATION TEST SEED
# Runs one top-level test. Its result lines go to the terminal and to a file beside its log. A test
# without a PASS line has failed. A failing test listed in the failing section of
# dv/known_issues.txt does not fail, and a listed test that passes does, so that the list stays true
set -u
build=$1
data=$2
cfg=$3
name=$4
seed=$5
log=$build/logs/${cfg}_$name.log

"$build/$cfg/smie_tb" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$data/${cfg}_$name.dat" >"$log" 2>&1

known=$(grep -m 1 "^$name $cfg " "$build/logs/known.txt")
{
  if grep -q "^PASS $name\$" "$log"; then
    if [ -n "$known" ]; then echo "fixed, remove from known issues: $name $cfg"; else echo "PASS $cfg $name"; fi
  elif [ -n "$known" ]; then
    echo "known issue: $name $cfg: ${known#"$name $cfg "} (log $log)"
  else
    echo "FAIL $cfg $name (log $log)"
  fi
  grep -h "^$name:\|^top_[a-z_0-9]*:" "$log" | sed "s/^/  /"
} >"$build/logs/${cfg}_$name.result"
cat "$build/logs/${cfg}_$name.result"
