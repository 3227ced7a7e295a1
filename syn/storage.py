#!/usr/bin/env python3
"""Storage bits of the synthesized design, from the cell counts of its flat netlist."""

import argparse
import os
import re
import sys

STORAGE_LIMIT_BITS = 1_048_576
UOC_TAG_CAP_BITS = 12
UOC_TAG_DEFINES = ("BR_UOC_VB_W", "BR_UOC_COST_W")

HEADER_RE = re.compile(r"^=== (\S+) ===$")
TOTAL_RE = re.compile(r"^(\d+)\s+[\d.]+\s+cells$")
CELL_RE = re.compile(r"^(\d+)\s+[\d.]+\s+(\S+)$")
CHIP_AREA_RE = re.compile(r"^Chip area for module '\\?(\S+)': [\d.]+$")

MACRO_RE = re.compile(r"^(?:fakeram|fakeregfile)\w*?_(\d+)x(\d+)$")
STD_CELL_RE = re.compile(r"_ASAP7_75t_(?:R|L|SL|SRAM)$")
FLOP_PREFIXES = ("DFF", "SDF")
LATCH_PREFIXES = ("DHL", "DLL")
CLOCK_GATE_PREFIX = "ICG"


class StorageError(Exception):
    pass


def read_counts(path):
    top = None
    total = None
    chip_area_seen = False
    cells = {}
    with open(path) as counts_file:
        for number, raw in enumerate(counts_file, 1):
            line = raw.strip()
            if not line:
                continue
            header = HEADER_RE.match(line)
            if header:
                if top is not None:
                    raise StorageError(f"{path}:{number}: second module section, netlist not flat")
                top = header.group(1)
                continue
            if top is None:
                raise StorageError(f"{path}:{number}: line before the module header")
            total_match = TOTAL_RE.match(line)
            if total_match:
                total = int(total_match.group(1))
                continue
            cell = CELL_RE.match(line)
            if cell:
                name = cell.group(2)
                if name in cells:
                    raise StorageError(f"{path}:{number}: cell {name} listed twice")
                cells[name] = int(cell.group(1))
                continue
            if CHIP_AREA_RE.match(line):
                chip_area_seen = True
                continue
            raise StorageError(f"{path}:{number}: unparsed line: {line}")

    if top is None:
        raise StorageError(f"{path}: no module header")
    if total is None:
        raise StorageError(f"{path}: no cell total")
    if not chip_area_seen:
        raise StorageError(f"{path}: no chip area line, the file may be cut")
    if not cells:
        raise StorageError(f"{path}: no cells listed")
    if sum(cells.values()) != total:
        raise StorageError(f"{path}: cells add up to {sum(cells.values())}, total says {total}")
    return top, cells


def classify(cells):
    macros = {}
    flops = 0
    latches = 0
    for name, count in sorted(cells.items()):
        macro = MACRO_RE.match(name)
        if macro:
            macros[name] = (count, int(macro.group(1)), int(macro.group(2)))
        elif not STD_CELL_RE.search(name):
            raise StorageError(f"cell {name} is neither a known macro nor a standard cell")
        elif name.startswith(CLOCK_GATE_PREFIX):
            continue
        elif name.startswith(FLOP_PREFIXES):
            flops += count
        elif name.startswith(LATCH_PREFIXES):
            latches += count
    return macros, flops, latches


def read_file_list(path):
    sources = []
    with open(path) as list_file:
        for raw in list_file:
            line = raw.split("//")[0].strip()
            if line and not line.startswith(("+", "-", "#")):
                sources.append(line)
    if not sources:
        raise StorageError(f"{path}: no sources listed")
    return sources


def read_defines(path, names):
    values = {}
    define_re = re.compile(r"^\s*`define\s+(\w+)\s+(\S+)")
    with open(path) as defines_file:
        for raw in defines_file:
            match = define_re.match(raw)
            if match and match.group(1) in names:
                if not match.group(2).isdigit():
                    raise StorageError(f"{path}: {match.group(1)} is not a plain number")
                values[match.group(1)] = int(match.group(2))
    missing = [name for name in names if name not in values]
    if missing:
        raise StorageError(f"{path}: micro-op cache is built but {', '.join(missing)} not defined")
    return values


def uoc_tag_bits(file_list, defines):
    """Added tag bits per line, or None while the micro-op cache is not in the build."""
    built = any(os.path.basename(source).startswith("br_uoc") for source in read_file_list(file_list))
    if not built:
        return None
    return sum(read_defines(defines, UOC_TAG_DEFINES).values())


def print_table(macros, flops, latches, total, tag_bits):
    rows = [("Storage", "Instances", "Rows", "Width", "Bits")]
    for name, (count, depth, width) in macros.items():
        rows.append((name, f"{count:,}", f"{depth:,}", f"{width:,}", f"{count * depth * width:,}"))
    rows.append(("Flip-flops", f"{flops:,}", "", "1", f"{flops:,}"))
    rows.append(("Latches", f"{latches:,}", "", "1", f"{latches:,}"))
    rows.append(("Total", "", "", "", f"{total:,}"))
    rows.append(("Limit (128 KiB)", "", "", "", f"{STORAGE_LIMIT_BITS:,}"))

    widths = [max(len(row[column]) for row in rows) for column in range(5)]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    for index, row in enumerate(rows):
        cells = [row[0].ljust(widths[0])] + [value.rjust(width) for value, width in zip(row[1:], widths[1:])]
        print("  ".join(cells).rstrip())
        if index == 0 or index == len(rows) - 3:
            print(rule)
    print(rule)

    if tag_bits is None:
        tag_text = "not measured: micro-op cache not built"
    else:
        tag_text = f"{tag_bits} of {UOC_TAG_CAP_BITS}"
    print(f"Micro-op cache added tag bits per line: {tag_text}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--counts", required=True, help="cell counts of the flat netlist")
    parser.add_argument("--file-list", required=True, help="source list of the synthesized build")
    parser.add_argument("--defines", required=True, help="shared definitions holding the tag layout")
    args = parser.parse_args()

    try:
        top, cells = read_counts(args.counts)
        macros, flops, latches = classify(cells)
        tag_bits = uoc_tag_bits(args.file_list, args.defines)
    except (OSError, StorageError) as error:
        print(f"storage: {error}", file=sys.stderr)
        return 1

    macro_bits = sum(count * depth * width for count, depth, width in macros.values())
    total = macro_bits + flops + latches
    print(f"Storage of {top}")
    print_table(macros, flops, latches, total, tag_bits)

    failed = False
    if total > STORAGE_LIMIT_BITS:
        print(f"storage: {total:,} bits exceed the limit of {STORAGE_LIMIT_BITS:,}", file=sys.stderr)
        failed = True
    if tag_bits is not None and tag_bits > UOC_TAG_CAP_BITS:
        print(f"storage: {tag_bits} added tag bits per line exceed the cap of {UOC_TAG_CAP_BITS}", file=sys.stderr)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
