#!/usr/bin/env bash
# words: output folder and thread count; the log goes to the folder, and summary.rpt takes the estimate's
# result lines, which only the log holds
set -uo pipefail
out=$1
threads=$2
mkdir -p "$out"
rm -f "$out"/*.rpt "$out/cfi_das_top.v"
start=$SECONDS
gatesyn tools/synth_das.tcl "$out" "$threads" >"$out/synth.log" 2>&1
rc=$?
{
  echo "wall time $((SECONDS - start)) s, exit status $rc"
  grep -E '\[FLOW-04[0246]\]' "$out/synth.log" || echo "no result line in the log"
} >"$out/summary.rpt"
# the estimate's slack as a line of its own, for the make target: negative where the clock is missed
result=$(grep -m 1 '\[FLOW-040\]' "$out/synth.log")
slack=unknown
if [[ $result =~ missed\ by\ ([0-9.]+)\ ps ]]; then
  slack=-${BASH_REMATCH[1]}
elif [[ $result =~ ([0-9.]+)\ ps\ to\ spare ]] || [[ $result =~ met\ with\ ([0-9.]+)\ ps ]]; then
  slack=${BASH_REMATCH[1]}
fi
echo "estimate slack $slack" >"$out/estimate_slack.rpt"
exit $rc
