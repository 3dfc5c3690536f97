#!/usr/bin/env bash
# words: the report folder of a whole-block synthesis; fails on a missed clock or a report it cannot read
set -u
out=${1:?report folder}
report=$out/timing.rpt

[ -s "$report" ] || { echo "FAIL no timing report $report"; exit 1; }

lines=$(grep -c '^worst slack ' "$report")
[ "$lines" -eq 1 ] || { echo "FAIL $lines worst slack lines in $report, 1 expected"; exit 1; }
slack=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$report")
[[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "FAIL worst slack '$slack' in $report is not a number"; exit 1; }

# synthesis reports 1e30 when no path is timed, which would read as met
if awk -v slack="$slack" 'BEGIN {exit !(slack >= 1e29)}'; then
  echo "FAIL no path timed in $report"
  exit 1
fi

endpoints=$(grep -c '^Endpoint' "$report")
echo "worst setup slack $slack ps, $endpoints failing endpoints listed"

# a slack rounded to -0.0000 is still below zero
if [[ $slack == -* ]]; then
  echo "FAIL the clock is missed"
  exit 1
fi
