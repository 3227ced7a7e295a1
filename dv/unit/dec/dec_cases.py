#!/usr/bin/env python3
"""Directed decoder vectors: predecode corrections and taken loops."""

import argparse
import contextlib
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ref"))

import expand as ref  # noqa: E402
from expand import Fetch  # noqa: E402


# Runs of one case share its folder, so each file appears whole or not at all
@contextlib.contextmanager
def replace_file(path):
    temp = "%s.%d" % (path, os.getpid())
    with open(temp, "w") as handle:
        yield handle
    os.replace(temp, path)


WINDOW = 32
BASE = 0x80001000

# Encodings used below
ADDI_X1 = 0x00108093        # addi x1, x1, 1
ADD_X2 = 0x00310133         # add x2, x2, x3
LUI_X5 = 0x123452B7         # lui x5, 0x12345
ADDI_X5 = 0x67828293        # addi x5, x5, 0x678
ADDIW_X5 = 0x6782829B       # addiw x5, x5, 0x678
C_NOP = 0x0001              # c.nop
AUIPC_X1_UP = 0x00001097    # auipc x1, 1
C_JALR_X1 = 0x9082          # c.jalr x1
AUIPC_X5_DOWN = 0xFFFFF297  # auipc x5, -1
C_JR_X5 = 0x8282            # c.jr x5
AUIPC_X6 = 0x00000317       # auipc x6, 0
JALR_X6_24 = 0x01830367     # jalr x6, 24(x6)
C_ADD_A4 = 0x973E           # c.add a4, a5
C_J_4 = 0xA011              # c.j .+4
C_SLLI_A0 = 0x1502          # c.slli a0, 32
C_SRLI_A0 = 0x9101          # c.srli a0, 32
LUI_X6 = 0x12345337         # lui x6, 0x12345
LUI_X7 = 0x123453B7         # lui x7, 0x12345
XOR_X5 = 0x0062C2B3         # xor x5, x5, x6
C_LI_A0 = 0x4515            # c.li a0, 5
ORI_X6 = 0xA0646313         # ori x6, x8, -1530
AUIPC_RA = 0x00000097       # auipc ra, 0
JALR_RA_8 = 0x008080E7      # jalr ra, 8(ra)


def jal_x0(offset):
    return ref.enc_j(0x6F, 0, offset)


class Program:
    def __init__(self):
        self.memory = {}
        self.instrs = []

    def put(self, pc, bits, length):
        for index in range(length):
            self.memory[pc + index] = (bits >> (8 * index)) & 0xFF
        self.instrs.append((pc, bits, length))

    def straight(self, pc, words):
        """32-bit or 16-bit words laid out from pc; returns the next pc."""
        for bits in words:
            length = 4 if (bits & 3) == 3 else 2
            self.put(pc, bits, length)
            pc += length
        return pc

    def write(self, path, blocks, path_pcs, note, guesses=(), overrides=(), cached=(), wakes=(),
              faults=None):
        """path_pcs: committed instruction addresses in order.

        guesses: (start, end, taken) of the micro-BTB for blocks whose
        bypass read is pushed with an end that the BTB's verdict changes.
        overrides: starts of taken blocks that are pushed not taken and then
        made taken by an override, or (start, kind) with kind 1 or 2 for a
        taken override at a branch of that many halfwords and 0 for a block
        pushed taken that an override makes not taken.
        cached: starts of blocks that the micro-op cache serves. Their
        instructions are left out of path_pcs.
        wakes: (start, pc) of blocks that the micro-op cache serves up to pc,
        where the decoder stream is woken. Instructions before pc are left
        out of path_pcs.
        faults: window address and fault kind of windows whose reads fault.
        A path PC in such a window is an exception micro-op.
        """
        faults = faults or {}
        table = {pc: (bits, length) for pc, bits, length in self.instrs}
        records = []
        for pc in path_pcs:
            kind = faults.get(pc - pc % WINDOW)
            if kind:
                records.append(Fetch(pc, 0, 2, kind, False))
            else:
                records.append(Fetch(pc, table[pc][0], table[pc][1]))
        windows = sorted({address - address % WINDOW for address in self.memory})
        with replace_file(path) as handle:
            handle.write("# %s\n" % note)
            for window in windows:
                data = bytes(self.memory.get(window + index, 0) for index in range(WINDOW))
                handle.write("M %x %s\n" % (window, data.hex()))
            for start, end, taken, target in blocks:
                handle.write("B %x %x %d %x\n" % (start, end, taken, target))
            for start, end, taken in guesses:
                handle.write("P %x %x %d\n" % (start, end, taken))
            for override in overrides:
                if isinstance(override, tuple):
                    handle.write("O %x %d\n" % override)
                else:
                    handle.write("O %x\n" % override)
            for start in cached:
                handle.write("C %x\n" % start)
            for start, pc in wakes:
                handle.write("W %x %x\n" % (start, pc))
            for window, kind in faults.items():
                handle.write("F %x %d\n" % (window, kind))
            for pc, uop in ref.expand(records):
                handle.write("U %x %016x\n" % (pc, uop))


def pd_plain(path):
    """False taken end right after an add in the middle of a window."""
    prog = Program()
    end = prog.straight(BASE, [ADDI_X1, ADDI_X1, ADDI_X1, ADD_X2, ADDI_X1, ADDI_X1])
    stop = end
    prog.put(stop, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0x10, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (BASE + 0x10, stop + 4, 1, stop)]
    path_pcs = [pc for pc, _, _ in prog.instrs if pc < stop + 4 and pc < bogus]
    prog.write(path, blocks, path_pcs, "false taken end after a non-branch; correction to %x"
               % (BASE + 0x10))
    return BASE + 0x10


def end_inside_fourth(path, instrs, what):
    """False taken end at S+0xE, inside the 32-bit fourth instruction.

    The correction goes to S+0x10, the end of that instruction.
    """
    prog = Program()
    end = prog.straight(BASE, instrs)
    prog.put(end, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0xE, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (BASE + 0x10, end + 4, 1, end)]
    path_pcs = [pc for pc, _, _ in prog.instrs if pc < bogus]
    prog.write(path, blocks, path_pcs, "false taken end inside %s; correction to %x"
               % (what, BASE + 0x10))
    return BASE + 0x10


def pd_inside(path):
    """False taken end inside a 32-bit add whose upper half is in the window."""
    return end_inside_fourth(path, [ADDI_X1, ADDI_X1, ADDI_X1, ADD_X2, ADDI_X1], "an instruction")


def pd_window(path):
    """False taken end at a window boundary inside a crossing add."""
    prog = Program()
    pc = prog.straight(BASE, [C_NOP] + [ADDI_X1] * 7)
    assert pc == BASE + 0x1E
    pc = prog.straight(pc, [ADD_X2, ADDI_X1, ADDI_X1])
    prog.put(pc, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0x20, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (BASE + 0x1E, pc + 4, 1, pc)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs,
               "false taken end at a window boundary inside a crossing add; correction to %x"
               % (BASE + 0x1E))
    return BASE + 0x1E


def pd_fused(path):
    """False taken end after lui of a fusible lui/addi pair."""
    prog = Program()
    pc = prog.straight(BASE, [ADDI_X1, LUI_X5, ADDI_X5, ADDI_X1])
    prog.put(pc, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0x8, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (BASE + 0xC, pc + 4, 1, pc)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs, "false taken end between a fusible pair; correction to %x"
               % (BASE + 0xC))
    return BASE + 0xC


def pd_fused_start(path):
    """Stale taken end after a lui that starts its block, as after code is rewritten."""
    prog = Program()
    pc = prog.straight(BASE, [LUI_X5, ADDIW_X5, ADDI_X1, ADDI_X1])
    prog.put(pc, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0x4, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (BASE + 0x8, pc + 4, 1, pc)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs,
               "false taken end after a lui that starts its block; correction to %x"
               % (BASE + 0x8))
    return BASE + 0x8


def pd_fused_cover(path, override=False):
    """Stale taken end after an addi whose pair with a lui covers three blocks.

    N ends inside the lui, the next two blocks lie inside the lui's upper
    half and the addi, and the third ends taken right after the addi. With
    override set, that block is pushed not taken and an override makes it
    taken.
    """
    prog = Program()
    window = BASE + 0x7000
    pc = prog.straight(window + 4, [ADD_X2, LUI_X5, ADDI_X5, ADDI_X1])
    prog.put(pc, jal_x0(0), 4)
    bogus = window + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(window + 4, window + 0xA, 0, window + 0xA),
              (window + 0xA, window + 0xC, 0, window + 0xC),
              (window + 0xC, window + 0xE, 0, window + 0xE),
              (window + 0xE, window + 0x10, 1, bogus),
              (bogus, bogus + 0x10, 0, bogus + 0x10),
              (window + 0x10, pc + 4, 1, pc)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs,
               "stale taken end after a pair that covers three blocks; correction to %x"
               % (window + 0x10), overrides=[window + 0xE] if override else [])
    return window + 0x10


def extra_site(prog, site):
    """31 c.nop and a c.add up to the extra window of a block at site.

    The block was trained taken at the end of a 32-bit branch on the second
    window's last halfword, so its stale taken end is the extra window's
    second halfword.
    """
    pc = prog.straight(site, [C_NOP] * 31 + [C_ADD_A4])
    assert pc == site + 2 * WINDOW
    return pc


def pd_extra_wake(path):
    """Stale taken end on a c.j in the extra window of a woken stream.

    The micro-op cache holds the block's first window, so the decoder is
    woken at its second window and counts rel from there. The c.j at rel 16
    ends on the stale end, but it starts in the extra window, so the block
    ends at the c.add and the c.j starts the next block.
    """
    prog = Program()
    extra = extra_site(prog, BASE)
    prog.straight(extra, [C_J_4, C_NOP])
    stop = extra + 4
    prog.put(stop, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, extra + 2, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (extra, extra + 2, 1, stop), (stop, stop + 4, 1, stop)]
    path_pcs = list(range(BASE + WINDOW, extra, 2)) + [extra, stop]
    prog.write(path, blocks, path_pcs,
               "stale taken end on a c.j in the extra window of a woken stream; correction to %x"
               % extra, wakes=[(BASE, BASE + WINDOW)])
    return extra


def pd_extra_fault(path, woken=False):
    """Stale taken end in a faulting extra window.

    The extra window's read faults. The halfword there starts no instruction
    of the block, so the block ends at the c.add and the fault comes from the
    next block, which starts at the extra window. With woken set the
    decoder is woken at the block's second window and reads the extra window
    in the same read.
    """
    prog = Program()
    extra = extra_site(prog, BASE)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, extra + 2, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (extra, extra + WINDOW, 0, extra + WINDOW)]
    first = BASE + WINDOW if woken else BASE
    path_pcs = list(range(first, extra, 2)) + [extra]
    prog.write(path, blocks, path_pcs,
               "stale taken end in a faulting extra window; correction to %x" % extra,
               wakes=[(BASE, BASE + WINDOW)] if woken else [],
               faults={extra: ref.FAULT_ACCESS})
    return extra


def pd_extra_wake_fault(path):
    """Stale taken end in a faulting extra window, read by a woken stream."""
    return pd_extra_fault(path, woken=True)


def pd_pair_inside(path):
    """False taken end inside the addi of an auipc and addi pair.

    The correction goes to the end of the addi, and the pair leaves fused
    whether the block comes as a bypass read or from the fetch buffer.
    """
    return end_inside_fourth(path, [ADDI_X1, ADDI_X1, AUIPC_X5_DOWN, ADDI_X5, ADDI_X1],
                             "the second instruction of a pair")


def pd_fused_gap(path):
    """False taken end after a lui, with the block after the correction served by the micro-op cache.

    D1 takes the addi after the lui along and ends the correction after it.
    The decoder's next read is the block after the cached one, so the two
    must leave in a beat of their own.
    """
    prog = Program()
    window = BASE + 0x6000
    pc = prog.straight(window, [ADDI_X1, ADDI_X1, LUI_X5, ADDI_X5])
    cached = pc
    pc = prog.straight(cached, [ADDI_X1] * 4)
    assert pc == window + 0x20
    stop = prog.straight(pc, [ADD_X2, ADDI_X1, ADD_X2])
    prog.put(stop, jal_x0(0), 4)
    bogus = window + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(window, cached - 4, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (cached, window + 0x20, 0, window + 0x20),
              (window + 0x20, stop + 4, 1, stop)]
    path_pcs = [p for p, _, _ in prog.instrs
                if p < bogus and not cached <= p < window + 0x20]
    prog.write(path, blocks, path_pcs, "false taken end after a lui, next block cached; "
               "correction to %x" % cached, cached=[cached])
    return cached


def pd_override_cover(path):
    """The end after the pair of pd_fused_cover is made taken by an override."""
    return pd_fused_cover(path, override=True)


def pd_override_fused(path):
    """An override makes the end right after a lui taken, with the addi behind it.

    The block is pushed not taken, so D1 holds the lui for its pair and
    learns of the taken end only from the squash.
    """
    prog = Program()
    window = BASE + 0x7800
    pc = prog.straight(window + 4, [ADD_X2, LUI_X5, ADDI_X5, ADDI_X1])
    prog.put(pc, jal_x0(0), 4)
    bogus = window + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(window + 4, window + 0xC, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (window + 0x10, pc + 4, 1, pc)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs,
               "override makes the end after a lui taken; correction to %x" % (window + 0x10),
               overrides=[window + 4])
    return window + 0x10


def override_site(path, code, end, target, kind, note):
    """A block from W+4 whose end an override changes, then the corrected path.

    code is laid out from W+4 and the block ends at W+end. A taken override
    (kind 1 to 4) sends the block to a bogus target, and kind 0 takes a block
    pushed taken back to not taken, with the next block starting at its end.
    The corrected path continues at W+target, or at W+end when target is
    None.
    """
    prog = Program()
    window = BASE + 0x7C00
    pc = prog.straight(window + 4, code)
    stop = prog.straight(pc, [ADDI_X1, ADDI_X1])
    prog.put(stop, jal_x0(0), 4)
    bogus = window + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    if kind:
        blocks = [(window + 4, window + end, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10)]
    elif target is None:
        blocks = [(window + 4, window + end, 1, window + end)]
    else:
        blocks = [(window + 4, window + end, 1, window + end),
                  (window + end, window + end + 4, 0, window + end + 4)]
    resume = window + (end if target is None else target)
    blocks.append((resume, stop + 4, 1, stop))
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs, note, overrides=[(window + 4, kind)])
    return resume


def pd_ov_short(path):
    """A taken override at a 32-bit branch on a c.add and the c.add after it.

    The override keeps the block whole, so both c.adds stay in it, and the
    second one, which ends on the taken end, takes the correction.
    """
    return override_site(path, [ADD_X2, C_ADD_A4, C_ADD_A4], 0xC, None, 2,
                         "taken override ending inside a c.add pair; correction after the second")


def pd_ov_32(path):
    """A taken override at a 32-bit branch that is an add."""
    return override_site(path, [ADD_X2, ADD_X2], 0xC, None, 2,
                         "taken override on a 32-bit add; correction after it")


def pd_ov_16(path):
    """A taken override at a 16-bit branch that is a c.add."""
    return override_site(path, [ADD_X2, C_ADD_A4], 0xA, None, 1,
                         "taken override on a c.add; correction after it")


def pd_ov_pair(path):
    """A taken override at a 32-bit branch that is the addi of a lui pair."""
    return override_site(path, [ADD_X2, LUI_X5, ADDI_X5], 0x10, None, 2,
                         "taken override on the addi of a pair; correction after the pair")


def pd_ov_pair_head(path):
    """A taken override at a 32-bit branch that starts in the upper half of a lui.

    The lui ends a halfword before the block's end, and its addi runs past
    the end. The correction names the addi, so the pair is not split.
    """
    return override_site(path, [ADD_X2, C_ADD_A4, LUI_X5, ADDI_X5], 0x10, 0x12, 2,
                         "taken override inside a lui with its addi past the cut; "
                         "correction after the pair")


def pd_ov_hang(path):
    """A stale taken end on the upper half of an xor, and a taken override of
    that end.

    The xor is the sixth instruction of the block. The override comes in the
    cycle D1 would correct at the xor (+ov_when=load). The correction goes
    after the xor, and the c.li behind it starts the next block.
    """
    return override_site(path, [C_NOP] * 5 + [XOR_X5, C_LI_A0], 0x12, None, 4,
                         "taken override on the upper half of a stale-end xor; "
                         "correction after the xor")


def pd_ov_hang_late(path):
    """The layout of pd_ov_hang pushed not taken, with a taken override that
    arrives once the xor is in D2 (+ov_when=late). D1 still holds the
    block's read, so it must drop the rest of it along with the late
    correction after the xor."""
    return override_site(path, [C_NOP] * 5 + [XOR_X5, C_LI_A0], 0x12, None, 2,
                         "late taken override on an xor that has left D1; one correction")


def pd_ov_twice(path):
    """A stale taken end after a c.li, with a taken override of that end in the
    cycle D1's correction is on the port (+ov_when=pd)."""
    return override_site(path, [ADDI_X1, ADDI_X1, C_LI_A0], 0xE, None, 3,
                         "correction after a c.li that meets a taken override; one correction")


def pd_ov_past_cut(path):
    """A stale 32-bit taken end over a c.add and a c.li, with a taken override
    of that end in the cycle D1 corrects after the c.li (+ov_when=pd). The
    override keeps the c.li, and the FTQ takes the correction after it, so
    the c.li is delivered once and corrected once."""
    return override_site(path, [ADDI_X1, C_ADD_A4, C_LI_A0], 0xC, None, 4,
                         "correction after a c.li under a 32-bit taken override in its cycle")


def pd_ov_lui_pair(path):
    """A lui on a stale taken end, with the ori after it, and a not-taken
    override in the cycle of D1's correction after the ori (+ov_when=pd)."""
    return override_site(path, [ADD_X2, C_ADD_A4, LUI_X5, ORI_X6], 0xE, 0x12, 0,
                         "pair correction after a lui that meets a not-taken override")


def pd_ov_slli_held(path):
    """A c.slli on a stale taken end, held to see the lui after it, and a
    taken override at a 32-bit branch in the cycle of D1's correction after
    the c.slli (+ov_when=pd). The override keeps the c.slli. The lui does not
    pair, so it starts the next block."""
    return override_site(path, [ADD_X2, C_ADD_A4, C_SLLI_A0, LUI_X5], 0xC, None, 4,
                         "held c.slli under a taken override in its correction's cycle")


def pd_ov_slli_pair(path):
    """A c.slli on a stale taken end, with its c.srli after it, and a not-taken
    override in the cycle of D1's correction after the c.srli (+ov_when=pd)."""
    return override_site(path, [ADD_X2, C_ADD_A4, C_SLLI_A0, C_SRLI_A0], 0xC, 0xE, 0,
                         "pair correction after a c.slli that meets a not-taken override")


def pd_ov_call(path):
    """An auipc and jalr call whose auipc ends on a stale taken end, with a
    taken override that keeps the auipc's upper half, in the cycle of
    D1's correction after the jalr (+ov_when=pd). The call lands right
    behind itself, so the sequential path is the committed one."""
    return override_site(path, [LUI_X5, AUIPC_RA, JALR_RA_8], 0xC, 0x10, 4,
                         "call correction after the jalr that meets a taken override")


def pd_nt_cross(path):
    """A not-taken override on a block whose last add runs past its end."""
    return override_site(path, [ADD_X2, C_ADD_A4, ADD_X2], 0xC, 0xE, 0,
                         "not-taken override with an add across the end; correction after it")


def pd_nt_pair(path):
    """A not-taken override on a block whose lui and addi pair runs past its end."""
    return override_site(path, [ADD_X2, C_ADD_A4, LUI_X5, ADDI_X5], 0x10, 0x12, 0,
                         "not-taken override with a pair across the end; correction after it")


def nt_branch(path):
    """A not-taken override on a block that ends with a real branch.

    The branch gets no taken mark, no correction is raised and the next
    block starts a stream at the block's end.
    """
    beq = ref.enc_b(0x63, 0, 1, 0, 0x40)
    override_site(path, [ADD_X2, beq], 0xC, None, 0,
                  "not-taken override on a real branch; no correction")


def nt_head_site(path, code, second, pairs, cover=False):
    """A not-taken override on a block that ends right after a possible pair head.

    code is laid out from W+4 and its last instruction, the head, ends on
    the block's end. The next block starts with second and is served by
    the micro-op cache, so its entry never reaches the decoder. When the two
    fuse (pairs), the head takes second along and the correction ends after
    it. When second is a possible pair head itself, the head leaves alone
    and no correction is raised. With cover set, the head is 32-bit and its
    upper half alone is a block, which is the one that the override makes
    not taken.
    """
    prog = Program()
    window = BASE + 0x7C00
    end = prog.straight(window + 4, code)
    resume = prog.straight(end, [second])
    stop = prog.straight(resume, [ADDI_X1, ADDI_X1])
    prog.put(stop, jal_x0(0), 4)
    if cover:
        blocks = [(window + 4, end - 2, 0, end - 2), (end - 2, end, 1, end)]
    else:
        blocks = [(window + 4, end, 1, end)]
    override = blocks[-1][0]
    blocks += [(end, resume, 0, resume), (resume, stop + 4, 1, stop)]
    path_pcs = [p for p, _, _ in prog.instrs if pairs or p != end]
    prog.write(path, blocks, path_pcs,
               "not-taken override right after a possible pair head, next block cached; %s"
               % ("correction to %x" % resume if pairs else "no correction"),
               overrides=[(override, 0)], cached=[end])
    return resume


def pd_nt_lui_pair(path):
    """A lui on a not-taken break end, with its addi in a cached block."""
    return nt_head_site(path, [ADD_X2, C_ADD_A4, LUI_X5], ADDI_X5, True)


def nt_lui_alone(path):
    """A lui on a not-taken break end, with a second lui in a cached block."""
    nt_head_site(path, [ADD_X2, C_ADD_A4, LUI_X5], LUI_X5, False)


def pd_nt_slli_pair(path):
    """A c.slli on a not-taken break end, with its c.srli in a cached block."""
    return nt_head_site(path, [ADD_X2, C_ADD_A4, C_ADD_A4, C_SLLI_A0], C_SRLI_A0, True)


def nt_slli_alone(path):
    """A c.slli on a not-taken break end, with a second c.slli in a cached block."""
    nt_head_site(path, [ADD_X2, C_ADD_A4, C_ADD_A4, C_SLLI_A0], C_SLLI_A0, False)


def pd_nt_cover_pair(path):
    """A lui that covers a tail-only block ending at a not-taken break, addi cached."""
    return nt_head_site(path, [ADD_X2, C_ADD_A4, LUI_X5], ADDI_X5, True, cover=True)


def nt_cover_alone(path):
    """A lui that covers a tail-only block ending at a not-taken break, a lui cached."""
    nt_head_site(path, [ADD_X2, C_ADD_A4, LUI_X5], LUI_X5, False, cover=True)


def stale_next_site(path, code, second, third, layout="plain", lead=0):
    """A possible pair head that ends its block at no break, with its successor
    on the stale taken end of a later block.

    code is laid out from W and its last instruction, the head, ends N. The
    successor second lies in N+1, which the predictor still holds taken to a
    bogus target right after it. third follows second. With layout "cover"
    the head is 32-bit and its upper half alone is a block, and with "cross"
    second is 32-bit and its first halfword alone is a block. In each layout
    only the last of those blocks ends taken. The correction goes to the end
    of second, after the pair when the head and second fuse. lead windows
    of addi in front of W, one block each, keep D1 busy while the later
    blocks arrive.
    """
    prog = Program()
    window = BASE + 0x7400
    prog.straight(window - WINDOW * lead, [ADDI_X1] * (WINDOW // 4) * lead)
    end = prog.straight(window, code)
    resume = prog.straight(end, [second])
    stop = prog.straight(resume, [third, ADDI_X1, ADDI_X1])
    prog.put(stop, jal_x0(0), 4)
    bogus = window + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(window - WINDOW * (lead - k), window - WINDOW * (lead - k - 1), 0,
               window - WINDOW * (lead - k - 1)) for k in range(lead)]
    if layout == "cover":
        blocks += [(window, end - 2, 0, end - 2), (end - 2, end, 0, end)]
    else:
        blocks += [(window, end, 0, end)]
    if layout == "cross":
        blocks += [(end, end + 2, 0, end + 2), (end + 2, resume, 1, bogus)]
    else:
        blocks += [(end, resume, 1, bogus)]
    blocks += [(bogus, bogus + 0x10, 0, bogus + 0x10), (resume, stop + 4, 1, stop)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs,
               "possible pair head at a block end, successor on the next block's stale taken "
               "end; correction to %x" % resume)
    return resume


def pd_next_alone(path):
    """A lui at N's end and a second lui on N+1's stale taken end."""
    return stale_next_site(path, [ADD_X2, C_ADD_A4, C_ADD_A4, LUI_X5], LUI_X6, LUI_X7)


def pd_next_pair(path):
    """A lui at N's end and its addi on N+1's stale taken end."""
    return stale_next_site(path, [ADD_X2, C_ADD_A4, C_ADD_A4, LUI_X5], ADDI_X5, LUI_X7)


def pd_next_cover_pair(path):
    """A lui that covers a tail-only block, its addi on the stale taken end after it."""
    return stale_next_site(path, [ADD_X2, C_ADD_A4, LUI_X5], ADDI_X5, LUI_X7, layout="cover")


def pd_next_cross_pair(path):
    """A lui at N's end and its addi across a tail-only block into a stale taken end."""
    return stale_next_site(path, [ADD_X2, C_ADD_A4, C_ADD_A4, LUI_X5], ADDI_X5, LUI_X7,
                           layout="cross", lead=2)


def pd_next_slli_pair(path):
    """A c.slli at N's end and its c.srli on N+1's stale taken end."""
    return stale_next_site(path, [ADD_X2, C_ADD_A4, C_SLLI_A0], C_SRLI_A0, LUI_X7)


def pd_tail_cover(path, pair=False):
    """A stale taken end on a block that holds only the upper half of an add.

    N = [S, S+0x40) reads two windows, and its add at rel 31 covers the
    tail-only block [S+0x40, S+0x42), which the predictor still holds
    taken. With pair set, a lui in front of the add heads a pair.
    """
    prog = Program()
    head = [ADD_X2] * 14 + ([C_ADD_A4, LUI_X5, ADDI_X5] if pair else [ADD_X2, C_ADD_A4, ADD_X2])
    pc = prog.straight(BASE, head)
    assert pc == BASE + 0x42
    stop = prog.straight(pc, [ADDI_X1] * 4)
    prog.put(stop, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0x40, 0, BASE + 0x40), (BASE + 0x40, BASE + 0x42, 1, bogus),
              (bogus, bogus + 0x10, 0, bogus + 0x10), (BASE + 0x42, stop + 4, 1, stop)]
    path_pcs = [p for p, _, _ in prog.instrs if p < bogus]
    prog.write(path, blocks, path_pcs, "stale taken end on a tail-only block covered by the add "
               "at rel 31; correction to %x" % (BASE + 0x42))
    return BASE + 0x42


def pd_tail_cover_pair(path):
    """As pd_tail_cover, with the covering addi the second of a lui pair."""
    return pd_tail_cover(path, pair=True)


def fused_cover_split(path, iterations=40):
    """A lui and addi pair split by a block end, with two blocks inside the addi.

    N ends right after the lui and the next block starts at the addi, so the
    lui must wait for that block's entry whichever read brings N.
    """
    prog = Program()
    window = BASE + 0x7400
    head = window + 4
    pc = prog.straight(head, [ADD_X2, LUI_X5, ADDI_X5, ADDI_X1])
    prog.put(pc, jal_x0(head - pc), 4)
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((head, window + 0xC, 0, window + 0xC))
        blocks.append((window + 0xC, window + 0xE, 0, window + 0xE))
        blocks.append((window + 0xE, window + 0x10, 0, window + 0x10))
        blocks.append((window + 0x10, pc + 4, 1, head))
        path_pcs.extend(p for p, _, _ in prog.instrs)
    prog.write(path, blocks, path_pcs, "pair split by a block end after the lui, %d iterations"
               % iterations)


def fused_cover_call(path, iterations=40):
    """An auipc and jalr call whose jalr covers two blocks, the second ending taken.

    The second block ends on the jalr's last halfword and is predicted taken
    to the call's target, so that end is real: no correction is raised and
    the next micro-op is the target's.
    """
    prog = Program()
    window = BASE + 0x7C00
    head = window + 4
    call = prog.straight(head, [ADD_X2])
    prog.straight(call, [AUIPC_X6, JALR_X6_24])
    target = call + 24
    jump = prog.straight(target, [ADDI_X1])
    prog.put(jump, jal_x0(head - jump), 4)
    order = [head, call, call + 4, target, jump]
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((head, call + 4, 0, call + 4))
        blocks.append((call + 4, call + 6, 0, call + 6))
        blocks.append((call + 6, call + 8, 1, target))
        blocks.append((target, jump + 4, 1, head))
        path_pcs.extend(order)
    prog.write(path, blocks, path_pcs, "call whose jalr covers two blocks and ends the second "
               "taken, %d iterations" % iterations)


def pd_verdict_plain(path):
    """Micro-BTB and BTB both end the block taken on an add, at different adds.

    The bypass read is pushed with the micro-BTB's end after the add at
    S+12. The verdict moves it to the BTB's end after the add at S+4, so the
    one correction goes to S+8, and none is ever raised at S+16.
    """
    prog = Program()
    stop = prog.straight(BASE, [ADDI_X1, ADD_X2, ADDI_X1, ADD_X2, ADDI_X1, ADDI_X1])
    prog.put(stop, jal_x0(0), 4)
    bogus = BASE + 0x800
    prog.straight(bogus, [ADDI_X1] * 4)
    blocks = [(BASE, BASE + 0x8, 1, bogus), (bogus, bogus + 0x10, 0, bogus + 0x10),
              (BASE + 0x8, stop + 4, 1, stop)]
    path_pcs = [pc for pc, _, _ in prog.instrs if pc < bogus]
    prog.write(path, blocks, path_pcs,
               "micro-BTB end after the add at S+12, BTB end after the add at S+4; "
               "correction to %x" % (BASE + 0x8), guesses=[(BASE, BASE + 0x10, 1)])
    return BASE + 0x8


def verdict_branch(path):
    """Micro-BTB ends the block taken on an add; the BTB ends it at a not-taken beq.

    The verdict moves the end to S+8, behind the beq, with no break, so the
    stream goes on sequentially and no correction is raised.
    """
    prog = Program()
    beq = ref.enc_b(0x63, 0, 1, 0, 0x40)
    stop = prog.straight(BASE, [ADDI_X1, beq, ADDI_X1, ADD_X2, ADDI_X1])
    prog.put(stop, jal_x0(0), 4)
    blocks = [(BASE, BASE + 0x8, 0, BASE + 0x8), (BASE + 0x8, stop + 4, 1, stop)]
    path_pcs = [pc for pc, _, _ in prog.instrs]
    prog.write(path, blocks, path_pcs,
               "micro-BTB end after the add at S+12, BTB end after a not-taken beq at S+4",
               guesses=[(BASE, BASE + 0x10, 1)])


def loop(path, iterations=60):
    """Resident loop of 32-bit ALU instructions with a taken jal every 128 bytes."""
    prog = Program()
    body = BASE + 0x1000
    pc = prog.straight(body, [ADDI_X1] * 31)
    prog.put(pc, jal_x0(body - pc), 4)
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((body, body + 0x40, 0, body + 0x40))
        blocks.append((body + 0x40, body + 0x80, 1, body))
        path_pcs.extend(p for p, _, _ in prog.instrs)
    prog.write(path, blocks, path_pcs, "taken branch every 128 bytes, %d iterations" % iterations)


def loop_a4(path, iterations=60):
    """The same loop with its head at 0x44: a one-instruction block ends each pass."""
    prog = Program()
    body = BASE + 0x1044
    pc = prog.straight(body, [ADDI_X1] * 31)
    prog.put(pc, jal_x0(body - pc), 4)
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((body, body + 0x3C, 0, body + 0x3C))
        blocks.append((body + 0x3C, body + 0x7C, 0, body + 0x7C))
        blocks.append((body + 0x7C, body + 0x80, 1, body))
        path_pcs.extend(p for p, _, _ in prog.instrs)
    prog.write(path, blocks, path_pcs, "taken branch every 128 bytes from 0x44, %d iterations"
               % iterations)


def short_taken(path, iterations=40):
    """A block that ends inside a window, then a one-jump block back to the head.

    The bytes behind the jump differ from the loop head, so a group that runs
    from the first block through the jump into the next pass must take the
    head's bytes from the new pass, not the first block's own window.
    """
    prog = Program()
    body = BASE + 0x2000
    pc = prog.straight(body, [ADDI_X1] * 2)
    prog.put(pc, jal_x0(body - pc), 4)
    prog.straight(pc + 4, [ADD_X2] * 8)
    head = [p for p, _, _ in prog.instrs if p <= pc]
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((body, pc, 0, pc))
        blocks.append((pc, pc + 4, 1, body))
        path_pcs.extend(head)
    prog.write(path, blocks, path_pcs, "size-limited block, then a one-jump block, %d iterations"
               % iterations)


def squash_taken(path, iterations=200):
    """A loop whose long block ends taken, for front-end squashes inside it.

    A squash inside the block cuts the head entry short of its taken end,
    while the restarted stream behind it opens a new entry that D1 may see
    in the same cycle. No group may reach past the cut into that entry.
    """
    prog = Program()
    body = BASE + 0x3000
    pc = prog.straight(body, [ADDI_X1, ADD_X2, C_NOP, ADDI_X1, ADD_X2, C_NOP, ADDI_X1])
    prog.put(pc, jal_x0(body - pc), 4)
    # The head instruction is a block of its own so that passes map apart
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((body, body + 4, 0, body + 4))
        blocks.append((body + 4, pc + 4, 1, body))
        path_pcs.extend(p for p, _, _ in prog.instrs)
    prog.write(path, blocks, path_pcs, "a taken block of seven instructions, %d iterations"
               % iterations)


def fused_short_jumps(path, iterations=40):
    """A loop whose taken ends are auipc with c.jalr and auipc with c.jr.

    The pair at 0x6008 calls 4 KiB up, and the pair there returns 4 KiB down
    to 0x6010, past the c.nop behind the first pair, so both pairs end their
    blocks on a 16-bit second instruction.
    """
    prog = Program()
    head = BASE + 0x5000
    call = prog.straight(head, [ADDI_X1, ADD_X2])
    prog.straight(call, [AUIPC_X1_UP, C_JALR_X1, C_NOP])
    back = call + 8
    far = call + 0x1000
    pc = prog.straight(far, [ADDI_X1, ADD_X2, AUIPC_X5_DOWN, C_JR_X5])
    assert pc - 6 - 0x1000 == back
    jump = prog.straight(back, [ADDI_X1])
    prog.put(jump, jal_x0(head - jump), 4)
    order = [head, head + 4, call, call + 4, far, far + 4, far + 8, far + 12, back, jump]
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((head, call + 6, 1, far))
        blocks.append((far, pc, 1, back))
        blocks.append((back, jump + 4, 1, head))
        path_pcs.extend(order)
    prog.write(path, blocks, path_pcs, "fused jumps with c.jalr and c.jr at taken ends, %d iterations"
               % iterations)


def stale_last(path, iterations=60, cached_blocks=30):
    """A decoded block, then more cached blocks than the queue holds, then a
    stream start whose first instruction runs over a page end.

    D1 enters the stream start and waits for the read of the next page while
    its last instruction lies 31 pointers back, so a front-end squash in the
    new stream must not be judged by that wrapped pointer.
    """
    prog = Program()
    page = BASE + 0x8000
    start = page - 2 - 4 * cached_blocks - 8
    pc = prog.straight(start, [ADDI_X1, ADD_X2])
    chain = pc
    pc = prog.straight(chain, [ADDI_X1] * cached_blocks)
    assert pc == page - 2
    stream = pc
    pc = prog.straight(stream, [ADD_X2, ADDI_X1, ADD_X2])
    prog.put(pc, jal_x0(start - pc), 4)
    cached = [chain + 4 * index for index in range(cached_blocks)]
    blocks = []
    path_pcs = []
    for _ in range(iterations):
        blocks.append((start, chain, 0, chain))
        blocks.extend((block, block + 4, 0, block + 4) for block in cached)
        blocks.append((stream, pc + 4, 1, start))
        path_pcs.extend(p for p, _, _ in prog.instrs if not chain <= p < stream)
    prog.write(path, blocks, path_pcs, "%d cached blocks between a decoded block and a stream "
               "start across a page end, %d iterations" % (cached_blocks, iterations),
               cached=cached)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the vector files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    targets = {}
    for name, case in (("pd_plain", pd_plain), ("pd_inside", pd_inside),
                       ("pd_window", pd_window), ("pd_fused", pd_fused),
                       ("pd_fused_start", pd_fused_start),
                       ("pd_fused_cover", pd_fused_cover),
                       ("pd_override_fused", pd_override_fused),
                       ("pd_override_cover", pd_override_cover),
                       ("pd_verdict_plain", pd_verdict_plain),
                       ("pd_pair_inside", pd_pair_inside),
                       ("pd_fused_gap", pd_fused_gap),
                       ("pd_extra_wake", pd_extra_wake),
                       ("pd_extra_fault", pd_extra_fault),
                       ("pd_extra_wake_fault", pd_extra_wake_fault),
                       ("pd_ov_short", pd_ov_short), ("pd_ov_32", pd_ov_32),
                       ("pd_ov_16", pd_ov_16), ("pd_ov_pair", pd_ov_pair),
                       ("pd_ov_pair_head", pd_ov_pair_head), ("pd_nt_cross", pd_nt_cross),
                       ("pd_nt_pair", pd_nt_pair), ("pd_tail_cover", pd_tail_cover),
                       ("pd_tail_cover_pair", pd_tail_cover_pair),
                       ("pd_nt_lui_pair", pd_nt_lui_pair), ("pd_nt_slli_pair", pd_nt_slli_pair),
                       ("pd_nt_cover_pair", pd_nt_cover_pair),
                       ("pd_next_alone", pd_next_alone), ("pd_next_pair", pd_next_pair),
                       ("pd_next_cover_pair", pd_next_cover_pair),
                       ("pd_next_cross_pair", pd_next_cross_pair),
                       ("pd_next_slli_pair", pd_next_slli_pair), ("pd_ov_hang", pd_ov_hang),
                       ("pd_ov_hang_late", pd_ov_hang_late), ("pd_ov_twice", pd_ov_twice),
                       ("pd_ov_past_cut", pd_ov_past_cut), ("pd_ov_lui_pair", pd_ov_lui_pair),
                       ("pd_ov_slli_held", pd_ov_slli_held),
                       ("pd_ov_slli_pair", pd_ov_slli_pair), ("pd_ov_call", pd_ov_call)):
        targets[name] = case(os.path.join(args.out, name + ".txt"))
    loop(os.path.join(args.out, "loop.txt"))
    loop_a4(os.path.join(args.out, "loop_a4.txt"))
    short_taken(os.path.join(args.out, "short_taken.txt"))
    squash_taken(os.path.join(args.out, "squash_taken.txt"))
    fused_short_jumps(os.path.join(args.out, "fused_short_jumps.txt"))
    fused_cover_split(os.path.join(args.out, "fused_cover_split.txt"))
    fused_cover_call(os.path.join(args.out, "fused_cover_call.txt"))
    verdict_branch(os.path.join(args.out, "verdict_branch.txt"))
    stale_last(os.path.join(args.out, "stale_last.txt"))
    nt_branch(os.path.join(args.out, "nt_branch.txt"))
    nt_lui_alone(os.path.join(args.out, "nt_lui_alone.txt"))
    nt_slli_alone(os.path.join(args.out, "nt_slli_alone.txt"))
    nt_cover_alone(os.path.join(args.out, "nt_cover_alone.txt"))
    with replace_file(os.path.join(args.out, "targets.txt")) as handle:
        for name, target in targets.items():
            handle.write("%s %x\n" % (name, target))
    return 0


if __name__ == "__main__":
    sys.exit(main())
