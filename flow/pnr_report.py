#!/usr/bin/env python3
"""Layout figures of each unit, read from the flow's reports."""

import argparse
import os
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")

COUNT_RE = re.compile(r"^(cells|unrouted_nets|wiring_faults) (\d+)$")
AREA_RE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
SECTION_RE = re.compile(r"^== (setup|hold) (\w+)$")
LATENCY_RE = re.compile(r"^port_clock_latency (\w+) (-?[\d.]+) (-?[\d.]+)$")
ENDPOINT_RE = re.compile(r"\s(-?[\d.]+) \((MET|VIOLATED)\)$")
ROUTER_RE = re.compile(r"Number of violations = (\d+)\.")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as report:
        return report.read().splitlines()


def read_signoff(path):
    figures = {}
    seen = set()
    section = None
    for line in read_lines(path):
        line = line.rstrip()
        if not line or line.startswith("[INFO"):
            continue
        match = COUNT_RE.match(line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        match = LATENCY_RE.match(line)
        if match:
            figures[f"latency_{match.group(1)}"] = (float(match.group(2)), float(match.group(3)))
            continue
        match = AREA_RE.match(line)
        if match:
            figures["area"] = float(match.group(1))
            figures["utilization"] = float(match.group(2))
            continue
        match = SECTION_RE.match(line)
        if match:
            section = f"{match.group(1)}_{match.group(2)}"
            if section in seen:
                raise ReportError(f"{path}: section '{line}' appears twice")
            seen.add(section)
            continue
        if section is None:
            raise ReportError(f"{path}: cannot parse '{line}'")

        # One worst endpoint for each path group (registers, ports)
        match = ENDPOINT_RE.search(line)
        if match:
            slack = float(match.group(1))
            figures[section] = min(slack, figures.get(section, slack))
            continue

        # Path report headings
        if line.lstrip().startswith(("max_delay", "min_delay", "Required", "Endpoint", "-----")):
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")

    needed = ["cells", "unrouted_nets", "wiring_faults", "area", "utilization"]
    needed += [f"{kind}_{corner}" for corner in CORNERS for kind in ("latency", "setup", "hold")]
    missing = [name for name in needed if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_router_violations(log_path, drc_path):
    counts = [int(match.group(1)) for line in read_lines(log_path) for match in [ROUTER_RE.search(line)] if match]
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the router")

    # The router leaves its report empty when it ends clean
    listed = sum(1 for line in read_lines(drc_path) if line.startswith("violation type"))
    return max(counts[-1], listed)


def unit_figures(root, variant, unit):
    reports = os.path.join(root, unit, "reports", PLATFORM, unit, variant)
    logs = os.path.join(root, unit, "logs", PLATFORM, unit, variant)
    figures = read_signoff(os.path.join(reports, "6_signoff.rpt"))
    figures["drc"] = read_router_violations(
        os.path.join(logs, "5_2_route.log"), os.path.join(reports, "5_route_drc.rpt")
    )
    slacks = [figures[f"{kind}_{corner}"] for corner in CORNERS for kind in ("setup", "hold")]
    clean = figures["drc"] == 0 and figures["unrouted_nets"] == 0 and figures["wiring_faults"] == 0
    figures["met"] = clean and min(slacks) >= 0
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, help="folder with one layout folder per unit")
    parser.add_argument("--variant", default="base", help="the flow variant of the attempt")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ["Unit", "Cells", "Area um2", "Util %", "Setup WC", "Hold WC", "Setup BC", "Hold BC",
               "DRC", "Unrouted", "Opens", "Result"]
    rows = []
    unreadable = False
    for unit in args.units:
        try:
            f = unit_figures(args.root, args.variant, unit)
        except ReportError as error:
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            rows.append([unit] + ["-"] * (len(columns) - 2) + ["no report"])
            unreadable = True
            continue
        rows.append([
            unit, f"{f['cells']:,}", f"{f['area']:,.0f}", f"{f['utilization']:.0f}",
            f"{f['setup_WC']:.1f}", f"{f['hold_WC']:.1f}", f"{f['setup_BC']:.1f}", f"{f['hold_BC']:.1f}",
            str(f["drc"]), str(f["unrouted_nets"]), str(f["wiring_faults"]),
            "met" if f["met"] else "missed",
        ])

    widths = [max(len(str(row[i])) for row in rows + [columns]) for i in range(len(columns))]
    rule = "  ".join("=" * width for width in widths)
    print(f"Layout at 400 MHz, slack in ps ({args.variant})")
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(columns, widths)))
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print(rule)

    if unreadable:
        sys.exit(2)
    if any(row[-1] != "met" for row in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
