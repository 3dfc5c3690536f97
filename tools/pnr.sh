#!/usr/bin/env bash
# words: units to lay out (every unit of the three blocks if none); a unit may be any module of a block,
# such as one lane of the solver, and takes its parameters' defaults
set -eo pipefail

units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(cfi_ctrl cfi_ingest cfi_corner_turn cfi_wall_filter cfi_autocorr cfi_spatial_avg cfi_estimator
    cfi_postproc cfi_axi_writer
    cfi_ecf_output cfi_ecf_ingest cfi_ecf_ctrl cfi_ecf_corner_turn cfi_ecf_block_store cfi_ecf_correlator
    cfi_ecf_sv_lane cfi_ecf_sv_cstore cfi_ecf_sv_seq cfi_ecf_sv_tree cfi_ecf_rsqrt cfi_ecf_jacobi cfi_ecf_filter
    cfi_das_output cfi_das_ingest cfi_das_sum cfi_das_linegen cfi_das_lane cfi_das_ctrl)
fi
cores=${NUM_CORES:-4}
# PNR_JOBS units are laid out at once, each on NUM_CORES cores
jobs_max=${PNR_JOBS:-2}
root=$(pwd)
# PNR_SOURCE names another copy of the sources, such as an export of a commit
sources=$(realpath "${PNR_SOURCE:-$root}")

# one unit; its messages go to its own log, which is printed when it ends
lay_out() {
  local unit=$1
  local work=$root/build/pnr/$unit
  local results=$work/results/asap7/$unit/base
  local list=rtl/cfi.f start=$SECONDS
  echo "== $unit"
  # the clutter filter's and the beamformer's modules are read from their own file lists
  case $unit in
    cfi_ecf_*) list=rtl/ecf.f ;;
    cfi_das_*) list=rtl/das.f ;;
  esac

  # synthesis of the unit alone
  if ! (cd "$sources" && gatesyn "$root/tools/synth_unit.tcl" "$work/synth" "$unit" "$cores" "$list") > "$work/synth.log" 2>&1; then
    tail -20 "$work/synth.log"
    return 1
  fi
  # a clock out of reach is relaxed for the whole unit
  if grep -q 'FLOW-042' "$work/synth.log"; then
    grep 'FLOW-04[02]' "$work/synth.log"
    return 1
  fi

  # layout by the stock flow on the router; the netlist goes in through the synthesis step, which is not
  # remade from then on, the virtual clock of the port delays follows the clock tree, and timing is repaired
  # once more on the routed layout
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit"
    WORK_HOME="$work" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores"
    POST_SYNTH_TCL="$root/tools/pnr_align.tcl" POST_DETAIL_ROUTE_TCL="$root/tools/pnr_route.tcl")
  if ! { "${flow[@]}" do-yosys &&
    "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish; } > "$work/flow.log" 2>&1; then
    tail -30 "$work/flow.log"
    return 1
  fi

  local status=0
  python3 syn/pnr_check.py "$work" "$unit" || status=1
  echo "$unit: $((SECONDS - start)) s"
  return $status
}

for unit in "${units[@]}"; do
  work=$root/build/pnr/$unit
  rm -rf "$work/synth" "$work/results" "$work/logs" "$work/reports" "$work/objects" "$work/pnr.out" "$work/pnr.status"
  mkdir -p "$work"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n || true
  done
  (
    set +e
    lay_out "$unit" > "$work/pnr.out" 2>&1
    echo $? > "$work/pnr.status"
    cat "$work/pnr.out"
  ) &
done
wait

# a unit without a status of 0 failed, whether it ended with an error or not at all
failed=()
for unit in "${units[@]}"; do
  [ "$(cat "$root/build/pnr/$unit/pnr.status" 2>/dev/null)" = 0 ] || failed+=("$unit")
done
if [ ${#failed[@]} -gt 0 ]; then
  echo "layout failed: ${failed[*]}"
  exit 1
fi
