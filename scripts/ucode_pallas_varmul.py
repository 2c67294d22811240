#!/usr/bin/env python3
# =============================================================================
# ucode_pallas_varmul.py : Pallas VARMUL, k table and windows
# =============================================================================
"""VARMUL on the short-Weierstrass curve: the masked k table and 104 windows.

The k table holds (2e + 1) P projective at scratch rows 4 (e XOR m), with Z
again in the fourth row. Chain A doubles P to 2P, 4P and 8P, which go to
scratch rows 80 to 91. Chain B forms the start entry m as
8P - (t0 P + t1 2P + t2 4P) with t_i = -1 where bit i of m is set and +1
elsewhere, so every select is a negation of y, and then walks the odd
multiples in Gray-code order with the signs of S_TB source 2.

The windows run from the top, on loop counter 2 with the window index in the
counter, since the k group of Pallas is zero. The top window takes its entry
scaled by the random Z in place of four doublings of the identity.
"""
import sys

import ucode_sim as sim

FONE = 7
KTBL = 0
MULTIPLE_ROW = 80
WINDOWS = 104

# Bank entries of the table build
CHAIN_A = (0, 1, 2)
CHAIN_A_TEMPS = (3, 4, 5, 6)
CHAIN_B = (7, 8, 9)
CHAIN_B_TEMPS = (10, 11, 12, 13, 14)
NEGATED = 15

# Bank entries of the windows
ACC = (0, 1, 2)
DBL_TEMPS = ((3, 4, 5, 6), (12, 13, 14, 15))
ADD_TEMPS = (7, 8, 9, 10, 11)
ENTRY_Y = 6
ZETA = 15


def _asm(a):
    """The assembler module that owns a, for its point formulas."""
    return sys.modules[type(a).__module__]


def _store(a, pt, row):
    for coord, src in enumerate(tuple(pt) + (pt[2],)):
        a.mwr("AM_SCR", row + coord, src)


def k_table(a):
    """Masked k table of P = (r0, r1), affine in Montgomery form."""
    g = _asm(a)
    EB = g.EB
    a.mov(CHAIN_B[0], 0)
    a.mov(CHAIN_B[2], g.MONE)
    a.mov(CHAIN_A[2], g.MONE)

    # t0 P, then t1 2P and t2 4P as chain A reaches them, then 8P less the sum
    for bit in range(3):
        a.tb_flag(bit, "VBIT", bit)
    a.cneg(CHAIN_B[1], 1, 0)
    for bit in range(3):
        g.sw_dbl(a, CHAIN_A, CHAIN_A_TEMPS)
        _store(a, CHAIN_A, MULTIPLE_ROW + 4 * bit)
        if bit < 2:
            a.cneg(NEGATED, CHAIN_A[1], bit + 1)
            g.sw_add(a, CHAIN_B, (CHAIN_A[0], NEGATED, CHAIN_A[2]), CHAIN_B_TEMPS)
    a.sub(CHAIN_B[1], g.ZERO, CHAIN_B[1])
    g.sw_add(a, CHAIN_B, CHAIN_A, CHAIN_B_TEMPS)
    _store(a, CHAIN_B, KTBL)

    # Gray walk, step i adding or subtracting 2^(b+1) P for the bit b that
    # changes, the sign of the masked walk in flag 0
    for step in range(1, sim.VAR_ENTRIES):
        bit = (step & -step).bit_length() - 1
        a.tb_flag(0, "VSTEP", step)
        a.mrd("AM_SCR", MULTIPLE_ROW + 4 * bit)
        a.swap()
        a.cneg(NEGATED, EB(1), 0)
        g.sw_add(a, CHAIN_B, (EB(0), NEGATED, EB(2)), CHAIN_B_TEMPS)
        _store(a, CHAIN_B, KTBL + 4 * (step ^ (step >> 1)))


def top_window(a):
    """Entry of window 103 scaled by the random Z, with counter 2 at zero."""
    g = _asm(a)
    EB = g.EB
    a.mul(ZETA, g.ENTROPY, g.K("K_R2"))
    a.dig_k(0, WINDOWS - 1)
    a.mrd("AM_SDIG", KTBL)
    a.swap()
    a.cneg(ENTRY_Y, EB(1), 0)
    a.mul(ACC[0], EB(0), ZETA)
    a.mul(ACC[1], ENTRY_Y, ZETA)
    a.mul(ACC[2], EB(2), ZETA)


def window(a):
    """Four doublings and the full addition of the entry of window [loop 2]."""
    g = _asm(a)
    EB = g.EB
    a.dig_k(0, 0)
    a.mrd("AM_SDIG", KTBL)
    for n in range(4):
        g.sw_dbl(a, ACC, DBL_TEMPS[n % 2])
    a.swap()
    a.cneg(ENTRY_Y, EB(1), 0)
    g.sw_add(a, ACC, (EB(0), ENTRY_Y, EB(2)), ADD_TEMPS)


def varmul(a, curve):
    """k' P in r0..r2 from P = (r0, r1), for the release checks and the encoding."""
    g = _asm(a)
    tag = g.CURVE_TAGS[curve.index]
    a.label("var_" + tag)
    a.fset(FONE, 1)
    k_table(a)
    top_window(a)
    a.loop(2, WINDOWS - 1)
    window(a)
    a.endl(2, steady=True)
    a.ret()


def job(a, tag):
    """Reduce and blind k, decompress, windows, release checks, inversion, encoding."""
    g = _asm(a)
    a.fset(FONE, 1)
    g.reduce_scalar(a, 10, g.OPL(0), g.OPH(0), 11)
    a.scl(0, 10)
    a.blnd(0)
    a.call("decomp_" + tag)
    a.call("var_" + tag)
    a.call("release_sw")
    a.call("inv_" + tag)
    a.call("encode_sw")
    a.end()
