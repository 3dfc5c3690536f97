#!/usr/bin/env bash
# words: the block (cfi, ecf or das), then optionally its netlist, else one is synthesized as make synth does
set -uo pipefail

cd "$(dirname "$0")/.."
block=${1:-cfi}
netlist=${2:-}
threads=${GATE_THREADS:-3}
case $block in
  cfi)
    out=${GATE_OUT:-build/netcheck/gate}
    top=cfi_top
    synth=(gatesyn tools/synth.tcl "$out/synth" "$threads")
    check_timing=1
    ;;
  ecf)
    out=${GATE_OUT:-build/netcheck/gate_ecf}
    top=cfi_ecf_top
    synth=(gatesyn tools/synth_ecf.tcl "$out/synth" "$threads")
    check_timing=0
    ;;
  das)
    out=${GATE_OUT:-build/netcheck/gate_das}
    top=cfi_das_top
    synth=(bash tools/synth_kept.sh tools/synth_das.tcl cfi_das_top "$out/synth" "$threads")
    check_timing=0
    ;;
  *)
    echo "FAIL unknown block $block"
    exit 1
    ;;
esac
mkdir -p "$out"

timing_status=0
if [ -z "$netlist" ]; then
  mkdir -p "$out/synth"
  rm -f "$out/synth"/*.rpt "$out/synth/$top.v"
  start=$SECONDS
  if ! "${synth[@]}" >"$out/synth/synth.log" 2>&1; then
    tail -20 "$out/synth/synth.log"
    echo "FAIL synthesis"
    exit 1
  fi
  echo "synthesis: $((SECONDS - start))s, $(cat "$out/synth/area.rpt")"
  # make synth-das judges both slacks; here they are only shown
  if [ "$block" = das ]; then
    echo "worst setup slack $(awk '$1 == "worst" {print $3; exit}' "$out/synth/timing.rpt") ps," \
      "by the estimate of layout $(awk '$1 == "estimate" {print $3}' "$out/synth/estimate_slack.rpt") ps"
  fi
  # a missed clock fails the run, and the netlist is still simulated
  if [ "$check_timing" = 1 ] && ! bash tools/synth_check.sh "$out/synth"; then
    timing_status=1
  fi
  netlist=$out/synth/$top.v
fi
[ -f "$netlist" ] || { echo "FAIL no netlist $netlist"; exit 1; }
grep -q "^module $top *(" "$netlist" || { echo "FAIL no module $top in $netlist"; exit 1; }

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
{
  ls "$cells"/*RVT*.v
  echo "$cells/empty.v"
  grep -v '^\s*#' dv/macros.f | grep -v '^\s*$'
  echo "+incdir+rtl"
  if [ "$block" = cfi ]; then
    # the shell in dv/gate stands for cfi_top and instantiates the netlist under another name
    sed 's/^module cfi_top *(/module cfi_top_netlist(/' "$netlist" >"$out/cfi_top_netlist.v"
    echo "rtl/cfi_pkg.sv"
    echo "$out/cfi_top_netlist.v"
    echo "dv/gate/cfi_top_shell.sv"
  elif [ "$block" = ecf ]; then
    # the block has no parameters, so the testbench takes the netlist as it is
    echo "rtl/cfi_ecf_pkg.sv"
    echo "$netlist"
  else
    # no parameters here either
    echo "rtl/cfi_das_pkg.sv"
    echo "$netlist"
  fi
} >"$out/gate.f"

# a pass is exit status 0 with TEST PASSED and no TEST FAILED in the log
run() {
  local name=$1
  shift
  local log=$out/$name.log start=$SECONDS rc=0
  timeout "${GATE_TIMEOUT:-3600}" poppy sim --timescale 1ns/1ps -nospecify -f "$out/gate.f" "$@" \
    >"$log" 2>&1 || rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    printf 'PASS %-16s %5ds\n' "$name" $((SECONDS - start))
    return 0
  fi
  grep -m 10 -E 'TEST FAILED|Error|error' "$log"
  printf 'FAIL %-16s %5ds rc=%d, see %s\n' "$name" $((SECONDS - start)) $rc "$log"
  return 1
}

# one top-level test as its test list gives it
run_listed() {
  local list=$1 name=$2 top flist seed plusargs
  read -r _ top flist seed _ plusargs < <(awk -v name="$name" '$1 == name' "$list")
  [ -n "${top:-}" ] || { echo "FAIL $name not in $list"; return 1; }
  # shellcheck disable=SC2086
  run "$name" -f "$flist" --top "$top" --seed "$seed" $plusargs
}

status=$timing_status
if [ "$block" = cfi ]; then
  run reset_x dv/gate/tb_reset_x.sv --top tb_reset_x --seed 1 || status=1
  run_listed dv/tests.list top_smoke || status=1
elif [ "$block" = ecf ]; then
  run ecf_reset_x dv/ecf/gate/tb_ecf_reset_x.sv --top tb_ecf_reset_x --seed 1 || status=1
  run_listed dv/ecf/tests.list "${GATE_ECF_TEST:-ecf_smoke}" || status=1
else
  run das_reset_x dv/das/gate/tb_das_reset_x.sv --top tb_das_reset_x --seed 1 || status=1
  run_listed dv/das/tests.list "${GATE_DAS_TEST:-das_smoke}" || status=1
fi
exit $status
