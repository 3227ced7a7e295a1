#!/usr/bin/env python3
"""Run the regression list in parallel through make and summarize it."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

KNOWN_LINE = re.compile(r'(\S+)\s+"([^"]+)"\s+(\S.*)')
FAIL_LINE = re.compile(r"FAIL \S+ seed \d+ cycle \d+: (.*)")
SUMMARY_LINE = re.compile(r"(\d+) passed, (\d+) failed")
END_LINE = re.compile(r"program \S+ seed \d+: reached the end of the test")
VERDICT = re.compile(r"\bprogram \S+ seed \d+ failed\b")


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
    """Known issues: run name -> {the failed check it excuses: reason}."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = KNOWN_LINE.fullmatch(line)
            if not match:
                raise ValueError(f'{path}:{number}: expected NAME "FAILED CHECK" REASON')
            name, check, reason = match.groups()
            known.setdefault(name, {})[check] = reason
    return known


def unexcused(log, checks):
    """Why a failed run's log shows more than its listed checks, or None."""
    try:
        with open(log, errors="replace") as handle:
            lines = [line.strip() for line in handle]
    except OSError as error:
        return f"no log ({error.strerror})"

    failures = [m.group(1) for m in (FAIL_LINE.fullmatch(line) for line in lines) if m]
    summaries = [i for i, line in enumerate(lines) if SUMMARY_LINE.fullmatch(line)]
    if not failures:
        return "no failed check in the log (build error, crash or assertion)"
    other = [what for what in failures if what not in checks]
    if other:
        return f"failed check not listed: {other[0]}"
    if not summaries:
        return "no summary line (the run stopped early)"
    failed = int(SUMMARY_LINE.fullmatch(lines[summaries[-1]]).group(2))
    if failed != len(failures):
        return f"{failed} failures counted, {len(failures)} of them listed checks (assertion)"
    if not any(END_LINE.fullmatch(line) for line in lines):
        return "the run did not reach the end of the test"
    if not any(VERDICT.search(line) for line in lines[summaries[-1] + 1:]):
        return "the simulator did not stop at the testbench verdict"
    return None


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


def quoted_checks(checks):
    return ", ".join(f'"{check}"' for check in checks)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logdir", default="build/logs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--check-log", nargs=2, metavar=("NAME", "LOG"),
                        help="exit 0 if the failed run's log holds only the checks listed for NAME")
    opts = parser.parse_args()

    try:
        known = read_known(opts.known)
    except ValueError as error:
        print(error)
        return 1

    # One failed run judged against its listing
    if opts.check_log:
        name, log = opts.check_log
        why = unexcused(log, known[name]) if name in known else "not in the known issues"
        if why:
            print(f"{name}: {why}")
            return 1
        print(f"{name}: failing as listed")
        return 0

    entries = read_list(opts.list)
    if opts.only:
        entries = [e for e in entries if e[0] in opts.only]
    if not entries:
        print("no test selected")
        return 1
    os.makedirs(opts.logdir, exist_ok=True)

    passed, failed, known_failed, known_passed, known_other = [], [], [], [], []
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        jobs = [pool.submit(run_one, e, opts.logdir, opts.timeout) for e in entries]
        for job in jobs:
            name, status, seconds, log = job.result()
            print(f"{status:8s} {name:32s} {seconds:7.1f}s  {log}", flush=True)
            if name not in known:
                (passed if status == "pass" else failed).append(name)
                continue
            if status == "pass":
                known_passed.append(name)
                continue
            why = unexcused(log, known[name]) if status == "fail" else "timed out"
            if why:
                known_other.append((name, why))
                failed.append(name)
            else:
                known_failed.append(name)

    for name in known_failed:
        for check, reason in known[name].items():
            print(f"known issue, failing as listed: {name}: {check}: {reason}")
    for name in known_passed:
        print(f"known issue passing outright, take it off the list: {name} (listed for {quoted_checks(known[name])})")
    for name, why in known_other:
        print(f"known issue failing otherwise: {name} (listed for {quoted_checks(known[name])}): {why}")
    if failed:
        print("failed: " + " ".join(failed))
    print(f"{len(passed) + len(known_passed)} passed, {len(failed)} failed, "
          f"{len(known_failed)} failing as listed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
