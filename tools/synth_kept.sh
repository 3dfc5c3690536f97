#!/usr/bin/env bash
# words: the block's synthesis script, its top, the output folder and the thread count; the log goes to the
# folder, and summary.rpt takes the estimate's result lines, which only the log holds
set -uo pipefail
script=$1
top=$2
out=$3
threads=$4
mkdir -p "$out"
rm -f "$out"/*.rpt "$out/$top.v"
start=$SECONDS
gatesyn "$script" "$out" "$threads" >"$out/synth.log" 2>&1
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
