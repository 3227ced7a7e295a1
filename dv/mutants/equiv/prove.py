#!/usr/bin/env python3
"""Build the original and mutated copy of one mutant's module and run its proof."""

import argparse
import os
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.dirname(HERE))
from run_mutants import apply_mutant, read_rows  # noqa: E402


def mutate(lines, row):
    index = apply_mutant(lines, row)
    if index is None:
        sys.exit(f"{row['id']}: line gone")
    return index + 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--workdir", default=os.path.join(ROOT, "build", "equiv"))
    opts = parser.parse_args()

    rows = [r for r in read_rows(opts.table) if r["id"] == opts.mutant]
    if not rows:
        sys.exit(f"{opts.mutant}: no such mutant")
    row = rows[0]
    name = row["id"].lower()
    script = next((os.path.join(HERE, name + ext) for ext in (".eqy", ".ys", ".sby")
                   if os.path.exists(os.path.join(HERE, name + ext))), None)
    if script is None:
        sys.exit(f"{row['id']}: no proof script")

    # Copies for this run
    work = os.path.join(opts.workdir, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    with open(os.path.join(ROOT, row["path"])) as handle:
        lines = handle.readlines()
    with open(os.path.join(work, "gold.v"), "w") as handle:
        handle.writelines(lines)
    number = mutate(lines, row)
    with open(os.path.join(work, "gate.v"), "w") as handle:
        handle.writelines(lines)
    print(f"{row['id']}: {row['path']}:{number} '{row['old']}' -> '{row['new']}'", flush=True)

    # A miter harness instantiates both copies under their own module names
    module = os.path.splitext(os.path.basename(row["path"]))[0]
    for copy in ("gold", "gate"):
        with open(os.path.join(work, copy + ".v")) as handle:
            text = handle.read()
        with open(os.path.join(work, copy + "_named.v"), "w") as handle:
            handle.write(text.replace(f"module {module} ", f"module {module}_{copy} ", 1))
    for extra in os.listdir(HERE):
        if extra.startswith(name + "_") and extra.endswith(".sv"):
            shutil.copy(os.path.join(HERE, extra), work)

    # Proof
    if script.endswith(".eqy"):
        command = ["eqy", "-f", "-j", str(os.cpu_count() or 2), "-d", "proof", script]
    elif script.endswith(".sby"):
        shutil.copy(script, work)
        command = ["sby", "-f", os.path.basename(script)]
    else:
        command = ["yosys", "-ql", "proof.log", script]
    status = subprocess.run(command, cwd=work).returncode
    print(f"{row['id']}: {'proved' if status == 0 else 'not proved'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
