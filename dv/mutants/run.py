#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WORK = ROOT / "build" / "mutants"


def load(table):
    rows = []
    for line in Path(table).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"], fields)))
    return rows


def load_waivers(path):
    waivers = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line and not line.startswith("#"):
                mutant, reason = line.split("\t", 1)
                waivers[mutant] = reason
    return waivers


def apply(row, copy):
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate - wanted))
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run(row, timeout):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in ["rtl", "dv", "tools", "Makefile"]:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        else:
            shutil.copy2(source, copy / name)
    if not apply(row, copy):
        return row, "line-gone", ""
    env = dict(os.environ, JOBS="1", TEST_TIMEOUT=str(timeout))
    result = subprocess.run(["make", "test", f"TESTS=^{row['test']}$"], cwd=copy, env=env,
                            capture_output=True, text=True)
    log_path = copy / "build" / "test" / f"{row['test']}.log"
    log = log_path.read_text(errors="replace") if log_path.exists() else ""
    summary = result.stdout
    # a wall-clock time-out or a copy that does not build is no kill, the testbench watchdog is one
    if re.search(rf"^FAIL\s+{re.escape(row['test'])}\s.*rc=124", summary, re.M):
        return row, "timeout", ""
    if re.search(r":\d+: error:", log) and "Time:" not in log and "TEST " not in log:
        return row, "no-build", log[:400]
    if re.search(rf"^(PASS|XPASS)\s+{re.escape(row['test'])}\s", summary, re.M):
        return row, "survived", ""
    if re.search(rf"^(FAIL|XFAIL)\s+{re.escape(row['test'])}\s", summary, re.M):
        return row, "killed", ""
    return row, "not-run", summary[-400:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    rows = load(ROOT / args.table)
    if args.units:
        wanted = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    if not rows:
        print("no mutant selected")
        return 1
    waivers = load_waivers(ROOT / args.waivers)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail in pool.map(lambda row: run(row, args.timeout), rows):
            note = ""
            if verdict != "killed" and row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}{note}")
            if detail:
                print("  " + detail.replace("\n", "\n  "))
            results.append((row, verdict))

    killed = sum(1 for _, verdict in results if verdict == "killed")
    open_rows = [row["id"] for row, verdict in results if verdict != "killed" and row["id"] not in waivers]
    waived = sum(1 for row, verdict in results if verdict != "killed" and row["id"] in waivers)
    print(f"mutants: {killed} killed, {len(open_rows)} open, {waived} waived, of {len(results)}")
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
