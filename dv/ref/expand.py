#!/usr/bin/env python3
"""Reference expansion of a committed instruction sequence into micro-ops."""

import argparse
import sys
from collections import namedtuple

# Micro-op fields
KIND_SINGLE = 0
KIND_CRACK = 1
KIND_FUSED = 2
KIND_EXC = 3

FKIND_LUI_ADDI = 1
FKIND_LUI_ADDIW = 2
FKIND_AUIPC_ADDI = 3
FKIND_AUIPC_JALR = 4
FKIND_AUIPC_JR = 5
FKIND_ZEXT_W = 6

CAUSE_FETCH_ACCESS = 1
CAUSE_ILLEGAL = 2
CAUSE_FETCH_PAGE = 12

FAULT_NONE = 0
FAULT_PAGE = 1
FAULT_ACCESS = 2

# Branch types as in the BR_BRT_* encodings
BRT_NONE = 0
BRT_COND = 1
BRT_JAL = 2
BRT_JALR = 3
BRT_CALL = 4
BRT_ICALL = 5
BRT_RET = 6

WINDOW_BYTES = 32

# One fetched instruction of the committed sequence. bits holds the fetched
# halfword or word (ignored when fault is set), hihalf marks a fault that
# hits only the second half of a 32-bit instruction.
Fetch = namedtuple("Fetch", "pc bits length fault hihalf", defaults=(FAULT_NONE, False))


def uop_word(kind, insn=0, rvc=0, last=1, part=0, fkind=0, cause=0, hihalf=0, fimm=0,
             brvc=0):
    word = (rvc & 1) << 59
    word |= (last & 1) << 58
    word |= (kind & 3) << 56
    word |= (part & 3) << 54
    word |= (fkind & 7) << 51
    word |= (cause & 31) << 49
    word |= (hihalf & 1) << 48
    word |= (fimm & 0xFFF) << 36
    word |= (brvc & 1) << 35
    word |= insn & 0xFFFFFFFF
    return word


def bit(value, position):
    return (value >> position) & 1


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def insn_length(first_halfword):
    """Any encoding with low bits 11 is taken as 32 bits."""
    return 4 if (first_halfword & 3) == 3 else 2


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# 32-bit encoders for the expansion targets

def enc_r(opcode, rd, funct3, rs1, rs2, funct7):
    return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def enc_i(opcode, rd, funct3, rs1, imm):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def enc_s(opcode, funct3, rs1, rs2, imm):
    imm &= 0xFFF
    return (field(imm, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) \
        | (field(imm, 4, 0) << 7) | opcode


def enc_b(opcode, funct3, rs1, rs2, imm):
    imm &= 0x1FFF
    return (bit(imm, 12) << 31) | (field(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) \
        | (funct3 << 12) | (field(imm, 4, 1) << 8) | (bit(imm, 11) << 7) | opcode


def enc_u(opcode, rd, imm20):
    return ((imm20 & 0xFFFFF) << 12) | (rd << 7) | opcode


def enc_j(opcode, rd, imm):
    imm &= 0x1FFFFF
    return (bit(imm, 20) << 31) | (field(imm, 10, 1) << 21) | (bit(imm, 11) << 20) \
        | (field(imm, 19, 12) << 12) | (rd << 7) | opcode


OP_LOAD = 0x03
OP_LOAD_FP = 0x07
OP_MISC_MEM = 0x0F
OP_IMM = 0x13
OP_AUIPC = 0x17
OP_IMM_32 = 0x1B
OP_STORE = 0x23
OP_STORE_FP = 0x27
OP_AMO = 0x2F
OP_OP = 0x33
OP_LUI = 0x37
OP_OP_32 = 0x3B
OP_MADD = 0x43
OP_MSUB = 0x47
OP_NMSUB = 0x4B
OP_NMADD = 0x4F
OP_FP = 0x53
OP_BRANCH = 0x63
OP_JALR = 0x67
OP_JAL = 0x6F
OP_SYSTEM = 0x73


def expand_rvc(half):
    """Canonical 32-bit expansion of a 16-bit instruction, or None if reserved."""
    quadrant = half & 3
    funct3 = field(half, 15, 13)
    rd = field(half, 11, 7)
    rs2 = field(half, 6, 2)
    rdp = field(half, 4, 2) + 8
    rs1p = field(half, 9, 7) + 8
    imm6 = sext((bit(half, 12) << 5) | field(half, 6, 2), 6)

    if quadrant == 0:
        # c.ld/c.fld offsets, then c.lw/c.sw offsets
        uimm_d = (field(half, 12, 10) << 3) | (field(half, 6, 5) << 6)
        uimm_w = (field(half, 12, 10) << 3) | (bit(half, 6) << 2) | (bit(half, 5) << 6)
        if funct3 == 0:
            nzuimm = (field(half, 12, 11) << 4) | (field(half, 10, 7) << 6) \
                | (bit(half, 6) << 2) | (bit(half, 5) << 3)
            if nzuimm == 0:
                return None
            return enc_i(OP_IMM, rdp, 0, 2, nzuimm)
        if funct3 == 1:
            return enc_i(OP_LOAD_FP, rdp, 3, rs1p, uimm_d)
        if funct3 == 2:
            return enc_i(OP_LOAD, rdp, 2, rs1p, uimm_w)
        if funct3 == 3:
            return enc_i(OP_LOAD, rdp, 3, rs1p, uimm_d)
        if funct3 == 5:
            return enc_s(OP_STORE_FP, 3, rs1p, rdp, uimm_d)
        if funct3 == 6:
            return enc_s(OP_STORE, 2, rs1p, rdp, uimm_w)
        if funct3 == 7:
            return enc_s(OP_STORE, 3, rs1p, rdp, uimm_d)
        return None

    if quadrant == 1:
        if funct3 == 0:
            return enc_i(OP_IMM, rd, 0, rd, imm6)
        if funct3 == 1:
            if rd == 0:
                return None
            return enc_i(OP_IMM_32, rd, 0, rd, imm6)
        if funct3 == 2:
            return enc_i(OP_IMM, rd, 0, 0, imm6)
        if funct3 == 3:
            if rd == 2:
                nzimm = (bit(half, 12) << 9) | (bit(half, 6) << 4) | (bit(half, 5) << 6) \
                    | (field(half, 4, 3) << 7) | (bit(half, 2) << 5)
                if nzimm == 0:
                    return None
                return enc_i(OP_IMM, 2, 0, 2, sext(nzimm, 10))
            if imm6 == 0:
                return None
            return enc_u(OP_LUI, rd, imm6)
        if funct3 == 4:
            sub = field(half, 11, 10)
            shamt = (bit(half, 12) << 5) | field(half, 6, 2)
            if sub == 0:
                return enc_i(OP_IMM, rs1p, 5, rs1p, shamt)
            if sub == 1:
                return enc_i(OP_IMM, rs1p, 5, rs1p, 0x400 | shamt)
            if sub == 2:
                return enc_i(OP_IMM, rs1p, 7, rs1p, imm6)
            op2 = field(half, 6, 5)
            if bit(half, 12) == 0:
                funct3_op, funct7 = [(0, 0x20), (4, 0), (6, 0), (7, 0)][op2]
                return enc_r(OP_OP, rs1p, funct3_op, rs1p, rdp, funct7)
            if op2 == 0:
                return enc_r(OP_OP_32, rs1p, 0, rs1p, rdp, 0x20)
            if op2 == 1:
                return enc_r(OP_OP_32, rs1p, 0, rs1p, rdp, 0)
            return None
        if funct3 == 5:
            imm = (bit(half, 12) << 11) | (bit(half, 11) << 4) | (field(half, 10, 9) << 8) \
                | (bit(half, 8) << 10) | (bit(half, 7) << 6) | (bit(half, 6) << 7) \
                | (field(half, 5, 3) << 1) | (bit(half, 2) << 5)
            return enc_j(OP_JAL, 0, sext(imm, 12))
        imm = (bit(half, 12) << 8) | (field(half, 11, 10) << 3) | (field(half, 6, 5) << 6) \
            | (field(half, 4, 3) << 1) | (bit(half, 2) << 5)
        return enc_b(OP_BRANCH, 0 if funct3 == 6 else 1, rs1p, 0, sext(imm, 9))

    if quadrant == 2:
        if funct3 == 0:
            shamt = (bit(half, 12) << 5) | field(half, 6, 2)
            return enc_i(OP_IMM, rd, 1, rd, shamt)
        if funct3 == 1:
            uimm = (bit(half, 12) << 5) | (field(half, 6, 5) << 3) | (field(half, 4, 2) << 6)
            return enc_i(OP_LOAD_FP, rd, 3, 2, uimm)
        if funct3 == 2:
            if rd == 0:
                return None
            uimm = (bit(half, 12) << 5) | (field(half, 6, 4) << 2) | (field(half, 3, 2) << 6)
            return enc_i(OP_LOAD, rd, 2, 2, uimm)
        if funct3 == 3:
            if rd == 0:
                return None
            uimm = (bit(half, 12) << 5) | (field(half, 6, 5) << 3) | (field(half, 4, 2) << 6)
            return enc_i(OP_LOAD, rd, 3, 2, uimm)
        if funct3 == 4:
            if bit(half, 12) == 0:
                if rs2 == 0:
                    if rd == 0:
                        return None
                    return enc_i(OP_JALR, 0, 0, rd, 0)
                return enc_r(OP_OP, rd, 0, 0, rs2, 0)
            if rs2 == 0:
                if rd == 0:
                    return 0x00100073
                return enc_i(OP_JALR, 1, 0, rd, 0)
            return enc_r(OP_OP, rd, 0, rd, rs2, 0)
        uimm_d = (field(half, 12, 10) << 3) | (field(half, 9, 7) << 6)
        if funct3 == 5:
            return enc_s(OP_STORE_FP, 3, 2, rs2, uimm_d)
        if funct3 == 6:
            uimm = (field(half, 12, 9) << 2) | (field(half, 8, 7) << 6)
            return enc_s(OP_STORE, 2, 2, rs2, uimm)
        return enc_s(OP_STORE, 3, 2, rs2, uimm_d)

    return None


# Legality of 32-bit encodings

FP_RM_OPS = {
    0x00, 0x01, 0x04, 0x05, 0x08, 0x09, 0x0C, 0x0D,
}


def rm_ok(word):
    return field(word, 14, 12) not in (5, 6)


def legal_fp(word):
    funct7 = field(word, 31, 25)
    funct3 = field(word, 14, 12)
    rs2 = field(word, 24, 20)
    if funct7 in FP_RM_OPS:
        return rm_ok(word)
    if funct7 in (0x2C, 0x2D):
        return rs2 == 0 and rm_ok(word)
    if funct7 in (0x10, 0x11):
        return funct3 in (0, 1, 2)
    if funct7 in (0x14, 0x15):
        return funct3 in (0, 1)
    if funct7 == 0x20:
        return rs2 == 1 and rm_ok(word)
    if funct7 == 0x21:
        return rs2 == 0 and rm_ok(word)
    if funct7 in (0x50, 0x51):
        return funct3 in (0, 1, 2)
    if funct7 in (0x60, 0x61, 0x68, 0x69):
        return rs2 <= 3 and rm_ok(word)
    if funct7 in (0x70, 0x71):
        return rs2 == 0 and funct3 in (0, 1)
    if funct7 in (0x78, 0x79):
        return rs2 == 0 and funct3 == 0
    return False


AMO_FUNCT5 = {0x00, 0x01, 0x03, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C}

SYSTEM_EXACT = {
    0x00000073,  # ecall
    0x00100073,  # ebreak
    0x10200073,  # sret
    0x30200073,  # mret
    0x10500073,  # wfi
}


def legal32(word):
    opcode = field(word, 6, 0)
    rd = field(word, 11, 7)
    funct3 = field(word, 14, 12)
    rs2 = field(word, 24, 20)
    funct7 = field(word, 31, 25)
    funct6 = field(word, 31, 26)

    if opcode in (OP_LUI, OP_AUIPC, OP_JAL):
        return True
    if opcode == OP_JALR:
        return funct3 == 0
    if opcode == OP_BRANCH:
        return funct3 not in (2, 3)
    if opcode == OP_LOAD:
        return funct3 != 7
    if opcode == OP_STORE:
        return funct3 <= 3
    if opcode == OP_IMM:
        if funct3 == 1:
            return funct6 == 0
        if funct3 == 5:
            return funct6 in (0x00, 0x10)
        return True
    if opcode == OP_IMM_32:
        if funct3 == 0:
            return True
        if funct3 == 1:
            return funct7 == 0
        if funct3 == 5:
            return funct7 in (0x00, 0x20)
        return False
    if opcode == OP_OP:
        if funct7 in (0x00, 0x01):
            return True
        return funct7 == 0x20 and funct3 in (0, 5)
    if opcode == OP_OP_32:
        if funct7 == 0x00:
            return funct3 in (0, 1, 5)
        if funct7 == 0x20:
            return funct3 in (0, 5)
        if funct7 == 0x01:
            return funct3 in (0, 4, 5, 6, 7)
        return False
    if opcode == OP_MISC_MEM:
        if funct3 == 0:
            return True
        if funct3 == 1:
            return field(word, 31, 15) == 0 and rd == 0
        return False
    if opcode == OP_SYSTEM:
        if funct3 == 0:
            if word in SYSTEM_EXACT:
                return True
            return funct7 == 0x09 and rd == 0
        return funct3 != 4
    if opcode == OP_AMO:
        if funct3 not in (2, 3):
            return False
        funct5 = field(word, 31, 27)
        if funct5 == 0x02:
            return rs2 == 0
        return funct5 in AMO_FUNCT5
    if opcode in (OP_LOAD_FP, OP_STORE_FP):
        return funct3 in (2, 3)
    if opcode in (OP_MADD, OP_MSUB, OP_NMSUB, OP_NMADD):
        return field(word, 26, 25) in (0, 1) and rm_ok(word)
    if opcode == OP_FP:
        return legal_fp(word)
    return False


def decode(bits, length):
    """Return (legal, expanded 32-bit word, rvc flag)."""
    if length == 2:
        expanded = expand_rvc(bits & 0xFFFF)
        if expanded is None:
            return False, bits & 0xFFFF, 1
        return True, expanded, 1
    word = bits & 0xFFFFFFFF
    return legal32(word), word, 0


def crack_parts(word):
    opcode = field(word, 6, 0)
    rd = field(word, 11, 7)
    if opcode in (OP_JAL, OP_JALR) and rd != 0:
        return 2
    if opcode in (OP_STORE, OP_STORE_FP):
        return 2
    if opcode == OP_AMO and field(word, 31, 27) not in (0x02, 0x03):
        return 2
    return 1


def fusion_kind(first, second):
    """FKIND of the pair (first, second) of expanded legal words, or 0."""
    op_a = field(first, 6, 0)
    rd = field(first, 11, 7)
    if rd == 0:
        return 0
    op_b = field(second, 6, 0)
    rd_b = field(second, 11, 7)
    rs1_b = field(second, 19, 15)
    funct3_b = field(second, 14, 12)

    if op_a == OP_LUI:
        if rd_b == rd and rs1_b == rd and funct3_b == 0:
            if op_b == OP_IMM:
                return FKIND_LUI_ADDI
            if op_b == OP_IMM_32:
                return FKIND_LUI_ADDIW
        return 0
    if op_a == OP_AUIPC:
        if rs1_b != rd or funct3_b != 0:
            return 0
        if op_b == OP_IMM and rd_b == rd:
            return FKIND_AUIPC_ADDI
        if op_b == OP_JALR and rd_b == rd:
            return FKIND_AUIPC_JALR
        if op_b == OP_JALR and rd_b == 0:
            return FKIND_AUIPC_JR
        return 0
    if op_a == OP_IMM and field(first, 14, 12) == 1 and field(first, 31, 20) == 32:
        if op_b == OP_IMM and funct3_b == 5 and field(second, 31, 20) == 32 \
                and rd_b == rd and rs1_b == rd:
            return FKIND_ZEXT_W
    return 0


def branch_type(word, length=4):
    """BR_BRT_* class of an expanded word."""
    opcode = field(word, 6, 0)
    rd = field(word, 11, 7)
    rs1 = field(word, 19, 15)
    link = (1, 5)
    if opcode == OP_BRANCH:
        return BRT_COND
    if opcode == OP_JAL:
        return BRT_CALL if rd in link else BRT_JAL
    if opcode == OP_JALR:
        if rd in link:
            return BRT_ICALL
        if rd == 0 and rs1 in link:
            return BRT_RET
        return BRT_JALR
    return BRT_NONE


def same_window(first_pc, end_pc):
    return first_pc // WINDOW_BYTES == (end_pc - 1) // WINDOW_BYTES


def expand(sequence):
    """Expand committed Fetch records into a list of (pc, uop) pairs."""
    decoded = []
    for record in sequence:
        if not isinstance(record, Fetch):
            record = Fetch(*record)
        if record.fault:
            decoded.append((record, False, 0, 0))
            continue
        legal, word, rvc = decode(record.bits, record.length)
        decoded.append((record, legal, word, rvc))

    result = []
    index = 0
    while index < len(decoded):
        record, legal, word, rvc = decoded[index]
        pc = record.pc

        if record.fault:
            cause = CAUSE_FETCH_PAGE if record.fault == FAULT_PAGE else CAUSE_FETCH_ACCESS
            result.append((pc, uop_word(KIND_EXC, cause=cause, hihalf=1 if record.hihalf else 0)))
            index += 1
            continue
        if not legal:
            result.append((pc, uop_word(KIND_EXC, insn=word, rvc=rvc, cause=CAUSE_ILLEGAL)))
            index += 1
            continue

        # Fusion with the next committed instruction
        if index + 1 < len(decoded):
            next_record, next_legal, next_word, next_rvc = decoded[index + 1]
            if (not next_record.fault and next_legal
                    and next_record.pc == pc + record.length
                    and same_window(pc, next_record.pc + next_record.length)):
                fkind = fusion_kind(word, next_word)
                if fkind:
                    result.append((pc, uop_word(KIND_FUSED, insn=word, rvc=rvc, fkind=fkind,
                                                fimm=field(next_word, 31, 20),
                                                brvc=next_rvc)))
                    index += 2
                    continue

        parts = crack_parts(word)
        if parts == 1:
            result.append((pc, uop_word(KIND_SINGLE, insn=word, rvc=rvc)))
        else:
            for part in range(parts):
                result.append((pc, uop_word(KIND_CRACK, insn=word, rvc=rvc, part=part,
                                            last=1 if part == parts - 1 else 0)))
        index += 1
    return result


# Hand-worked cases

def _selftest():
    passed = 0
    failed = 0

    def check(name, got, want):
        nonlocal passed, failed
        if got == want:
            passed += 1
        else:
            failed += 1
            print("FAIL %s: got %s want %s" % (name, _fmt(got), _fmt(want)))

    # RVC forms against hand-assembled 32-bit encodings
    rvc_cases = [
        ("c.addi4spn a0,sp,16", 0x0808, 0x01010513),
        ("c.addi4spn s0,sp,1020", 0x1FE0, 0x3FC10413),
        ("c.fld fa0,8(a1)", 0x2588, 0x0085B507),
        ("c.lw a0,4(a1)", 0x41C8, 0x0045A503),
        ("c.lw a5,124(a5)", 0x5FFC, 0x07C7A783),
        ("c.ld a0,8(a1)", 0x6588, 0x0085B503),
        ("c.ld s1,248(a5)", 0x7FE4, 0x0F87B483),
        ("c.fsd fa0,16(a1)", 0xA988, 0x00A5B827),
        ("c.sw a0,4(a1)", 0xC1C8, 0x00A5A223),
        ("c.sd a0,8(a1)", 0xE588, 0x00A5B423),
        ("c.nop", 0x0001, 0x00000013),
        ("c.addi a0,-1", 0x157D, 0xFFF50513),
        ("c.addi hint rd=a0 imm=0", 0x0501, 0x00050513),
        ("c.nop hint imm=5", 0x0015, 0x00500013),
        ("c.addiw a0,1", 0x2505, 0x0015051B),
        ("c.addiw a0,0 (sext.w)", 0x2501, 0x0005051B),
        ("c.li a0,-32", 0x5501, 0xFE000513),
        ("c.li hint x0,1", 0x4005, 0x00100013),
        ("c.addi16sp sp,-512", 0x7101, 0xE0010113),
        ("c.addi16sp sp,16", 0x6141, 0x01010113),
        ("c.lui a0,1", 0x6505, 0x00001537),
        ("c.lui a0,0xfffff", 0x757D, 0xFFFFF537),
        ("c.lui hint x0,1", 0x6005, 0x00001037),
        ("c.srli a0,1", 0x8105, 0x00155513),
        ("c.srli a0,63", 0x917D, 0x03F55513),
        ("c.srli64 hint", 0x8101, 0x00055513),
        ("c.srai a0,1", 0x8505, 0x40155513),
        ("c.srai a0,32", 0x9501, 0x42055513),
        ("c.andi a0,-1", 0x997D, 0xFFF57513),
        ("c.sub a0,a1", 0x8D0D, 0x40B50533),
        ("c.xor a0,a1", 0x8D2D, 0x00B54533),
        ("c.or a0,a1", 0x8D4D, 0x00B56533),
        ("c.and a0,a1", 0x8D6D, 0x00B57533),
        ("c.subw a0,a1", 0x9D0D, 0x40B5053B),
        ("c.addw a0,a1", 0x9D2D, 0x00B5053B),
        ("c.j +0", 0xA001, 0x0000006F),
        ("c.j -2", 0xBFFD, 0xFFFFF06F),
        ("c.j +2046", 0xAFFD, 0x7FE0006F),
        ("c.beqz a0,+8", 0xC501, 0x00050463),
        ("c.beqz a0,-256", 0xD101, 0xF00500E3),
        ("c.bnez a0,+254", 0xED7D, 0x0E051F63),
        ("c.slli a0,1", 0x0506, 0x00151513),
        ("c.slli a0,32", 0x1502, 0x02051513),
        ("c.slli64 hint a0", 0x0502, 0x00051513),
        ("c.slli hint x0,1", 0x0006, 0x00101013),
        ("c.fldsp fa0,8(sp)", 0x2522, 0x00813507),
        ("c.lwsp a0,4(sp)", 0x4512, 0x00412503),
        ("c.lwsp a0,252(sp)", 0x557E, 0x0FC12503),
        ("c.ldsp a0,8(sp)", 0x6522, 0x00813503),
        ("c.ldsp ra,504(sp)", 0x70FE, 0x1F813083),
        ("c.jr ra", 0x8082, 0x00008067),
        ("c.mv a0,a1", 0x852E, 0x00B00533),
        ("c.mv hint x0,a1", 0x802E, 0x00B00033),
        ("c.ebreak", 0x9002, 0x00100073),
        ("c.jalr a0", 0x9502, 0x000500E7),
        ("c.add a0,a1", 0x952E, 0x00B50533),
        ("c.fsdsp fa0,8(sp)", 0xA42A, 0x00A13427),
        ("c.swsp a0,4(sp)", 0xC22A, 0x00A12223),
        ("c.swsp a0,252(sp)", 0xDFAA, 0x0EA12E23),
        ("c.sdsp a0,8(sp)", 0xE42A, 0x00A13423),
        ("c.sdsp ra,504(sp)", 0xFF86, 0x1E113C23),
    ]
    for name, half, want in rvc_cases:
        check(name, expand_rvc(half), want)

    reserved = [
        ("all-zero halfword", 0x0000),
        ("c.addi4spn zero imm", 0x0004),
        ("quadrant 0 funct3 100", 0x8000),
        ("c.addiw rd=x0", 0x2005),
        ("c.addi16sp zero", 0x6101),
        ("c.lui zero imm", 0x6501),
        ("c.srli group funct2 10", 0x9D4D),
        ("c.srli group funct2 11", 0x9D6D),
        ("c.lwsp rd=x0", 0x4012),
        ("c.ldsp rd=x0", 0x6002),
        ("c.jr x0", 0x8002),
    ]
    for name, half in reserved:
        check(name, expand_rvc(half), None)

    # Legality of 32-bit words
    legal_cases = [
        ("add", 0x00B50533, True),
        ("sub", 0x40B50533, True),
        ("mulw", 0x02B5053B, True),
        ("bad funct7 on add", 0x08B50533, False),
        ("slli 63", 0x03F51513, True),
        ("slli funct6 bad", 0x04051513, False),
        ("srai 32", 0x42055513, True),
        ("slliw shamt 32", 0x0205151B, False),
        ("fence any fm", 0x8330000F, True),
        ("fence.i", 0x0000100F, True),
        ("fence.i rd!=0", 0x0000108F, False),
        ("ecall", 0x00000073, True),
        ("ecall rs1!=0", 0x00008073, False),
        ("mret", 0x30200073, True),
        ("uret", 0x00200073, False),
        ("sfence.vma a0,a1", 0x12B50073, True),
        ("sfence.vma rd!=0", 0x12B500F3, False),
        ("csrrw any csr", 0x7FF51573, True),
        ("system funct3 100", 0x00004073, False),
        ("lr.d", 0x1005352F, True),
        ("lr.d rs2!=0", 0x10B5352F, False),
        ("amoadd.b width", 0x00B5052F, False),
        ("fadd.d rm=7", 0x02B57553, True),
        ("fadd.d rm=5", 0x02B55553, False),
        ("fadd.h", 0x04B57553, False),
        ("fmadd.q", 0x06B57543, False),
        ("fsqrt.d rs2!=0", 0x5A157553, False),
        ("fcvt.l.d", 0xC2257553, True),
        ("fcvt.w.d rs2=4", 0xC2457553, False),
        ("fmv.x.d", 0xE2050553, True),
        ("flh", 0x00059507, False),
        ("load funct3 7", 0x0005F503, False),
        ("branch funct3 2", 0x00B52063, False),
        ("all ones", 0xFFFFFFFF, False),
        ("all zero", 0x00000000, False),
    ]
    for name, word, want in legal_cases:
        check(name, legal32(word), want)

    def run(records):
        return expand([Fetch(*record) for record in records])

    base = 0x80000000
    # Single, RVC single
    check("single add", run([(base, 0x00B50533, 4)]),
          [(base, uop_word(KIND_SINGLE, insn=0x00B50533))])
    check("rvc c.add", run([(base, 0x952E, 2)]),
          [(base, uop_word(KIND_SINGLE, insn=0x00B50533, rvc=1))])

    # One crack of each kind
    def cracked(pc, word, rvc=0):
        return [(pc, uop_word(KIND_CRACK, insn=word, rvc=rvc, part=0, last=0)),
                (pc, uop_word(KIND_CRACK, insn=word, rvc=rvc, part=1, last=1))]
    check("crack jal ra", run([(base, 0x008000EF, 4)]), cracked(base, 0x008000EF))
    check("jal x0 single", run([(base, 0x0080006F, 4)]),
          [(base, uop_word(KIND_SINGLE, insn=0x0080006F))])
    check("crack jalr ra", run([(base, 0x000500E7, 4)]), cracked(base, 0x000500E7))
    check("crack c.jalr", run([(base, 0x9502, 2)]), cracked(base, 0x000500E7, rvc=1))
    check("crack sd", run([(base, 0x00A5B423, 4)]), cracked(base, 0x00A5B423))
    check("crack c.sdsp", run([(base, 0xE42A, 2)]), cracked(base, 0x00A13423, rvc=1))
    check("crack fsd", run([(base, 0x00A5B827, 4)]), cracked(base, 0x00A5B827))
    check("crack amoadd.d", run([(base, 0x00B5352F, 4)]), cracked(base, 0x00B5352F))
    check("sc.d single", run([(base, 0x18B5352F, 4)]),
          [(base, uop_word(KIND_SINGLE, insn=0x18B5352F))])

    # One fusion of each kind
    fusion_cases = [
        ("LUI_ADDI", 0x000122B7, 0x34528293, FKIND_LUI_ADDI),
        ("LUI_ADDIW", 0x000122B7, 0x3452829B, FKIND_LUI_ADDIW),
        ("AUIPC_ADDI", 0x00000297, 0x01028293, FKIND_AUIPC_ADDI),
        ("AUIPC_JALR", 0x00000297, 0x010282E7, FKIND_AUIPC_JALR),
        ("AUIPC_JR", 0x00000297, 0x01028067, FKIND_AUIPC_JR),
        ("ZEXT_W", 0x02059293, 0x0202D293, FKIND_ZEXT_W),
    ]
    for name, first, second, fkind in fusion_cases:
        check("fuse " + name, run([(base, first, 4), (base + 4, second, 4)]),
              [(base, uop_word(KIND_FUSED, insn=first, fkind=fkind, fimm=second >> 20))])

    # RVC pair: c.lui a0,1 then c.addi a0,-1
    check("fuse c.lui c.addi", run([(base, 0x6505, 2), (base + 2, 0x157D, 2)]),
          [(base, uop_word(KIND_FUSED, insn=0x00001537, rvc=1, fkind=FKIND_LUI_ADDI,
                           fimm=0xFFF, brvc=1))])

    # 32-bit A with a 16-bit B of every kind that can fuse
    mixed_cases = [
        ("lui c.addi", 0x00001537, 0x157D, FKIND_LUI_ADDI, 0xFFF),
        ("lui c.addiw", 0x00001537, 0x2505, FKIND_LUI_ADDIW, 0x001),
        ("auipc c.addi", 0x00000517, 0x0541, FKIND_AUIPC_ADDI, 0x010),
        ("auipc c.jr", 0x00001297, 0x8282, FKIND_AUIPC_JR, 0x000),
        ("auipc c.jalr", 0x00001097, 0x9082, FKIND_AUIPC_JALR, 0x000),
        ("slli c.srli", 0x02051513, 0x9101, FKIND_ZEXT_W, 0x020),
    ]
    for name, first, second, fkind, fimm in mixed_cases:
        check("fuse " + name, run([(base, first, 4), (base + 4, second, 2)]),
              [(base, uop_word(KIND_FUSED, insn=first, fkind=fkind, fimm=fimm, brvc=1))])
    check("fuse c.slli c.srli", run([(base, 0x1502, 2), (base + 2, 0x9101, 2)]),
          [(base, uop_word(KIND_FUSED, insn=0x02051513, rvc=1, fkind=FKIND_ZEXT_W,
                           fimm=0x020, brvc=1))])
    check("fuse c.slli srli", run([(base, 0x1502, 2), (base + 2, 0x02055513, 4)]),
          [(base, uop_word(KIND_FUSED, insn=0x02051513, rvc=1, fkind=FKIND_ZEXT_W,
                           fimm=0x020))])
    # c.jr and c.jalr of a register other than A's rd do not fuse
    check("auipc c.jr other reg",
          [uop for _, uop in run([(base, 0x00001297, 4), (base + 4, 0x8302, 2)])],
          [uop_word(KIND_SINGLE, insn=0x00001297), uop_word(KIND_SINGLE, insn=0x00030067, rvc=1)])
    check("brvc word", uop_word(KIND_FUSED, insn=0x00001297, fkind=FKIND_AUIPC_JR, brvc=1),
          0x0628000800001297)

    # Split across a window: lui at +28, addi at +32
    split = base + 28
    check("window split not fused", run([(split, 0x000122B7, 4), (split + 4, 0x34528293, 4)]),
          [(split, uop_word(KIND_SINGLE, insn=0x000122B7)),
           (split + 4, uop_word(KIND_SINGLE, insn=0x34528293))])
    # B crosses into the next window: auipc at +26, jalr at +30
    cross = base + 26
    check("B crossing window not fused",
          run([(cross, 0x00000297, 4), (cross + 4, 0x010282E7, 4)]),
          [(cross, uop_word(KIND_SINGLE, insn=0x00000297))] + cracked(cross + 4, 0x010282E7))
    # Pair ending exactly at the window end fuses
    tail = base + 24
    check("pair at window end fused",
          run([(tail, 0x000122B7, 4), (tail + 4, 0x34528293, 4)]),
          [(tail, uop_word(KIND_FUSED, insn=0x000122B7, fkind=FKIND_LUI_ADDI, fimm=0x345))])
    # Not sequential (B after a taken branch elsewhere)
    check("not adjacent not fused",
          run([(base, 0x000122B7, 4), (base + 8, 0x34528293, 4)]),
          [(base, uop_word(KIND_SINGLE, insn=0x000122B7)),
           (base + 8, uop_word(KIND_SINGLE, insn=0x34528293))])
    # Wrong register, rd = x0, wrong shift
    check("lui/addi rd mismatch",
          [uop for _, uop in run([(base, 0x000122B7, 4), (base + 4, 0x34530313, 4)])],
          [uop_word(KIND_SINGLE, insn=0x000122B7), uop_word(KIND_SINGLE, insn=0x34530313)])
    check("slli 31 not zext", fusion_kind(0x01F59293, 0x0202D293), 0)
    check("lui x0 not fused", fusion_kind(0x00012037, 0x34500013), 0)
    # A pair whose B faults is not fused
    check("B faulting not fused",
          run([(base, 0x000122B7, 4), (base + 4, 0, 4, FAULT_ACCESS, False)]),
          [(base, uop_word(KIND_SINGLE, insn=0x000122B7)),
           (base + 4, uop_word(KIND_EXC, cause=CAUSE_FETCH_ACCESS))])

    # Exceptions
    check("illegal 32", run([(base, 0xFFFFFFFF, 4)]),
          [(base, uop_word(KIND_EXC, insn=0xFFFFFFFF, cause=CAUSE_ILLEGAL))])
    check("illegal 16", run([(base, 0x0000, 2)]),
          [(base, uop_word(KIND_EXC, insn=0, rvc=1, cause=CAUSE_ILLEGAL))])
    check("illegal c.jr x0", run([(base, 0x8002, 2)]),
          [(base, uop_word(KIND_EXC, insn=0x8002, rvc=1, cause=CAUSE_ILLEGAL))])
    check("page fault", run([(base, 0, 0, FAULT_PAGE, False)]),
          [(base, uop_word(KIND_EXC, cause=CAUSE_FETCH_PAGE))])
    check("page fault hihalf", run([(base + 0xFFE, 0, 4, FAULT_PAGE, True)]),
          [(base + 0xFFE, uop_word(KIND_EXC, cause=CAUSE_FETCH_PAGE, hihalf=1))])
    check("exc word 1", uop_word(KIND_EXC, cause=CAUSE_FETCH_PAGE, hihalf=1), 0x0719000000000000)
    check("exc word 2", uop_word(KIND_EXC, insn=0x8002, rvc=1, cause=CAUSE_ILLEGAL),
          0x0F04000000008002)

    # Branch classes
    check("brt c.jr ra", branch_type(expand_rvc(0x8082)), BRT_RET)
    check("brt c.jalr", branch_type(expand_rvc(0x9502)), BRT_ICALL)
    check("brt jal t0", branch_type(0x008002EF), BRT_CALL)
    check("brt jr a0", branch_type(0x00050067), BRT_JALR)
    check("brt c.beqz", branch_type(expand_rvc(0xC501)), BRT_COND)

    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def _fmt(value):
    if isinstance(value, int):
        return "%x" % value
    if isinstance(value, list):
        return "[" + ", ".join("%x:%016x" % pair for pair in value) + "]"
    return repr(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--selftest", action="store_true", help="run the hand-worked cases")
    args = parser.parse_args()
    if args.selftest:
        return _selftest()
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
