#!/usr/bin/env python3
# =============================================================================
# gen_pedersen_vectors.py : windowed Pedersen hash vectors for PEDHASH
# =============================================================================
"""Write the PEDHASH vectors of dv/tests/cases/pedersen_*.txt.

The Sapling Pedersen hash, the windowed Pedersen commitment and their
generators follow the Zcash Protocol Specification, sections 5.4.1.3 (Merkle
Tree Hash Function), 5.4.1.6 (DiversifyHash), 5.4.1.7 (Pedersen Hash
Function), 5.4.8.2 (Windowed Pedersen commitments), 5.4.9.3 (Jubjub), 5.4.9.4
(Coordinate Extractor for Jubjub) and 5.4.9.5 (Group Hash into Jubjub), as
numbered in the editions since NU5. Ed25519 follows RFC 8032. Each file
describes its own format in its header.
"""
import argparse
import hashlib
import os
import pathlib
import random
import shutil
import subprocess
import sys
import tempfile

DEFAULT_SEED = 24
SCRIPT_DIR = pathlib.Path(__file__).resolve().parent
CASES_DIR = SCRIPT_DIR.parent / "tests" / "cases"
CRATE_DIR = SCRIPT_DIR / "sapling_vectors"

MAX_BASES = 8
MAX_BITS = 1512
CHUNKS_PER_SEGMENT = 63
SEGMENT_BITS = 3 * CHUNKS_PER_SEGMENT
ID_R = 8
ID_NONE = 255

URS = b"096b36a5804bfacef1691e173c366a47ff5ba84a44f26ddd7e8d9f79d5b42df0"
PERSON_HASH = b"Zcash_PH"
PERSON_DIVERSIFY = b"Zcash_gd"
PERSON_VALUE = b"Zcash_cv"
# Ed25519 has no Sapling bases, so its bases come from the same group hash
# under a personalization of this project's own
PERSON_ED25519 = b"Bdl_PHed"

CURVE_ED25519 = 0
CURVE_JUBJUB = 1


# =============================================================================
# Curves
# =============================================================================

class Curve:
    """Twisted Edwards curve -x^2 + y^2 = 1 + d x^2 y^2 in extended coordinates."""

    def __init__(self, code, name, p, d, order):
        self.code = code
        self.name = name
        self.p = p
        self.d = d % p
        self.d2 = 2 * self.d % p
        self.order = order
        self.base = None
        self.identity = (0, 1, 1, 0)

    def point(self, x, y):
        return (x % self.p, y % self.p, 1, x * y % self.p)

    def add(self, first, second):
        p = self.p
        x1, y1, z1, t1 = first
        x2, y2, z2, t2 = second
        a = (y1 - x1) * (y2 - x2) % p
        b = (y1 + x1) * (y2 + x2) % p
        c = t1 * self.d2 * t2 % p
        d = 2 * z1 * z2 % p
        e, f, g, h = b - a, d - c, d + c, b + a
        return (e * f % p, g * h % p, f * g % p, e * h % p)

    def mul(self, point, k):
        assert k >= 0
        result = self.identity
        addend = point
        while k:
            if k & 1:
                result = self.add(result, addend)
            addend = self.add(addend, addend)
            k >>= 1
        return result

    def affine(self, point):
        x, y, z, _ = point
        inverse = pow(z, self.p - 2, self.p)
        return (x * inverse % self.p, y * inverse % self.p)

    def equal(self, first, second):
        return self.affine(first) == self.affine(second)

    def is_identity(self, point):
        return self.affine(point) == (0, 1)

    def on_curve(self, point):
        x, y = self.affine(point)
        p = self.p
        return (-x * x + y * y - 1 - self.d * x * x * y * y) % p == 0

    def encode(self, point):
        x, y = self.affine(point)
        return (y | (x & 1) << 255).to_bytes(32, "little")

    def decode(self, data):
        """abst_J of the specification on Jubjub, RFC 8032 decoding on Ed25519."""
        value = int.from_bytes(data, "little")
        y = value & ((1 << 255) - 1)
        sign = value >> 255
        if y >= self.p:
            return None
        x = sqrt_mod((y * y - 1) * pow(self.d * y * y + 1, self.p - 2, self.p)
                     % self.p, self.p)
        if x is None:
            return None
        if x == 0 and sign and self.code == CURVE_ED25519:
            return None
        if x & 1 != sign:
            x = -x % self.p
        return self.point(x, y)


def sqrt_mod(value, p):
    """Tonelli-Shanks square root, None for a nonsquare."""
    value %= p
    if value == 0:
        return 0
    if pow(value, (p - 1) // 2, p) != 1:
        return None
    q, s = p - 1, 0
    while q % 2 == 0:
        q, s = q // 2, s + 1
    z = 2
    while pow(z, (p - 1) // 2, p) != p - 1:
        z += 1
    m, c, t, root = s, pow(z, q, p), pow(value, q, p), pow(value, (q + 1) // 2, p)
    while t != 1:
        i, square = 0, t
        while square != 1:
            square, i = square * square % p, i + 1
        b = pow(c, 1 << (m - i - 1), p)
        m, c, t, root = i, b * b % p, t * b * b % p, root * b % p
    return root


# Jubjub, specification section 5.4.9.3 (q_J is the BLS12-381 scalar field)
JUBJUB_P = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001
JUBJUB_L = 6554484396890773809930967563523245729705921265872317281365359162392183254199
JUBJUB = Curve(CURVE_JUBJUB, "Jubjub", JUBJUB_P,
               -10240 * pow(10241, JUBJUB_P - 2, JUBJUB_P), JUBJUB_L)

# Ed25519, RFC 8032 section 5.1
ED25519_P = 2**255 - 19
ED25519_L = 2**252 + 27742317777372353535851937790883648493
ED25519 = Curve(CURVE_ED25519, "Ed25519", ED25519_P,
                -121665 * pow(121666, ED25519_P - 2, ED25519_P), ED25519_L)
ED25519.base = ED25519.point(
    15112221349535400772501151409588531511454012693041857206046113283949847762202,
    46316835694926478169428394003475163141307993866256225615783033603165251855960)

COFACTOR = 8


# =============================================================================
# Group hash, specification section 5.4.9.5
# =============================================================================

def group_hash(curve, person, message):
    digest = hashlib.blake2s(URS + message, digest_size=32, person=person).digest()
    point = curve.decode(digest)
    if point is None:
        return None
    point = curve.mul(point, COFACTOR)
    if curve.is_identity(point):
        return None
    return point


def find_group_hash(curve, person, message):
    for counter in range(256):
        point = group_hash(curve, person, message + bytes([counter]))
        if point is not None:
            return point
    raise ValueError("no group hash for %r %r" % (person, message))


def generators(curve):
    """G_0 to G_7 from the tags I2LEOSP_32(i), then R from the tag "r"."""
    person = PERSON_HASH if curve is JUBJUB else PERSON_ED25519
    points = [find_group_hash(curve, person, i.to_bytes(4, "little"))
              for i in range(MAX_BASES)]
    points.append(find_group_hash(curve, person, b"r"))
    return points


# =============================================================================
# Pedersen hash, specification sections 5.4.1.7 and 5.4.8.2
# =============================================================================

def message_bits(data, length):
    return [(data[k // 8] >> (k % 8)) & 1 for k in range(length)]


def pack_bits(bits):
    data = bytearray((len(bits) + 7) // 8)
    for k, bit in enumerate(bits):
        data[k // 8] |= bit << (k % 8)
    return bytes(data)


def segment_scalars(bits):
    """<M_i> of each segment, signed."""
    padded = list(bits) + [0] * (-len(bits) % 3)
    scalars = []
    for start in range(0, len(padded), SEGMENT_BITS):
        segment = padded[start:start + SEGMENT_BITS]
        total = 0
        for j in range(len(segment) // 3):
            s0, s1, s2 = segment[3 * j:3 * j + 3]
            total += (1 - 2 * s2) * (1 + s0 + 2 * s1) * 16**j
        scalars.append(total)
    return scalars


def magnitude_pair(bits, segment):
    """P_i and N_i of the segment decoder: field j holds e_j + 4 and 4."""
    positive = negative = 0
    for j in range(CHUNKS_PER_SEGMENT):
        first = SEGMENT_BITS * segment + 3 * j
        if first >= len(bits):
            break
        s0, s1, s2 = (bits[k] if k < len(bits) else 0
                      for k in range(first, first + 3))
        value = (1 - 2 * s2) * (1 + s0 + 2 * s1)
        positive |= (value + 4) << (4 * j)
        negative |= 4 << (4 * j)
    return positive, negative


def pedersen_point(curve, bases, bits, r=None):
    """Sum of <M_i> G_i, plus r R for a commitment (R is the last base)."""
    scalars = segment_scalars(bits)
    result = curve.identity
    for i, scalar in enumerate(scalars):
        positive, negative = magnitude_pair(bits, i)
        assert positive - negative == scalar
        assert positive < 2**252 and negative < 2**252
        result = curve.add(result, curve.mul(bases[i], scalar % curve.order))
    if r is not None:
        result = curve.add(result, curve.mul(bases[len(scalars)], r % curve.order))
    return result


# =============================================================================
# Vector lines
# =============================================================================

def segment_count(length):
    return (length + SEGMENT_BITS - 1) // SEGMENT_BITS


def vector_line(label, curve, points, length, data, r):
    """One line of pedersen_sapling.txt or pedersen_random.txt."""
    segments = segment_count(length)
    commit = int(r is not None)
    ids = list(range(segments)) + [ID_R] * commit
    bases = [points[i] for i in ids]
    point = pedersen_point(curve, bases, message_bits(data, length), r)
    x = curve.affine(point)[0]
    assert curve.equal(curve.decode(curve.encode(point)), point)

    ids += [ID_NONE] * (MAX_BASES - len(ids))
    encodings = [curve.encode(base).hex() for base in bases]
    encodings += ["00" * 32] * (MAX_BASES - len(encodings))
    fields = [label, str(curve.code), str(length), str(segments), str(commit),
              "%064x" % (r or 0), data.hex(), curve.encode(point).hex(),
              "%064x" % x]
    fields += [str(i) for i in ids] + encodings
    return " ".join(fields)


def below(rng, bound):
    bits = bound.bit_length()
    while True:
        value = rng.getrandbits(bits)
        if value < bound:
            return value


def between(rng, low, high):
    return low + below(rng, high - low + 1)


def fill_message(rng, length, pattern, past):
    """ceil(N/8) bytes: bits below N by pattern, bits past N by past."""
    data = bytearray((length + 7) // 8)
    for k in range(len(data) * 8):
        bit = {"zeros": 0, "ones": 1}.get(pattern if k < length else past)
        if bit is None:
            bit = rng.getrandbits(1)
        data[k // 8] |= bit << (k % 8)
    return bytes(data)


# =============================================================================
# Sapling inputs
# =============================================================================

def diversify_hash(d):
    return group_hash(JUBJUB, PERSON_DIVERSIFY, d)


def note_commit_bits(d, pk_d, value):
    g_d = JUBJUB.encode(diversify_hash(d))
    return ([1] * 6 + message_bits(value.to_bytes(8, "little"), 64) +
            message_bits(g_d, 256) + message_bits(pk_d, 256))


def merkle_bits(level, left, right):
    return (message_bits(bytes([level]), 6) + message_bits(left, 255) +
            message_bits(right, 255))


# Published NoteCommit values from the Zcash test vectors for Sapling key
# components: d, pk_d, v, rcm and cm_u, byte strings with byte 0 first
PUBLISHED_NOTES = [
    ("f19d9b797e39f337445839",
     "db4cd2b0aac4f7eb8ca131f16567c445a9555126d3c29f14e3d776e841ae7415",
     0,
     "39176dac39ace4980ecc8d778e89860255ec3615060000000000000000000000",
     "cb3cf9153270d57eb914c6c2bcc01850c9fed44fce0806278f083ef2dd076439"),
    ("aef180f6e34e354b888f81",
     "a6b13ea336ddb7a67bb09a0e68e9d3cfb39210831ea3a296ba09a922060fd38b",
     12227227834928555328,
     "478ba0ee6e1a75b600036f26f18b7015ab556beddf8b960238869f89dd804e06",
     "b57893500bfb85df2e8b01ac452f89e10e266bcfa31c31b29a53ae72cad46950"),
    ("7599f0bf9b57cd2dc299b6",
     "66141739514b28f05def8a18eeee5eed4d44c6225c3c65d88dd9907708012f5a",
     6007711596147559040,
     "147cf2b51b4c7c63cb77b99e8b783e5b5111db0a7ca04d6c014a1d7da83bae0a",
     "db85a70a98437f73167fc332d5b7b7408296661770b101b0aa87839f4e55f151"),
]

# Published group hash outputs from the Zcash test vectors for Sapling
# generators (repr_J, byte 0 first)
PUBLISHED_BASES = [
    (PERSON_HASH, b"r",
     "ac776c796563fcd44cc49cfaea8bb796952c266e47779d94574c10ad01754b11"),
    (PERSON_VALUE, b"v",
     "d7c86706f5817aa718cd1cfad03233bcd64a7789fd9422d3b17af6823a7e6ac6"),
    (PERSON_VALUE, b"r",
     "8b6a0b38b9faae3c3b803b47b0f146ad50ab221e6e2afbe6dbde45cba9d381ed"),
    (PERSON_HASH, (0).to_bytes(4, "little"),
     "ca3c2432d4abbf7732464ec08b2e47f95edc7e836b16c979571b52d3a2879ea8"),
    (PERSON_HASH, (1).to_bytes(4, "little"),
     "9118bf4e3cc50d7be8d3fa98ebbe3a1f25d901c0421189f733fe435b7f8c5d01"),
    (PERSON_HASH, (2).to_bytes(4, "little"),
     "57d493972c50ed8098b484177f2ab28b53e88c8e6ca400e09eee4ed200152eb6"),
    (PERSON_HASH, (3).to_bytes(4, "little"),
     "e97035a3ec4b7184856a1fa1a1af0351b747d9d8cb0a0791d8ca564b0ce47e2f"),
]


def random_note(rng):
    """A valid address: g_d from a random diversifier, pk_d = [ivk] g_d."""
    while True:
        d = bytes(rng.getrandbits(8) for _ in range(11))
        g_d = diversify_hash(d)
        if g_d is not None:
            break
    ivk = 1 + below(rng, 2**251 - 1)
    pk_d = JUBJUB.encode(JUBJUB.mul(g_d, ivk))
    return d, pk_d


def sapling_requests(rng):
    """NoteCommit and MerkleCRH inputs as (kind, fields)."""
    requests = []
    for d, pk_d, value, rcm, _ in PUBLISHED_NOTES:
        requests.append(("note", (bytes.fromhex(d), bytes.fromhex(pk_d), value,
                                  int.from_bytes(bytes.fromhex(rcm), "little"))))
    for value in (0, 2**64 - 1, None, None, None):
        d, pk_d = random_note(rng)
        if value is None:
            value = rng.getrandbits(64)
        requests.append(("note", (d, pk_d, value, below(rng, JUBJUB_L))))

    uncommitted = (1).to_bytes(32, "little")
    requests.append(("merkle", (0, uncommitted, uncommitted)))
    requests.append(("merkle", (31, (JUBJUB_P - 1).to_bytes(32, "little"),
                                bytes(32))))
    for _ in range(6):
        level = below(rng, 32)
        left, right = (below(rng, JUBJUB_P).to_bytes(32, "little")
                       for _ in range(2))
        requests.append(("merkle", (level, left, right)))
    return requests


def request_text(kind, fields):
    """The request line that the crate program reads."""
    if kind == "note":
        d, pk_d, value, rcm = fields
        return "note %s %s %d %s" % (d.hex(), pk_d.hex(), value,
                                     rcm.to_bytes(32, "little").hex())
    level, left, right = fields
    return "merkle %d %s %s" % (level, left.hex(), right.hex())


def sapling_vector(points, kind, fields):
    if kind == "note":
        d, pk_d, value, rcm = fields
        bits = note_commit_bits(d, pk_d, value)
        return vector_line("note", JUBJUB, points, len(bits), pack_bits(bits), rcm)
    level, left, right = fields
    bits = merkle_bits(level, left, right)
    return vector_line("merkle", JUBJUB, points, len(bits), pack_bits(bits), None)


def sapling_comment(kind, fields):
    if kind == "note":
        d, pk_d, value, rcm = fields
        return ("# NoteCommit d %s g_d %s pk_d %s v %d rcm %064x" %
                (d.hex(), JUBJUB.encode(diversify_hash(d)).hex(), pk_d.hex(),
                 value, rcm))
    level, left, right = fields
    return ("# MerkleCRH level %d left %064x right %064x" %
            (level, int.from_bytes(left, "little"),
             int.from_bytes(right, "little")))


# =============================================================================
# Files
# =============================================================================

LINE_FORMAT = """\
# One vector a line, fields separated by spaces. Lines starting with # are comments.
#   label curve N S c r message encoding x id0 .. id7 base0 .. base7
# label     {labels}
# curve     0 Ed25519, 1 Jubjub (the descriptor's curve byte)
# N         message length in bits, decimal
# S         segment count ceil(N/189), decimal
# c         1 for a commitment (base S is R), else 0
# r         scalar of R below l, 256-bit number in hex, 0 when c = 0
# message   ceil(N/8) bytes in hex, byte 0 first, bit k of M in bit k mod 8 of byte k/8
# encoding  expected result point, its 32-byte encoding in hex, byte 0 first
# x         expected affine x (Sapling's u, Extract_J), 256-bit number in hex
# id0..id7  generator of base k in pedersen_generators.txt (0 to 7 G_k, 8 R, 255 unused)
# base0..7  encoding of base k, 32 bytes in hex, byte 0 first (zero when unused)
# Numbers are 64 hex digits, most significant first. Byte strings give byte 0 first.
"""


def generator_file(seed, curve_points):
    lines = [
        "# Generated by dv/scripts/gen_pedersen_vectors.py --seed %d. Do not edit." % seed,
        "# Windowed Pedersen hash generators, one a line:",
        "#   curve id name encoding x y",
        "# curve     0 Ed25519, 1 Jubjub",
        "# id        0 to 7 the segment generators G_0 to G_7, 8 the commitment base R",
        "# encoding  32 bytes in hex, byte 0 first (y little-endian, sign of x in bit 255)",
        "# x, y      affine coordinates, 256-bit numbers in hex, most significant first",
        "# Jubjub: G_i = FindGroupHash(\"Zcash_PH\", I2LEOSP_32(i)) and",
        "# R = FindGroupHash(\"Zcash_PH\", \"r\") (Zcash Protocol Specification, sections",
        "# 5.4.1.7 and 5.4.8.2). NoteCommit takes G_0 to G_3 and R, MerkleCRH G_0 to",
        "# G_2. G_4 to G_7 follow the same rule beyond what Sapling uses.",
        "# Ed25519: the same group hash on Ed25519 (RFC 8032 decoding, cofactor 8)",
        "# with the BLAKE2s personalization \"Bdl_PHed\", the same 64-byte URS prefix",
        "# and the same tags.",
    ]
    for curve, points in curve_points:
        for index, point in enumerate(points):
            name = "R" if index == ID_R else "G%d" % index
            x, y = curve.affine(point)
            lines.append("%d %d %s %s %064x %064x" % (
                curve.code, index, name, curve.encode(point).hex(), x, y))
    return "\n".join(lines) + "\n"


def sapling_file(seed, points, requests):
    lines = [
        "# Generated by dv/scripts/gen_pedersen_vectors.py --seed %d. Do not edit." % seed,
        "# Sapling NoteCommit (N = 582: six ones, v in 64 bits, repr_J(g_d), repr_J(pk_d);",
        "# S = 4, c = 1, r = rcm) and MerkleCRH (N = 516: the 6-bit level, which is",
        "# MerkleDepth - 1 - layer, then left and right in 255 bits each; S = 3, c = 0)",
        "# on Jubjub. The comment above each vector gives its inputs. The first three",
        "# NoteCommit vectors are published Zcash test vectors. Every vector line is",
        "# also produced by the sapling-crypto crate (the script's --crate step).",
    ]
    lines += LINE_FORMAT.format(labels="note (NoteCommit) or merkle (MerkleCRH)").splitlines()
    for kind, fields in requests:
        lines.append(sapling_comment(kind, fields))
        lines.append(sapling_vector(points, kind, fields))
    return "\n".join(lines) + "\n"


def random_cases(rng):
    """(label, N, c, pattern below N, fill past N)"""
    cases = []
    for segments in range(1, MAX_BASES + 1):
        for commit in (0, 1):
            if segments + commit > MAX_BASES:
                continue
            for _ in range(3):
                length = between(rng, SEGMENT_BITS * (segments - 1) + 1,
                                 SEGMENT_BITS * segments)
                cases.append(("rand", length, commit, "random", "random"))
    for length in (1, 2, 4, 8, 188, 190, 1324):
        cases.append(("dr24", length, 0, "random", "ones"))
    for length in (189, 378, 1323):
        cases.append(("edge", length, 1, "random", "ones"))
    cases.append(("edge", MAX_BITS, 0, "random", "ones"))
    for pattern in ("zeros", "ones"):
        cases.append((pattern, MAX_BITS, 0, pattern, "ones"))
        cases.append((pattern, 1323, 1, pattern, "ones"))
    return cases


def random_vectors(rng, curve_points):
    """(curve, label, N, c, message, r, line) of every random vector"""
    vectors = []
    for label, length, commit, pattern, past in random_cases(rng):
        for curve, points in curve_points:
            data = fill_message(rng, length, pattern, past)
            r = 1 + below(rng, curve.order - 1) if commit else None
            line = vector_line(label, curve, points, length, data, r)
            vectors.append((curve, label, length, commit, data, r, line))
    return vectors


def random_file(seed, vectors):
    lines = [
        "# Generated by dv/scripts/gen_pedersen_vectors.py --seed %d. Do not edit." % seed,
        "# Windowed Pedersen hash vectors on both curves over the bases of",
        "# pedersen_generators.txt. Bits past N in the last message byte are random",
        "# for label rand and ones for every other label, and must not change the",
        "# result. Bits below N are random, except all zeros for label zeros and",
        "# all ones for label ones. The Jubjub vectors of N >= 6 and S <= 6 are also",
        "# produced by the sapling-crypto crate (the script's --crate step).",
    ]
    lines += LINE_FORMAT.format(
        labels="rand (random N within S), dr24 (DR24 lengths), edge (segment edges "
               "and N = 1512), zeros or ones (bit patterns)").splitlines()
    lines += [vector[-1] for vector in vectors]
    return "\n".join(lines) + "\n"


def crate_hash_requests(vectors):
    """Random Jubjub vectors within the crate's six generators."""
    requests = []
    for curve, label, length, commit, data, r, line in vectors:
        if curve is JUBJUB and length >= 6 and segment_count(length) <= 6:
            requests.append(("hash %s %d %d %s %s" % (
                label, length, commit, (r or 0).to_bytes(32, "little").hex(),
                data.hex()), line))
    return requests


def build_files(seed):
    rng = random.Random(seed)
    curve_points = [(ED25519, generators(ED25519)), (JUBJUB, generators(JUBJUB))]
    jubjub_points = curve_points[1][1]
    requests = sapling_requests(rng)
    sapling_text = sapling_file(seed, jubjub_points, requests)
    vectors = random_vectors(rng, curve_points)
    files = {
        "pedersen_generators.txt": generator_file(seed, curve_points),
        "pedersen_sapling.txt": sapling_text,
        "pedersen_random.txt": random_file(seed, vectors),
    }
    sapling_lines = [line for line in sapling_text.splitlines()
                     if not line.startswith("#")]
    crate_requests = [(request_text(kind, fields), line)
                      for (kind, fields), line in zip(requests, sapling_lines)]
    crate_requests += crate_hash_requests(vectors)
    return files, curve_points, crate_requests


# =============================================================================
# Checks
# =============================================================================

def probable_prime(value):
    return all(pow(base, value - 1, value) == 1 for base in (2, 3, 5, 7, 11, 13))


def self_check(curve_points):
    errors = []

    def expect(condition, text):
        if not condition:
            errors.append(text)

    # Constants
    for curve in (JUBJUB, ED25519):
        expect(probable_prime(curve.p) and probable_prime(curve.order),
               "%s: p or l not prime" % curve.name)
        expect(pow(curve.d, (curve.p - 1) // 2, curve.p) == curve.p - 1,
               "%s: d is a square" % curve.name)
        expect(pow(-1 % curve.p, (curve.p - 1) // 2, curve.p) == 1,
               "%s: a = -1 is not a square" % curve.name)
    expect(JUBJUB.d * 10241 % JUBJUB_P == -10240 % JUBJUB_P, "Jubjub: d")
    expect(JUBJUB_L.bit_length() == 252, "Jubjub: l")

    # Ed25519 base point of RFC 8032: y = 4/5, on the curve, of order l
    base = ED25519.base
    expect(ED25519.affine(base)[1] == 4 * pow(5, ED25519_P - 2, ED25519_P) % ED25519_P,
           "Ed25519: y of B")
    expect(ED25519.on_curve(base), "Ed25519: B not on the curve")
    expect(ED25519.encode(base).hex() == "58" + "66" * 31, "Ed25519: encoding of B")
    expect(ED25519.is_identity(ED25519.mul(base, ED25519_L)), "Ed25519: l B")

    # Ed25519 arithmetic against the public keys of ed25519_vectors.txt
    keys = [line.split() for line in
            (CASES_DIR / "ed25519_vectors.txt").read_text().splitlines()
            if line and not line.startswith("#")][:4]
    expect(len(keys) == 4, "Ed25519: no public-key vectors")
    for _, scalar, public in keys:
        expect(ED25519.encode(ED25519.mul(base, int(scalar, 16))).hex() == public,
               "Ed25519: k B disagrees with public key %s" % public[:16])

    # Group order h l: any decoded point times 8 l is the identity
    for curve in (JUBJUB, ED25519):
        counter = 0
        point = None
        while point is None:
            point = curve.decode(hashlib.sha256(b"%d" % counter).digest())
            counter += 1
        expect(curve.is_identity(curve.mul(point, COFACTOR * curve.order)),
               "%s: 8 l P" % curve.name)

    # Every base: on the curve, of order l, not the identity, encoding decodes
    for curve, points in curve_points:
        for index, point in enumerate(points):
            label = "%s base %d" % (curve.name, index)
            expect(curve.on_curve(point), label + " not on the curve")
            expect(not curve.is_identity(point), label + " is the identity")
            expect(curve.is_identity(curve.mul(point, curve.order)), label + ": l P")
            decoded = curve.decode(curve.encode(point))
            expect(decoded is not None and curve.equal(decoded, point),
                   label + ": encoding does not decode")

    # Published Sapling bases and note commitments
    for person, tag, encoding in PUBLISHED_BASES:
        point = find_group_hash(JUBJUB, person, tag)
        expect(JUBJUB.encode(point).hex() == encoding,
               "group hash %r %r disagrees with the published base" % (person, tag))
    jubjub_points = dict((curve, points) for curve, points in curve_points)[JUBJUB]
    for d, pk_d, value, rcm, cmu in PUBLISHED_NOTES:
        bits = note_commit_bits(bytes.fromhex(d), bytes.fromhex(pk_d), value)
        bases = jubjub_points[:4] + [jubjub_points[ID_R]]
        point = pedersen_point(JUBJUB, bases, bits,
                               int.from_bytes(bytes.fromhex(rcm), "little"))
        u = JUBJUB.affine(point)[0]
        expect(u.to_bytes(32, "little").hex() == cmu,
               "NoteCommit for d %s disagrees with the published cm_u" % d)

    # Missing chunks count nothing, a chunk of zeros counts +1
    expect(segment_scalars([0, 0, 0]) == [1], "chunk of zeros")
    expect(segment_scalars([1]) == [2] and segment_scalars([0, 0, 1]) == [-1],
           "padding of the last chunk")
    expect(segment_scalars([1, 1, 1] * 64) == [-4 * (16**63 - 1) // 15, -4],
           "segment split")
    expect(segment_scalars([0] * 190) == [(16**63 - 1) // 15, 1], "missing chunks")
    return errors


def crate_lines(requests, build):
    """Build the sapling-crypto program in build and run it on the requests."""
    work = build / "sapling_vectors"
    work.mkdir(parents=True, exist_ok=True)
    shutil.copy2(CRATE_DIR / "Cargo.toml", work / "Cargo.toml")
    shutil.copytree(CRATE_DIR / "src", work / "src", dirs_exist_ok=True)
    env = dict(os.environ, CARGO_TARGET_DIR=str(build / "target"))
    subprocess.run(["cargo", "build", "--release", "--quiet", "-j", "2"],
                   cwd=work, env=env, check=True)
    program = build / "target" / "release" / "sapling_vectors"
    text = "".join(request + "\n" for request in requests)
    result = subprocess.run([str(program)], input=text, capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def compare_crate(requests, build):
    ours = [line for _, line in requests]
    try:
        theirs = crate_lines([request for request, _ in requests], build)
    except (OSError, subprocess.CalledProcessError) as error:
        print("sapling-crypto program failed: %s" % error)
        return 1
    failures = 0
    if len(ours) != len(theirs):
        print("the crate gave %d lines for %d requests" % (len(theirs), len(ours)))
        failures += 1
    for request, mine, crate in zip(requests, ours, theirs):
        if mine != crate:
            print("crate disagrees on %s\n  script %s\n  crate  %s" %
                  (request[0][:60], mine, crate))
            failures += 1
    print("sapling-crypto: %d of %d vectors agree" %
          (sum(a == b for a, b in zip(ours, theirs)), len(ours)))
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--out", type=pathlib.Path, default=CASES_DIR)
    parser.add_argument("--check", action="store_true",
                        help="compare with the files on disk, write nothing")
    parser.add_argument("--crate", action="store_true",
                        help="also compare the Jubjub vectors with the program in "
                             "dv/scripts/sapling_vectors (needs cargo)")
    parser.add_argument("--crate-build", type=pathlib.Path,
                        default=pathlib.Path(tempfile.gettempdir()) / "sapling_vectors",
                        help="build folder of the crate program")
    args = parser.parse_args()

    files, curve_points, crate_requests = build_files(args.seed)
    failures = 0
    for text in self_check(curve_points):
        print("self-check: " + text)
        failures += 1

    for name, text in files.items():
        path = args.out / name
        if args.check:
            if not path.exists() or path.read_text() != text:
                print("%s differs from the generated text" % path)
                failures += 1
        elif failures == 0:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)

    if args.crate:
        failures += compare_crate(crate_requests, args.crate_build)

    if failures:
        print("%d failures" % failures)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
