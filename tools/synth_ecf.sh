#!/usr/bin/env bash
# words: output folder and thread count; the log goes to the folder, and summary.rpt takes the estimate's
# result lines, which only the log holds
set -uo pipefail
out=$1
threads=$2
mkdir -p "$out"
rm -f "$out"/*.rpt "$out/cfi_ecf_top.v"
start=$SECONDS
gatesyn tools/synth_ecf.tcl "$out" "$threads" >"$out/synth.log" 2>&1
rc=$?
{
  echo "wall time $((SECONDS - start)) s, exit status $rc"
  grep -E '\[FLOW-04[0246]\]' "$out/synth.log" || echo "no result line in the log"
} >"$out/summary.rpt"
exit $rc
