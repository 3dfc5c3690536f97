#!/usr/bin/env bash
# words: optionally a cfi_top netlist, else one is synthesized as make synth does
set -uo pipefail

cd "$(dirname "$0")/.."
out=${GATE_OUT:-build/netcheck/gate}
threads=${GATE_THREADS:-3}
netlist=${1:-}
mkdir -p "$out"

if [ -z "$netlist" ]; then
  mkdir -p "$out/synth"
  start=$SECONDS
  if ! gatesyn tools/synth.tcl "$out/synth" "$threads" >"$out/synth/synth.log" 2>&1; then
    tail -20 "$out/synth/synth.log"
    echo "FAIL synthesis"
    exit 1
  fi
  echo "synthesis: $((SECONDS - start))s, $(cat "$out/synth/area.rpt")"
  netlist=$out/synth/cfi_top.v
fi
[ -f "$netlist" ] || { echo "FAIL no netlist $netlist"; exit 1; }

# the shell in dv/gate stands for cfi_top and instantiates the netlist under another name
grep -q '^module cfi_top *(' "$netlist" || { echo "FAIL no module cfi_top in $netlist"; exit 1; }
sed 's/^module cfi_top *(/module cfi_top_netlist(/' "$netlist" >"$out/cfi_top_netlist.v"

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
{
  ls "$cells"/*RVT*.v
  echo "$cells/empty.v"
  grep -v '^\s*#' dv/macros.f | grep -v '^\s*$'
  echo "+incdir+rtl"
  echo "rtl/cfi_pkg.sv"
  echo "$out/cfi_top_netlist.v"
  echo "dv/gate/cfi_top_shell.sv"
} >"$out/gate.f"

# a pass is exit status 0 with TEST PASSED and no TEST FAILED in the log
run() {
  local name=$1
  shift
  local log=$out/$name.log start=$SECONDS rc=0
  timeout "${GATE_TIMEOUT:-3600}" poppy sim --timescale 1ns/1ps -nospecify -f "$out/gate.f" "$@" \
    >"$log" 2>&1 || rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    printf 'PASS %-12s %5ds\n' "$name" $((SECONDS - start))
    return 0
  fi
  grep -m 10 -E 'TEST FAILED|Error|error' "$log"
  printf 'FAIL %-12s %5ds rc=%d, see %s\n' "$name" $((SECONDS - start)) $rc "$log"
  return 1
}

status=0
run reset_x dv/gate/tb_reset_x.sv --top tb_reset_x --seed 1 || status=1

# top_smoke as dv/tests.list gives it
read -r _ top flist seed _ plusargs < <(awk '$1 == "top_smoke"' dv/tests.list)
[ -n "${top:-}" ] || { echo "FAIL top_smoke not in dv/tests.list"; exit 1; }
# shellcheck disable=SC2086
run top_smoke -f "$flist" --top "$top" --seed "$seed" $plusargs || status=1
exit $status
