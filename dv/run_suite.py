#!/usr/bin/env python3
"""Run the regression list in parallel through make and summarize it."""

import argparse
import os
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, target, *args = shlex.split(line)
            entries.append((name, target, args))
    return entries


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_one(entry, logdir, timeout):
    name, target, args = entry
    log = os.path.join(logdir, name + ".log")
    start = time.time()
    with open(log, "w") as out:
        try:
            proc = subprocess.run(["make", "--no-print-directory", target] + args,
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
            status = "pass" if proc.returncode == 0 else "fail"
        except subprocess.TimeoutExpired:
            status = "timeout"
    return name, status, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logdir", default="build/logs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*")
    opts = parser.parse_args()

    entries = read_list(opts.list)
    if opts.only:
        entries = [e for e in entries if e[0] in opts.only]
    if not entries:
        print("no test selected")
        return 1
    known = read_known(opts.known)
    os.makedirs(opts.logdir, exist_ok=True)

    passed, failed, known_failed, known_passed = [], [], [], []
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        jobs = [pool.submit(run_one, e, opts.logdir, opts.timeout) for e in entries]
        for job in jobs:
            name, status, seconds, log = job.result()
            print(f"{status:8s} {name:32s} {seconds:7.1f}s  {log}", flush=True)
            if status == "pass":
                (known_passed if name in known else passed).append(name)
            elif name in known:
                known_failed.append(name)
            else:
                failed.append(name)

    for name in known_failed:
        print(f"known issue, failing as listed: {name}: {known[name]}")
    for name in known_passed:
        print(f"known issue now passing, take it off the list: {name}")
    if failed:
        print("failed: " + " ".join(failed))
    print(f"{len(passed) + len(known_passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
