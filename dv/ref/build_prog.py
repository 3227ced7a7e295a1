#!/usr/bin/env python3
"""Build a test program, run it on the ISA simulator and write the testbench files."""

import argparse
import os
import re
import shutil
import subprocess
import sys

import expand as ref
import spike_trace

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
KNOB = re.compile(r"#tb:\s*(\S.*?)\s*$")
SYMBOL = re.compile(r"@([A-Za-z_][A-Za-z0-9_.]*)")
GCC_FLAGS = ["-march=rv64gc", "-mabi=lp64d", "-nostdlib", "-static", "-mcmodel=medany",
             "-mno-relax"]


def tool(name):
    prefix = os.environ.get("RISCV_PREFIX", "riscv64-unknown-elf-")
    path = shutil.which(prefix + name)
    if not path:
        raise spike_trace.TraceError("%s%s not found on PATH" % (prefix, name))
    return path


def source_of(name):
    for extension in (".S", ".c"):
        path = os.path.join(CASES, name + extension)
        if os.path.exists(path):
            return path
    raise spike_trace.TraceError("no program %s in %s" % (name, CASES))


def compile_program(source, out_dir, name):
    elf = os.path.join(out_dir, name + ".elf")
    command = [tool("gcc")] + GCC_FLAGS + [
        "-O1", "-I", CASES, "-T", os.path.join(CASES, "link.ld"),
        os.path.join(CASES, "crt.S"), source, "-o", elf]
    subprocess.run(command, check=True)
    with open(os.path.join(out_dir, name + ".dis"), "w") as listing:
        subprocess.run([tool("objdump"), "-d", "-M", "no-aliases", elf], stdout=listing,
                       check=True)
    return elf


def knobs(source, symbols):
    lines = []
    with open(source) as handle:
        for line in handle:
            match = KNOB.search(line)
            if not match:
                continue

            def address(symbol):
                if symbol.group(1) not in symbols:
                    raise spike_trace.TraceError("knob names unknown symbol %s" % symbol.group(1))
                return "%x" % symbols[symbol.group(1)]
            lines.append(SYMBOL.sub(address, match.group(1)))
    return lines


def build(name, out_dir):
    source = source_of(name)
    os.makedirs(out_dir, exist_ok=True)
    elf = compile_program(source, out_dir, name)
    segments, symbols = spike_trace.read_elf(elf)
    if "tohost" not in symbols:
        raise spike_trace.TraceError("%s has no tohost symbol" % name)

    log, _ = spike_trace.run_spike(elf)
    with open(os.path.join(out_dir, "spike.log"), "w") as handle:
        handle.write(log)
    steps = spike_trace.parse_log(log, symbols["tohost"], spike_trace.Memory(segments))
    spike_trace.finish_traps(steps)
    spike_trace.check_legality(steps)

    with open(os.path.join(out_dir, "mem.hex"), "w") as handle:
        for address, value in spike_trace.Memory(segments).words():
            handle.write("%x %016x\n" % (address, value))
    with open(os.path.join(out_dir, "trace.txt"), "w") as handle:
        for line in spike_trace.trace_lines(steps):
            handle.write(line + "\n")
    uops = ref.expand(spike_trace.fetch_sequence(steps))
    with open(os.path.join(out_dir, "exp.txt"), "w") as handle:
        for pc, uop in uops:
            handle.write("%x %016x\n" % (pc & ((1 << 48) - 1), uop))
    with open(os.path.join(out_dir, "cfg.txt"), "w") as handle:
        for line in knobs(source, symbols):
            handle.write(line + "\n")
    refused = sum(1 for step in steps if step.kind == "X" and step.cause == 2
                  and ref.decode(step.bits, step.length)[0])
    return len(steps), len(uops), refused


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="*", help="program name in dv/tests/cases")
    parser.add_argument("--all", action="store_true", help="every program in dv/tests/cases")
    parser.add_argument("--out", help="output folder (one program only)")
    parser.add_argument("--tests-dir", default=os.path.join(ROOT, "build", "tests"),
                        help="folder that holds one output folder per program")
    args = parser.parse_args()
    if args.all:
        args.name = sorted(os.path.splitext(entry)[0] for entry in os.listdir(CASES)
                           if entry.endswith((".S", ".c")) and entry != "crt.S")
    if not args.name:
        parser.error("name a program or give --all")
    if args.out and len(args.name) > 1:
        parser.error("--out takes one program")
    status = 0
    for name in args.name:
        out_dir = args.out or os.path.join(args.tests_dir, name)
        try:
            steps, uops, refused = build(name, out_dir)
            note = ""
            if refused:
                note = ", %d refused at execution but legal at decode" % refused
            print("%s: %d steps, %d micro-ops%s" % (name, steps, uops, note))
        except (spike_trace.TraceError, subprocess.CalledProcessError,
                subprocess.TimeoutExpired) as error:
            print("%s: FAILED: %s" % (name, error), file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
