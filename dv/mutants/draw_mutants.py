#!/usr/bin/env python3
"""Draw mutant lines for one unit with shuf and append them to the table."""

import argparse
import os
import re
import subprocess
import sys

# Fixed operator list: (pattern, replacement), tried in this order on a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),  # placeholder so assignments are never taken
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r">=", ">"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+", "-"),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|ptr|state|kill|squash|stall|hit|full|empty|busy|hold|fire|adv|keep|drop|poison|ack|\bif\b|case")


def split_assignment(code):
    """Split off the target of a nonblocking assignment, which is never mutated."""
    if re.search(r"<=\s*[^=]", code) and "if" not in code:
        target, value = code.split("<=", 1)
        return target + "<=", value
    return "", code


def candidate_lines(path):
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//", 1)[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("`", "input", "output", "module", "parameter", "localparam")):
                continue
            if re.match(r"^(wire|reg|integer|genvar)\b", stripped) and "=" not in stripped:
                continue
            for pattern, replacement in OPERATORS:
                if replacement is None:
                    continue
                if re.search(pattern, split_assignment(code)[1]):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    lines.append((path, number, kind, text.rstrip("\n")))
                    break
    return lines


def mutate(text):
    code, sep, comment = text.partition("//")
    head, body = split_assignment(code)
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        match = re.search(pattern, body)
        if match:
            old = body[match.start():match.end()]
            return old, replacement, head + body[:match.start()] + replacement + body[match.end():] + sep + comment
    return None


def shuf(items, seed, count):
    if not items:
        return []
    source = f"<(yes {seed})"
    proc = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                          input="\n".join(str(i) for i in range(len(items))), capture_output=True, text=True,
                          check=True)
    return [items[int(i)] for i in proc.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--test", required=True, help="make target that is expected to catch the mutants")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("files", nargs="+")
    opts = parser.parse_args()

    pool = []
    for path in opts.files:
        pool.extend(candidate_lines(path))
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    want_control = (opts.count + 1) // 2
    picked = shuf(control, opts.seed, want_control)
    picked += shuf(data, opts.seed, opts.count - len(picked))
    if len(picked) < opts.count:
        print(f"only {len(picked)} candidate lines for {opts.unit}", file=sys.stderr)
        return 1

    # Ids are never reused, also after a row has left the table
    existing = 0
    if os.path.exists(opts.table):
        with open(opts.table) as handle:
            ids = [int(line[1:3]) for line in handle if line.startswith("M")]
            existing = max(ids, default=0)
    with open(opts.table, "a") as table:
        for index, (path, number, kind, text) in enumerate(picked):
            old, new, _ = mutate(text)
            row = [f"M{existing + index + 1:02d}", opts.unit, path, str(number), kind, old, new, opts.test,
                   text.strip()]
            table.write("\t".join(row) + "\n")
            print("\t".join(row))
    return 0


if __name__ == "__main__":
    sys.exit(main())
