#!/usr/bin/env bash
# elab.sh CONFIG "PARAMS" OUTDIR
set -euo pipefail
cfg=$1
params=$2
out=$3
log="$out/elab_$cfg.log"
reached="$out/comb_outputs_$cfg.txt"
sources="$out/comb_inputs_$cfg.txt"
mkdir -p "$out"

# Every input except clock and reset, traced forward through combinational cells and memory read
# ports (flops and memory writes stop it), must reach no AXI output.
stop='$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff,$memwr_v2,$mem_v2'
inputs='i:* i:clk %d i:rst_n %d'
axi_out='o:s_axi_* o:m_axi_* %u'

yosys -q -l "$log" -p "
  read_slang -f rtl/smie.f --top smie_top $params
  hierarchy -check -top smie_top
  proc
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  flatten
  opt_clean
  tee -q -o $reached select -list $inputs %co*:-$stop $axi_out %i
  tee -q -o $sources select -list $axi_out %ci*:-$stop $inputs %i
" >/dev/null || { echo "elab $cfg: FAILED (see $log)"; grep -E "ERROR|Warning|found" "$log" | head -40; exit 1; }

if [ -s "$reached" ]; then
  echo "elab $cfg: FAILED, combinational paths from inputs to AXI outputs"
  echo "outputs reached:"; sed 's|^smie_top/|  |' "$reached"
  echo "inputs on those paths:"; sed 's|^smie_top/|  |' "$sources"
  exit 1
fi

echo "elab $cfg: no latch, loop, undriven or multiply driven net, no input-to-AXI-output path"
