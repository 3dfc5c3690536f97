#!/usr/bin/env bash
# words: unit module, its synthesized or routed netlist, optionally the synthesis stages as hints
set -euo pipefail

unit=${1:?unit module, such as cfi_ctrl}
netlist=${2:?netlist file}
stages=${3:-}
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-3}
out=${EQUIV_OUT:-build/netcheck/equiv}

[ -f "$netlist" ] || { echo "FAIL $unit: no netlist $netlist"; exit 1; }
[ -z "$stages" ] || [ -d "$stages" ] || { echo "FAIL $unit: no stages folder $stages"; exit 1; }
netlist=$(realpath "$netlist")
[ -z "$stages" ] || stages=$(realpath "$stages")
cd "$(dirname "$0")/.."

# the clutter filter's and the beamformer's modules are read from their own file lists
list=rtl/cfi.f
case $unit in
  cfi_ecf_*) list=rtl/ecf.f ;;
  cfi_das_*) list=rtl/das.f ;;
esac

# the checker refuses paths through links and inputs in its own folder
mkdir -p "$out/$unit"
work=$(realpath "$out/$unit")
rm -rf "$work"
mkdir -p "$work/in"

# libraries: the slow corner's cells and every macro named by the RTL or the netlist
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$nldm/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$nldm/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$nldm/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$nldm/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for macro in $(cat rtl/*.sv "$netlist" | grep -ow 'fake\(ram\|regfile\)[0-9a-z_]*' | sort -u); do
  [ -f "$nldm/$macro.lib" ] || { echo "FAIL $unit: no library for macro $macro"; exit 1; }
  libs+=("$nldm/$macro.lib")
done
ref_libs=()
for lib in "${libs[@]}"; do
  ref_libs+=(--lib "$lib")
done

# reference from the RTL, macros kept as boxes
start=$SECONDS
gatesyn ref --top "$unit" "${ref_libs[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$list" >"$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; echo "FAIL $unit: reference not written"; exit 1; }

# physical cells without pins (taps, fillers, decaps) have no logic and no library entry
awk '
  /^[ \t]*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*[ \t]+[^ \t]+[ \t]*\([ \t]*\)[ \t]*;/ { dropped++; next }
  /^[ \t]*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*[ \t]/ { bad++ }
  { print }
  END {
    print dropped + 0 > "/dev/stderr"
    exit (bad > 0)
  }' "$netlist" >"$work/in/net.v" 2>"$work/in/dropped.txt" \
  || { echo "FAIL $unit: a physical cell has pins connected"; exit 1; }

if [ -n "$stages" ]; then
  cp -r "$stages" "$work/in/stages"
fi

# write_job GOLDEN_X: registers are free, and after one reset tick every power-up of the netlist must act as
# some power-up of the RTL, because synthesis may fix the start value of a register without reset
write_job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    local sep="" lib
    for lib in "${libs[@]}"; do
      printf "%s'%s'" "$sep" "$lib"
      sep=", "
    done
    echo "]"
    echo "mode: replace"
    echo "reset: {rst_ni: 0}"
    echo "reset_cycles: 1"
    echo "golden_x: $1"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    [ -z "$stages" ] || echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: 'report_$1.json'"
    echo "log_file: 'eqcheck_$1.log'"
  } >"$work/job_$1.yaml"
}

# check GOLDEN_X: runs the checker and keeps its exit status in rc
check() {
  write_job "$1"
  rc=0
  (cd "$work" && eqcheck --config "job_$1.yaml" >"stdout_$1.log" 2>&1) || rc=$?
  grep -m 1 'Verdict:' "$work/stdout_$1.log" || tail -3 "$work/stdout_$1.log"
}

# an x of the reference (a read past an array end, an undriven bit, a full or parallel case) may take any
# value where the findings name one, and is held to every value elsewhere
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
fi
check "$golden_x"

elapsed=$((SECONDS - start))
changed=$(find rtl -newer "$netlist" -type f | sort | tr '\n' ' ')
if [ "$rc" -ne 0 ] && [ -n "$changed" ]; then
  echo "note: changed after the netlist was written: $changed"
fi
if [ "$rc" -eq 0 ]; then
  echo "PASS $unit: equivalent, golden_x $golden_x, $(cat "$work/in/dropped.txt") physical cells dropped, ${elapsed}s"
else
  case $rc in
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    3) verdict="netlist refused" ;;
    4) verdict="job, library or reference refused" ;;
    *) verdict="checker could not run" ;;
  esac
  echo "FAIL $unit: $verdict (exit $rc), golden_x $golden_x, ${elapsed}s, see $work"
fi
exit "$rc"
