#!/usr/bin/env python3
"""Apply each mutant of the joined units to a copy of the tree and run its test."""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

from draw_mutants import split_assignment

COPY = ["rtl", "dv", "tools", "lint", "formal", "Makefile"]


def read_rows(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            ident, unit, path_, number, kind, old, new, test, original = line.rstrip("\n").split("\t")
            rows.append(dict(id=ident, unit=unit, path=path_, line=int(number), kind=kind, old=old, new=new,
                             test=test, original=original))
    return rows


def read_set(path):
    if not os.path.exists(path):
        return {}
    entries = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                entries[key] = reason
    return entries


def apply_mutant(lines, row):
    """Mutate the row's line in place and return its index, or None if it is gone."""
    # The line is found by its text, nearest to where it was drawn, so that
    # edits above it do not lose it.
    matches = [i for i, line in enumerate(lines) if line.strip() == row["original"]]
    if not matches:
        return None
    index = min(matches, key=lambda i: abs(i + 1 - row["line"]))
    code, sep, comment = lines[index].partition("//")
    head, body = split_assignment(code)
    if row["old"] not in body:
        return None
    lines[index] = head + body.replace(row["old"], row["new"], 1) + sep + comment
    return index


def run_row(row, root, timeout):
    work = os.path.join(root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY:
        src = os.path.join(os.getcwd(), item)
        dst = os.path.join(work, item)
        if os.path.isdir(src):
            shutil.copytree(src, dst)
        else:
            shutil.copy(src, dst)
    target = os.path.join(work, row["path"])
    with open(target) as handle:
        lines = handle.readlines()
    if apply_mutant(lines, row) is None:
        return row, "line-gone"
    with open(target, "w") as handle:
        handle.writelines(lines)

    log = os.path.join(work, "run.log")
    with open(log, "w") as out:
        lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl",
                               "-f", "rtl/models.f", "-f", "rtl/br_ifu.f", "--top-module", "br_ifu"],
                              cwd=work, stdout=out, stderr=subprocess.STDOUT)
        if lint.returncode != 0:
            return row, "no-build"
        try:
            proc = subprocess.run(["make", "--no-print-directory"] + row["test"].split(), cwd=work, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout)
            status = "killed" if proc.returncode != 0 else "survived"
        except subprocess.TimeoutExpired:
            status = "timeout"
    return row, status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--joined", default="dv/mutants/joined.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--workdir", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    opts = parser.parse_args()

    joined = read_set(opts.joined)
    waivers = read_set(opts.waivers)
    rows = [r for r in read_rows(opts.table) if r["unit"] in joined]
    if not rows:
        print("no joined mutant")
        return 1
    os.makedirs(opts.workdir, exist_ok=True)
    bad = []
    killed = 0
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for row, status in pool.map(lambda r: run_row(r, os.path.abspath(opts.workdir), opts.timeout), rows):
            note = ""
            if status == "survived" and row["id"] in waivers:
                note = "waived: " + waivers[row["id"]]
            elif status == "killed":
                killed += 1
            else:
                bad.append(row["id"])
            print(f"{row['id']} {row['unit']:7s} {status:9s} {row['path']}:{row['line']} "
                  f"'{row['old']}' -> '{row['new']}' by {row['test']} {note}", flush=True)
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
