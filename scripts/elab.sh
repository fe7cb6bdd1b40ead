#!/usr/bin/env bash
# elab.sh CONFIG "PARAMS" OUTDIR
set -euo pipefail
cfg=$1
params=$2
out=$3
log="$out/elab_$cfg.log"
mkdir -p "$out"

yosys -q -l "$log" -p "
  read_slang -f rtl/smie.f --top smie_top $params
  hierarchy -check -top smie_top
  proc
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" >/dev/null || { echo "elab $cfg: FAILED (see $log)"; grep -E "ERROR|Warning|found" "$log" | head -40; exit 1; }

echo "elab $cfg: no latch, loop, undriven or multiply driven net"
