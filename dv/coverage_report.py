#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the test plan's cover points."""

import argparse
import glob
import os
import re
import sys

from run_suite import quoted_checks, read_known, unexcused

# Required line and branch coverage of the RTL, in percent
TARGET_PCT = 90.0

COVER = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)


def line_branch(info):
    """Per-file line and branch counts from an lcov info file."""
    per_file = {}
    current = None
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = line[3:]
            elif line.startswith("DA:") and "/rtl/" in "/" + current and "/models/" not in current:
                count = int(line[3:].split(",")[1])
                stats = per_file.setdefault(current, [0, 0, 0, 0])
                stats[1] += 1
                stats[0] += count > 0
            elif line.startswith("BRDA:") and "/rtl/" in "/" + current and "/models/" not in current:
                taken = line.split(",")[3]
                stats = per_file.setdefault(current, [0, 0, 0, 0])
                stats[3] += 1
                stats[2] += taken not in ("-", "0")
    return per_file


def checker_points(sva_dir):
    """Every labelled cover property: (file, line) -> (checker module, label)."""
    points = {}
    for path in sorted(glob.glob(os.path.join(sva_dir, "*.sv"))):
        with open(path) as handle:
            text = handle.read()
        modules = [(m.start(), m.group(1)) for m in MODULE.finditer(text)]
        for match in COVER.finditer(text):
            module = [name for start, name in modules if start < match.start()][-1]
            line = text.count("\n", 0, match.end()) + 1
            points[(os.path.basename(path), line)] = (module, match.group(1))
    return points


def plan_points(plan):
    """Rows of the test plan's cover point table: (checker, label) -> reason."""
    with open(plan) as handle:
        lines = handle.read().split("\n")
    heading = [i for i in range(len(lines) - 1) if lines[i].strip() == "Cover points"
               and re.fullmatch(r"-{3,}", lines[i + 1].strip())]
    if not heading:
        return None
    start = heading[0] + 2
    end = next((i for i in range(start, len(lines) - 1)
                if lines[i].strip() and re.fullmatch(r"[-=~]{3,}", lines[i + 1].strip())), len(lines))
    rows = []
    for line in lines[start:end]:
        if line.startswith("   * - "):
            rows.append([line[7:]])
        elif line.rstrip() == "     -" and rows:
            rows[-1].append("")
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:])
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    points = {}
    for cells in rows[1:]:
        cells = [" ".join(cell.split()) for cell in cells]
        points[(cells[0], cells[1])] = cells[3] if len(cells) > 3 else ""
    return points


def user_counts(points_file, known):
    """Hits of each cover point, summed over its instances."""
    counts = {}
    with open(points_file) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = dict(part.split("\x02", 1) for part in key[3:].split("\x01") if "\x02" in part)
            if not fields.get("page", "").startswith("v_user"):
                continue
            where = (os.path.basename(fields.get("f", "")), int(fields.get("l", "0")))
            # The simulator may place a point on its label's line or on a
            # later line of a property that spans several
            point = next((known[(where[0], where[1] + d)] for d in (0, 1, -1, -2, -3)
                          if (where[0], where[1] + d) in known), None)
            if point is None:
                point = ("?", f"{where[0]}:{where[1]}")
            counts[point] = counts.get(point, 0) + int(count)
    return counts


def run_results(runs, known):
    """Print each failed run; 1 if one fails other than as the known issues list."""
    status = 0
    with open(runs) as handle:
        results = [line.split() for line in handle if line.strip()]
    if not results:
        print("no program was run")
        return 1
    passed = [fields[0] for fields in results if fields[1] == "pass"]
    failed = [fields for fields in results if fields[1] != "pass"]
    listed = 0
    print()
    for name, _, *log in failed:
        if name not in known:
            print(f"FAIL run {name}")
            status = 1
            continue
        why = unexcused(log[0], known[name]) if log else "no log recorded"
        if why:
            print(f"FAIL run {name}, listed for {quoted_checks(known[name])}, but {why}")
            status = 1
            continue
        listed += 1
        for check, reason in known[name].items():
            print(f"known issue, failing as listed, coverage kept: {name}: {check}: {reason}")
    for name in passed:
        if name in known:
            print(f"known issue passing outright, take it off the list: {name}")
    print(f"runs: {len(passed)} passed, {listed} failing as listed, {len(failed) - listed} failed, "
          f"of {len(results)}; coverage counts the passed runs and those failing as listed")
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--sva", default="dv/sva")
    parser.add_argument("--runs", required=True, help="one line per run: name, pass or fail, and the log of a failed run")
    parser.add_argument("--known", default="dv/known_issues.txt")
    opts = parser.parse_args()
    status = 0

    # Lines and branches
    per_file = line_branch(opts.info)
    if not per_file:
        print("no RTL coverage found")
        return 1
    lines_hit = lines_all = branches_hit = branches_all = 0
    for name, (lh, la, bh, ba) in sorted(per_file.items()):
        lines_hit += lh
        lines_all += la
        branches_hit += bh
        branches_all += ba
        print(f"{name:40s} lines {lh:5d}/{la:5d}  branches {bh:5d}/{ba:5d}")
    line_pct = 100.0 * lines_hit / max(lines_all, 1)
    branch_pct = 100.0 * branches_hit / max(branches_all, 1)
    print(f"total lines {line_pct:.1f}% ({lines_hit}/{lines_all}), branches {branch_pct:.1f}% "
          f"({branches_hit}/{branches_all})")
    if line_pct < TARGET_PCT or branch_pct < TARGET_PCT:
        print(f"coverage below the {TARGET_PCT:.0f}% target")
        status = 1

    # Cover points
    planned = plan_points(opts.plan)
    if not planned:
        print(f"no cover point table in {opts.plan}")
        return 1
    known = checker_points(opts.sva)
    counts = user_counts(opts.points, known)
    in_checkers = set(known.values())
    hit = waived = 0
    print()
    for point in sorted(set(planned) | in_checkers | set(counts)):
        checker, label = point
        count = counts.get(point, 0)
        if point not in in_checkers:
            print(f"FAIL {checker:22s} {label:26s} in the test plan but in no checker")
            status = 1
        elif point not in planned:
            print(f"FAIL {checker:22s} {label:26s} {count:9d}  not in the test plan")
            status = 1
        elif point not in counts:
            print(f"FAIL {checker:22s} {label:26s} not in the coverage data")
            status = 1
        elif count > 0:
            hit += 1
            print(f"hit  {checker:22s} {label:26s} {count:9d}")
        elif planned[point]:
            waived += 1
            print(f"miss {checker:22s} {label:26s} {count:9d}  {planned[point]}")
        else:
            print(f"FAIL {checker:22s} {label:26s} {count:9d}  not hit and no reason given")
            status = 1
    print(f"cover points: {hit} hit, {waived} not hit with a reason, of {len(in_checkers)}")

    # Program runs
    try:
        known_runs = read_known(opts.known)
    except ValueError as error:
        print(error)
        return 1
    if run_results(opts.runs, known_runs):
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
