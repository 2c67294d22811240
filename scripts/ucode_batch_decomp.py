#!/usr/bin/env python3
# =============================================================================
# ucode_batch_decomp.py : decompression of the batch bases, four at a time
# =============================================================================
"""Decompression of every base of a BATCH job, four square-root chains in step.

The bases run in groups of four on loop counter 1, and base j of a group is
lane j. Lane j keeps its values in bank entries 4j to 4j+3 and spills them
to the entry rows of its own record until entry 1 is written. The Jubjub odd
powers are the exception, placed across the four records of the group.
"""
import sys

import ucode_sim as sim

LANES = 4
BATCH_SHIFT = 2
SQUARE_COUNTER = 0
FONE = 7
FSYNC = 6

# =============================================================================
# Record rows
# =============================================================================
ROW_ENC = 0
ROW_Y = 2
ROW_ENTRY = 2

# Ed25519
ROW_UV7 = 5
ROW_UV3 = 6
ROW_U_ED = 7
ROW_V_ED = 8

# Jubjub
ROW_ODD = 5
ROW_TV2 = 13
ROW_U_JJ = 14
ROW_V_JJ = 15
ROW_POW = 16
ROW_X0 = 24
ROW_XACC = 25


# =============================================================================
# Sources
# =============================================================================
def K(name):
    return sim.SRC_K + sim.KC[name]


def EB(coord):
    return sim.SRC_EB + coord


ZERO = K("K_ZERO")
ONE = K("K_ONE")
MONE = K("K_MONE")


def blank():
    return {
        "ctl": {"op": sim.CTL["C_NEXT"], "cnt": 0, "nbase": 0, "rep": 0, "target": 0},
        "mul": {"en": 0, "order": 0, "dst": 0, "a": ZERO, "b": ZERO},
        "alu": {"op": sim.ALU["A_NOP"], "order": 0, "dst": 0, "a": ZERO, "b": ZERO, "flag": 0, "imm": 0},
    }


# =============================================================================
# Lanes
# =============================================================================
class Lanes:
    """Emits each step once per lane; register names map to the lane's entries.

    A name is a string, every other operand a source code used as it is.
    Steps of the lanes alternate in program order, so the memory operations,
    which issue in program order, never make one lane wait for another.
    """

    def __init__(self, a, regs, lanes=range(LANES)):
        self.a = a
        self.regs = regs
        self.lanes = list(lanes)

    def reg(self, lane, name):
        return self.regs[lane][name] if isinstance(name, str) else name

    def _each(self, fn, *names):
        for lane in self.lanes:
            fn(*[self.reg(lane, n) for n in names])

    def mul(self, dst, x, y):
        self._each(self.a.mul, dst, x, y)

    def add(self, dst, x, y):
        self._each(self.a.add, dst, x, y)

    def sub(self, dst, x, y):
        self._each(self.a.sub, dst, x, y)

    def mov(self, dst, x):
        self._each(self.a.mov, dst, x)

    def clr255(self, dst, x):
        for lane in self.lanes:
            self.a.alu("A_CLR255", self.reg(lane, dst), self.reg(lane, x))

    def csel(self, dst, x, y, flag="F"):
        for lane in self.lanes:
            self.a.csel(self.reg(lane, dst), self.reg(lane, x), self.reg(lane, y), self.reg(lane, flag))

    def cneg(self, dst, x, flag="F"):
        for lane in self.lanes:
            self.a.cneg(self.reg(lane, dst), self.reg(lane, x), self.reg(lane, flag))

    def eq(self, x, y, flag="F"):
        for lane in self.lanes:
            self.a.eq(self.reg(lane, flag), self.reg(lane, x), self.reg(lane, y))

    def ltm(self, x, flag="F"):
        for lane in self.lanes:
            self.a.ltm(self.reg(lane, flag), self.reg(lane, x))

    def bit(self, x, index, flag="F"):
        for lane in self.lanes:
            self.a.bit(self.reg(lane, flag), self.reg(lane, x), index)

    def invert(self, flag="F"):
        for lane in self.lanes:
            f = self.reg(lane, flag)
            self.a.flop(f, "FN_ANDN", FONE, f)

    def verd(self, flag="F"):
        for lane in self.lanes:
            self.a.verd(self.reg(lane, flag), "VERD_BASE", lane)

    def spill(self, src, row):
        for lane in self.lanes:
            self.a.mwr_bat(lane, row, self.reg(lane, src))

    def load(self, row, rows, use):
        """Rows of every lane into the idle half, each used by use(lane) at once."""
        for lane in self.lanes:
            self.a.mrd_bat(lane, row, rows)
            self.a.swap()
            use(lane, lambda name, lane=lane: self.reg(lane, name))

    def sync(self, name):
        """Issue what follows only once the last lane's name is written.

        Lanes issuing in consecutive cycles keep a squaring round at 18
        cycles. Lanes spread further apart fall into rounds of 20, because
        each waits for a slot held by the lane before it.
        """
        self.a.flush()
        self.a.bit(FSYNC, self.reg(self.lanes[-1], name), 0)
        self.a.flush()

    def sqr(self, dst, src, count):
        if dst != src:
            self.mul(dst, src, src)
            count -= 1
        if count < 2:
            for _ in range(count):
                self.mul(dst, dst, dst)
            return
        square_loop(self.a, [self.reg(lane, dst) for lane in self.lanes], count)


def square_loop(a, regs, count):
    """count squarings in place of every entry of regs, one word each in a loop."""
    a.loop(SQUARE_COUNTER, count)
    body = []
    for reg in regs:
        word = blank()
        word["mul"].update(en=1, dst=reg, a=reg, b=reg)
        body.append(word)
    a.words.extend(body)
    for _ in range(count):
        for word in body:
            a.timing.commit(word, a.timing.earliest(word))
    a.endl(SQUARE_COUNTER)


def jump(a, name):
    index = a._control("C_JUMP")
    a.fixups.append((index, name))
    a.barrier = len(a.words)


def lane_regs(lane):
    base = 4 * lane
    return {"A": base, "B": base + 1, "C": base + 2, "D": base + 3, "F": lane}


# =============================================================================
# Common steps
# =============================================================================
def decode_y(s, early=False):
    """y spilled (the generator's y when not below p), u in C, v in B.

    With early set, A ends as u' = u plus one when y is not below p or when
    u = 0 (so x = 0) with the sign set, else u. The root and the final check
    x^2 v = u' then use u', which fails the check in both cases: u = 0 gives
    x = 0, and the generator's y gives one fixed value.
    """
    a = s.a

    def load(lane, r):
        a.alu("A_CLR255", r("A"), EB(0))
        if early:
            a.bit(r("F"), EB(0), 255)
            a.csel(r("D"), ONE, ZERO, r("F"))

    s.load(ROW_ENC, 1, load)
    s.ltm("A")
    s.mul("A", "A", K("K_R2"))
    s.csel("A", "A", K("K_GY"))
    s.spill("A", ROW_Y)
    s.mul("B", "A", "A")
    s.sub("C", "B", MONE)
    s.mul("B", "B", K("K_D"))
    s.add("B", "B", MONE)

    # early rejects
    if early:
        s.csel("A", ZERO, ONE)
        s.eq("C", ZERO)
        s.csel("A", "D", "A")
        s.add("A", "C", "A")


def finish(s, early=False):
    """Verdict and entry 1 from the root x in B and the reject value in C.

    C is zero when the root exists and is made nonzero by every other
    reject, so one flag per lane is enough. With early set, the range and
    x = 0 rejects are already part of C.
    """
    a = s.a
    s.mul("D", "B", ONE)

    # y not below p
    if not early:
        s.load(ROW_ENC, 1, lambda lane, r: a.alu("A_CLR255", r("A"), EB(0)))
        s.ltm("A")
        s.csel("C", "C", ONE)

    # parity, then sign
    s.bit("D", 0)
    s.cneg("B", "B")
    s.load(ROW_ENC, 1, lambda lane, r: a.mov(r("A"), EB(0)))
    s.bit("A", 255)
    s.cneg("B", "B")

    # x = 0 with the sign set
    if not early:
        s.csel("A", "B", ONE)
        s.eq("A", ZERO)
        s.csel("C", ONE, "C")

    s.eq("C", ZERO)
    s.invert()
    s.verd()
    s.csel("B", K("K_GX"), "B")
    s.load(ROW_Y, 1, lambda lane, r: a.csel(r("D"), K("K_GY"), EB(0), r("F")))

    # affine Niels
    s.add("A", "D", "B")
    s.spill("A", ROW_ENTRY)
    s.sub("C", "D", "B")
    s.spill("C", ROW_ENTRY + 1)
    s.mul("D", "B", "D")
    s.mul("D", "D", K("K_D2"))
    s.spill("D", ROW_ENTRY + 2)


# =============================================================================
# Ed25519
# =============================================================================
def group_ed(s):
    a = s.a
    decode_y(s)
    s.spill("C", ROW_U_ED)
    s.spill("B", ROW_V_ED)

    # u v^3 and u v^7
    s.mul("D", "B", "B")
    s.mul("A", "D", "D")
    s.mul("D", "D", "B")
    s.mul("D", "C", "D")
    s.mul("A", "D", "A")
    s.spill("D", ROW_UV3)
    s.spill("A", ROW_UV7)

    # (u v^7)^(2^250 - 1)
    s.sync("A")
    s.mul("B", "A", "A")
    s.sqr("C", "B", 2)
    s.mul("C", "A", "C")
    s.mul("B", "B", "C")
    s.mul("D", "B", "B")
    s.mul("C", "C", "D")
    s.sqr("D", "C", 5)
    s.mul("C", "D", "C")
    s.sqr("D", "C", 10)
    s.mul("D", "D", "C")
    s.sqr("A", "D", 20)
    s.mul("D", "A", "D")
    s.sqr("D", "D", 10)
    s.mul("C", "D", "C")
    s.sqr("D", "C", 50)
    s.mul("D", "D", "C")
    s.sqr("A", "D", 100)
    s.mul("D", "A", "D")
    s.sqr("D", "D", 50)
    s.mul("D", "D", "C")

    def reload(lane, r):
        a.mov(r("B"), EB(0))
        a.mov(r("C"), EB(1))
        a.mov(r("A"), EB(3))

    s.load(ROW_UV7, 4, reload)
    s.sqr("D", "D", 2)

    # x = u v^3 (u v^7)^((p-5)/8), times sqrt(-1) when v x^2 = -u
    s.mul("D", "D", "B")
    s.mul("B", "C", "D")
    s.load(ROW_U_ED, 1, lambda lane, r: a.mov(r("C"), EB(0)))
    s.mul("D", "B", "B")
    s.mul("D", "A", "D")
    s.mul("A", "B", K("K_SQRTM1"))
    s.add("C", "C", "D")
    s.eq("C", ZERO)
    s.csel("B", "A", "B")
    s.sub("A", "C", "D")
    s.sub("A", "A", "D")
    s.csel("C", "C", "A")
    finish(s)


# =============================================================================
# Jubjub
# =============================================================================
def group_jj(s, plan):
    a = s.a
    decode_y(s, early=True)
    s.spill("A", ROW_U_JJ)
    s.spill("B", ROW_V_JJ)

    # tv2 = v^(2^32 - 1)
    s.sync("B")
    s.mul("A", "B", "B")
    s.mul("A", "A", "B")
    for k in (2, 4, 8, 16):
        s.sqr("D", "A", k)
        s.mul("A", "D", "A")

    # odd powers of w = u v^(2^33 - 1)
    s.mul("D", "A", "A")
    s.mul("D", "D", "B")
    s.mul("D", "C", "D")
    s.spill("A", ROW_TV2)
    spill_odd(s, "D", 1)
    s.mul("C", "D", "D")
    for value in range(3, 16, 2):
        s.mul("D", "D", "C")
        spill_odd(s, "D", value)

    # w^((t-1)/2) in A by windows of four bits
    a.mrd_bat(*odd_rows(plan[0][1]), rows=LANES)
    a.swap()
    for lane in s.lanes:
        a.mov(s.reg(lane, "A"), EB(lane))
    s.sync("A")
    for squares, value in plan[1:]:
        a.mrd_bat(*odd_rows(value), rows=LANES)
        a.swap()
        a.call(square_name(squares))

    # x0 = tv5 u and b = x0 tv5 v
    def reload(lane, r):
        a.mov(r("D"), EB(0))
        a.mov(r("B"), EB(1))
        a.mov(r("C"), EB(2))

    s.load(ROW_TV2, 3, reload)
    s.mul("A", "A", "D")
    s.mul("B", "A", "B")
    s.mul("C", "A", "C")
    s.mul("D", "B", "C")
    s.spill("B", ROW_X0)

    # B_i = b^(16^i)
    s.spill("D", ROW_POW)
    for i in range(1, 8):
        s.sqr("D", "D", 4)
        s.spill("D", ROW_POW + i)

    # digits, two lanes at a time
    for pair in ((0, 1), (2, 3)):
        digits_pair(a, pair)

    # x = x0 c^(-k/2), a root exactly when v x^2 = u
    s.load(ROW_X0, 2, lambda lane, r: a.mul(r("B"), EB(0), EB(1)))
    s.mul("D", "B", "B")

    def check(lane, r):
        a.mul(r("D"), r("D"), EB(1))
        a.mov(r("C"), EB(0))

    s.load(ROW_U_JJ, 2, check)
    s.sub("C", "C", "D")
    finish(s, early=True)


def digits_pair(a, pair):
    """Tonelli-Shanks digits of two lanes; their x factors go to row ROW_XACC.

    Each lane takes half the bank and four digit registers. The partial
    product of digit j starts from B_(7-j) read from the spill rows, and a
    partial register serves as look-up temporary once its digit is known.
    """
    regs = {lane: list(range(8 * k, 8 * k + 8)) for k, lane in enumerate(pair)}
    digit = {lane: [4 * k + i for i in range(4)] for k, lane in enumerate(pair)}
    flag = {lane: lane for lane in pair}

    def first(lane):
        r, d = regs[lane], digit[lane][0]
        a.mrd_bat(lane, ROW_POW + 4, 4)
        a.swap()
        a.root16(flag[lane], d, EB(3))
        for j in (1, 2, 3):
            a.lut(r[j], 7 - j, d)
            a.mul(r[j], r[j], EB(3 - j))
        a.mrd_bat(lane, ROW_POW, 4)
        a.swap()
        for j in (4, 5, 6, 7):
            a.lut(r[j], 7 - j, d)
            a.mul(r[j], r[j], EB(7 - j))
        a.lut(r[0], 8, d)

    for lane in pair:
        first(lane)
    spin = {lane: 0 for lane in pair}
    for i in range(1, 8):
        for lane in pair:
            r = regs[lane]
            d = digit[lane][i % 4]
            a.root16(flag[lane], d, r[i])
            free = r[1:i + 1]
            for j in list(range(i + 1, 8)) + [0]:
                temp = free[spin[lane] % len(free)]
                spin[lane] += 1
                a.lut(temp, i + 7 - j if j else 8 + i, d)
                a.mul(r[j], r[j], temp)
    for lane in pair:
        a.mwr_bat(lane, ROW_XACC, regs[lane][0])


# =============================================================================
# Window subroutines
# =============================================================================
# The odd power v of lane j is kept in row ROW_ODD + 4 (k mod 2) + j of the
# record of base k / 2, k = v / 2, so one read brings the power of every lane.
# A window is that read and one call of the squarings and products, which
# read the entry buffer. The lanes idle about 14 cycles after the product of
# a window, which hides the read and the words that carry the loop, call and
# return. Four reads of one row each would space the lanes four cycles apart
# and stretch every squaring round to 20 cycles.
def window_plan(curve, windows):
    odd = (curve.p - 1) >> 32
    runs, tail = windows((odd - 1) // 2, 4)
    assert tail == 0
    return runs


def square_name(count):
    return "bdec_jj_square%d" % count


def odd_rows(value):
    k = value // 2
    return k // 2, ROW_ODD + 4 * (k % 2)


def spill_odd(s, src, value):
    record, row = odd_rows(value)
    for lane in s.lanes:
        s.a.mwr_bat(record, row + lane, s.reg(lane, src))


def window_subroutines(s, plan):
    a = s.a
    for count in sorted({squares for squares, _ in plan[1:]}):
        a.label(square_name(count))
        square_loop(a, [s.reg(lane, "A") for lane in s.lanes], count)
        for lane in s.lanes:
            a.mul(s.reg(lane, "A"), s.reg(lane, "A"), EB(lane))
        a.ret()


# =============================================================================
# Entry
# =============================================================================
def batch_decompress(a, curve):
    """Decompress every base of the batch into entry 1 (affine Niels)."""
    # The helpers of the assembler's own module, which may run as __main__
    asm = sys.modules[type(a).__module__]
    s = Lanes(a, [lane_regs(lane) for lane in range(LANES)])
    if curve.index:
        plan = window_plan(curve, asm.windows)
        if square_name(plan[1][0]) not in a.labels:
            start = "bdec_jj_%d" % len(a.words)
            jump(a, start)
            window_subroutines(s, plan)
            a.label(start)
    a.loop(1, batch_shift=BATCH_SHIFT)
    if curve.index == 0:
        group_ed(s)
    else:
        group_jj(s, plan)
    a.endl(1)
