#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

UNITS = {
    "ingest": (["rtl/cfi_ingest.sv"], "top_random_1"),
    "corner_turn": (["rtl/cfi_corner_turn.sv"], "top_random_1"),
    "wall_filter": (["rtl/cfi_wall_filter.sv", "rtl/cfi_wf_*.sv"], "unit_wall_filter"),
    "autocorr": (["rtl/cfi_autocorr.sv"], "top_random_1"),
    "spatial_avg": (["rtl/cfi_spatial_avg.sv", "rtl/cfi_sa_*.sv"], "unit_spatial_avg"),
    "estimator": (["rtl/cfi_estimator.sv", "rtl/cfi_est_[!t]*.sv"], "unit_estimator"),
    "postproc": (["rtl/cfi_postproc.sv"], "top_thresholds"),
    "axi_writer": (["rtl/cfi_axi_writer.sv", "rtl/cfi_aw_*.sv"], "top_split_4k"),
    "ctrl": (["rtl/cfi_ctrl.sv", "rtl/cfi_ctrl_*.sv"], "top_registers"),
}

ECF_UNITS = {
    "ingest": (["rtl/cfi_ecf_ingest.sv"], "ecf_framing_all"),
    "corner_turn": (["rtl/cfi_ecf_corner_turn.sv"], "ecf_random_1"),
    "correlator": (["rtl/cfi_ecf_correlator.sv", "rtl/cfi_ecf_corr_*.sv"], "ecf_correlator_unit"),
    "block_store": (["rtl/cfi_ecf_block_store.sv", "rtl/cfi_ecf_bs_*.sv"], "ecf_random_backpressure"),
    "solver": (["rtl/cfi_ecf_solver.sv", "rtl/cfi_ecf_sv_[!p]*.sv"], "ecf_solver_unit"),
    "ritz": (["rtl/cfi_ecf_jacobi.sv", "rtl/cfi_ecf_jac_*.sv", "rtl/cfi_ecf_rank.sv", "rtl/cfi_ecf_rsqrt.sv"],
             "ecf_jacobi_unit"),
    "filter": (["rtl/cfi_ecf_filter.sv", "rtl/cfi_ecf_flt_[!c]*.sv"], "ecf_filter_unit_1"),
    "output": (["rtl/cfi_ecf_output.sv"], "ecf_random_backpressure"),
    "ctrl": (["rtl/cfi_ecf_ctrl.sv", "rtl/cfi_ecf_ctrl_*.sv"], "ecf_random_1"),
}

DAS_UNITS = {
    "ctrl": (["rtl/cfi_das_ctrl.sv", "rtl/cfi_das_ctrl_*.sv"], "das_pages_held"),
    "ingest": (["rtl/cfi_das_ingest.sv"], "das_framing_all"),
    "linegen": (["rtl/cfi_das_linegen.sv", "rtl/cfi_das_lg_*.sv"], "das_random_1"),
    "lane": (["rtl/cfi_das_lane.sv", "rtl/cfi_das_lane_*.sv"], "das_lane_unit"),
    "sum": (["rtl/cfi_das_sum.sv"], "das_random_1"),
    "output": (["rtl/cfi_das_output.sv"], "das_random_backpressure"),
}

# units, table and id prefix of each block
BLOCKS = {"cfi": (UNITS, "dv/mutants/table.tsv", "m"), "ecf": (ECF_UNITS, "dv/ecf/mutants/table.tsv", "e"),
          "das": (DAS_UNITS, "dv/das/mutants/table.tsv", "d")}

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|last|first|enable|pending|owner|bank|full|empty|token|drop|abort|"
    r"commit|release|hold|busy|done|irq|outstanding|flush|credit|readable|issue|pop|push|slot|free|unread|desc")

# (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=[\w\)\]] )\+(?= [\w\(])", "-"),
    ("minus-to-plus", r"(?<=[\w\)\]] )-(?= [\w\(])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w\(])", ""),
    ("bit-and-to-or", r"(?<=[\w\)\]] )&(?= [\w\(!~])", "|"),
]

ASSIGN = re.compile(r"(<=|=)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|logic|typedef|"
                  r"assert|[A-Za-z_]\w*\s*:\s*assert|end|begin|case|default|function|return|for\b|genvar)")


def candidates(path):
    rows = []
    # simulation-only checks between `ifndef SYNTHESIS and its `endif are no part of the design
    checks = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        word = text.strip()
        if word.startswith("`ifndef SYNTHESIS") or (checks and word.startswith(("`ifdef", "`ifndef"))):
            checks += 1
        elif checks and word.startswith("`endif"):
            checks -= 1
        if checks or SKIP.match(text) or "CFI_" in text or not ASSIGN.search(text.split("//")[0]):
            continue
        for name, pattern, replacement in OPERATORS:
            body = text.split("//")[0]
            if re.search(pattern, body):
                new = re.sub(pattern, replacement, body, count=1)
                rows.append((number, text, new.rstrip(), name))
                break
    return rows


def shuf(items, seed):
    source = Path("build/mutants/random")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    lines = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "--random-source", str(source)], input=lines, text=True,
                         capture_output=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def spread(rows, count):
    """Take rows in their shuffled order, one unit at a time in turn, so every unit gets a share."""
    by_unit = {}
    for row in rows:
        by_unit.setdefault(row.split("\t")[0], []).append(row)
    order = list(dict.fromkeys(row.split("\t")[0] for row in rows))
    picked = []
    while len(picked) < count and any(by_unit.values()):
        for unit in order:
            if by_unit[unit] and len(picked) < count:
                picked.append(by_unit[unit].pop(0))
    return picked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", default="cfi", choices=sorted(BLOCKS))
    parser.add_argument("--table", default="")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="")
    parser.add_argument("--seed", default="seiad-cfi")
    args = parser.parse_args()

    units, default_table, prefix = BLOCKS[args.block]
    table = Path(args.table or default_table)
    table.parent.mkdir(parents=True, exist_ok=True)
    existing = []
    if table.exists():
        existing = [line.split("\t") for line in table.read_text().splitlines()
                    if line and not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}
    wanted = args.count - len(existing)
    if wanted <= 0:
        print(f"table already holds {len(existing)} rows")
        return 0

    pools = {"control": [], "datapath": []}
    for unit in (args.units or ",".join(units)).split(","):
        paths = sorted({str(path) for pattern in units[unit][0] for path in Path(".").glob(pattern)})
        for path in paths:
            for number, old, new, name in candidates(path):
                if (path, str(number)) in taken:
                    continue
                kind = "control" if (unit == "ctrl" or CONTROL_WORDS.search(old)) else "datapath"
                pools[kind].append("\t".join([unit, path, str(number), kind, name, old.strip(),
                                              new.strip()]))

    drawn = []
    half = wanted // 2
    drawn += spread(shuf(pools["control"], args.seed), wanted - half)
    drawn += spread(shuf(pools["datapath"], args.seed), half)
    next_id = max((int(row[0][len(prefix):]) for row in existing), default=0) + 1
    with table.open("a") as handle:
        if not existing:
            handle.write("# deliberate test bugs: each row is one planted fault, applied to a copy only\n")
            handle.write("# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for row in drawn:
            unit = row.split("\t")[0]
            handle.write(f"{prefix}{next_id:02d}\t{row}\t{units[unit][1]}\n")
            next_id += 1
    print(f"added {len(drawn)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
