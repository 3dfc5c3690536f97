#!/usr/bin/env python3

import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# memory macros of each unit, from the budgets of the microarchitecture
MACROS = {
    "cfi_ctrl": 6,
    "cfi_ingest": 0,
    "cfi_corner_turn": 32,
    "cfi_wall_filter": 0,
    "cfi_autocorr": 0,
    "cfi_spatial_avg": 8,
    "cfi_estimator": 0,
    "cfi_postproc": 2,
    "cfi_axi_writer": 0,
    "cfi_ecf_ctrl": 4,
    "cfi_ecf_ingest": 0,
    "cfi_ecf_corner_turn": 16,
    "cfi_ecf_correlator": 0,
    "cfi_ecf_corr_lane": 0,
    "cfi_ecf_block_store": 16,
    "cfi_ecf_solver": 0,
    "cfi_ecf_sv_lane": 0,
    "cfi_ecf_sv_cstore": 0,
    "cfi_ecf_sv_seq": 0,
    "cfi_ecf_sv_tree": 0,
    "cfi_ecf_rsqrt": 0,
    "cfi_ecf_jacobi": 0,
    "cfi_ecf_filter": 12,
    "cfi_ecf_flt_proj": 0,
    "cfi_ecf_flt_sub": 0,
    "cfi_ecf_flt_out": 0,
    "cfi_ecf_flt_check": 0,
    "cfi_ecf_output": 0,
    "cfi_das_ctrl": 0,
    "cfi_das_ingest": 0,
    "cfi_das_linegen": 14,
    "cfi_das_lane": 4,
    "cfi_das_sum": 0,
    "cfi_das_output": 2,
}

SIGNOFF_LINE = re.compile(
    r"^(?:slack (?P<corner>\w+) (?P<check>setup|hold) (?P<slack>\S+)"
    r"|(?P<key>reset_paths|cells|macros|hold_buffers|nets|open_nets|drc_violations) (?P<count>\d+)"
    r"|area (?P<area>[\d.]+))$"
)

RESET_LOAD = re.compile(r"\.\w+\s*\(\s*rst_ni\s*\)")

ROUTER_DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox =|congestion information:|comment:)")


def main():
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    base = Path("asap7") / unit / "base"
    reports = work / "reports" / base
    results = work / "results" / base
    misses = []

    for name in ("6_final.v", "6_final.def", "6_final.gds"):
        path = results / name
        if not path.is_file() or path.stat().st_size == 0:
            misses.append(f"missing result {path}")

    figures = {}
    slacks = {}
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        misses.append(f"missing report {signoff}")
    else:
        for line in signoff.read_text().splitlines():
            match = SIGNOFF_LINE.match(line)
            if not match:
                misses.append(f"unparsed line in {signoff.name}: {line!r}")
            elif match["corner"]:
                slacks[(match["corner"], match["check"])] = float(match["slack"])
            elif match["key"]:
                figures[match["key"]] = int(match["count"])
            else:
                figures["area"] = float(match["area"])

    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = slacks.get((corner, check))
            if slack is None:
                misses.append(f"no {check} slack at {corner}")
            elif not math.isfinite(slack):
                misses.append(f"no timed {check} path at {corner}")
            elif slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps at {corner}")

    for key in ("reset_paths", "cells", "macros", "hold_buffers", "area", "nets", "open_nets", "drc_violations"):
        if key not in figures:
            misses.append(f"no {key} in {signoff.name}")
    # a unit whose flops all go without reset leaves the reset input unconnected
    netlist = results / "6_final.v"
    reset_loads = 0
    if netlist.is_file():
        reset_loads = len(RESET_LOAD.findall(netlist.read_text()))
    if figures.get("reset_paths") == 0 and reset_loads > 0:
        misses.append("reset is not timed")
    if figures.get("open_nets", 0) > 0:
        misses.append(f"{figures['open_nets']} nets without wires")
    if figures.get("drc_violations", 0) > 0:
        misses.append(f"{figures['drc_violations']} design-rule violations")
    if unit not in MACROS:
        misses.append(f"unknown unit {unit}")
    elif figures.get("macros", MACROS[unit]) != MACROS[unit]:
        misses.append(f"{figures['macros']} macros, {MACROS[unit]} expected")

    # ports without delays, unconstrained ends, loops
    check_setup = reports / "6_check_setup.rpt"
    if not check_setup.is_file():
        misses.append(f"missing report {check_setup}")
    else:
        for line in check_setup.read_text().splitlines():
            if line.strip():
                misses.append(f"{check_setup.name}: {line.strip()}")

    router_drc = reports / "5_route_drc.rpt"
    if not router_drc.is_file():
        misses.append(f"missing report {router_drc}")
    else:
        violations = 0
        for line in router_drc.read_text().splitlines():
            if not line.strip():
                continue
            if not ROUTER_DRC_LINE.match(line):
                misses.append(f"unparsed line in {router_drc.name}: {line!r}")
            elif "violation type:" in line:
                violations += 1
        if violations:
            misses.append(f"{violations} violations after detailed routing")

    row = " ".join(f"{corner} {check} {slacks.get((corner, check), math.nan):.1f}"
                   for corner in CORNERS for check in ("setup", "hold"))
    counts = " ".join(f"{key} {figures.get(key)}" for key in
                      ("cells", "hold_buffers", "area", "macros", "nets", "open_nets", "drc_violations"))
    print(f"{unit}: {counts} reset_loads {reset_loads} {row}")
    for miss in misses:
        print(f"{unit}: MISS {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
