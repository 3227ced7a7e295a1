#!/usr/bin/env python3
"""ISA simulator runs and their commit logs turned into trace records."""

import os
import re
import shutil
import struct
import subprocess

import expand as ref

RESET_PC = 0x80000000
SATP_CSR = "c384_satp"

TRAP_CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_virtual_supervisor_ecall": 10,
    "trap_machine_ecall": 11,
    "trap_instruction_page_fault": 12,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

FETCH_LINE = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
COMMIT_LINE = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
TRAP_LINE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")
TVAL_LINE = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")


class TraceError(Exception):
    pass


def find_spike():
    """The ISA simulator from $SPIKE or PATH."""
    path = os.environ.get("SPIKE") or shutil.which("spike")
    if not path or not os.access(path, os.X_OK):
        raise TraceError("spike not found: set SPIKE or put spike on PATH")
    return path


def run_spike(elf, max_insns=2000000, timeout=300):
    command = [find_spike(), "--isa=rv64gc", "--pmpgranularity=4096", "--log-commits", "-l",
               "--instructions=%d" % max_insns, elf]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                            text=True, timeout=timeout)
    log = result.stderr + result.stdout
    if "core" not in log:
        raise TraceError("spike did not run: " + " ".join(log.strip().splitlines()[:3]))
    return log, result.returncode


# ELF reading

def read_elf(path):
    """Loadable segments as (paddr, bytes) and the symbol table as a dict."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError("%s is not a 64-bit little-endian ELF file" % path)
    (phoff, shoff) = struct.unpack_from("<QQ", data, 0x20)
    (phentsize, phnum, shentsize, shnum) = struct.unpack_from("<HHHH", data, 0x36)

    segments = []
    for index in range(phnum):
        base = phoff + index * phentsize
        kind, _, offset, _, paddr, filesz, memsz, _ = struct.unpack_from("<IIQQQQQQ", data, base)
        if kind == 1:
            segments.append((paddr, data[offset:offset + filesz] + bytes(memsz - filesz)))

    sections = []
    for index in range(shnum):
        base = shoff + index * shentsize
        sections.append(struct.unpack_from("<IIQQQQIIQQ", data, base))
    symbols = {}
    for _, kind, _, _, offset, size, link, _, _, entsize in sections:
        if kind != 2:
            continue
        strtab = sections[link]
        for position in range(offset, offset + size, entsize):
            name_offset, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", data, position)
            start = strtab[4] + name_offset
            name = data[start:data.index(b"\0", start)].decode()
            if name:
                symbols[name] = value
    return segments, symbols


class Memory:
    """Sparse byte memory for page walks over the program's own tables."""

    def __init__(self, segments):
        self.bytes = {}
        for paddr, blob in segments:
            for index, value in enumerate(blob):
                self.bytes[paddr + index] = value

    def read(self, address, size):
        return sum(self.bytes.get(address + index, 0) << (8 * index) for index in range(size))

    def write(self, address, size, value):
        for index in range(size):
            self.bytes[address + index] = (value >> (8 * index)) & 0xFF

    def words(self):
        """Nonzero 8-byte words as (paddr, value), in address order."""
        result = {}
        for address, value in self.bytes.items():
            if value:
                base = address & ~7
                result[base] = result.get(base, 0) | (value << (8 * (address - base)))
        return sorted(result.items())


def translate(memory, satp, vaddr):
    """Data address translation for a store under satp, or None on a fault."""
    mode = satp >> 60
    if mode == 0:
        return vaddr
    levels = {8: 3, 9: 4}.get(mode)
    if levels is None:
        raise TraceError("unsupported satp mode %d" % mode)
    table = (satp & ((1 << 44) - 1)) << 12
    for level in range(levels - 1, -1, -1):
        index = (vaddr >> (12 + 9 * level)) & 0x1FF
        pte = memory.read(table + 8 * index, 8)
        if not pte & 1:
            return None
        ppn = (pte >> 10) & ((1 << 44) - 1)
        if pte & 0xE:
            offset_mask = (1 << (12 + 9 * level)) - 1
            return ((ppn << 12) & ~offset_mask) | (vaddr & offset_mask)
        table = ppn << 12
    return None


# Commit log

class Step:
    """One committed instruction (kind 'I') or trap (kind 'X')."""

    def __init__(self, kind, pc, bits, length, priv, satp):
        self.kind = kind
        self.pc = pc
        self.bits = bits
        self.length = length
        self.priv = priv
        self.satp = satp
        self.stores = []
        self.cause = 0
        self.tval = 0
        self.next_pc = None
        self.priv_after = None
        self.satp_after = None
        self.sfence = None


def split_bits(value):
    if (value & 3) != 3:
        return value & 0xFFFF, 2
    return value & 0xFFFFFFFF, 4


def parse_log(text, tohost, memory):
    """Committed steps from the reset PC up to the store to tohost."""
    steps = []
    started = False
    satp = 0
    fetched = {}
    pending_trap = None
    finished = False
    # Integer registers as the commit log writes them, for sfence.vma operands
    registers = [0] * 32

    for line in text.splitlines():
        match = COMMIT_LINE.match(line)
        if match:
            priv = int(match.group(1))
            pc = int(match.group(2), 16)
            tokens = match.group(4).split()
            bits, length = split_bits(int(match.group(3), 16))
            if length == 4 and (bits & 0xFE007FFF) == 0x12000073:
                rs1 = (bits >> 15) & 31
                rs2 = (bits >> 20) & 31
                sfence = (rs1 != 0, registers[rs1], rs2 != 0, registers[rs2] & 0xFFFF)
            else:
                sfence = None
            for index, token in enumerate(tokens[:-1]):
                written = re.fullmatch(r"x(\d+)", token)
                if written and tokens[index + 1].startswith("0x") and int(written.group(1)) != 0:
                    registers[int(written.group(1))] = int(tokens[index + 1], 16)
            if not started:
                if pc != RESET_PC:
                    continue
                started = True
            step = Step("I", pc, bits, length, priv, satp)
            step.sfence = sfence
            index = 0
            new_satp = None
            while index < len(tokens):
                token = tokens[index]
                if token == "mem" and index + 1 < len(tokens):
                    address = int(tokens[index + 1], 16)
                    if index + 2 < len(tokens) and tokens[index + 2].startswith("0x"):
                        text_value = tokens[index + 2][2:]
                        step.stores.append((address, len(text_value) // 2, int(text_value, 16)))
                        index += 3
                        continue
                    index += 2
                    continue
                if token == SATP_CSR and index + 1 < len(tokens):
                    new_satp = int(tokens[index + 1], 16)
                index += 1

            physical = []
            for address, size, value in step.stores:
                if step.priv != 3 and satp >> 60:
                    target = translate(memory, satp, address)
                    if target is None:
                        raise TraceError("store at %x to %x does not translate" % (pc, address))
                else:
                    target = address
                physical.append((target, size, value))
            step.stores = physical
            exits = [value for address, _, value in physical if address == tohost]
            if exits:
                if exits[0] != 1:
                    raise TraceError("the program reported failure %d at %x"
                                     % (exits[0] >> 1, pc))
                finished = True
                _close(steps, pc, priv)
                break
            for address, size, value in physical:
                memory.write(address, size, value)
            _close(steps, pc, priv)
            steps.append(step)
            if new_satp is not None:
                satp = new_satp
            continue

        match = FETCH_LINE.match(line)
        if match:
            pc = int(match.group(1), 16)
            if started or pc == RESET_PC:
                fetched = {"pc": pc, "value": int(match.group(2), 16)}
            continue

        match = TRAP_LINE.match(line)
        if match and started:
            name = match.group(1)
            if name not in TRAP_CAUSES:
                raise TraceError("unknown trap %s" % name)
            pc = int(match.group(2), 16)
            step = Step("X", pc, 0, 0, None, satp)
            step.cause = TRAP_CAUSES[name]
            if fetched.get("pc") == pc and step.cause not in (1, 12):
                step.bits, step.length = split_bits(fetched["value"])
            _close(steps, pc, None)
            steps.append(step)
            pending_trap = step
            continue

        match = TVAL_LINE.match(line)
        if match and pending_trap is not None:
            pending_trap.tval = int(match.group(1), 16)
            pending_trap = None

    if not finished:
        raise TraceError("the program never wrote tohost")
    return steps


def _close(steps, pc, priv):
    """Fill in where the previous step went, now that the next one is known."""
    if not steps:
        return
    last = steps[-1]
    if last.next_pc is None:
        last.next_pc = pc
    if last.kind == "X" and last.priv_after is None and priv is not None:
        last.priv_after = priv


def finish_traps(steps):
    """Traps whose handler never committed keep M-mode and their satp."""
    for step in steps:
        if step.kind == "X":
            if step.priv_after is None:
                step.priv_after = 3
            step.satp_after = step.satp
        if step.next_pc is None:
            raise TraceError("no successor for step at %x" % step.pc)


def fetch_sequence(steps):
    """The committed sequence as expand.Fetch records."""
    records = []
    for step in steps:
        if step.kind == "X" and step.cause in (1, 12):
            fault = ref.FAULT_PAGE if step.cause == 12 else ref.FAULT_ACCESS
            hihalf = step.tval == step.pc + 2
            records.append(ref.Fetch(step.pc, 0, 4 if hihalf else 2, fault, hihalf))
        else:
            if step.length == 0:
                raise TraceError("trap at %x has no fetched bits" % step.pc)
            records.append(ref.Fetch(step.pc, step.bits, step.length))
    return records


def check_legality(steps):
    """Every instruction the ISA simulator committed must decode as legal."""
    for step in steps:
        if step.kind == "I" and not ref.decode(step.bits, step.length)[0]:
            raise TraceError("committed instruction %0*x at %x is illegal in the model"
                             % (step.length * 2, step.bits, step.pc))


def trace_lines(steps):
    for step in steps:
        if step.kind == "I":
            legal, word, _ = ref.decode(step.bits, step.length)
            branch = ref.branch_type(word) if legal else ref.BRT_NONE
            yield "I %x %0*x %d %d %016x %d %x" % (step.pc, step.length * 2, step.bits,
                                                  step.length, step.priv, step.satp,
                                                  branch, step.next_pc)
            if step.sfence is not None:
                va_valid, va, asid_valid, asid = step.sfence
                yield "V %d %x %d %x" % (va_valid, va & ((1 << 48) - 1), asid_valid, asid)
            for address, size, value in step.stores:
                yield "W %x %d %016x" % (address, size, value)
        else:
            yield "X %x %x %x %x %d %016x" % (step.pc, step.cause, step.tval, step.next_pc,
                                              step.priv_after, step.satp_after)
