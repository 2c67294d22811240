#!/usr/bin/env python3
# =============================================================================
# ucode_pallas_batch.py : BATCH routine of the Pallas curve
# =============================================================================
"""BATCH on Pallas: decompression, affine tables, main loop and verdict.

Entries 1P to 8P are affine (x, y, x) in the entry rows of each record. A zero
Booth digit reads entry 1 with the empty mark in bit 1 of coordinate 3, and
the mixed addition then takes the entry as (0 : y : 0), which gives the
accumulator back up to a factor.
"""
import sys

import ucode_sim as sim
from ucode_batch_decomp import (LANES, BATCH_SHIFT, ROW_ENC, ROW_ENTRY, ROW_POW, ROW_X0,
                                Lanes, digits_pair, jump, lane_regs, odd_rows, spill_odd,
                                square_loop)

FONE = 7

# Record rows of the decompression beside those of the Jubjub lanes
ROW_X = ROW_ENTRY
ROW_U = 14

# Bank entries of the accumulators and their temporaries
ACC_A = (0, 1, 2)
ACC_B = (8, 9, 10)
TEMPS_A = (3, 4, 5, 6, 7)
TEMPS_B = (11, 12, 13, 14, 15)

# Lag of the writes and of the on-curve check after the read of an entry in
# the backward pass
BWD_LAG = (1, 2)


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


def asm_module(a):
    """Helpers of the assembler's own module, which may run as __main__."""
    return sys.modules[type(a).__module__]


def entry_row(e, coord=0):
    return 2 + 3 * (e - 1) + coord


# =============================================================================
# Decompression, four square-root chains in step
# =============================================================================
def square_name(count):
    return "bdec_pa_square%d" % count


def window_plan(a, curve):
    """Sliding windows of (t - 1)/2 and the squarings after the last one."""
    odd = (curve.p - 1) >> 32
    assert odd & 1 and odd << 32 == curve.p - 1
    return asm_module(a).windows((odd - 1) // 2, 4)


def window_subroutines(s, runs):
    a = s.a
    for count in sorted({squares for squares, _ in runs[1:]}):
        a.label(square_name(count))
        square_loop(a, [s.reg(lane, "A") for lane in s.lanes], count)
        for lane in s.lanes:
            a.mul(s.reg(lane, "A"), s.reg(lane, "A"), EB(lane))
        a.ret()


def decomp_group(s, runs, tail):
    """Entry 1 = (x, y, x) of the four bases of a group, the generator when rejected.

    An x at or above p is replaced by zero, so that u = 5 has no root and the
    one check y^2 = u rejects it with the non-squares, the identity's encoding
    and x = 0.
    """
    a = s.a

    # x and u = x^3 + 5
    s.load(ROW_ENC, 1, lambda lane, r: a.alu("A_CLR255", r("A"), EB(0)))
    s.ltm("A")
    s.mul("A", "A", K("K_R2"))
    s.csel("A", "A", ZERO)
    s.spill("A", ROW_X)
    s.mul("B", "A", "A")
    s.mul("B", "B", "A")
    s.add("C", MONE, MONE)
    s.add("C", "C", "C")
    s.add("C", "C", MONE)
    s.add("B", "B", "C")
    s.spill("B", ROW_U)

    # odd powers of u
    spill_odd(s, "B", 1)
    s.mul("C", "B", "B")
    s.mul("D", "B", "C")
    spill_odd(s, "D", 3)
    for value in range(5, 16, 2):
        s.mul("D", "D", "C")
        spill_odd(s, "D", value)

    # tv5 = u^((t-1)/2) in A by windows of four bits
    a.mrd_bat(*odd_rows(runs[0][1]), rows=LANES)
    a.swap()
    for lane in s.lanes:
        a.mov(s.reg(lane, "A"), EB(lane))
    s.sync("A")
    for squares, value in runs[1:]:
        a.mrd_bat(*odd_rows(value), rows=LANES)
        a.swap()
        a.call(square_name(squares))
    for _ in range(tail):
        s.mul("A", "A", "A")

    # x0 = tv5 u and b = x0 tv5 = u^t
    s.load(ROW_U, 1, lambda lane, r: a.mul(r("B"), r("A"), EB(0)))
    s.mul("C", "B", "A")
    s.spill("B", ROW_X0)

    # B_i = b^(16^i)
    s.spill("C", ROW_POW)
    for i in range(1, 8):
        s.sqr("C", "C", 4)
        s.spill("C", ROW_POW + i)

    for pair in ((0, 1), (2, 3)):
        digits_pair(a, pair)

    # y = x0 c^(-k/2), a root exactly when y^2 = u
    s.load(ROW_X0, 2, lambda lane, r: a.mul(r("B"), EB(0), EB(1)))
    s.mul("D", "B", "B")
    s.load(ROW_U, 1, lambda lane, r: a.mov(r("C"), EB(0)))
    s.sub("C", "C", "D")

    # parity of the plain y, then the sign bit of the encoding
    s.mul("D", "B", ONE)
    s.bit("D", 0)
    s.cneg("B", "B")
    s.load(ROW_ENC, 1, lambda lane, r: a.mov(r("A"), EB(0)))
    s.bit("A", 255)
    s.cneg("B", "B")

    # verdict, the generator for a rejected base
    s.eq("C", ZERO)
    s.invert()
    s.verd()
    s.csel("B", K("K_GY"), "B")
    s.load(ROW_X, 1, lambda lane, r: a.csel(r("A"), K("K_GX"), EB(0), r("F")))
    s.spill("A", ROW_ENTRY)
    s.spill("B", ROW_ENTRY + 1)
    s.spill("A", ROW_ENTRY + 2)


def batch_decompress_pa(a, curve):
    """Decompress every base of the batch into entry 1 (affine)."""
    a.label("batch_decomp_pa")
    s = Lanes(a, [lane_regs(lane) for lane in range(LANES)])
    runs, tail = window_plan(a, curve)
    start = "bdec_pa_%d" % len(a.words)
    jump(a, start)
    window_subroutines(s, runs)
    a.label(start)
    a.fset(FONE, 1)
    a.loop(1, batch_shift=BATCH_SHIFT)
    decomp_group(s, runs, tail)
    a.endl(1)
    a.ret()


# =============================================================================
# Point formulas
# =============================================================================
def dbl_from(a, pt, src, temps):
    """pt = 2 src for projective src (X, Y, Z), or affine (x, y) with Z None."""
    asm = asm_module(a)
    x, y, z = pt
    sx, sy, sz = src
    ta, tb, tc, td = temps
    a.mul(ta, sy, sy)
    if sz is None:
        a.mov(tb, sy)
        a.mul(x, sx, sy)
        a.mov(z, MONE)
    else:
        a.mul(tb, sy, sz)
        a.mul(x, sx, sy)
        a.mul(z, sz, sz)
    a.add(tc, ta, ta)
    a.add(tc, tc, tc)
    a.add(tc, tc, tc)
    asm.times_b3(a, td, z)
    a.mul(y, td, tc)
    a.mul(z, tb, tc)
    a.add(tb, ta, td)
    a.add(tc, td, td)
    a.add(tc, tc, td)
    a.sub(ta, ta, tc)
    a.mul(tb, ta, tb)
    a.mul(tc, ta, x)
    a.add(y, y, tb)
    a.add(x, tc, tc)


def madd_empty(a, pt, other, temps, empty):
    """pt + (x2, y2) in 11 products, or pt up to a factor when flag empty is set.

    The empty entry is taken as (0 : y2 : 0), so the terms of X2 and Z2 of the
    complete addition are cleared by five selects and the result is
    (y1 y2^2) pt. y2 is nonzero on every Pallas point.
    """
    asm = asm_module(a)
    x, y, z = pt
    x2, y2 = other
    ta, tb, tc, td, te = temps
    a.add(ta, x2, y2)
    a.csel(ta, y2, ta, empty)
    a.add(tb, x, y)
    a.mul(ta, ta, tb)
    a.mul(tc, y2, z)
    a.mul(te, x2, z)
    a.csel(tb, ZERO, y, empty)
    a.add(tc, tc, tb)
    a.add(te, te, x)
    a.csel(te, ZERO, te, empty)
    a.mul(x, x, x2)
    a.csel(x, ZERO, x, empty)
    a.mul(y, y, y2)
    a.add(tb, x, y)
    a.sub(ta, ta, tb)

    # second half of the addition, with Z1 Z2 cleared for an empty entry
    a.add(tb, x, x)
    a.add(x, tb, x)
    asm.times_b3(a, td, z)
    a.csel(td, ZERO, td, empty)
    a.add(z, y, td)
    a.sub(y, y, td)
    asm.times_b3(a, td, te)
    a.mul(te, tc, td)
    a.mul(tb, ta, y)
    a.mul(td, td, x)
    a.mul(y, y, z)
    a.mul(x, x, ta)
    a.mul(z, z, tc)
    a.add(z, z, x)
    a.sub(x, tb, te)
    a.add(y, y, td)


# =============================================================================
# Tables
# =============================================================================
def table_steps(a, j, regs):
    """Steps of the table chain of base j: 2P, 3P, 6P, 7P, 4P, 5P, 8P, projective."""
    asm = asm_module(a)
    pt, temps = regs[:3], regs[3:]

    def store(e):
        for coord in range(3):
            a.mwr_bat(j, entry_row(e, coord), pt[coord])

    def read(e):
        a.mrd_bat(j, entry_row(e), 3)
        a.swap()

    def start():
        read(1)
        dbl_from(a, pt, (EB(0), EB(1), None), temps[:4])
        store(2)

    def double(e):
        asm.sw_dbl(a, pt, temps[:4])
        store(e)

    def add(e):
        read(1)
        asm.sw_madd(a, pt, (EB(0), EB(1)), temps)
        store(e)

    def reload(src, e):
        read(src)
        dbl_from(a, pt, (EB(0), EB(1), EB(2)), temps[:4])
        store(e)

    return [start, lambda: add(3), lambda: double(6), lambda: add(7),
            lambda: reload(2, 4), lambda: add(5), lambda: reload(4, 8)]


def batch_tables_pa(a):
    """Entries 2P to 8P of every base, two chains of two bases each."""
    a.label("batch_tables_pa")
    a.row_order = True
    a.loop(1, batch_shift=BATCH_SHIFT)
    chains = []
    for k in range(2):
        regs = tuple(range(8 * k, 8 * k + 8))
        chains.append(table_steps(a, k, regs) + table_steps(a, k + 2, regs))
    for steps in zip(*chains):
        for step in steps:
            step()
    a.endl(1, steady=True)
    a.row_order = False
    a.ret()


def batch_backward_pa(a):
    """Backward pass from the inverse in entry 4: affine (x, y, x), on the curve.

    Each entry is checked as y^2 - x^3 - 4 R = R, since no constant holds 5 R,
    and a failed entry raises a fault through S_TB action 2.
    """
    asm = asm_module(a)
    a.label("batch_bwd_pa")
    a.fset(FONE, 1)
    a.mul(5, 4, 1)
    a.mul(6, 4, 0)
    a.mrd("AM_SCR", 0)
    a.swap()
    a.mul(0, 5, EB(1))
    a.mul(1, 5, EB(0))
    a.mul(2, 6, EB(3))
    a.mul(3, 6, EB(2))
    a.row_order = True
    a.loop(1, batch_shift=BATCH_SHIFT, ascending=True)
    sets = [tuple(range(4 + 3 * i, 7 + 3 * i)) for i in range(4)]
    items = []
    for k, (e, j) in enumerate((e, j) for e in range(8, 1, -1) for j in range(3, -1, -1)):
        x, y, t = sets[k % len(sets)]
        row = entry_row(e)
        flag = k % 4

        def read(j=j, row=row, x=x, y=y):
            a.mrd_bat(j, row, 3)
            a.swap()
            a.mul(x, EB(0), j)
            a.mul(y, EB(1), j)
            a.mul(j, j, EB(2))

        def write(j=j, row=row, x=x, y=y):
            a.mwr_bat(j, row, x)
            a.mwr_bat(j, row + 1, y)
            a.mwr_bat(j, row + 2, x)

        def check(x=x, y=y, t=t, flag=flag):
            a.mul(t, x, x)
            a.mul(t, t, x)
            a.mul(y, y, y)
            a.sub(y, y, t)
            for _ in range(4):
                a.sub(y, y, MONE)
            a.eq(flag, y, MONE)
            asm.negate_flag(a, flag)
            a.tb(2, flag)
        items.append((read, [(BWD_LAG[0], write), (BWD_LAG[1], check)]))
    asm.lagged(a, items, BWD_LAG)
    a.endl(1, steady=True)
    a.row_order = False
    a.ret()


# =============================================================================
# Main loop and join
# =============================================================================
def lookup(a, j, pt, temps):
    """Booth entry of base j at window [loop 0] added to pt, y negated for a
    negative digit, the accumulator kept for a zero digit."""
    negative, empty = j & 1, 2 + (j & 1)
    a.mrd_bdig(j)
    a.swap()
    a.bit(negative, EB(3), 0)
    a.bit(empty, EB(3), 1)
    a.cneg(temps[3], EB(1), negative)
    madd_empty(a, pt, (EB(0), temps[3]), temps, empty)


def batch_main_pa(a):
    """64 windows: four doublings of A and B, then one addition per base."""
    asm = asm_module(a)
    a.label("batch_main_pa")
    a.fset(FONE, 1)
    a.mul(ACC_A[1], sim.SRC_Z, K("K_R2"))
    a.mov(ACC_A[0], ZERO)
    a.mov(ACC_A[2], ZERO)
    asm.sw_identity(a, ACC_B, ACC_A[1])
    slack = a.slack
    a.slack = 0
    a.loop(0, 64)
    for _ in range(4):
        asm.sw_dbl(a, ACC_A, TEMPS_A[:4])
        asm.sw_dbl(a, ACC_B, TEMPS_B[:4])
    a.loop(1, batch_shift=BATCH_SHIFT)
    for j in range(4):
        if j & 1:
            lookup(a, j, ACC_B, TEMPS_B)
        else:
            lookup(a, j, ACC_A, TEMPS_A)
    a.endl(1, steady=True)
    a.endl(0)
    a.slack = slack
    a.ret()


def batch_join_pa(a):
    """S = A + B in entries 0 to 2, and the verdict: S must be the identity."""
    asm = asm_module(a)
    a.label("batch_join_pa")
    a.fset(FONE, 1)
    asm.sw_add(a, ACC_A, ACC_B, TEMPS_A)
    a.eq(4, ACC_A[2], ZERO)
    asm.negate_flag(a, 4)
    a.verd(4, "VERD_MISMATCH")
    a.ret()


# =============================================================================
# Routine
# =============================================================================
def batch_routine_pa(a, tag):
    """Job routine of BATCH on Pallas; the subroutines follow it."""
    for name in ("batch_reduce", "batch_decomp_" + tag, "batch_tables_" + tag, "batch_fwd", "inv_" + tag,
                 "batch_bwd_" + tag, "batch_main_" + tag, "batch_join_" + tag, "release_sw", "inv_" + tag,
                 "encode_sw"):
        a.call(name)
    a.end()


def batch_subroutines_pa(a, curve):
    batch_decompress_pa(a, curve)
    batch_tables_pa(a)
    batch_backward_pa(a)
    batch_main_pa(a)
    batch_join_pa(a)
