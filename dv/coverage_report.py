#!/usr/bin/env python3
"""Line and branch coverage of the RTL from an lcov info file."""

import sys

# Required line and branch coverage of the RTL, in percent
TARGET_PCT = 90.0


def main():
    lines_hit = lines_all = branches_hit = branches_all = 0
    per_file = {}
    current = None
    with open(sys.argv[1]) as handle:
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
    if not per_file:
        print("no RTL coverage found")
        return 1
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
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
