#!/usr/bin/env python3
"""Line, branch and cover point report of a merged Verilator coverage file."""
import glob
import re
import sys
from collections import defaultdict

TARGET = 90.0


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                if text.startswith("C "):
                    sys.exit(f"unparsed line in {path}: {text[:80]}")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, int(match.group(2))))
    return points


def line_set(fields):
    lines = {int(fields["l"])}
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Line ranges per file, each with the exclusion line it came from, and cover bin patterns."""
    ranges = defaultdict(list)
    covers = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("cover "):
                parts = text.split(None, 2)
            elif text.startswith("`"):
                parts = text.split(None, 2)
                parts = [parts[0] + " " + parts[1]] + parts[2:]
            else:
                parts = text.split(None, 1)
            if len(parts) < (3 if parts[0] == "cover" else 2):
                sys.exit(f"{path}:{number}: exclusion without a reason")
            if parts[0] == "cover":
                covers.append((re.compile(parts[1]), parts[2]))
            elif parts[0].startswith("`"):
                for name, first, last in directive_regions(parts[0]):
                    ranges[name].append((first, last, None))
            else:
                name, _, span = parts[0].partition(":")
                first, _, last = span.partition("-")
                ranges[name].append((int(first or 1), int(last or first or 10**9), number))
    return ranges, covers


def directive_regions(directive):
    """Line spans of every conditional block opened by the directive, up to its matching endif."""
    spans = []
    for name in sorted(glob.glob("rtl/*.sv")):
        depth = 0
        start = None
        with open(name) as handle:
            for number, text in enumerate(handle, 1):
                word = text.strip()
                if start is None:
                    if word == directive:
                        start, depth = number, 1
                    continue
                if word.startswith(("`ifdef", "`ifndef")):
                    depth += 1
                elif word.startswith("`endif"):
                    depth -= 1
                    if depth == 0:
                        spans.append((name, start, number))
                        start = None
    return spans


def excluded(ranges, name, line):
    return any(first <= line <= last for first, last, _ in ranges.get(name, ()))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    points = read_points(sys.argv[1])
    ranges, covers = read_exclusions(sys.argv[2])
    ok = True

    # lines and branches of the RTL, hit when any instance hits them
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    excluded_lines = defaultdict(set)
    raw_lines = defaultdict(int)
    raw_branches = defaultdict(int)
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t")
        if not re.match(r"rtl/[^/]+\.sv$", name) or kind not in ("line", "branch"):
            continue
        for line in line_set(fields):
            raw_lines[(name, line)] = max(raw_lines[(name, line)], count)
            if excluded(ranges, name, line):
                excluded_lines[name].add(line)
            else:
                line_hits[(name, line)] = max(line_hits[(name, line)], count)
        key = (name, fields["l"], fields["n"], fields["o"])
        # combinational arms come as line points, so the arm kind decides what is a branch
        arm = fields.get("o") in ("if", "elsif", "else", "case", "cond_then", "cond_else")
        if arm:
            raw_branches[key] = max(raw_branches[key], count)
        if arm and not excluded(ranges, name, int(fields["l"])):
            branch_hits[key] = max(branch_hits[key], count)

    # a listed range that holds no coverage point has gone stale
    for name, spans in ranges.items():
        for first, last, number in spans:
            if number and not any(first <= line <= last for line in excluded_lines[name]):
                print(f"exclusion on line {number} ({name}:{first}-{last}) matches no coverage point")
                ok = False

    print("== line and branch coverage (rtl)")
    print(f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>8}")
    files = sorted({key[0] for key in line_hits} | {key[0] for key in branch_hits} | set(excluded_lines))
    totals = [0, 0, 0, 0]
    for name in files:
        lines = [count for key, count in line_hits.items() if key[0] == name]
        branches = [count for key, count in branch_hits.items() if key[0] == name]
        row = [sum(c > 0 for c in lines), len(lines), sum(c > 0 for c in branches), len(branches)]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:32} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1]):6.1f} {row[2]:6}/{row[3]:<6} "
              f"{percent(row[2], row[3]):6.1f} {len(excluded_lines[name]):8}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':32} {totals[0]:6}/{totals[1]:<6} {line_percent:6.1f} {totals[2]:6}/{totals[3]:<6} "
          f"{branch_percent:6.1f}")
    raw = [sum(c > 0 for c in raw_lines.values()), len(raw_lines), sum(c > 0 for c in raw_branches.values()),
           len(raw_branches)]
    print(f"{'before exclusions':32} {raw[0]:6}/{raw[1]:<6} {percent(raw[0], raw[1]):6.1f} {raw[2]:6}/{raw[3]:<6} "
          f"{percent(raw[2], raw[3]):6.1f}")
    if not files or totals[1] == 0 or totals[3] == 0:
        print("no rtl coverage points found")
        ok = False
    for label, value in (("line", line_percent), ("branch", branch_percent)):
        if value < TARGET:
            print(f"{label} coverage {value:.1f}% is below the {TARGET:.0f}% target")
            ok = False

    print("\n== excluded line ranges")
    for name, spans in sorted(ranges.items()):
        for first, last, number in spans:
            with open(name) as handle:
                text = handle.readlines()[first - 1].strip() if first < 10**9 else ""
            print(f"{name}:{first}-{last if last < 10**9 else 'end'} {len(excluded_lines[name] & set(range(first, last + 1)))} "
                  f"lines, first line: {text}")

    print("\n== uncovered rtl lines")
    for name in files:
        missed = sorted(line for (file, line), count in line_hits.items() if file == name and count == 0)
        if missed:
            print(f"{name}: {' '.join(map(str, missed))}")
    print("\n== uncovered rtl branches")
    for key, count in sorted(branch_hits.items(), key=lambda item: (item[0][0], int(item[0][1]))):
        if count == 0:
            print(f"{key[0]}:{key[1]} {key[3]}")

    # cover groups of the test plan
    print("\n== test plan cover points")
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            bins[fields["h"].replace("__vlAnonCG_", "")] += count
    groups = defaultdict(lambda: [0, 0, 0])
    missed_bins = []
    for name, count in sorted(bins.items()):
        group = name.split(".")[0]
        reason = next((text for pattern, text in covers if pattern.fullmatch(name)), None)
        if reason:
            groups[group][2] += 1
        else:
            groups[group][1] += 1
            groups[group][0] += count > 0
            if count == 0:
                missed_bins.append(name)
    for group, (hit, total, skipped) in sorted(groups.items()):
        print(f"{group:16} {hit:4}/{total:<4} bins hit {percent(hit, total):6.1f}%, {skipped} excluded")
    for name in missed_bins:
        print(f"missed {name}")
    if not groups:
        print("no cover groups found")
        ok = False
    if missed_bins:
        print(f"{len(missed_bins)} cover bins of the test plan not hit")
        ok = False

    # cover properties of the rtl, reported for the hole list
    print("\n== rtl cover properties")
    properties = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user" and fields.get("f", "").startswith("rtl/"):
            properties[(fields["f"], fields["o"])] += count
    hit = sum(count > 0 for count in properties.values())
    print(f"{hit}/{len(properties)} hit")
    for (name, label), count in sorted(properties.items()):
        if count == 0:
            print(f"not hit {name} {label}")

    print("\n== result")
    print("coverage PASSED" if ok else "coverage FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
