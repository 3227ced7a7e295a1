#!/usr/bin/env python3
"""Random instruction streams and expected micro-ops for the decoder testbench."""

import argparse
import random
import sys

import expand as ref
from expand import (enc_b, enc_i, enc_j, enc_r, enc_s, enc_u, field, Fetch,
                    FAULT_ACCESS, FAULT_PAGE)

WINDOW = 32
PAGE = 4096
REGION_BASE = 0x80000000
REGION_SIZE = 0x40000

TERMINALS = ["jump", "illegal16", "illegal32", "page_target", "access_target",
             "page_seq", "access_seq", "page_hihalf", "access_hihalf"]

ENDERS = ["branch", "c_branch", "jal", "jal_link", "c_j", "jalr", "jalr_link", "c_jr",
          "c_jalr", "auipc_jalr", "auipc_jr", "auipc_jalr_split", "auipc_c_jr", "auipc_c_jalr"]

FUSIONS = ["lui_addi", "lui_addiw", "auipc_addi", "zext_w", "c_lui_addi", "c_lui_addiw",
           "c_zext_w", "lui_c_addi", "lui_c_addiw", "auipc_c_addi", "zext_c_srli"]

NEAR_MISSES = ["rd_mismatch", "rs1_mismatch", "shift_31", "lui_x0", "gap"]

# 16-bit forms that must each show up at least once
RVC_FORMS = [
    "c.addi4spn", "c.fld", "c.lw", "c.ld", "c.fsd", "c.sw", "c.sd",
    "c.nop", "c.addi", "c.addiw", "c.li", "c.addi16sp", "c.lui",
    "c.srli", "c.srai", "c.andi", "c.sub", "c.xor", "c.or", "c.and", "c.subw", "c.addw",
    "c.beqz", "c.bnez", "c.slli", "c.fldsp", "c.lwsp", "c.ldsp", "c.mv", "c.ebreak",
    "c.add", "c.fsdsp", "c.swsp", "c.sdsp",
    "hint.c.nop", "hint.c.addi", "hint.c.li", "hint.c.lui", "hint.c.mv", "hint.c.add",
    "hint.c.slli", "hint.c.slli64", "hint.c.srli64", "hint.c.srai64",
]

RVC_ENDER_FORMS = {"c.j", "c.jr", "c.jalr"}

OPCODES_32 = [0x03, 0x07, 0x0F, 0x13, 0x17, 0x1B, 0x23, 0x27, 0x2F, 0x33, 0x37, 0x3B,
              0x43, 0x47, 0x4B, 0x4F, 0x53, 0x63, 0x73]

ILLEGAL_32 = [
    0xFFFFFFFF, 0x08B50533, 0x04051513, 0x0205151B, 0x0000108F, 0x00008073,
    0x00200073, 0x00004073, 0x10B5352F, 0x00B5052F, 0x02B55553, 0x02B56553, 0x04B57553,
    0x06B57543, 0x5A157553, 0xC2457553, 0x00059507, 0x0005F503, 0x00B52063, 0x0000005B,
    0x0000200F, 0x00B51033 | (0x10 << 25),
]

ILLEGAL_16 = [0x0000, 0x0004, 0x8000, 0x2005, 0x6101, 0x6501, 0x9D4D, 0x9D6D, 0x4012,
              0x6002, 0x8002, 0x9C41, 0x9C61]


def rvc_form(half):
    """Name of the 16-bit form of a legal halfword."""
    quadrant = half & 3
    funct3 = field(half, 15, 13)
    rd = field(half, 11, 7)
    rs2 = field(half, 6, 2)
    imm6 = (field(half, 12, 12) << 5) | rs2
    if quadrant == 0:
        return ["c.addi4spn", "c.fld", "c.lw", "c.ld", None, "c.fsd", "c.sw", "c.sd"][funct3]
    if quadrant == 1:
        if funct3 == 0:
            if rd == 0:
                return "c.nop" if imm6 == 0 else "hint.c.nop"
            return "c.addi" if imm6 else "hint.c.addi"
        if funct3 == 1:
            return "c.addiw"
        if funct3 == 2:
            return "c.li" if rd else "hint.c.li"
        if funct3 == 3:
            if rd == 2:
                return "c.addi16sp"
            return "c.lui" if rd else "hint.c.lui"
        if funct3 == 4:
            sub = field(half, 11, 10)
            if sub in (0, 1):
                name = "c.srli" if sub == 0 else "c.srai"
                return name if imm6 else "hint." + name + "64"
            if sub == 2:
                return "c.andi"
            op2 = field(half, 6, 5)
            if field(half, 12, 12) == 0:
                return ["c.sub", "c.xor", "c.or", "c.and"][op2]
            return ["c.subw", "c.addw"][op2]
        return ["c.j", "c.beqz", "c.bnez"][funct3 - 5]
    if funct3 == 0:
        if rd == 0:
            return "hint.c.slli"
        return "c.slli" if imm6 else "hint.c.slli64"
    if funct3 == 4:
        if field(half, 12, 12) == 0:
            if rs2 == 0:
                return "c.jr"
            return "c.mv" if rd else "hint.c.mv"
        if rs2 == 0:
            return "c.ebreak" if rd == 0 else "c.jalr"
        return "c.add" if rd else "hint.c.add"
    return [None, "c.fldsp", "c.lwsp", "c.ldsp", None, "c.fsdsp", "c.swsp", "c.sdsp"][funct3]


def check_target(instrs, kind, target):
    """Direct enders must encode the target they predict."""
    words = [ref.decode(instr.bits, instr.length)[1] for instr in instrs]
    last = words[-1]
    opcode = last & 0x7F
    if opcode == 0x6F:
        offset = ref.sext((field(last, 31, 31) << 20) | (field(last, 19, 12) << 12)
                          | (field(last, 20, 20) << 11) | (field(last, 30, 21) << 1), 21)
    elif opcode == 0x63:
        offset = ref.sext((field(last, 31, 31) << 12) | (field(last, 7, 7) << 11)
                          | (field(last, 30, 25) << 5) | (field(last, 11, 8) << 1), 13)
    elif kind in ("auipc_jalr", "auipc_jr", "auipc_jalr_split", "auipc_c_jr", "auipc_c_jalr"):
        offset = ref.sext(words[0] >> 12 << 12, 32) + ref.sext(last >> 20, 12)
        if instrs[0].pc + offset != target:
            raise RuntimeError("bad auipc pair target")
        return
    else:
        return
    if instrs[-1].pc + offset != target:
        raise RuntimeError("bad %s target %x from %x" % (kind, target, instrs[-1].pc))


_RVC_TABLE = {}


def rvc_table():
    """Every legal halfword, grouped by form."""
    if not _RVC_TABLE:
        for half in range(0x10000):
            if (half & 3) != 3 and ref.expand_rvc(half) is not None:
                _RVC_TABLE.setdefault(rvc_form(half), []).append(half)
    return _RVC_TABLE


class Instr:
    """One placed instruction of the generated chain."""

    def __init__(self, bits, length, fault=0, hihalf=False):
        self.bits = bits
        self.length = length
        self.fault = fault
        self.hihalf = hihalf
        self.pc = None


class Generator:
    def __init__(self, seed, insns):
        self.rng = random.Random(seed)
        self.seed = seed
        self.target_insns = insns
        self.terminal = TERMINALS[seed % len(TERMINALS)]
        self.code = {}
        self.used = []
        self.chain = []
        self.enders = {}
        self.faults = {}
        self.rvc_todo = list(RVC_FORMS)
        self.ender_todo = list(ENDERS)
        self.fusion_todo = list(FUSIONS)
        self.near_todo = list(NEAR_MISSES)
        self.crack_todo = ["store", "fstore", "c_store", "amo_w", "amo_d"]
        self.split_todo = ["split_edge", "split_cross", "split_rvc"]

    # Address space

    def free(self, start, size):
        end = start + size
        if start < REGION_BASE or end > REGION_BASE + REGION_SIZE:
            return False
        for low, high in self.used:
            if start < high + 8 and low < end + 8:
                return False
        for window in self.faults:
            if start < window + WINDOW and window < end:
                return False
        return True

    def find_spot(self, low, high, size, near_page_end=False):
        low = max(low, REGION_BASE)
        high = min(high, REGION_BASE + REGION_SIZE - size)
        if high < low:
            return None
        for _ in range(200):
            if near_page_end:
                page = self.rng.randrange(low // PAGE, high // PAGE + 1) * PAGE
                start = page + PAGE - 2 * self.rng.randrange(1, 40)
            else:
                start = self.rng.randrange(low // 2, high // 2 + 1) * 2
            if low <= start <= high and self.free(start, size):
                return start
        return None

    def reserve(self, start, size):
        self.used.append((start, start + size))

    def write(self, pc, bits, length):
        for index in range(length):
            self.code[pc + index] = (bits >> (8 * index)) & 0xFF

    # Filler instructions

    def reg(self, allow_zero=False):
        low = 0 if allow_zero else 1
        return self.rng.randrange(low, 32)

    def rvc_of_form(self, form):
        return self.rng.choice(rvc_table()[form])

    def random_rvc(self):
        if self.rvc_todo and self.rng.random() < 0.3:
            form = self.rvc_todo.pop(self.rng.randrange(len(self.rvc_todo)))
            return self.rvc_of_form(form)
        while True:
            half = self.rng.getrandbits(16)
            if (half & 3) == 3 or ref.expand_rvc(half) is None:
                continue
            if rvc_form(half) in RVC_ENDER_FORMS:
                continue
            if rvc_form(half) in self.rvc_todo:
                self.rvc_todo.remove(rvc_form(half))
            return half

    def random_32(self):
        if self.rng.random() < 0.5:
            return self.alu_32()
        while True:
            word = (self.rng.getrandbits(32) & ~0x7F) | self.rng.choice(OPCODES_32)
            if self.rng.random() < 0.5:
                word &= ~(0x7F << 25) | (self.rng.choice([0, 1, 0x20, 0x21, 0x2D, 0x09]) << 25)
            if ref.legal32(word):
                return word

    def alu_32(self):
        choice = self.rng.randrange(6)
        rd, rs1, rs2 = self.reg(), self.reg(), self.reg()
        if choice == 0:
            return enc_i(0x13, rd, self.rng.choice([0, 2, 3, 4, 6, 7]), rs1,
                         self.rng.randrange(-2048, 2048))
        if choice == 1:
            funct3 = self.rng.randrange(8)
            funct7 = 0x20 if funct3 in (0, 5) and self.rng.random() < 0.3 else 0
            return enc_r(0x33, rd, funct3, rs1, rs2, funct7)
        if choice == 2:
            return enc_r(0x33, rd, self.rng.randrange(8), rs1, rs2, 1)
        if choice == 3:
            return enc_i(0x03, rd, self.rng.choice([0, 1, 2, 3, 4, 5, 6]), rs1,
                         self.rng.randrange(-2048, 2048))
        if choice == 4:
            return enc_i(0x1B, rd, 0, rs1, self.rng.randrange(-2048, 2048))
        return enc_u(0x37, rd, self.rng.getrandbits(20))

    def not_taken_branch(self):
        if self.rng.random() < 0.5:
            return Instr(self.rvc_of_form(self.rng.choice(["c.beqz", "c.bnez"])), 2)
        offset = self.rng.randrange(-2048, 2048) * 2
        return Instr(enc_b(0x63, self.rng.choice([0, 1, 4, 5, 6, 7]), self.reg(True),
                           self.reg(True), offset), 4)

    def crack_case(self, kind):
        rs1, rs2 = self.reg(True), self.reg(True)
        imm = self.rng.randrange(-2048, 2048)
        if kind == "store":
            return [Instr(enc_s(0x23, self.rng.randrange(4), rs1, rs2, imm), 4)]
        if kind == "fstore":
            return [Instr(enc_s(0x27, self.rng.choice([2, 3]), rs1, rs2, imm), 4)]
        if kind == "c_store":
            form = self.rng.choice(["c.sw", "c.sd", "c.fsd", "c.swsp", "c.sdsp", "c.fsdsp"])
            return [Instr(self.rvc_of_form(form), 2)]
        funct5 = self.rng.choice([0x00, 0x01, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C])
        funct3 = 2 if kind == "amo_w" else 3
        word = enc_r(0x2F, self.reg(True), funct3, rs1, rs2, (funct5 << 2) | self.rng.randrange(4))
        return [Instr(word, 4)]

    def fusion_case(self, kind):
        rd = self.reg()
        imm = self.rng.randrange(-2048, 2048)
        lui = enc_u(0x37, rd, self.rng.getrandbits(20))
        auipc = enc_u(0x17, rd, self.rng.getrandbits(20))
        if kind == "lui_addi":
            return [Instr(lui, 4), Instr(enc_i(0x13, rd, 0, rd, imm), 4)]
        if kind == "lui_addiw":
            return [Instr(lui, 4), Instr(enc_i(0x1B, rd, 0, rd, imm), 4)]
        if kind == "auipc_addi":
            return [Instr(auipc, 4), Instr(enc_i(0x13, rd, 0, rd, imm), 4)]
        if kind == "zext_w":
            return [Instr(enc_i(0x13, rd, 1, self.reg(True), 32), 4),
                    Instr(enc_i(0x13, rd, 5, rd, 32), 4)]
        # Compressed halves
        rdc = self.rng.choice([1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15])
        imm6 = self.rng.choice([value for value in range(-32, 32) if value])
        c_lui = 0x6001 | (rdc << 7) | ((imm6 & 0x20) << 7) | ((imm6 & 0x1F) << 2)
        c_addi = 0x0001 | (rdc << 7) | ((imm6 & 0x20) << 7) | ((imm6 & 0x1F) << 2)
        c_addiw = 0x2001 | (rdc << 7) | ((imm6 & 0x20) << 7) | ((imm6 & 0x1F) << 2)
        if kind == "c_lui_addi":
            return [Instr(c_lui, 2), Instr(c_addi, 2)]
        if kind == "c_lui_addiw":
            return [Instr(c_lui, 2), Instr(c_addiw, 2)]
        lui_c = enc_u(0x37, rdc, self.rng.getrandbits(20))
        auipc_c = enc_u(0x17, rdc, self.rng.getrandbits(20))
        if kind == "lui_c_addi":
            return [Instr(lui_c, 4), Instr(c_addi, 2)]
        if kind == "lui_c_addiw":
            return [Instr(lui_c, 4), Instr(c_addiw, 2)]
        if kind == "auipc_c_addi":
            return [Instr(auipc_c, 4), Instr(c_addi, 2)]
        rdp = self.rng.randrange(8, 16)
        if kind == "zext_c_srli":
            return [Instr(enc_i(0x13, rdp, 1, self.reg(True), 32), 4),
                    Instr(0x9001 | ((rdp - 8) << 7), 2)]
        c_slli = 0x1002 | (rdp << 7)
        c_srli = 0x9001 | ((rdp - 8) << 7)
        return [Instr(c_slli, 2), Instr(c_srli, 2)]

    def near_miss(self, kind):
        rd = self.rng.randrange(1, 31)
        other = rd + 1
        imm = self.rng.randrange(-2048, 2048)
        if kind == "rd_mismatch":
            return [Instr(enc_u(0x37, rd, 5), 4), Instr(enc_i(0x13, other, 0, rd, imm), 4)]
        if kind == "rs1_mismatch":
            return [Instr(enc_u(0x17, rd, 5), 4), Instr(enc_i(0x13, rd, 0, other, imm), 4)]
        if kind == "shift_31":
            return [Instr(enc_i(0x13, rd, 1, rd, 31), 4), Instr(enc_i(0x13, rd, 5, rd, 32), 4)]
        if kind == "lui_x0":
            return [Instr(enc_u(0x37, 0, 5), 4), Instr(enc_i(0x13, 0, 0, 0, imm), 4)]
        return [Instr(enc_u(0x37, rd, 5), 4), Instr(0x0001, 2), Instr(enc_i(0x13, rd, 0, rd, imm), 4)]

    def filler_group(self, pc):
        """A short run of instructions for the body of a segment."""
        roll = self.rng.random()
        if self.split_todo and roll < 0.05:
            return self.split_case(pc, self.split_todo.pop())
        if roll < 0.12:
            if self.fusion_todo:
                return self.fusion_case(self.fusion_todo.pop())
            return self.fusion_case(self.rng.choice(FUSIONS))
        if roll < 0.16:
            if self.near_todo:
                return self.near_miss(self.near_todo.pop())
            return self.near_miss(self.rng.choice(NEAR_MISSES))
        if roll < 0.22:
            if self.crack_todo:
                return self.crack_case(self.crack_todo.pop())
            return self.crack_case(self.rng.choice(["store", "fstore", "c_store", "amo_w", "amo_d"]))
        if roll < 0.27:
            return [self.not_taken_branch()]
        if roll < 0.62:
            return [Instr(self.random_rvc(), 2)]
        return [Instr(self.random_32(), 4)]

    def split_case(self, pc, kind):
        """A fusable pair placed so that it straddles a window and must not fuse."""
        rd = self.reg()
        pad = []
        if kind == "split_edge":
            want = 28
        elif kind == "split_cross":
            want = 26
        else:
            want = 30
        position = pc
        while position % WINDOW != want:
            if (want - position % WINDOW) % WINDOW >= 4 and self.rng.random() < 0.5:
                pad.append(Instr(self.alu_32(), 4))
                position += 4
            else:
                pad.append(Instr(0x0001, 2))
                position += 2
        if kind == "split_rvc":
            rdc = self.rng.choice([1, 3, 5, 8, 10, 15])
            return pad + [Instr(0x6001 | (rdc << 7) | (3 << 2), 2),
                          Instr(0x0001 | (rdc << 7) | (5 << 2), 2)]
        return pad + [Instr(enc_u(0x37, rd, 0x12), 4), Instr(enc_i(0x13, rd, 0, rd, 0x345), 4)]

    # Segment enders

    def ender(self, pc, kind, target):
        """Instructions ending a segment with a taken transfer from about pc to target."""
        rd_link = self.rng.choice([1, 5])
        if kind == "branch":
            return [Instr(enc_b(0x63, self.rng.choice([0, 1, 4, 5, 6, 7]), self.reg(True),
                                self.reg(True), target - pc), 4)]
        if kind == "c_branch":
            offset = target - pc
            value = offset & 0x1FF
            half = (0xC001 if self.rng.random() < 0.5 else 0xE001) | (self.rng.randrange(8) << 7)
            half |= (field(value, 8, 8) << 12) | (field(value, 4, 3) << 10) \
                | (field(value, 7, 6) << 5) | (field(value, 2, 1) << 3) | (field(value, 5, 5) << 2)
            return [Instr(half, 2)]
        if kind == "jal":
            return [Instr(enc_j(0x6F, 0, target - pc), 4)]
        if kind == "jal_link":
            rd = rd_link if self.rng.random() < 0.7 else self.reg()
            return [Instr(enc_j(0x6F, rd, target - pc), 4)]
        if kind == "c_j":
            value = (target - pc) & 0xFFF
            half = 0xA001 | (field(value, 11, 11) << 12) | (field(value, 4, 4) << 11) \
                | (field(value, 9, 8) << 9) | (field(value, 10, 10) << 8) \
                | (field(value, 6, 6) << 7) | (field(value, 7, 7) << 6) \
                | (field(value, 3, 1) << 3) | (field(value, 5, 5) << 2)
            return [Instr(half, 2)]
        if kind == "jalr":
            return [Instr(enc_i(0x67, 0, 0, self.reg(), self.rng.randrange(-2048, 2048)), 4)]
        if kind == "jalr_link":
            rd = rd_link if self.rng.random() < 0.7 else self.reg()
            return [Instr(enc_i(0x67, rd, 0, self.reg(), self.rng.randrange(-2048, 2048)), 4)]
        if kind == "c_jr":
            return [Instr(0x8002 | (self.reg() << 7), 2)]
        if kind == "c_jalr":
            return [Instr(0x9002 | (self.reg() << 7), 2)]
        if kind in ("auipc_c_jr", "auipc_c_jalr"):
            # The 16-bit jump has no offset, so the target is a whole number of pages away
            rd = 1 if kind == "auipc_c_jalr" else self.rng.choice([5, 6, 7, 10])
            pages = (target - pc) >> 12
            jump = 0x9002 if kind == "auipc_c_jalr" else 0x8002
            return [Instr(enc_u(0x17, rd, pages), 4), Instr(jump | (rd << 7), 2)]
        rd = self.reg() if kind == "auipc_jalr_split" else self.rng.choice([1, 5, 6, 7, 10])
        offset = target - pc
        low = ((offset + 0x800) & 0xFFF) - 0x800
        high = ((offset - low) >> 12) & 0xFFFFF
        jump_rd = 0 if kind == "auipc_jr" else rd
        return [Instr(enc_u(0x17, rd, high), 4), Instr(enc_i(0x67, jump_rd, 0, rd, low), 4)]

    def reach(self, kind):
        return {"branch": 4094, "c_branch": 254, "jal": 0xFFFFE, "jal_link": 0xFFFFE,
                "c_j": 2046}.get(kind)

    # Chain

    def pad_to(self, pc, offsets, body):
        """Pad with c.nop or 32-bit ALU ops until pc % 32 is one of offsets."""
        while pc % WINDOW not in offsets:
            gap = min((offset - pc % WINDOW) % WINDOW for offset in offsets)
            if gap >= 4 and self.rng.random() < 0.5:
                instr = Instr(self.alu_32(), 4)
            else:
                instr = Instr(0x0001, 2)
            instr.pc = pc
            body.append(instr)
            pc += instr.length
        return pc

    def build(self):
        segment_size = 260
        start = self.find_spot(REGION_BASE, REGION_BASE + REGION_SIZE, segment_size)
        count = 0
        while True:
            self.reserve(start, segment_size)
            last_segment = count >= self.target_insns
            body_bytes = self.rng.choice([6, 20, 40, 70, 110, 150, 190])
            pc = start
            body = []
            while pc - start < body_bytes:
                for instr in self.filler_group(pc):
                    instr.pc = pc
                    body.append(instr)
                    pc += instr.length

            if last_segment and self.terminal in ("illegal16", "illegal32"):
                if self.terminal == "illegal16":
                    instr = Instr(self.rng.choice(ILLEGAL_16), 2)
                else:
                    instr = Instr(self.rng.choice(ILLEGAL_32), 4)
                instr.pc = pc
                body.append(instr)
                self.chain.extend(body)
                self.release(start, pc + instr.length)
                break

            kind = self.next_ender()
            if last_segment:
                kind = self.rng.choice(["jalr", "jal", "jalr_link"])
            if kind == "auipc_jalr_split":
                pc = self.pad_to(pc, (26, 28), body)
            elif kind in ("auipc_jalr", "auipc_jr"):
                pc = self.pad_to(pc, range(0, 25, 2), body)
            elif kind in ("auipc_c_jr", "auipc_c_jalr"):
                pc = self.pad_to(pc, range(0, 27, 2), body)
            self.release(start, pc + 8)

            reach = self.reach(kind)
            near_end = self.rng.random() < 0.25
            target = None
            if last_segment and self.terminal in ("page_target", "access_target"):
                target = self.fault_target()
            elif last_segment and self.terminal in ("page_seq", "page_hihalf"):
                target = self.find_spot(REGION_BASE, REGION_BASE + REGION_SIZE,
                                        3 * WINDOW + 80, True)
            elif last_segment and self.terminal == "jump":
                target = REGION_BASE + REGION_SIZE + 0x1000
            elif kind in ("auipc_c_jr", "auipc_c_jalr"):
                target = self.page_multiple(pc, segment_size)
                if target is None:
                    kind = "jalr"
            elif reach is not None:
                target = self.find_spot(pc - reach + 8, pc + reach - 8, segment_size, near_end)
                if target is None:
                    kind = "jalr"
            if target is None:
                target = self.find_spot(REGION_BASE, REGION_BASE + REGION_SIZE,
                                        segment_size, near_end)
            if target is None:
                raise RuntimeError("address space exhausted")

            ender = self.ender(pc, kind, target)
            for instr in ender:
                instr.pc = pc
                pc += instr.length
                body.append(instr)
            check_target(ender, kind, target)
            self.enders[body[-1].pc] = target
            self.chain.extend(body)
            self.release(start, pc)
            count += len(body)

            if last_segment:
                if self.terminal in ("page_target", "access_target"):
                    kind = FAULT_PAGE if self.terminal == "page_target" else FAULT_ACCESS
                    fault = Instr(0, 4, kind)
                    fault.pc = target
                    self.chain.append(fault)
                elif self.terminal != "jump":
                    run = []
                    self.terminal_run(target, run)
                    self.chain.extend(run)
                break
            start = target
        self.add_untouched_faults()

    def page_multiple(self, pc, size):
        for _ in range(200):
            pages = self.rng.choice([value for value in range(-16, 17) if value])
            start = pc + pages * PAGE
            if self.free(start, size):
                return start
        return None

    def release(self, start, end):
        self.used = [(low, high) for low, high in self.used if low != start]
        self.used.append((start, end))

    def next_ender(self):
        if self.ender_todo:
            return self.ender_todo.pop(self.rng.randrange(len(self.ender_todo)))
        return self.rng.choice(ENDERS)

    def fault_target(self):
        kind = FAULT_PAGE if self.terminal == "page_target" else FAULT_ACCESS
        for _ in range(200):
            window = self.rng.randrange(REGION_BASE // WINDOW,
                                        (REGION_BASE + REGION_SIZE) // WINDOW) * WINDOW
            if self.free(window - 8, WINDOW * 2 + 16):
                self.faults[window] = kind
                self.faults[window + WINDOW] = kind
                self.reserve(window, 2 * WINDOW)
                return window + 2 * self.rng.randrange(WINDOW // 2)
        raise RuntimeError("no room for a faulting target")

    def terminal_run(self, start, body):
        """Run sequentially from start into a faulting window, then stop."""
        kind = FAULT_PAGE if self.terminal.startswith("page") else FAULT_ACCESS
        hihalf = self.terminal.endswith("hihalf")
        if kind == FAULT_PAGE:
            boundary = (start // PAGE + 1) * PAGE
        else:
            boundary = (start // 64 + 2) * 64
        self.reserve(start, boundary + 2 * WINDOW - start)
        stop = boundary - 2 if hihalf else boundary
        pc = start
        while pc < stop:
            remaining = stop - pc
            if remaining >= 4 and self.rng.random() < 0.45:
                instr = Instr(self.random_32(), 4)
            else:
                instr = Instr(self.random_rvc(), 2)
            instr.pc = pc
            body.append(instr)
            pc += instr.length
        if hihalf:
            word = self.random_32()
            head = Instr(word, 4, kind, True)
            head.pc = pc
            self.write(pc, word & 0xFFFF, 2)
            body.append(head)
        else:
            fault = Instr(0, 4, kind)
            fault.pc = pc
            body.append(fault)
        for window in (boundary, boundary + WINDOW):
            self.faults[window] = kind

    def add_untouched_faults(self):
        """Fault windows right after a taken end that the stream never enters."""
        executed = set()
        for instr in self.chain:
            for index in range(instr.length):
                executed.add((instr.pc + index) // WINDOW)
        for pc in list(self.enders)[:6]:
            window = (pc // WINDOW + 1) * WINDOW
            if window // WINDOW not in executed and window not in self.faults \
                    and self.free(window, WINDOW):
                self.faults[window] = self.rng.choice([FAULT_PAGE, FAULT_ACCESS])

    # Blocks

    def blocks(self):
        """Predicted blocks over the chain, in order."""
        result = []
        index = 0
        block_start = self.chain[0].pc
        while index < len(self.chain):
            nominal_end = block_start - block_start % WINDOW + 2 * WINDOW
            end = nominal_end
            taken = 0
            target = nominal_end
            while index < len(self.chain) and block_start <= self.chain[index].pc < nominal_end:
                instr = self.chain[index]
                index += 1
                if instr.pc in self.enders:
                    end = instr.pc + instr.length
                    taken = 1
                    target = self.enders[instr.pc]
                    break
            if block_start == target and not taken:
                raise RuntimeError("block chain stalled at %x" % block_start)
            result.append((block_start, end, taken, target))
            block_start = target

        # A last instruction that crosses the last block end needs the next block
        final = self.chain[-1]
        crossing = final.pc + final.length > end and (not final.fault or final.hihalf)
        if crossing and not taken:
            result.append((end, end + 2 * WINDOW, 0, end + 2 * WINDOW))
        return result

    def sequence(self):
        records = []
        for instr in self.chain:
            if instr.fault:
                records.append(Fetch(instr.pc, 0, instr.length, instr.fault, instr.hihalf))
                break
            records.append(Fetch(instr.pc, instr.bits, instr.length))
            legal, _, _ = ref.decode(instr.bits, instr.length)
            if not legal:
                break
        return records

    def write_file(self, handle):
        for instr in self.chain:
            if not instr.fault:
                self.write(instr.pc, instr.bits, instr.length)
        blocks = self.blocks()
        windows = set(self.faults)
        for start, end, _, _ in blocks:
            window = start - start % WINDOW
            while window < end:
                windows.add(window)
                window += WINDOW
        for pc in {address - address % WINDOW for address in self.code}:
            windows.add(pc)

        handle.write("# seed %d terminal %s\n" % (self.seed, self.terminal))
        for window in sorted(windows):
            data = bytes(self.code[address] if address in self.code else self.rng.getrandbits(8)
                         for address in range(window, window + WINDOW))
            handle.write("M %x %s\n" % (window, data.hex()))
        for window in sorted(self.faults):
            handle.write("F %x %d\n" % (window, self.faults[window]))
        for start, end, taken, target in blocks:
            handle.write("B %x %x %d %x\n" % (start, end, taken, target))
        for pc, uop in ref.expand(self.sequence()):
            handle.write("U %x %016x\n" % (pc, uop))


def check_file(path):
    """Walk the blocks of a vector file along the instruction chain and compare
    the expansion with its U lines."""
    memory = {}
    faults = {}
    blocks = []
    expected = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] == "#":
                continue
            if fields[0] == "M":
                data = bytes.fromhex(fields[2])
                base = int(fields[1], 16)
                for index, value in enumerate(data):
                    memory[base + index] = value
            elif fields[0] == "F":
                faults[int(fields[1], 16)] = int(fields[2])
            elif fields[0] == "B":
                blocks.append(tuple(int(value, 16) for value in fields[1:]))
            elif fields[0] == "U":
                expected.append((int(fields[1], 16), int(fields[2], 16)))

    def halfword(address):
        return memory[address] | (memory[address + 1] << 8)

    records = []
    pc = blocks[0][0]
    done = False
    last_end = None
    for start, end, taken, target in blocks:
        if done:
            if last_end is not None and start < last_end:
                last_end = None
                continue
            raise RuntimeError("block after the end of the stream at %x" % start)
        if not start <= pc < end:
            raise RuntimeError("block %x-%x does not hold the chain position %x" % (start, end, pc))
        while pc < end:
            window = pc - pc % WINDOW
            if window in faults:
                records.append(Fetch(pc, 0, 2, faults[window], False))
                done = True
                break
            first = halfword(pc)
            length = ref.insn_length(first)
            if length == 4:
                second = pc + 2 - (pc + 2) % WINDOW
                if second in faults:
                    records.append(Fetch(pc, 0, 4, faults[second], True))
                    done = True
                    last_end = pc + 4
                    break
                bits = first | (halfword(pc + 2) << 16)
            else:
                bits = first
            records.append(Fetch(pc, bits, length))
            pc += length
            if not ref.decode(bits, length)[0]:
                done = True
                last_end = pc
                break
            if taken and pc == end:
                pc = target
                break
            if taken and pc > end:
                raise RuntimeError("taken end %x inside an instruction" % end)
        if taken and not done and pc != target:
            raise RuntimeError("taken block %x-%x never reached its end" % (start, end))
    got = ref.expand(records)
    if got != expected:
        for index, (mine, theirs) in enumerate(zip(got, expected)):
            if mine != theirs:
                raise RuntimeError("U line %d differs: walk %x %016x, file %x %016x"
                                   % (index, mine[0], mine[1], theirs[0], theirs[1]))
        raise RuntimeError("U line count differs: walk %d, file %d" % (len(got), len(expected)))
    return len(expected)


def main():
    for half in ILLEGAL_16:
        assert (half & 3) != 3 and ref.expand_rvc(half) is None, hex(half)
    for word in ILLEGAL_32:
        assert (word & 3) == 3 and not ref.legal32(word), hex(word)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="vector file to write")
    parser.add_argument("--check", help="re-walk an existing vector file and exit")
    parser.add_argument("--insns", type=int, default=400,
                        help="approximate committed instructions in the stream")
    args = parser.parse_args()
    if args.check:
        print("%d micro-ops agree" % check_file(args.check))
        return 0
    if not args.out:
        parser.error("--out is required")
    generator = Generator(args.seed, args.insns)
    generator.build()
    with open(args.out, "w") as handle:
        generator.write_file(handle)
    check_file(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
