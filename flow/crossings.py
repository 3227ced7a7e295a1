#!/usr/bin/env python3
"""Copy the crossing tables of doc/microarchitecture.rst into flow/constraint.sdc,
and check that every unit of the top is laid out."""

import argparse
import re
import sys

TABLE_DOC = "doc/microarchitecture.rst"
CONSTRAINTS = "flow/constraint.sdc"
TOP = "rtl/br_ifu.v"
MAKEFILE = "Makefile"
BEGIN = "# BEGIN crossing table"
END = "# END crossing table"
BUDGET = 2250

# Marker comment in the document, Tcl list name, number of shares
TABLES = {
    "crossings": ("crossing_rows", 2),
    "lookups": ("lookup_rows", 3),
}

PORT_RE = re.compile(r"^[A-Za-z_][A-Za-z0-9_*?]*$")
UNITS_RE = re.compile(r"^set layout_units \{\s*([^}]*)\}", re.M)
PNR_UNITS_RE = re.compile(r"^PNR_UNITS \?= (.*)$", re.M)
INSTANCE_RE = re.compile(r"^\s*(\w+)\s+(?:#\s*\(.*?\)\s*)?u_\w+\s*\(", re.M | re.S)
CONNECTION_RE = re.compile(r"^\s*\.(\w+)\s*\((.*)\)\s*,?\s*$")
LOGIC_RE = re.compile(r"^\s*(always|assign|reg|initial|function|generate)\b")


class TableError(Exception):
    pass


def read_units(sdc_text):
    match = UNITS_RE.search(sdc_text)
    if not match:
        raise TableError(f"{CONSTRAINTS}: no layout_units list")
    return set(match.group(1).split())


def check_top(units):
    """The top only wires units, and each of them is laid out.

    Logic written in the top itself would be placed and timed by no layout,
    and the ports behind it would be budgeted as if they were pins.
    """
    with open(TOP) as handle:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
    body = text[text.index(");") + 2:]
    for number, line in enumerate(body.split("\n")):
        match = LOGIC_RE.match(line)
        if match:
            raise TableError(f"{TOP}: '{match.group(1)}' in the top, whose logic no layout would hold")
        match = CONNECTION_RE.match(line)
        if match:
            signal = re.sub(r"\[[^\]]*\]", "", match.group(2)).strip()
            if not re.fullmatch(r"\w*", signal):
                raise TableError(f"{TOP}: port {match.group(1)} is connected to logic ({match.group(2).strip()})")
    instances = set(INSTANCE_RE.findall(body))
    if instances - units:
        raise TableError(f"{TOP}: {', '.join(sorted(instances - units))} not a unit of the layout")
    if units - instances:
        raise TableError(f"{CONSTRAINTS}: {', '.join(sorted(units - instances))} not instantiated in the top")
    with open(MAKEFILE) as handle:
        match = PNR_UNITS_RE.search(handle.read())
    if not match:
        raise TableError(f"{MAKEFILE}: no PNR_UNITS")
    if set(match.group(1).split()) != units:
        raise TableError(f"{MAKEFILE}: PNR_UNITS differs from the layout units of {CONSTRAINTS}")


def columns_of(rule):
    """Column spans of a simple-table border line."""
    return [(m.start(), m.end()) for m in re.finditer(r"=+", rule)]


def read_table(lines, start, where):
    """Rows of the simple table that follows line start, with line numbers."""
    index = start + 1
    while index < len(lines) and not lines[index].strip():
        index += 1
    if index >= len(lines) or not re.fullmatch(r"[= ]+", lines[index]):
        raise TableError(f"{where}:{start + 1}: no table after the marker")
    spans = columns_of(lines[index])
    borders = [index]
    index += 1
    while len(borders) < 3:
        if index >= len(lines):
            raise TableError(f"{where}:{borders[0] + 1}: table does not end")
        if re.fullmatch(r"[= ]+", lines[index]):
            if columns_of(lines[index]) != spans:
                raise TableError(f"{where}:{index + 1}: border does not match the table's columns")
            borders.append(index)
        index += 1
    rows = []
    for number in range(borders[1] + 1, borders[2]):
        line = lines[number]
        if not line.strip():
            raise TableError(f"{where}:{number + 1}: blank line inside the table")
        cells = []
        for column, (left, right) in enumerate(spans):
            stop = spans[column + 1][0] if column + 1 < len(spans) else len(line)
            if left > 0 and line[left - 1:left] not in ("", " "):
                raise TableError(f"{where}:{number + 1}: text crosses a column border")
            cells.append(line[left:stop].strip())
        if not cells[0]:
            raise TableError(f"{where}:{number + 1}: a row must fit on one line")
        rows.append((number + 1, cells))
    return rows


def check_row(kind, cells, units, place):
    shares_count = TABLES[kind][1]
    if len(cells) != 3 + shares_count:
        raise TableError(f"{place}: expected {3 + shares_count} columns, found {len(cells)}")
    first, second, ports = cells[0], cells[1], cells[2].split()
    for unit in (first, second):
        if unit not in units:
            raise TableError(f"{place}: {unit} is not a unit of the layout")
    if first == second:
        raise TableError(f"{place}: a crossing joins two units")
    if not ports:
        raise TableError(f"{place}: no ports")
    for port in ports:
        if not PORT_RE.match(port):
            raise TableError(f"{place}: '{port}' is not a port name or pattern")
    shares = []
    for text in cells[3:]:
        value = text.replace(",", "")
        if not value.isdigit() or int(value) == 0:
            raise TableError(f"{place}: share '{text}' is not a positive number of ps")
        shares.append(int(value))
    if sum(shares) > BUDGET:
        raise TableError(f"{place}: shares add up to {sum(shares)} ps, over {BUDGET}")
    return "  {%s %s {%s} %s}" % (first, second, " ".join(ports), " ".join(str(s) for s in shares))


def build_block(doc_lines, units):
    found = {}
    for number, line in enumerate(doc_lines):
        match = re.fullmatch(r"\.\. crossing table: (\w+)\s*", line)
        if not match:
            continue
        kind = match.group(1)
        if kind not in TABLES:
            raise TableError(f"{TABLE_DOC}:{number + 1}: unknown table '{kind}'")
        if kind in found:
            raise TableError(f"{TABLE_DOC}:{number + 1}: second '{kind}' table")
        found[kind] = [
            check_row(kind, cells, units, f"{TABLE_DOC}:{row_line}")
            for row_line, cells in read_table(doc_lines, number, TABLE_DOC)
        ]
    for kind in TABLES:
        if kind not in found:
            raise TableError(f"{TABLE_DOC}: no '{kind}' table")

    block = [
        BEGIN,
        "# Written by flow/crossings.py from the crossing table in",
        "# doc/microarchitecture.rst (\"Unit boundaries\"). Edit the table there and run",
        "# the script again.",
    ]
    for kind, (name, _) in TABLES.items():
        block.append("set %s {" % name)
        block.extend(found[kind])
        block.append("}")
    block.append(END)
    return block


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail if the constraints are out of date")
    args = parser.parse_args()

    try:
        with open(TABLE_DOC) as handle:
            doc_lines = handle.read().split("\n")
        with open(CONSTRAINTS) as handle:
            sdc_text = handle.read()
        units = read_units(sdc_text)
        check_top(units)
        block = build_block(doc_lines, units)
        sdc_lines = sdc_text.split("\n")
        if sdc_lines.count(BEGIN) != 1 or sdc_lines.count(END) != 1:
            raise TableError(f"{CONSTRAINTS}: needs one '{BEGIN}' and one '{END}' line")
        first, last = sdc_lines.index(BEGIN), sdc_lines.index(END)
        if last < first:
            raise TableError(f"{CONSTRAINTS}: '{END}' comes before '{BEGIN}'")
    except (OSError, TableError) as error:
        print(f"crossings: {error}", file=sys.stderr)
        return 1

    updated = sdc_lines[:first] + block + sdc_lines[last + 1:]
    if updated == sdc_lines:
        return 0
    if args.check:
        print(f"crossings: {CONSTRAINTS} is out of date with {TABLE_DOC}, run flow/crossings.py", file=sys.stderr)
        return 1
    with open(CONSTRAINTS, "w") as handle:
        handle.write("\n".join(updated))
    print(f"crossings: {CONSTRAINTS} updated")
    return 0


if __name__ == "__main__":
    sys.exit(main())
