#!/usr/bin/env python3
# =============================================================================
# gen_pallas_vectors.py : Pallas reference arithmetic and vectors
# =============================================================================
import argparse
import os
import pathlib
import random
import shutil
import subprocess
import sys
import tempfile

DESCRIPTION = "Write dv/tests/cases/pallas_vectors.txt and check the Pallas formulas."
DEFAULT_SEED = 254
SCRIPT_DIR = pathlib.Path(__file__).resolve().parent
CASES_DIR = SCRIPT_DIR.parent / "tests" / "cases"
VECTOR_FILE = "pallas_vectors.txt"
CRATE_DIR = SCRIPT_DIR / "pallas_vectors"
CRATE_NAME = "pallas_vectors"


# =============================================================================
# Curve definition
# =============================================================================

# Pasta curves: Pallas is y^2 = x^3 + 5 over F_p with prime order q
P = 2**254 + 45560315531419706090280762371685220353
Q = 2**254 + 45560315531506369815346746415080538113
B = 5
B3 = 3 * B
COFACTOR = 1
GX = P - 1
GY = 2
G = (GX, GY)

# Montgomery datapath
WORD_BITS = 64
WORD_MASK = 2**WORD_BITS - 1
WORDS = 4
R = 2**(WORD_BITS * WORDS)

# Square root
TWO_ADICITY = 32
ROOT_BASE = 5
WINDOW_BITS = 4
WINDOW_ROOTS = 2**WINDOW_BITS
DIGITS = TWO_ADICITY // WINDOW_BITS

IDENTITY_ENCODING = bytes(32)
X_MASK = 2**255 - 1
SIGN_BIT = 255


# =============================================================================
# Integer and field helpers
# =============================================================================

SMALL_PRIMES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47, 53)


def miller_rabin(n):
    if n < 2:
        return False
    for prime in SMALL_PRIMES:
        if n % prime == 0:
            return n == prime
    d, s = n - 1, 0
    while d % 2 == 0:
        d, s = d // 2, s + 1
    for base in SMALL_PRIMES:
        x = pow(base, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def two_adic_split(n):
    """(s, t) with n = 2^s t and t odd."""
    s = 0
    while n % 2 == 0:
        n, s = n // 2, s + 1
    return s, n


def isqrt_floor(n):
    x = 1 << ((n.bit_length() + 1) // 2)
    while True:
        y = (x + n // x) // 2
        if y >= x:
            return x
        x = y


def legendre(a, m):
    return pow(a % m, (m - 1) // 2, m)


def inverse(a, m=P):
    """Inversion by the exponent m - 2, as the routine's addition chain."""
    return pow(a, m - 2, m)


def sqrt_mod(a, m=P):
    """Plain Tonelli-Shanks, None for a non-square."""
    a %= m
    if a == 0:
        return 0
    if legendre(a, m) != 1:
        return None
    s, t = two_adic_split(m - 1)
    z = 2
    while legendre(z, m) != m - 1:
        z += 1
    c, x, b = pow(z, t, m), pow(a, (t + 1) // 2, m), pow(a, t, m)
    while b != 1:
        i, square = 0, b
        while square != 1:
            square, i = square * square % m, i + 1
        step = pow(c, 1 << (s - i - 1), m)
        s, c = i, step * step % m
        x, b = x * step % m, b * c % m
    return x


# =============================================================================
# Montgomery constants and products
# =============================================================================

def montgomery_constants(m):
    return {
        "r1": R % m,
        "r2": R**2 % m,
        "r3": R**3 % m,
        "nr2": -R**2 % m,
        "ninv": -pow(m, -1, 2**WORD_BITS) % 2**WORD_BITS,
    }


P_MONT = montgomery_constants(P)
Q_MONT = montgomery_constants(Q)


def mont_mul(a, b, m, ninv):
    """a b 2^-256 mod m in four passes of 256 x 64 bits, a < 2^256, b < m."""
    assert 0 <= a < R and 0 <= b < m
    total = 0
    for i in range(WORDS):
        word = (b >> (WORD_BITS * i)) & WORD_MASK
        total += a * word
        quotient = (total & WORD_MASK) * ninv & WORD_MASK
        total = (total + quotient * m) >> WORD_BITS
    if total >= m:
        total -= m
    assert total < m
    return total


def to_mont(a, m=P):
    return a * R % m


def mont_reduce_512(value, m=Q, constants=Q_MONT):
    """value mod m as MontMul(low, R^2) + MontMul(high, R^3), then MontMul(., 1)."""
    low, high = value & (R - 1), value >> 256
    ninv = constants["ninv"]
    total = (mont_mul(low, constants["r2"], m, ninv) +
             mont_mul(high, constants["r3"], m, ninv)) % m
    return mont_mul(total, 1, m, ninv)


# =============================================================================
# Square root tables
# =============================================================================

P_S, P_T = two_adic_split(P - 1)
ROOT = pow(ROOT_BASE, P_T, P)
ROOT_INVERSE = inverse(ROOT)
ROOT16_BASE = pow(ROOT, 2**(TWO_ADICITY - WINDOW_BITS), P)
ROOT16 = [pow(ROOT16_BASE, i, P) for i in range(WINDOW_ROOTS)]


def ts_table():
    """Rows 0 to 7 clear digit d at weight 2^(4m), rows 8 to 15 take half of it.

    Row 8 + j holds c^(-d 2^(4j) / 2). Digit 0 is even for a square, so row 8
    uses d >> 1, and its odd entries serve only non-squares.
    """
    rows = [[pow(ROOT_INVERSE, d << (WINDOW_BITS * m), P) for d in range(WINDOW_ROOTS)]
            for m in range(DIGITS)]
    rows.append([pow(ROOT_INVERSE, d >> 1, P) for d in range(WINDOW_ROOTS)])
    for j in range(1, DIGITS):
        rows.append([pow(ROOT_INVERSE, d << (WINDOW_BITS * j - 1), P)
                     for d in range(WINDOW_ROOTS)])
    return rows


TS_TABLE = ts_table()


def windowed_sqrt(a):
    """Tonelli-Shanks in 4-bit digits of the exponent k of a^t = c^k."""
    a %= P
    tv5 = pow(a, (P_T - 1) // 2, P)
    x0 = tv5 * a % P
    b = x0 * tv5 % P
    powers = [b]
    for _ in range(DIGITS - 1):
        powers.append(pow(powers[-1], WINDOW_ROOTS, P))

    digits = []
    for j in range(DIGITS):
        value = powers[DIGITS - 1 - j]
        for i, digit in enumerate(digits):
            value = value * TS_TABLE[i + DIGITS - 1 - j][digit] % P
        digits.append(ROOT16.index(value) if value in ROOT16 else 0)

    x = x0 * TS_TABLE[DIGITS][digits[0]] % P
    for j in range(1, DIGITS):
        x = x * TS_TABLE[DIGITS + j][digits[j]] % P
    if x * x % P != a:
        return None
    return x


# =============================================================================
# Affine group law
# =============================================================================

def on_curve(point):
    if point is None:
        return True
    x, y = point
    return (y * y - x * x * x - B) % P == 0


def affine_neg(point):
    if point is None:
        return None
    return (point[0], -point[1] % P)


def affine_add(first, second):
    if first is None:
        return second
    if second is None:
        return first
    x1, y1 = first
    x2, y2 = second
    if x1 == x2:
        if (y1 + y2) % P == 0:
            return None
        slope = 3 * x1 * x1 * pow(2 * y1, -1, P) % P
    else:
        slope = (y2 - y1) * pow(x2 - x1, -1, P) % P
    x3 = (slope * slope - x1 - x2) % P
    return (x3, (slope * (x1 - x3) - y1) % P)


def affine_mul(k, point):
    result = None
    addend = point
    while k:
        if k & 1:
            result = affine_add(result, addend)
        addend = affine_add(addend, addend)
        k >>= 1
    return result


# =============================================================================
# Encoding
# =============================================================================

def encode(point):
    if point is None:
        return IDENTITY_ENCODING
    x, y = point
    return (x | (y & 1) << SIGN_BIT).to_bytes(32, "little")


def decode(data):
    """(point, None) or (None, reason), the identity counting as a reject."""
    if data == IDENTITY_ENCODING:
        return None, "identity"
    value = int.from_bytes(data, "little")
    x, sign = value & X_MASK, value >> SIGN_BIT
    if x >= P:
        return None, "x_ge_p"
    y = sqrt_mod(x * x * x + B)
    if y is None:
        return None, "nonsquare"
    if y & 1 != sign:
        y = -y % P
    return (x, y), None


# =============================================================================
# Complete projective formulas
# =============================================================================

class Field:
    """Arithmetic mod p that counts its products."""

    def __init__(self, modulus):
        self.modulus = modulus
        self.products = 0

    def mul(self, a, b):
        self.products += 1
        return a * b % self.modulus

    def add(self, a, b):
        return (a + b) % self.modulus

    def sub(self, a, b):
        return (a - b) % self.modulus

    def mul_b3(self, a):
        """15 a as four doublings and a subtraction."""
        a2 = self.add(a, a)
        a4 = self.add(a2, a2)
        a8 = self.add(a4, a4)
        a16 = self.add(a8, a8)
        return self.sub(a16, a)


FP = Field(P)


def add_full(first, second, f=FP):
    """Algorithm 7: (X1 : Y1 : Z1) + (X2 : Y2 : Z2), 12 products."""
    x1, y1, z1 = first
    x2, y2, z2 = second
    t0 = f.mul(x1, x2)
    t1 = f.mul(y1, y2)
    t2 = f.mul(z1, z2)
    t3 = f.add(x1, y1)
    t4 = f.add(x2, y2)
    t3 = f.mul(t3, t4)
    t4 = f.add(t0, t1)
    t3 = f.sub(t3, t4)
    t4 = f.add(y1, z1)
    x3 = f.add(y2, z2)
    t4 = f.mul(t4, x3)
    x3 = f.add(t1, t2)
    t4 = f.sub(t4, x3)
    x3 = f.add(x1, z1)
    y3 = f.add(x2, z2)
    x3 = f.mul(x3, y3)
    y3 = f.add(t0, t2)
    y3 = f.sub(x3, y3)
    x3 = f.add(t0, t0)
    t0 = f.add(x3, t0)
    t2 = f.mul_b3(t2)
    z3 = f.add(t1, t2)
    t1 = f.sub(t1, t2)
    y3 = f.mul_b3(y3)
    x3 = f.mul(t4, y3)
    t2 = f.mul(t3, t1)
    x3 = f.sub(t2, x3)
    y3 = f.mul(y3, t0)
    t1 = f.mul(t1, z3)
    y3 = f.add(t1, y3)
    t0 = f.mul(t0, t3)
    z3 = f.mul(z3, t4)
    z3 = f.add(z3, t0)
    return (x3, y3, z3)


def add_mixed(first, second, f=FP):
    """Algorithm 8: (X1 : Y1 : Z1) + (x2, y2), 11 products, (x2, y2) not the identity."""
    x1, y1, z1 = first
    x2, y2 = second
    t0 = f.mul(x1, x2)
    t1 = f.mul(y1, y2)
    t3 = f.add(x2, y2)
    t4 = f.add(x1, y1)
    t3 = f.mul(t3, t4)
    t4 = f.add(t0, t1)
    t3 = f.sub(t3, t4)
    t4 = f.mul(y2, z1)
    t4 = f.add(t4, y1)
    y3 = f.mul(x2, z1)
    y3 = f.add(y3, x1)
    x3 = f.add(t0, t0)
    t0 = f.add(x3, t0)
    t2 = f.mul_b3(z1)
    z3 = f.add(t1, t2)
    t1 = f.sub(t1, t2)
    y3 = f.mul_b3(y3)
    x3 = f.mul(t4, y3)
    t2 = f.mul(t3, t1)
    x3 = f.sub(t2, x3)
    y3 = f.mul(y3, t0)
    t1 = f.mul(t1, z3)
    y3 = f.add(t1, y3)
    t0 = f.mul(t0, t3)
    z3 = f.mul(z3, t4)
    z3 = f.add(z3, t0)
    return (x3, y3, z3)


def double(point, f=FP):
    """Algorithm 9: 2 (X : Y : Z), 8 products."""
    x, y, z = point
    t0 = f.mul(y, y)
    z3 = f.add(t0, t0)
    z3 = f.add(z3, z3)
    z3 = f.add(z3, z3)
    t1 = f.mul(y, z)
    t2 = f.mul(z, z)
    t2 = f.mul_b3(t2)
    x3 = f.mul(t2, z3)
    y3 = f.add(t0, t2)
    z3 = f.mul(t1, z3)
    t1 = f.add(t2, t2)
    t2 = f.add(t1, t2)
    t0 = f.sub(t0, t2)
    y3 = f.mul(t0, y3)
    y3 = f.add(x3, y3)
    t1 = f.mul(x, y)
    x3 = f.mul(t0, t1)
    x3 = f.add(x3, x3)
    return (x3, y3, z3)


def projective(point, z=1):
    """(x z : y z : z), or (0 : z : 0) for the identity."""
    if point is None:
        return (0, z % P, 0)
    return (point[0] * z % P, point[1] * z % P, z % P)


def normalize(point):
    x, y, z = point
    if z == 0:
        return None
    z_inverse = inverse(z)
    return (x * z_inverse % P, y * z_inverse % P)


def projective_on_curve(point):
    """Y^2 Z = X^3 + 5 Z^3, Y nonzero, and X = 0 when Z = 0."""
    x, y, z = point
    return ((y * y * z - x * x * x - B * z * z * z) % P == 0 and y != 0 and
            (z != 0 or x == 0))


def projective_mul(k, point, start=1):
    """k P from the top bit by doublings and full additions, from (0 : start : 0)."""
    result = projective(None, start)
    addend = projective(point)
    for bit in reversed(range(k.bit_length())):
        result = double(result)
        if (k >> bit) & 1:
            result = add_full(result, addend)
    return result


def mixed_mul(k, point, start=1):
    """k P by doublings and mixed additions of the affine P."""
    result = projective(None, start)
    for bit in reversed(range(k.bit_length())):
        result = double(result)
        if (k >> bit) & 1:
            result = add_mixed(result, point)
    return result


# =============================================================================
# Vectors
# =============================================================================

def below(rng, bound):
    bits = bound.bit_length()
    while True:
        value = rng.getrandbits(bits)
        if value < bound:
            return value


def random_point(rng):
    return affine_mul(1 + below(rng, Q - 1), G)


def point_at(x, sign):
    y = sqrt_mod(x * x * x + B)
    if y is None:
        return None
    if y & 1 != sign:
        y = -y % P
    return (x, y)


def is_square_x(x):
    return sqrt_mod(x * x * x + B) is not None


def x_encoding(x, sign):
    return (x | sign << SIGN_BIT).to_bytes(32, "little")


def constants():
    """(name, value) of every const record."""
    items = [("p", P), ("q", Q), ("b", B), ("b3", B3), ("cofactor", COFACTOR),
             ("gx", GX), ("gy", GY)]
    for prefix, table in (("p", P_MONT), ("q", Q_MONT)):
        items += [("%s_%s" % (prefix, key), table[key])
                  for key in ("r1", "r2", "r3", "nr2", "ninv")]
    items += [("b_m", to_mont(B)), ("b3_m", to_mont(B3)),
              ("gx_m", to_mont(GX)), ("gy_m", to_mont(GY)),
              ("p_inv_exp", P - 2),
              ("p_two_adicity", P_S), ("p_t", P_T), ("p_sqrt_exp", (P_T - 1) // 2),
              ("p_root", ROOT), ("p_root_m", to_mont(ROOT))]
    items += [("p_root16_%02d" % i, root) for i, root in enumerate(ROOT16)]
    items += [("p_root16_m_%02d" % i, to_mont(root)) for i, root in enumerate(ROOT16)]
    return items


def valid_points(rng):
    points = [G, affine_neg(G), affine_mul(2, G), affine_mul(3, G),
              affine_mul(Q - 2, G)]
    small = next(x for x in range(1, 1000) if is_square_x(x))
    large = next(x for x in range(P - 2, P - 1000, -1) if is_square_x(x))
    points += [point_at(small, 0), point_at(small, 1),
               point_at(large, 0), point_at(large, 1)]
    while len(points) < 13:
        x = 2**254 + below(rng, P - 2**254)
        if is_square_x(x):
            points.append(point_at(x, rng.getrandbits(1)))
    while len(points) < 29:
        x = below(rng, P)
        if is_square_x(x):
            points.append(point_at(x, len(points) & 1))
    while len(points) < 36:
        points.append(random_point(rng))
    return points


def invalid_encodings(rng):
    cases = [(IDENTITY_ENCODING, "identity"),
             (x_encoding(P, 0), "x_ge_p"), (x_encoding(P, 1), "x_ge_p"),
             (x_encoding(P + 1, 0), "x_ge_p"), (x_encoding(P + 1, 1), "x_ge_p"),
             (x_encoding(X_MASK, 0), "x_ge_p"), (x_encoding(X_MASK, 1), "x_ge_p"),
             (x_encoding(0, 1), "nonsquare")]
    for sign in (0, 1):
        for _ in range(3):
            cases.append((x_encoding(P + below(rng, 2**255 - P), sign), "x_ge_p"))
    small = next(x for x in range(1, 1000) if not is_square_x(x))
    large = next(x for x in range(P - 1, P - 1000, -1) if not is_square_x(x))
    for x in (small, large):
        cases += [(x_encoding(x, 0), "nonsquare"), (x_encoding(x, 1), "nonsquare")]
    while len(cases) < 36:
        x = below(rng, P)
        if not is_square_x(x):
            cases.append((x_encoding(x, len(cases) & 1), "nonsquare"))
    return cases


def add_pairs(rng):
    pairs = [(G, affine_neg(G)), (G, G), (G, affine_mul(2, G)),
             (affine_mul(2, G), affine_neg(G)), (None, G), (G, None), (None, None)]
    for _ in range(4):
        point = random_point(rng)
        pairs += [(point, affine_neg(point)), (point, point)]
    point = random_point(rng)
    pairs.append((point, affine_neg(affine_add(point, point))))
    while len(pairs) < 36:
        pairs.append((random_point(rng), random_point(rng)))
    return pairs


CORNER_SCALARS = [0, 1, 2, 3, Q - 2, Q - 1, Q, Q + 1, Q + 2, 2 * Q - 1, 2 * Q,
                  (Q - 1) // 2, (Q + 1) // 2, 2**253 + 1, 2**254, 2**255,
                  2**256 - Q, 2**256 - 1]


def mul_pairs(rng):
    pairs = [(k, G) for k in CORNER_SCALARS]
    point = random_point(rng)
    pairs += [(k, point) for k in (0, 1, Q - 1, Q, Q + 1, 2**256 - 1)]
    while len(pairs) < 36:
        pairs.append((rng.getrandbits(256), random_point(rng)))
    while len(pairs) < 42:
        pairs.append((below(rng, Q), G))
    return pairs


def reduce_inputs(rng):
    values = [0, 1, Q - 1, Q, Q + 1, 2 * Q, R - 1, R, Q * R - 1, Q * R,
              Q * Q - 1, Q * Q, 2**511, R * R - Q, R * R - 1]
    while len(values) < 36:
        values.append(rng.getrandbits(512))
    return values


def build_records(seed):
    """(kind, fields) of every record, fields as text."""
    rng = random.Random(seed)
    records = [("const", [name, "%064x" % value]) for name, value in constants()]
    for point in valid_points(rng):
        records.append(("valid", [encode(point).hex(), "%064x" % point[0],
                                  "%064x" % point[1]]))
    for data, reason in invalid_encodings(rng):
        records.append(("invalid", [data.hex(), reason]))
    for first, second in add_pairs(rng):
        records.append(("add", [encode(first).hex(), encode(second).hex(),
                                encode(affine_add(first, second)).hex()]))
    for k, point in mul_pairs(rng):
        records.append(("mul", ["%064x" % k, encode(point).hex(),
                                encode(affine_mul(k % Q, point)).hex()]))
    for value in reduce_inputs(rng):
        records.append(("reduce", ["%0128x" % value, "%064x" % (value % Q)]))
    return records


HEADER = """\
# Generated by dv/scripts/gen_pallas_vectors.py --seed {seed}. Do not edit.
# Pallas, y^2 = x^3 + 5 over F_p with prime order q and generator (-1, 2).
# One record a line, fields separated by single spaces:
#   const   name value          curve and derived constants
#   valid   enc x y             a valid encoding and its affine point
#   invalid enc reason          x_ge_p, nonsquare or identity
#   add     encP encQ encR      R = P + Q
#   mul     k encP encR         R = (k mod q) P, k any 256-bit value
#   reduce  x s                 s = x mod q, x a 512-bit value in 128 hex digits
# Numbers are 64 hex digits, most significant first. An encoding is the
# 32 bytes of x little-endian with y mod 2 in bit 255, in hex, byte 0 first.
# The identity encodes as 32 zero bytes, as a result and as an operand of add.
# The identity is also an invalid encoding, because a job rejects it as a base.
# Constants: p_* and q_* are R mod M, R^2, R^3, -R^2 mod M and -M^-1 mod 2^64
# with R = 2^256. Names ending in _m are Montgomery forms (x R mod p). p - 1 is
# 2^p_two_adicity p_t with p_t odd, p_root = 5^p_t generates the 2^32-th roots
# of unity, p_root16_i = (p_root^(2^28))^i, p_sqrt_exp = (p_t - 1) / 2 and
# p_inv_exp = p - 2.
"""


def vector_text(seed, records):
    lines = HEADER.format(seed=seed).splitlines()
    current = None
    for kind, fields in records:
        if kind != current:
            lines.append("# %s" % kind)
            current = kind
        lines.append(" ".join([kind] + fields))
    return "\n".join(lines) + "\n"


# =============================================================================
# Checks
# =============================================================================

class Checker:
    def __init__(self):
        self.errors = []

    def expect(self, condition, text):
        if not condition:
            self.errors.append(text)


def check_constants(check):
    check.expect(miller_rabin(P), "p is not prime")
    check.expect(miller_rabin(Q), "q is not prime")
    check.expect(P.bit_length() == 255 and Q.bit_length() == 255, "p or q width")
    check.expect(legendre(ROOT_BASE, P) == P - 1, "5 is a square mod p")
    check.expect(P_S == TWO_ADICITY, "2-adicity of p - 1 is %d" % P_S)
    check.expect(P_T % 2 == 1 and P_T << P_S == P - 1, "odd part of p - 1")
    check.expect(pow(ROOT, 2**(TWO_ADICITY - 1), P) == P - 1, "root is not primitive")
    check.expect(pow(ROOT, 2**TWO_ADICITY, P) == 1, "root order")
    check.expect(len(set(ROOT16)) == WINDOW_ROOTS and
                 all(pow(root, WINDOW_ROOTS, P) == 1 for root in ROOT16),
                 "sixteenth roots of unity")
    check.expect(ROOT16[WINDOW_ROOTS // 2] == P - 1, "root16 half turn")

    check.expect(on_curve(G), "G is not on the curve")
    check.expect(affine_mul(Q, G) is None, "q G is not the identity")
    check.expect(affine_mul(Q - 1, G) == affine_neg(G), "(q - 1) G")

    # A prime q in the Hasse interval whose double exceeds it is the group order
    root_p = isqrt_floor(P)
    check.expect(P + 1 - 2 * (root_p + 1) <= Q <= P + 1 + 2 * (root_p + 1) and
                 2 * Q > P + 1 + 2 * (root_p + 1), "cofactor 1 from the Hasse bound")

    check.expect(is_square_x(P - 1) and not is_square_x(0), "x = 0 has no point")

    for name, m, table in (("p", P, P_MONT), ("q", Q, Q_MONT)):
        ninv = table["ninv"]
        check.expect((m * ninv + 1) % 2**WORD_BITS == 0, "%s: ninv" % name)
        check.expect(mont_mul(1, table["r2"], m, ninv) == table["r1"], "%s: R^2" % name)
        check.expect(mont_mul(table["r2"], table["r2"], m, ninv) == table["r3"],
                     "%s: R^3" % name)
        check.expect((table["nr2"] + table["r2"]) % m == 0, "%s: -R^2" % name)
        check.expect(mont_mul(table["r1"], 1, m, ninv) == 1, "%s: R" % name)
    check.expect(inverse(GY) * GY % P == 1 and pow(3, P - 2, P) * 3 % P == 1,
                 "inversion exponent")


def check_field(check, rng):
    for _ in range(200):
        a, b = rng.getrandbits(256), below(rng, P)
        check.expect(mont_mul(a, b, P, P_MONT["ninv"]) == a * b * pow(R, -1, P) % P,
                     "Montgomery product mod p")
        a, b = rng.getrandbits(256), below(rng, Q)
        check.expect(mont_mul(a, b, Q, Q_MONT["ninv"]) == a * b * pow(R, -1, Q) % Q,
                     "Montgomery product mod q")
    check.expect(mont_mul(R - 1, P - 1, P, P_MONT["ninv"]) ==
                 (R - 1) * (P - 1) * pow(R, -1, P) % P, "Montgomery product at the top")

    values = [0, 1, 4, P - 1, ROOT, ROOT16_BASE] + [below(rng, P) for _ in range(120)]
    for value in values:
        square = value * value % P
        root = windowed_sqrt(square)
        check.expect(root is not None and root * root % P == square,
                     "windowed root of %x" % square)
        plain = sqrt_mod(value)
        check.expect((windowed_sqrt(value) is None) == (plain is None),
                     "windowed root verdict of %x" % value)
    for _ in range(50):
        value = below(rng, P)
        check.expect(mont_mul(to_mont(value), 1, P, P_MONT["ninv"]) == value,
                     "Montgomery form")


def check_formula_counts(check):
    point = projective(G)
    for name, function, operands, count in (
            ("full addition", add_full, (point, point), 12),
            ("mixed addition", add_mixed, (point, G), 11),
            ("doubling", double, (point,), 8)):
        FP.products = 0
        function(*operands)
        check.expect(FP.products == count,
                     "%s takes %d products" % (name, FP.products))
    check.expect(all(FP.mul_b3(a) == B3 * a % P for a in (0, 1, P - 1, GY)), "mul_b3")


def check_formulas(check, rng):
    def expect_point(result, expected, text):
        check.expect(projective_on_curve(result), text + ": not on the curve")
        check.expect(normalize(result) == expected, text + ": wrong point")

    def random_z():
        return 1 + below(rng, P - 1)

    identities = [(0, 1, 0), (0, random_z(), 0), (0, P - 1, 0)]
    points = [G, affine_neg(G)] + [random_point(rng) for _ in range(30)]
    for first in points:
        second = random_point(rng)
        expected = affine_add(first, second)
        a, b = projective(first, random_z()), projective(second, random_z())
        expect_point(add_full(a, b), expected, "full addition")
        expect_point(add_full(b, a), expected, "full addition swapped")
        expect_point(add_mixed(a, second), expected, "mixed addition")
        expect_point(add_full(a, projective(first, random_z())),
                     affine_add(first, first), "full addition of P + P")
        expect_point(add_mixed(a, first), affine_add(first, first),
                     "mixed addition of P + P")
        expect_point(add_full(a, projective(affine_neg(first), random_z())), None,
                     "full addition of P + (-P)")
        expect_point(add_mixed(a, affine_neg(first)), None, "mixed addition of P + (-P)")
        expect_point(double(a), affine_add(first, first), "doubling")
        for identity in identities:
            expect_point(add_full(identity, a), first, "full addition of O + P")
            expect_point(add_full(a, identity), first, "full addition of P + O")
            expect_point(add_mixed(identity, first), first, "mixed addition of O + P")
    for first in identities:
        expect_point(double(first), None, "doubling of the identity")
        for second in identities:
            expect_point(add_full(first, second), None, "full addition of O + O")


def check_records(check, records):
    """Every record against a second path: projective formulas, Montgomery
    reduction and the windowed root."""
    for kind, fields in records:
        label = "%s %s" % (kind, fields[0][:16])
        if kind == "valid":
            data = bytes.fromhex(fields[0])
            point, reason = decode(data)
            expected = (int(fields[1], 16), int(fields[2], 16))
            check.expect(point == expected and reason is None, label + ": decode")
            check.expect(on_curve(expected) and encode(expected) == data,
                         label + ": re-encode")
            check.expect(windowed_sqrt(expected[0]**3 + B) in
                         (expected[1], P - expected[1]), label + ": windowed root")
        elif kind == "invalid":
            data = bytes.fromhex(fields[0])
            check.expect(decode(data) == (None, fields[1]), label + ": reason")
            value = int.from_bytes(data, "little")
            x = value & X_MASK
            if fields[1] == "nonsquare":
                check.expect(windowed_sqrt(x**3 + B) is None, label + ": windowed root")
        elif kind == "add":
            operands = []
            for text in fields[:2]:
                data = bytes.fromhex(text)
                point = None if data == IDENTITY_ENCODING else decode(data)[0]
                check.expect(data == IDENTITY_ENCODING or point is not None,
                             label + ": operand")
                operands.append(point)
            result = add_full(projective(operands[0], 7), projective(operands[1], 11))
            check.expect(projective_on_curve(result), label + ": projective sum")
            check.expect(encode(normalize(result)).hex() == fields[2],
                         label + ": projective sum disagrees")
            if operands[1] is not None:
                result = add_mixed(projective(operands[0], 13), operands[1])
                check.expect(encode(normalize(result)).hex() == fields[2],
                             label + ": mixed sum disagrees")
        elif kind == "mul":
            k = int(fields[0], 16)
            point, _ = decode(bytes.fromhex(fields[1]))
            result = projective_mul(k % Q, point, start=5)
            check.expect(projective_on_curve(result), label + ": projective product")
            check.expect(encode(normalize(result)).hex() == fields[2],
                         label + ": projective product disagrees")
            unreduced = normalize(projective_mul(k, point))
            check.expect(encode(unreduced).hex() == fields[2],
                         label + ": unreduced k disagrees")
            if k % Q:
                check.expect(encode(normalize(mixed_mul(k % Q, point, start=3))).hex() ==
                             fields[2], label + ": mixed product disagrees")
        elif kind == "reduce":
            value = int(fields[0], 16)
            check.expect(mont_reduce_512(value) == int(fields[1], 16),
                         label + ": Montgomery reduction disagrees")


def self_check(seed, records):
    check = Checker()
    rng = random.Random(seed + 1)
    check_constants(check)
    check_field(check, rng)
    check_formula_counts(check)
    check_formulas(check, rng)
    check_records(check, records)
    kinds = {kind for kind, _ in records}
    check.expect(kinds == {"const", "valid", "invalid", "add", "mul", "reduce"},
                 "record kinds %s" % sorted(kinds))
    return check.errors


# =============================================================================
# pasta_curves cross-check
# =============================================================================

def crate_requests(records):
    """(request, expected line or None) for the crate program."""
    requests = [("const", None)]
    for kind, fields in records:
        line = " ".join([kind] + fields)
        if kind in ("valid", "invalid"):
            requests.append(("decode %s" % fields[0], line))
        elif kind == "add":
            requests.append(("add %s %s" % tuple(fields[:2]), line))
        elif kind == "mul":
            requests.append(("mul %s %s" % tuple(fields[:2]), line))
        elif kind == "reduce":
            requests.append(("reduce %s" % fields[0], line))
    return requests


def crate_lines(requests, build):
    build = build.resolve()
    work = build / CRATE_NAME
    work.mkdir(parents=True, exist_ok=True)
    shutil.copy2(CRATE_DIR / "Cargo.toml", work / "Cargo.toml")
    shutil.copytree(CRATE_DIR / "src", work / "src", dirs_exist_ok=True)
    env = dict(os.environ, CARGO_TARGET_DIR=str(build / "target"))
    subprocess.run(["cargo", "build", "--release", "--quiet", "-j", "2"],
                   cwd=work, env=env, check=True)
    program = build / "target" / "release" / CRATE_NAME
    text = "".join(request + "\n" for request, _ in requests)
    result = subprocess.run([str(program)], input=text, capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def compare_crate(records, build):
    requests = crate_requests(records)
    try:
        lines = crate_lines(requests, build)
    except (OSError, subprocess.CalledProcessError) as error:
        print("pasta_curves program failed: %s" % error)
        return 1

    failures = 0
    ours = dict((fields[0], fields[1]) for kind, fields in records if kind == "const")
    crate_consts = [line.split() for line in lines if line.startswith("const ")]
    others = [line for line in lines if not line.startswith("const ")]
    agreed = 0
    for _, name, value in crate_consts:
        if ours.get(name) == value:
            agreed += 1
        else:
            print("crate disagrees on const %s\n  script %s\n  crate  %s" %
                  (name, ours.get(name), value))
            failures += 1
    print("pasta_curves: %d of %d constants agree (%d constants not given by the crate)" %
          (agreed, len(crate_consts), len(ours) - len(crate_consts)))

    expected = [line for _, line in requests[1:]]
    if len(others) != len(expected):
        print("the crate gave %d lines for %d requests" % (len(others), len(expected)))
        failures += 1
    matches = 0
    for mine, crate in zip(expected, others):
        if mine == crate:
            matches += 1
        else:
            print("crate disagrees\n  script %s\n  crate  %s" % (mine, crate))
            failures += 1
    print("pasta_curves: %d of %d records agree" % (matches, len(expected)))
    return failures


def main():
    parser = argparse.ArgumentParser(description=DESCRIPTION)
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--out", type=pathlib.Path, default=CASES_DIR / VECTOR_FILE)
    parser.add_argument("--check", action="store_true",
                        help="compare with the file on disk, write nothing")
    parser.add_argument("--crate", action="store_true",
                        help="also compare with the program in dv/scripts/pallas_vectors "
                             "(needs cargo)")
    parser.add_argument("--crate-build", type=pathlib.Path,
                        default=pathlib.Path(tempfile.gettempdir()) / CRATE_NAME,
                        help="build folder of the crate program")
    args = parser.parse_args()

    records = build_records(args.seed)
    text = vector_text(args.seed, records)
    failures = 0
    for error in self_check(args.seed, records):
        print("self-check: " + error)
        failures += 1

    if args.check:
        if not args.out.exists() or args.out.read_text() != text:
            print("%s differs from the generated text" % args.out)
            failures += 1
    elif failures == 0:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)

    if args.crate:
        failures += compare_crate(records, args.crate_build)

    counts = {}
    for kind, _ in records:
        counts[kind] = counts.get(kind, 0) + 1
    print("records: " + ", ".join("%s %d" % item for item in counts.items()))
    if failures:
        print("%d failures" % failures)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
