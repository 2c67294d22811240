#!/usr/bin/env python3
# =============================================================================
# ucode_sim.py : instruction-level microcode simulator and checks
# =============================================================================
"""Instruction-level model of the micro-op sequencer and its issue timing."""
import hashlib
import pathlib
import random
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
PKG = ROOT / "rtl" / "bdl_pkg.sv"
TSQRT_PKG = ROOT / "rtl" / "bdl_tsqrt_pkg.sv"
R = 1 << 256


# =============================================================================
# Package parsing
# =============================================================================
def _int(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text)


class Package:
    """Enums, source codes, widths, struct layouts and curves of bdl_pkg."""

    def __init__(self, path=PKG):
        text = re.sub(r"//[^\n]*", "", pathlib.Path(path).read_text())
        self.enums = {}
        self.widths = {}
        self.consts = {}
        for match in re.finditer(r"localparam int unsigned (\w+)\s*=\s*([^;]+);", text):
            try:
                self.consts[match.group(1)] = _int(match.group(2))
            except ValueError:
                pass
        for match in re.finditer(r"typedef enum logic \[(\d+):0\] \{(.*?)\} (\w+);", text, re.S):
            members = {}
            for item in match.group(2).split(","):
                name, value = item.split("=")
                members[name.strip()] = _int(value)
            self.enums[match.group(3)] = members
            self.widths[match.group(3)] = int(match.group(1)) + 1
        for match in re.finditer(r"typedef enum logic \{(.*?)\} (\w+);", text, re.S):
            self.enums[match.group(2)] = {
                item.split("=")[0].strip(): _int(item.split("=")[1]) for item in match.group(1).split(",")}
            self.widths[match.group(2)] = 1
        for match in re.finditer(r"typedef logic \[(\d+):0\] (\w+);", text):
            self.widths[match.group(2)] = int(match.group(1)) + 1
        self.src = {m.group(1): _int(m.group(2))
                    for m in re.finditer(r"localparam src_t (\w+)\s*=\s*([^;]+);", text)}
        self.structs = {}
        for match in re.finditer(r"typedef struct packed \{(.*?)\} (\w+);", text, re.S):
            fields = []
            for line in match.group(1).split(";"):
                line = line.strip()
                if not line:
                    continue
                parts = line.split()
                name = parts[-1]
                kind = " ".join(parts[:-1])
                fields.append((name, kind))
            self.structs[match.group(2)] = fields
        self.curves = [self._curve(text, name) for name in
                       ("CURVE_ED25519_CFG", "CURVE_JUBJUB_CFG", "CURVE_PALLAS_CFG")]
        self.curve_modes = self._curve_modes(text)

    def width(self, kind):
        kind = kind.strip()
        if kind == "logic":
            return 1
        match = re.fullmatch(r"logic \[(\d+):0\]", kind)
        if match:
            return int(match.group(1)) + 1
        match = re.fullmatch(r"logic \[(\w+)-1:0\]", kind)
        if match and match.group(1) in self.consts:
            return self.consts[match.group(1)]
        if kind in self.widths:
            return self.widths[kind]
        if kind in self.structs:
            return sum(w for _, _, w in self.layout(kind))
        raise KeyError(kind)

    def layout(self, struct):
        """Fields as (name, lsb, width), the first declared field at the top."""
        fields = self.structs[struct]
        widths = [self.width(kind) for _, kind in fields]
        out = []
        lsb = sum(widths)
        for (name, _), width in zip(fields, widths):
            lsb -= width
            out.append((name, lsb, width))
        return out

    @staticmethod
    def _curve(text, name):
        start = text.index("localparam bdl_curve_t %s" % name)
        block = text[start:text.index("};", start)]
        values = [(m.group(1), _int(m.group(2))) for m in
                  re.finditer(r"(\w+):\s*(\d+'[hd][0-9a-fA-F_]+|'0)", block.replace("'0", "0'h0"))]
        keys = ["p", "p_r1", "p_r2", "p_r3", "p_ninv",
                "l", "l_r1", "l_r2", "l_r3", "l_ninv"]
        curve = dict(zip(keys, [v for _, v in values[:10]]))
        for key, value in values[10:]:
            curve[key] = value
        curve["form"] = re.search(r"form:\s*(\w+)", block).group(1)
        return curve

    def _curve_modes(self, text):
        """Modes that each curve takes, from curve_mode_ok."""
        start = text.index("function automatic logic curve_mode_ok")
        body = text[start:text.index("endfunction", start)]
        curves = self.enums["curve_e"]
        taken = {}
        for match in re.finditer(r"([\w, ]+):\s*return ([^;]+);", body):
            names = [name.strip() for name in match.group(1).split(",")]
            rule = " ".join(match.group(2).split())
            if rule == "1'b1":
                modes = set(self.enums["mode_e"])
            else:
                inside = re.fullmatch(r"mode inside \{(.*)\}", rule)
                modes = {name.strip() for name in inside.group(1).split(",")} if inside else set()
            for name in names:
                if name in curves:
                    taken[curves[name]] = modes
        return [taken[index] for index in range(len(curves))]


PK = Package()
ALU = PK.enums["alu_op_e"]
CTL = PK.enums["ctl_op_e"]
KC = PK.enums["const_e"]
AM = PK.enums["amode_e"]
AM_SHIFT = 9
MODES = PK.enums["mode_e"]
L_MUL = PK.consts["L_MUL"]
L_ALU = PK.consts["L_ALU"]
MUL_SLOT = PK.consts["MUL_SLOT"]
RAM_RD_LAT = PK.consts["RAM_RD_LAT"]
SLOT_ROWS = PK.consts["SLOT_ENTRIES"] * PK.consts["ENTRY_ROWS"]
SCRATCH_ROWS = PK.consts["SCRATCH_ROWS"]
BLIND_LAT = PK.consts["BLIND_LAT"]
COMB_TEETH = PK.consts["COMB_TEETH"]
COMB_TABLES = PK.consts["COMB_TABLES"]
TABLE_ENTRIES = PK.consts["TABLE_ENTRIES"]
SPREAD_GROUPS = PK.consts["SPREAD_GROUPS"]
L_WINDOWS = PK.consts["L_WINDOWS"]
VAR_ENTRIES = PK.consts["VAR_ENTRIES"]
NUM_CTX = PK.consts["NUM_CTX"]
BATCH_MAX = PK.consts["BATCH_MAX"]
BATCH_REC_ROWS = PK.consts["BATCH_REC_ROWS"]
BATCH_IDENT = PK.consts["BATCH_IDENT"]
DIG = PK.enums["dig_kind_e"]
VERD = PK.enums["verd_kind_e"]
OP_NAME = {v: k for k, v in ALU.items()}
CTL_NAME = {v: k for k, v in CTL.items()}

SRC_BANK = PK.src["SRC_BANK"]
SRC_EB = PK.src["SRC_EB"]
SRC_K = PK.src["SRC_K"]
SRC_OPL = PK.src["SRC_OPL"]
SRC_OPH = PK.src["SRC_OPH"]
SRC_PT = PK.src["SRC_PT"]
SRC_Z = PK.src["SRC_Z"]
SRC_OPLI = PK.src["SRC_OPLI"]
SRC_OPHI = PK.src["SRC_OPHI"]

BATCH_COUNTS = (1, 2, 3, 4, 5, 8)
BATCH_TIMED = (1, 2, 8, 16, 32, 64)
BATCH_PHASES = {"batch_reduce": "reduction", "batch_decomp": "decompression", "batch_tables": "tables", "batch_fwd": "normalization",
                "batch_main": "main loop", "batch_join": "finish"}
FLAG_RES = 16
DIGIT_RES = 24

PED_CHUNK_BITS = PK.consts["PED_CHUNK_BITS"]
PED_SEG_CHUNKS = PK.consts["PED_SEG_CHUNKS"]
PED_SEG_BITS = PED_CHUNK_BITS * PED_SEG_CHUNKS
PED_FILL = sum(4 << (4 * j) for j in range(PED_SEG_CHUNKS))
PED_MARGIN = 300
# Sapling jobs: curve, message bits, commitment, budget of the u output
PED_NAMED = {"NoteCommit": (1, 582, 1, 20500), "MerkleCRH": (1, 516, 0, 15000)}

# ALU ops by the sources and state they use
READS_A = {"A_ADD", "A_SUB", "A_CNEG", "A_CSEL", "A_MOV", "A_CLR255", "A_EQ", "A_LTM", "A_BIT",
           "A_ROOT16", "M_WR", "S_SCL", "S_RES"}
READS_B = {"A_ADD", "A_SUB", "A_CSEL", "A_EQ"}
READS_FLAG = {"A_CNEG", "A_CSEL", "S_RES", "S_VERD"}
WRITES_BANK = {"A_ADD", "A_SUB", "A_CNEG", "A_CSEL", "A_MOV", "A_CLR255", "A_LUT"}
WRITES_FLAG = {"A_EQ", "A_LTM", "A_BIT", "A_FLOP", "A_FSET", "A_ROOT16", "S_DIG"}
TB_KINDS = {"GRAY": 0, "FWD": 1, "BWD": 2, "STEP": 3, "CHAIN": 4, "START": 5, "TOOTH": 8, "TWICE": 16}
TB_FLAGS = {"GRAY": 0, "TOOTH": 1, "VSTEP": 2, "VBIT": 3}
TB_QUAD = {"STEP", "CHAIN", "TOOTH", "TWICE"}
CHAIN_BASES = COMB_TEETH * COMB_TABLES
TWICE_ROW = 96
LTBL_ROW = 80


def tb_kind(kind):
    """Name and index of a table-builder address kind."""
    if 8 <= kind < 8 + COMB_TEETH:
        return "TOOTH", kind - 8
    if 16 <= kind < 16 + COMB_TEETH - 1:
        return "TWICE", kind - 16
    for name, value in TB_KINDS.items():
        if value == kind and name not in ("TOOTH", "TWICE"):
            return name, 0
    return None, 0


# =============================================================================
# Word encoding
# =============================================================================
UOP_LAYOUT = {name: (lsb, width) for name, lsb, width in PK.layout("uop_t")}
SUB_LAYOUT = {
    "ctl": PK.layout("uop_ctl_t"),
    "mul": PK.layout("uop_mul_t"),
    "alu": PK.layout("uop_alu_t"),
}
UOP_W = sum(width for _, width in UOP_LAYOUT.values())


def encode(word):
    value = 0
    for part, (lsb, width) in UOP_LAYOUT.items():
        sub = 0
        for name, flsb, fwidth in SUB_LAYOUT[part]:
            field = word[part][name]
            assert 0 <= field < (1 << fwidth), (part, name, field)
            sub |= field << flsb
        assert sub < (1 << width)
        value |= sub << lsb
    return value


def decode(value):
    word = {}
    for part, (lsb, width) in UOP_LAYOUT.items():
        sub = (value >> lsb) & ((1 << width) - 1)
        word[part] = {name: (sub >> flsb) & ((1 << fwidth) - 1)
                      for name, flsb, fwidth in SUB_LAYOUT[part]}
    return word


# =============================================================================
# Scoreboard view of a word
# =============================================================================
def bank_src(src):
    return src < 16


def eb_src(src):
    return SRC_EB <= src < SRC_EB + 4


def sb_view(word):
    """Resources read and written (with latency), eb_rd and ram of a word."""
    mul, alu = word["mul"], word["alu"]
    reads, writes = set(), {}
    eb_rd = False
    if mul["en"]:
        for src in (mul["a"], mul["b"]):
            if bank_src(src):
                reads.add(src)
            eb_rd |= eb_src(src)
        writes[mul["dst"]] = L_MUL
    name = OP_NAME[alu["op"]]
    used = []
    if name in READS_A:
        used.append(alu["a"])
    if name in READS_B:
        used.append(alu["b"])
    for src in used:
        if bank_src(src):
            reads.add(src)
        eb_rd |= eb_src(src)
    flag = FLAG_RES + alu["flag"]
    imm = alu["imm"]
    if name in READS_FLAG or (name == "S_TB" and imm & 3 in (1, 2)):
        reads.add(flag)
    if name == "A_FLOP":
        reads.add(FLAG_RES + (imm & 7))
        reads.add(FLAG_RES + ((imm >> 3) & 7))
    if name == "A_LUT":
        reads.add(DIGIT_RES + (imm & 7))
    if name == "M_RD" and (imm >> AM_SHIFT) == AM["AM_SDIG"]:
        reads.add(DIGIT_RES)
    if name in WRITES_BANK:
        writes[alu["dst"]] = L_ALU
    if name in WRITES_FLAG or (name == "S_TB" and imm & 3 == 0):
        writes[flag] = L_ALU
    if name == "A_ROOT16":
        writes[DIGIT_RES + (imm & 7)] = L_ALU
    if name == "S_DIG":
        writes[DIGIT_RES] = L_ALU
    return reads, writes, eb_rd, name in ("M_RD", "M_WR")


def rd_rows(alu):
    """Rows moved by a memory op."""
    name = OP_NAME[alu["op"]]
    if name == "M_WR":
        return 1
    mode = alu["imm"] >> AM_SHIFT
    if mode == AM["AM_COMB"]:
        return 3
    if mode == AM["AM_BAT"]:
        return ((alu["imm"] >> 5) & 3) + 1
    if mode == AM["AM_TB"] and tb_kind((alu["imm"] >> 2) & 0x3F)[0] not in TB_QUAD:
        return 3
    return 4


# =============================================================================
# Issue timing of one context
# =============================================================================
class Timing:
    """Issue rules of bdl_slot_sched for one context."""

    def __init__(self, ctx=0):
        self.ctx = ctx
        self.ready = {}
        self.slot_last = [-MUL_SLOT] * 4
        self.ram_free = 0
        self.half_ready = [0, 0]
        self.cur = 0
        self.last = 0

    def earliest(self, word, view=None):
        reads, writes, eb_rd, ram = view or sb_view(word)
        t = self.last + 1
        for res in reads | set(writes):
            t = max(t, self.ready.get(res, 0))
        if eb_rd:
            t = max(t, self.half_ready[self.cur])
        if ram:
            t = max(t, self.ram_free)
        if word["mul"]["en"]:
            while self.slot_last[t % 4] > t - MUL_SLOT:
                t += 1
        return t

    def _first_port(self, t):
        # Context k starts in frame phase k, so cycle t of its routine is
        # absolute phase t + k and its port cycles are the even values of t
        return t + 1 if (t + 1 + self.ctx) % 2 == self.ctx else t + 2

    def commit(self, word, t, view=None):
        reads, writes, eb_rd, ram = view or sb_view(word)
        self.last = t
        for res, lat in writes.items():
            self.ready[res] = t + lat
        if word["mul"]["en"]:
            self.slot_last[t % 4] = t
        alu = word["alu"]
        name = OP_NAME[alu["op"]]
        if name == "M_SWAP":
            self.cur ^= 1
        elif name == "M_RD":
            first = self._first_port(t)
            mode = alu["imm"] >> AM_SHIFT
            # A Booth read takes the scalar row, two idle port cycles and
            # the three entry rows.
            last = first + (8 if mode == AM["AM_BDIG"] else 2 * (rd_rows(alu) - 1))
            zero_write = int(mode in (AM["AM_COMB"], AM["AM_BDIG"]))
            self.half_ready[self.cur ^ 1] = last + RAM_RD_LAT + 1 + zero_write
            self.ram_free = last
        elif name == "M_WR":
            self.ram_free = self._first_port(t)


def comb_cols(cfg):
    """Columns of the signed comb, as comb_cols of bdl_pkg."""
    return (cfg["l"].bit_length() + cfg["blind_w"] + 4 * COMB_TEETH - 1) // (4 * COMB_TEETH)


# =============================================================================
# Curve arithmetic (affine, a = -1)
# =============================================================================
class Curve:
    def __init__(self, index):
        cfg = PK.curves[index]
        self.index = index
        self.name = ["ed25519", "jubjub"][index]
        self.cfg = cfg
        self.p = cfg["p"]
        self.l = cfg["l"]
        self.d = cfg["d"]
        self.g = (cfg["gx"], cfg["gy"])
        self.blind_w = cfg["blind_w"]
        blinded = self.l.bit_length() + self.blind_w
        self.cols = comb_cols(cfg)
        self.zero = (0, 1)
        self.windows = SPREAD_GROUPS * ((blinded + 4 * SPREAD_GROUPS - 1) // (4 * SPREAD_GROUPS))
        self.k_group = self.windows // SPREAD_GROUPS
        p = self.p
        assert (-self.g[0] ** 2 + self.g[1] ** 2 - 1 - self.d * self.g[0] ** 2 * self.g[1] ** 2) % p == 0
        for mod, pre in ((self.p, "p"), (self.l, "l")):
            assert cfg[pre + "_r1"] == R % mod
            assert cfg[pre + "_r2"] == R * R % mod
            assert cfg[pre + "_r3"] == R ** 3 % mod
            assert (cfg[pre + "_ninv"] * mod) % (1 << 64) == (1 << 64) - 1
        assert cfg["d_m"] == self.d * R % p
        assert cfg["d2_m"] == 2 * self.d * R % p
        assert cfg["gx_m"] == self.g[0] * R % p and cfg["gy_m"] == self.g[1] * R % p
        if index == 0:
            assert pow(cfg["sqrtm1_m"] * pow(R, -1, p), 2, p) == p - 1
        # the segments' high half H takes the fill off: H 2^256 + F = 0 mod l
        self.ped_high = cfg["ped_high"]
        assert self.ped_high < self.l and (self.ped_high * R + PED_FILL) % self.l == 0
        assert self.mul(self.l, self.g) == (0, 1)

    def mont(self, x, order=0):
        return x * R % (self.l if order else self.p)

    def add(self, a, b):
        p, d = self.p, self.d
        (x1, y1), (x2, y2) = a, b
        k = d * x1 * x2 * y1 * y2 % p
        x3 = (x1 * y2 + y1 * x2) * pow(1 + k, -1, p) % p
        y3 = (y1 * y2 + x1 * x2) * pow(1 - k, -1, p) % p
        return (x3, y3)

    def mul(self, k, pt):
        acc = (0, 1)
        for bit in bin(k)[2:] if k else "":
            acc = self.add(acc, acc)
            if bit == "1":
                acc = self.add(acc, pt)
        return acc

    def sqrt(self, a):
        p = self.p
        a %= p
        if a == 0:
            return 0
        if pow(a, (p - 1) // 2, p) != 1:
            return None
        q, s = p - 1, 0
        while q % 2 == 0:
            q, s = q // 2, s + 1
        z = 2
        while pow(z, (p - 1) // 2, p) != p - 1:
            z += 1
        m, c, t, r = s, pow(z, q, p), pow(a, q, p), pow(a, (q + 1) // 2, p)
        while t != 1:
            i, t2 = 0, t
            while t2 != 1:
                t2, i = t2 * t2 % p, i + 1
            b = pow(c, 1 << (m - i - 1), p)
            m, c, t, r = i, b * b % p, t * b * b % p, r * b % p
        return r

    def x_of(self, y):
        p = self.p
        u = (y * y - 1) % p
        v = (self.d * y * y + 1) % p
        return self.sqrt(u * pow(v, -1, p))

    def encode(self, pt):
        return pt[1] | ((pt[0] & 1) << 255)

    def decode(self, enc, subgroup=True):
        """Affine point or None, with every rejection of the engine. A batch
        base (subgroup False) skips the test of l P."""
        y, sign = enc & ((1 << 255) - 1), enc >> 255
        if y >= self.p:
            return None
        x = self.x_of(y)
        if x is None or (x == 0 and sign):
            return None
        if x & 1 != sign:
            x = self.p - x
        pt = (x, y)
        if self.mul(8, pt) == (0, 1) or (subgroup and self.mul(self.l, pt) != (0, 1)):
            return None
        return pt

    def batch_decode(self, enc):
        return self.decode(enc, subgroup=False)

    def random_point(self, rng):
        while True:
            y = rng.randrange(self.p)
            x = self.x_of(y)
            if x is not None:
                return (x if rng.getrandbits(1) else (-x) % self.p, y)

    def torsion(self, rng):
        """A point of order exactly 8."""
        while True:
            pt = self.mul(self.l, self.random_point(rng))
            if self.mul(4, pt) != (0, 1):
                return pt

    def niels(self, pt):
        x, y = pt
        p = self.p
        return [self.mont((y + x) % p), self.mont((y - x) % p), self.mont(2 * self.d * x * y % p)]

    def neg(self, pt):
        return ((-pt[0]) % self.p, pt[1])

    comb_row = niels


# =============================================================================
# Curve arithmetic (affine, short Weierstrass, a = 0)
# =============================================================================
class Weierstrass:
    """y^2 = x^3 + b, the identity as None."""

    def __init__(self, index):
        cfg = PK.curves[index]
        assert cfg["form"] == "FORM_WEIERSTRASS"
        self.index = index
        self.name = "pallas"
        self.cfg = cfg
        self.p = cfg["p"]
        self.l = cfg["l"]
        self.b = cfg["b"]
        self.g = (cfg["gx"], cfg["gy"])
        self.blind_w = cfg["blind_w"]
        self.cols = comb_cols(cfg)
        # No l chain, so the windows just cover k' and take their index from
        # counter 2 alone
        self.windows = (self.l.bit_length() + self.blind_w + 3) // 4
        self.k_group = 0
        self.zero = None
        p = self.p
        assert (self.g[1] ** 2 - self.g[0] ** 3 - self.b) % p == 0
        for mod, pre in ((self.p, "p"), (self.l, "l")):
            assert cfg[pre + "_r1"] == R % mod
            assert cfg[pre + "_r2"] == R * R % mod
            assert cfg[pre + "_r3"] == R ** 3 % mod
            assert (cfg[pre + "_ninv"] * mod) % (1 << 64) == (1 << 64) - 1
        assert cfg["gx_m"] == self.g[0] * R % p and cfg["gy_m"] == self.g[1] * R % p
        assert pow(self.b, (p - 1) // 2, p) == p - 1, "b is a square, so x = 0 has a point"
        self.ped_high = cfg["ped_high"]
        assert self.ped_high < self.l and (self.ped_high * R + PED_FILL) % self.l == 0
        assert self.mul(self.l, self.g) is None

    def mont(self, x, order=0):
        return x * R % (self.l if order else self.p)

    def add(self, a, b):
        if a is None:
            return b
        if b is None:
            return a
        p = self.p
        (x1, y1), (x2, y2) = a, b
        if x1 == x2:
            if (y1 + y2) % p == 0:
                return None
            slope = 3 * x1 * x1 * pow(2 * y1, -1, p) % p
        else:
            slope = (y2 - y1) * pow(x2 - x1, -1, p) % p
        x3 = (slope * slope - x1 - x2) % p
        return (x3, (slope * (x1 - x3) - y1) % p)

    def mul(self, k, pt):
        acc = None
        for bit in bin(k)[2:] if k else "":
            acc = self.add(acc, acc)
            if bit == "1":
                acc = self.add(acc, pt)
        return acc

    sqrt = Curve.sqrt

    def y_of(self, x):
        return self.sqrt(x ** 3 + self.b)

    def encode(self, pt):
        """x with the parity of y in bit 255, the identity as zero."""
        if pt is None:
            return 0
        return pt[0] | ((pt[1] & 1) << 255)

    def decode(self, enc):
        """Affine point or None: x not below p, a non-square x^3 + b and the
        identity's encoding are rejected."""
        x, sign = enc & ((1 << 255) - 1), enc >> 255
        if enc == 0 or x >= self.p:
            return None
        y = self.y_of(x)
        if y is None:
            return None
        if y & 1 != sign:
            y = self.p - y
        return (x, y)

    def random_point(self, rng):
        while True:
            x = rng.randrange(self.p)
            y = self.y_of(x)
            if y is not None:
                return (x, y if rng.getrandbits(1) else (-y) % self.p)

    def neg(self, pt):
        return None if pt is None else (pt[0], (-pt[1]) % self.p)

    def comb_row(self, pt):
        """Slot rows of an affine comb entry: x, y and a copy of x."""
        assert pt is not None, "comb entry is the identity"
        return [self.mont(pt[0]), self.mont(pt[1]), self.mont(pt[0])]

    def affine(self, xyz):
        """Affine point of plain projective (X : Y : Z), None for Z = 0."""
        x, y, z = xyz
        if z == 0:
            return None
        zi = pow(z, -1, self.p)
        return (x * zi % self.p, y * zi % self.p)


CURVES = [Curve(0), Curve(1), Weierstrass(2)]
EDWARDS = [curve for curve in CURVES if isinstance(curve, Curve)]


# =============================================================================
# Square-root tables
# =============================================================================
# Non-residue g of each field with 2-adicity 32, c = g^t, and the table select
# of the ALU (ts_sel) in curve order
TS_GENERATOR = {"jubjub": 7, "pallas": 5}
TS_SELECT = ["jubjub", "pallas"]
TS_ROOTS = 16


def ts_tables(curve):
    """ROOT16 and TS_LUT of the curve's field in Montgomery form, None for Ed25519.

    With p - 1 = 2^32 t, c = g^t and w = c^(2^28), ROOT16[k] = w^k, TS_LUT[s][d]
    = c^(-d 2^(4s)) for s < 8, TS_LUT[8][d] = c^(-(d >> 1)) and TS_LUT[8 + j][d]
    = c^(-d 2^(4j - 1)).
    """
    if curve.name not in TS_GENERATOR:
        return (None, None)
    p = curve.p
    t = (p - 1) >> 32
    assert t & 1 and t << 32 == p - 1
    g = TS_GENERATOR[curve.name]
    assert pow(g, (p - 1) // 2, p) == p - 1
    c = pow(g, t, p)
    w = pow(c, 1 << 28, p)
    cinv = pow(c, p - 2, p)
    assert pow(c, 1 << 31, p) == p - 1 and pow(w, 8, p) == p - 1

    def exponent(s, d):
        if s < 8:
            return d << (4 * s)
        if s == 8:
            return d >> 1
        return d << (4 * (s - 8) - 1)
    root16 = [pow(w, k, p) * R % p for k in range(TS_ROOTS)]
    lut = [[pow(cinv, exponent(s, d), p) * R % p for d in range(TS_ROOTS)] for s in range(16)]
    return (root16, lut)


def ts_package(path=TSQRT_PKG):
    """ROOT16 and TS_LUT of the constant package, by table select."""
    text = re.sub(r"//[^\n]*", "", pathlib.Path(path).read_text())
    tables = _int(re.search(r"TS_TABLES\s*=\s*(\d+)", text).group(1))

    def values(name):
        start = text.index(name + " = {")
        block = text[start:text.index("};", start)]
        return [_int(v) for v in re.findall(r"256'h[0-9a-fA-F_]+", block)]
    roots = values("ROOT16")
    luts = values("TS_LUT")
    assert len(roots) == tables * TS_ROOTS and len(luts) == tables * 16 * TS_ROOTS
    # the first literal is the last element
    roots, luts = roots[::-1], luts[::-1]
    out = []
    for sel in range(tables):
        root16 = roots[sel * TS_ROOTS:(sel + 1) * TS_ROOTS]
        lut = [luts[(sel * 16 + s) * TS_ROOTS:(sel * 16 + s + 1) * TS_ROOTS] for s in range(16)]
        out.append((root16, lut))
    return out


def neg(curve, pt):
    return curve.neg(pt)


def comb_table(curve, pt, masks=(0, 0, 0, 0)):
    """The 128 entries of one slot by position, Montgomery form: (y+x, y-x, 2dxy)
    on an Edwards curve, (x, y, x) on a Weierstrass curve."""
    cols = curve.cols
    entries = [None] * (COMB_TABLES * TABLE_ENTRIES)
    for t in range(COMB_TABLES):
        teeth = [curve.mul(1 << (4 * cols * i + cols * t), pt) for i in range(COMB_TEETH)]
        for e in range(TABLE_ENTRIES):
            acc = teeth[COMB_TEETH - 1]
            for i in range(COMB_TEETH - 1):
                acc = curve.add(acc, teeth[i] if e >> i & 1 else neg(curve, teeth[i]))
            entries[TABLE_ENTRIES * t + (e ^ masks[t])] = curve.comb_row(acc)
    return entries


def blind(curve, k, rho):
    """k' = k + rho l, bit 0 of rho being the complement of bit 0 of k, so k' is odd."""
    rho = (rho & ((1 << curve.blind_w) - 2)) | (~k & 1)
    return k + rho * curve.l


def comb_lookup(curve, s, t, j, mask):
    """Masked position and negate flag of table t at column j for scalar s."""
    cols = curve.cols
    n = COMB_TEETH * 4 * cols
    if not (s & 1 and s < 1 << n):
        raise SimError("comb scalar not odd or too wide")
    b = (s >> 1) | (1 << (n - 1))
    bits = [(b >> (4 * cols * i + cols * t + j)) & 1 for i in range(COMB_TEETH)]
    e = sum(bit << i for i, bit in enumerate(bits[:COMB_TEETH - 1]))
    if bits[COMB_TEETH - 1]:
        return e ^ mask, 0
    return (~e & (TABLE_ENTRIES - 1)) ^ mask, 1


def var_digit(curve, s, j, mask):
    """Masked position and negate flag of odd window digit j of s."""
    n = 4 * curve.windows
    if not (s & 1 and s < 1 << n):
        raise SimError("window scalar not odd or too wide")
    b = (s >> 1) | (1 << (n - 1))
    nib = (b >> (4 * j)) & 15
    if nib & 8:
        return (nib & 7) ^ mask, 0
    return (~nib & 7) ^ mask, 1


def recode(k):
    digits, carry = [], 0
    for i in range(64):
        nib = ((k >> (4 * i)) & 15) + carry
        carry = 1 if nib >= 8 else 0
        digits.append(nib - 16 * carry)
    assert carry == 0 and sum(dig << (4 * i) for i, dig in enumerate(digits)) == k
    return digits


def booth_digit(s, w):
    """Radix-16 Booth digit of window w, formed from five bits of s."""
    bit = lambda i: (s >> i) & 1 if i >= 0 else 0
    return -8 * bit(4 * w + 3) + 4 * bit(4 * w + 2) + 2 * bit(4 * w + 1) + bit(4 * w) + bit(4 * w - 1)


def padded(n):
    return 4 * ((n + 3) // 4)


def engine_mode(mode):
    """Routine that the context starts for a descriptor mode: a HASH runs the
    reduction of REDUCE on its digest."""
    return "MODE_REDUCE" if mode == "MODE_HASH" else mode


# =============================================================================
# Windowed Pedersen hash
# =============================================================================
def ped_segments(length):
    return -(-length // PED_SEG_BITS)


def ped_hash_scalars(bits):
    """<M_i> of each segment, as the Zcash protocol specification defines them."""
    bits = list(bits) + [0] * (-len(bits) % PED_CHUNK_BITS)
    chunks = [bits[k:k + PED_CHUNK_BITS] for k in range(0, len(bits), PED_CHUNK_BITS)]
    out = []
    for first in range(0, len(chunks), PED_SEG_CHUNKS):
        total = 0
        for j, (s0, s1, s2) in enumerate(chunks[first:first + PED_SEG_CHUNKS]):
            total += (1 - 2 * s2) * (1 + s0 + 2 * s1) * 16 ** j
        out.append(total)
    return out


def ped_lanes(message, length):
    """Lane P_i of each segment as the segment decoder writes it from the message bytes.

    Bits at or past the length are cleared first. A present chunk j has
    e_j + 4 in field j of P_i and a missing chunk 4, so that P_i less the
    fill PED_FILL is <M_i>.
    """
    value = int.from_bytes(message, "little") & ((1 << length) - 1)
    lanes = []
    for i in range(ped_segments(length)):
        pos = PED_FILL
        for j in range(PED_SEG_CHUNKS):
            k = PED_CHUNK_BITS * (PED_SEG_CHUNKS * i + j)
            if k >= length:
                break
            chunk = (value >> k) & 7
            magnitude = 1 + (chunk & 1) + 2 * ((chunk >> 1) & 1)
            field = 4 - magnitude if chunk & 4 else 4 + magnitude
            pos = pos & ~(15 << (4 * j)) | field << (4 * j)
        lanes.append(pos)
    return lanes


# =============================================================================
# Machine
# =============================================================================
class SimError(Exception):
    pass


class Job:
    def __init__(self, mode, curve, num_bases=1, slots=None, build_slot=0, opl=None, oph=None,
                 pt=0, z=1, num_slots=8, ctx=0, rho=None, masks=None, mask_word=0):
        self.mode = mode
        self.curve = curve
        self.num_bases = num_bases
        self.slots = slots or list(range(8))
        self.build_slot = build_slot
        self.opl = (opl or []) + [0] * (8 - len(opl or []))
        self.oph = (oph or []) + [0] * (8 - len(oph or []))
        self.pt = pt
        self.z = z
        self.num_slots = num_slots
        self.ctx = ctx
        self.rho = (rho or []) + [0] * (8 - len(rho or []))
        self.masks = (masks or []) + [(0, 0, 0, 0)] * (8 - len(masks or []))
        self.mask_word = mask_word


class Machine:
    def __init__(self, rom, job, ram, tsqrt, l_group):
        self.rom = rom
        self.job = job
        self.l_group = l_group
        self.curve = CURVES[job.curve]
        self.ram = ram
        self.root16, self.ts_lut = tsqrt
        self.bank = [0] * 16
        self.flags = [0] * 8
        self.digits = [0] * 8
        self.scalars = [0] * 8
        self.blinded = [None] * 8
        self.blind_until = 0
        self.blind_reg = None
        self.rows = []
        self.eb = [[None] * 4, [None] * 4]
        self.cur = 0
        self.counters = [0, 0, 0]
        self.loops = []
        self.calls = []
        self.result = None
        self.verdict = 0
        self.mismatch = 0
        self.first_index = 127
        self.batch_base = None
        self.batch_loop = None
        self.build_failed = 0
        self.fault = 0
        self.timing = Timing(job.ctx)
        self.issues = 0
        self.mul_issues = 0
        self.profile = []

    # modulus and constants
    def mod(self, order):
        return self.curve.l if order else self.curve.p

    def const(self, k, order):
        cfg = self.curve.cfg
        mod = self.mod(order)
        table = {
            KC["K_ZERO"]: 0,
            KC["K_ONE"]: 1,
            KC["K_MONE"]: R % mod,
            KC["K_R2"]: R * R % mod,
            KC["K_R3"]: R ** 3 % mod,
            KC["K_D"]: cfg["d_m"],
            KC["K_D2"]: cfg["d2_m"],
            KC["K_SQRTM1"]: cfg["sqrtm1_m"],
            KC["K_GX"]: cfg["gx_m"],
            KC["K_GY"]: cfg["gy_m"],
        }
        if self.curve.cfg["form"] == "FORM_WEIERSTRASS":
            for name in ("K_D", "K_D2", "K_SQRTM1"):
                table.pop(KC[name])
        if k not in table:
            raise SimError("undefined constant %d" % k)
        return table[k]

    def src(self, code, order):
        job = self.job
        if code < 16:
            return self.bank[code]
        if eb_src(code):
            value = self.eb[self.cur][code - SRC_EB]
            if value is None:
                raise SimError("entry buffer coordinate never loaded")
            return value
        if SRC_K <= code < SRC_K + 32:
            return self.const(code - SRC_K, order)
        if SRC_OPL <= code < SRC_OPL + 8:
            return job.opl[code - SRC_OPL]
        if SRC_OPH <= code < SRC_OPH + 8:
            return job.oph[code - SRC_OPH]
        if code == SRC_PT:
            return job.pt
        if code == SRC_Z:
            return job.z | 1
        if code == SRC_OPLI:
            return job.opl[self.counters[1] % 8]
        if code == SRC_OPHI:
            return job.oph[self.counters[1] % 8]
        raise SimError("undefined source 0x%02x" % code)

    # table RAM addressing
    def slot_row(self, slot):
        if slot >= self.job.num_slots:
            raise SimError("slot %d outside the RAM" % slot)
        return slot * SLOT_ROWS

    def scratch(self, row):
        assert 0 <= row < SCRATCH_ROWS
        return self.job.num_slots * SLOT_ROWS + self.job.ctx * SCRATCH_ROWS + row

    def entry_row(self, t, e):
        assert 0 <= t < 4 and 0 <= e < 32
        return self.slot_row(self.job.build_slot) + (32 * t + e) * 3

    def set_batch_base(self):
        if self.batch_loop is None:
            self.batch_base = None
            return
        count, shift, ascending = self.batch_loop
        counter = self.counters[1]
        self.batch_base = (count - 1 - counter if ascending else counter) << shift

    def batch_row(self):
        return self.job.num_slots * SLOT_ROWS + NUM_CTX * SCRATCH_ROWS

    def batch_base_of(self, param):
        if self.batch_base is None:
            raise SimError("batch base used outside a batch loop")
        base = self.batch_base + ((param >> 7) & 3)
        if not base < padded(self.job.num_bases):
            raise SimError("batch base %d beyond the padded count" % base)
        return base

    def record_row(self, base, offset):
        if not offset < BATCH_REC_ROWS:
            raise SimError("batch record offset %d" % offset)
        return self.batch_row() + BATCH_REC_ROWS * base + offset

    def blinded_scalar(self, reg, t):
        if t < self.blind_until:
            raise SimError("scalar unit read while a blinding runs")
        if self.blinded[reg] is None:
            raise SimError("scalar register %d read before its blinding" % reg)
        return self.blinded[reg]

    def comb_select(self, imm, t):
        """Masked position and negate flag of the comb lookup named by imm."""
        base = self.counters[1] % 8 if imm & 0x20 else (imm >> 2) & 7
        table, column = imm & 3, self.counters[0]
        if not 0 <= column < self.curve.cols:
            raise SimError("comb column out of range")
        s = self.blinded_scalar(base, t)
        pos, negate = comb_lookup(self.curve, s, table, column, self.job.masks[base][table])
        return base, table, pos, negate

    def tb_gray(self):
        s = 31 - self.counters[0]
        t = self.counters[1]
        if not (1 <= s <= 31 and t < 4):
            raise SimError("table-builder counters out of range")
        return s, t, s ^ (s >> 1), (s & -s).bit_length() - 1

    def table_mask(self, t):
        return (self.job.mask_word >> (5 * t)) & 31

    def address(self, alu, write, t_issue):
        """First row of a memory op and the number of rows."""
        imm = alu["imm"]
        mode, param = imm >> AM_SHIFT, imm & ((1 << AM_SHIFT) - 1)
        c0, c1 = self.counters[0], self.counters[1]
        if mode == AM["AM_COMB"]:
            if write:
                raise SimError("AM_COMB write")
            base, t, pos, _ = self.comb_select(param, t_issue)
            return self.slot_row(self.job.slots[base]) + (32 * t + pos) * 3, 3
        if mode == AM["AM_SCR"]:
            return self.scratch(param & 0x7F), 1 if write else 4
        if mode == AM["AM_BAT"]:
            row = self.record_row(self.batch_base_of(param), param & 0x1F)
            rows = 1 if write else ((param >> 5) & 3) + 1
            if not row + rows <= self.record_row(self.batch_base_of(param), 0) + BATCH_REC_ROWS:
                raise SimError("batch read beyond its record")
            return row, rows
        if mode == AM["AM_SDIG"]:
            if write:
                raise SimError("AM_SDIG write")
            return self.scratch((param & 0x7F) + 4 * self.digits[0]), 4
        kind, index = tb_kind(param >> 2)
        coord = param & 3
        if kind == "GRAY":
            if not write:
                raise SimError("GRAY read")
            s, t, g, b = self.tb_gray()
            row, rows = self.entry_row(t, g), 3
        elif kind == "FWD":
            if c1 > 3:
                raise SimError("table-builder counters out of range")
            row, rows = self.entry_row(3 - c1, 31 - c0), 3
        elif kind == "BWD":
            row, rows = self.entry_row(c1, c0), 3
        elif kind == "STEP":
            if write:
                raise SimError("STEP write")
            s, t, g, b = self.tb_gray()
            return self.scratch(TWICE_ROW + 4 * b), 4
        elif kind == "CHAIN":
            if not c1 < CHAIN_BASES - 1:
                raise SimError("chain counter out of range")
            return self.scratch(4 * (CHAIN_BASES - 1 - c1) + (coord if write else 0)), 1 if write else 4
        elif kind == "START":
            if not write:
                raise SimError("START read")
            row, rows = self.entry_row(c1, 0), 3
        elif kind == "TOOTH":
            if write or c1 > 3:
                raise SimError("TOOTH write or table out of range")
            return self.scratch(4 * (4 * index + c1)), 4
        elif kind == "TWICE":
            return self.scratch(TWICE_ROW + 4 * index + (coord if write else 0)), 1 if write else 4
        else:
            raise SimError("undefined table-builder kind %d" % (param >> 2))
        if write:
            if coord > 2:
                raise SimError("slot coordinate 3 written")
            return row + coord, 1
        return row, rows

    # one issue of a word
    def execute(self, word):
        mul, alu = word["mul"], word["alu"]
        name = OP_NAME.get(alu["op"])
        if name is None:
            raise SimError("illegal ALU op %d" % alu["op"])
        if name == "M_SWAP" and mul["en"] and (eb_src(mul["a"]) or eb_src(mul["b"])):
            raise SimError("swap and entry-buffer read in one word")
        view = sb_view(word)
        t = self.timing.earliest(word, view)
        self.timing.commit(word, t, view)
        self.issues += 1

        # operands at issue
        if mul["en"]:
            mod = self.mod(mul["order"])
            ma, mb = self.src(mul["a"], mul["order"]), self.src(mul["b"], mul["order"])
            if mb >= mod:
                raise SimError("multiplier operand b not below the modulus")
            product = ma * mb * pow(R, -1, mod) % mod
            self.mul_issues += 1
        order = alu["order"]
        mod = self.mod(order)
        a = self.src(alu["a"], order) if name in READS_A else None
        b = self.src(alu["b"], order) if name in READS_B else None
        f = alu["flag"]
        imm = alu["imm"]
        fl = self.flags

        def bank_write(value):
            self.bank[alu["dst"]] = value

        def ranged(*values):
            for value in values:
                if value >= mod:
                    raise SimError("%s operand not below the modulus" % name)

        if name == "A_NOP":
            pass
        elif name == "A_ADD":
            ranged(a, b)
            bank_write((a + b) % mod)
        elif name == "A_SUB":
            ranged(a, b)
            bank_write((a - b) % mod)
        elif name == "A_CNEG":
            ranged(a)
            bank_write((mod - a) % mod if fl[f] else a)
        elif name == "A_CSEL":
            bank_write(a if fl[f] else b)
        elif name == "A_MOV":
            bank_write(a)
        elif name == "A_CLR255":
            bank_write(a & ((1 << 255) - 1))
        elif name == "A_EQ":
            fl[f] = int(a == b)
        elif name == "A_LTM":
            fl[f] = int(a < mod)
        elif name == "A_BIT":
            fl[f] = (a >> (imm & 0xFF)) & 1
        elif name == "A_FLOP":
            f0, f1 = fl[imm & 7], fl[(imm >> 3) & 7]
            fl[f] = [f0 & f1, f0 | f1, f0 & (1 - f1), f0 ^ f1][(imm >> 8) & 3]
        elif name == "A_FSET":
            fl[f] = imm & 1
        elif name == "A_ROOT16":
            if self.root16 is None:
                raise SimError("A_ROOT16 on a curve without square-root tables")
            match = [k for k in range(16) if self.root16[k] == a]
            self.digits[imm & 7] = match[0] if match else 0
            fl[f] = int(bool(match))
        elif name == "A_LUT":
            if self.ts_lut is None:
                raise SimError("A_LUT on a curve without square-root tables")
            bank_write(self.ts_lut[(imm >> 4) & 15][self.digits[imm & 7]])
        elif name == "M_RD" and imm >> AM_SHIFT == AM["AM_BDIG"]:
            self.booth_read(imm & ((1 << AM_SHIFT) - 1))
        elif name == "M_RD":
            row, rows = self.address(alu, False, t)
            self.rows.append((row, rows, 0))
            half = self.eb[self.cur ^ 1]
            batch = imm >> AM_SHIFT == AM["AM_BAT"]
            for c in range(4):
                if c < rows:
                    if row + c not in self.ram:
                        raise SimError("read of unwritten row %d" % (row + c))
                    half[c] = self.ram[row + c]
                elif not batch:
                    half[c] = 0
        elif name == "M_WR":
            row, _ = self.address(alu, True, t)
            self.rows.append((row, 1, 1))
            self.ram[row] = a
        elif name == "M_SWAP":
            self.cur ^= 1
        elif name == "S_SCL":
            if a >= self.curve.l:
                raise SimError("scalar register value not reduced")
            reg = self.counters[1] % 8 if imm & 8 else imm & 7
            if t < self.blind_until and reg == self.blind_reg:
                raise SimError("scalar register written while it is blinded")
            self.scalars[reg] = a
            self.blinded[reg] = None
        elif name == "S_BLND":
            if t < self.blind_until:
                raise SimError("blinding started while one runs")
            reg = self.counters[1] % 8 if imm & 8 else imm & 7
            self.blinded[reg] = blind(self.curve, self.scalars[reg], self.job.rho[reg])
            self.blind_until = t + BLIND_LAT
            self.blind_reg = reg
        elif name == "S_DIG":
            kind = (imm >> 8) & 3
            if kind == DIG["DIG_COMB"]:
                _, _, _, negate = self.comb_select(imm & 0xFF, t)
                fl[f] = negate
                self.digits[0] = 0
            else:
                group = self.curve.k_group if kind == DIG["DIG_K"] else self.l_group
                index = (self.counters[0] & 15) * group + self.counters[2] + (imm & 0x7F)
                if kind == DIG["DIG_K"]:
                    if not index < self.curve.windows:
                        raise SimError("window index out of range")
                    s = self.blinded_scalar(0, t)
                    pos, negate = var_digit(self.curve, s, index, self.job.mask_word & (VAR_ENTRIES - 1))
                    fl[f] = negate
                    self.digits[0] = pos
                elif kind == DIG["DIG_L"]:
                    if not index < L_WINDOWS:
                        raise SimError("window index out of range")
                    digit = recode(self.curve.l)[index]
                    fl[f] = int(digit < 0)
                    self.digits[0] = abs(digit)
                else:
                    raise SimError("undefined S_DIG kind")
        elif name == "S_RES":
            self.result = (a & ((1 << 255) - 1)) | (fl[f] << 255)
        elif name == "S_VERD":
            kind = imm & 3
            if kind == VERD["VERD_POINT"]:
                self.verdict |= fl[f]
            elif kind == VERD["VERD_MISMATCH"]:
                self.mismatch |= fl[f]
            elif kind == VERD["VERD_BASE"]:
                base = self.batch_base_of(imm)
                self.verdict |= fl[f]
                if fl[f]:
                    self.first_index = min(self.first_index, base)
            else:
                raise SimError("undefined S_VERD kind")
        elif name == "S_TB":
            action = imm & 3
            source, index = (imm >> 2) & 7, (imm >> 5) & 7
            if action == 0 and source == TB_FLAGS["GRAY"]:
                s, table, g, b = self.tb_gray()
                fl[f] = int(not ((g ^ self.table_mask(table)) >> b) & 1)
            elif action == 0 and source == TB_FLAGS["TOOTH"]:
                if index >= COMB_TEETH - 1 or self.counters[1] > 3:
                    raise SimError("tooth out of range")
                fl[f] = int(not (self.table_mask(self.counters[1]) >> index) & 1)
            elif action == 0 and source == TB_FLAGS["VSTEP"]:
                if not 1 <= index < VAR_ENTRIES:
                    raise SimError("k-table step out of range")
                g, b = index ^ (index >> 1), (index & -index).bit_length() - 1
                fl[f] = int(not ((g ^ self.job.mask_word) >> b) & 1)
            elif action == 0 and source == TB_FLAGS["VBIT"]:
                if index >= 3:
                    raise SimError("k-table mask bit out of range")
                fl[f] = (self.job.mask_word >> index) & 1
            elif action == 0:
                raise SimError("undefined S_TB flag source")
            elif action == 1:
                self.build_failed |= fl[f]
            elif action == 2:
                self.fault |= fl[f]
            else:
                raise SimError("undefined S_TB action")
        else:
            raise SimError("unsupported op %s" % name)
        if mul["en"]:
            self.bank[mul["dst"]] = product

    def booth_read(self, param):
        """Scalar row of the base, then entry |d| of window [loop 0] or the identity rows."""
        base = self.batch_base_of(param)
        w = self.counters[0]
        if not 0 <= w < 64:
            raise SimError("Booth window out of range")
        srow = self.record_row(base, 1)
        if srow not in self.ram:
            raise SimError("read of unwritten row %d" % srow)
        d = booth_digit(self.ram[srow], w)
        if d:
            row = self.record_row(base, 2 + 3 * (abs(d) - 1))
        else:
            row = self.scratch(BATCH_IDENT)
        self.rows.append((srow, 1, 0))
        self.rows.append((row, 3, 0))
        half = self.eb[self.cur ^ 1]
        for c in range(3):
            if row + c not in self.ram:
                raise SimError("read of unwritten row %d" % (row + c))
            half[c] = self.ram[row + c]
        half[3] = int(d < 0)

    def run(self, entry, limit=3000000):
        pc = entry
        while True:
            if not 0 <= pc < len(self.rom):
                raise SimError("pc outside the ROM")
            word = self.rom[pc]
            ctl = word["ctl"]
            op = CTL_NAME.get(ctl["op"])
            if op is None:
                raise SimError("illegal control op")
            for _ in range(ctl["rep"] + 1):
                self.execute(word)
            if self.issues > limit:
                raise SimError("routine does not end")
            if op == "C_NEXT":
                pc += 1
            elif op == "C_LOOP":
                target = ctl["target"]
                batch = ctl["nbase"] and target & 8
                if batch:
                    shift = target & 3
                    if shift > 2:
                        raise SimError("batch shift above 2")
                    count = padded(self.job.num_bases) >> shift
                else:
                    count = self.job.num_bases if ctl["nbase"] else target & 0xFF
                if not 1 <= count <= 255 or ctl["cnt"] > 2:
                    raise SimError("bad loop count")
                if len(self.loops) >= 3 or any(c == ctl["cnt"] for c, _, _ in self.loops):
                    raise SimError("loop stack")
                self.loops.append((ctl["cnt"], pc + 1, len(self.calls)))
                self.counters[ctl["cnt"]] = count - 1
                if ctl["cnt"] == 1:
                    self.batch_loop = (count, shift, bool(target & 4)) if batch else None
                    self.set_batch_base()
                pc += 1
            elif op == "C_ENDL":
                if not self.loops or self.loops[-1][0] != ctl["cnt"]:
                    raise SimError("C_ENDL does not match its loop")
                cnt, start, depth = self.loops[-1]
                if depth != len(self.calls):
                    raise SimError("loop crosses a call")
                if self.counters[cnt] == 0:
                    self.loops.pop()
                    if cnt == 1:
                        self.batch_loop = None
                        self.set_batch_base()
                    pc += 1
                else:
                    self.counters[cnt] -= 1
                    if cnt == 1:
                        self.set_batch_base()
                    pc = start
            elif op == "C_CALL":
                if len(self.calls) >= 4:
                    raise SimError("call stack overflow")
                self.calls.append(pc + 1)
                pc = ctl["target"]
                self.profile.append([pc, self.timing.last, None, len(self.calls)])
            elif op == "C_RET":
                if not self.calls:
                    raise SimError("call stack underflow")
                if self.loops and self.loops[-1][2] == len(self.calls):
                    raise SimError("loop left open in a subroutine")
                pc = self.calls.pop()
                open_calls = [p for p in self.profile if p[2] is None]
                open_calls[-1][2] = self.timing.last
            elif op == "C_JUMP":
                pc = ctl["target"]
            elif op == "C_END":
                if self.loops or self.calls:
                    raise SimError("routine ends inside a loop or call")
                return self.timing.last + L_MUL
            else:
                raise SimError("illegal control op")


# =============================================================================
# Checks
# =============================================================================
def random_scalar(rng, wide):
    low = rng.getrandbits(256)
    high = rng.getrandbits(256) if wide else 0
    return low, high


class Checker:
    def __init__(self, program, seed=1, runs=2):
        self.program = program
        self.rom = [decode(value) for value in program.encoded()]
        self.tsqrt = program.tsqrt
        self.rng = random.Random(seed)
        self.runs = runs
        self.errors = 0
        self.cycles = {}
        self.calls = {}
        self.batch_phases = {}
        self.ped_rows = []
        self.ctx = 0

    def fail(self, what, detail):
        self.errors += 1
        print("FAIL %s: %s" % (what, detail))

    def run(self, name, job, ram, fault=0):
        job.ctx = self.ctx
        mode = {value: key for key, value in MODES.items()}[job.mode]
        entry = self.program.entry(MODES[engine_mode(mode)], job.curve)
        machine = Machine(self.rom, job, ram, self.tsqrt[job.curve], self.program.l_group[job.curve])
        try:
            cycles = machine.run(entry)
        except SimError as err:
            self.fail(name, "simulator stopped: %s" % err)
            return None
        key = (name, CURVES[job.curve].name, job.ctx)
        if key in self.cycles and self.cycles[key][0] != cycles:
            self.fail(name, "cycle count varies with the data")
        self.cycles[key] = (cycles, machine.mul_issues, machine.issues)
        names = {index: label for label, index in self.program.labels.items()}
        for target, start, stop, _ in machine.profile:
            label = names[target]
            if label == "commitn":
                label = "commitn_%d" % job.num_bases
            self.calls[(label, CURVES[job.curve].name, job.ctx)] = stop - start
        if machine.fault != fault:
            self.fail(name, "release check fault %d, expected %d" % (machine.fault, fault))
        return machine

    def slot_ram(self, curve, bases, masks):
        ram = {}
        for slot, pt in enumerate(bases):
            for n, entry in enumerate(comb_table(curve, pt, masks[slot])):
                for c in range(3):
                    ram[slot * SLOT_ROWS + 3 * n + c] = entry[c]
        return ram

    def entropy(self, curve, count):
        """Blinding factors of count scalars, at most blind_w bits each."""
        rng = self.rng
        rho = [rng.getrandbits(curve.blind_w) for _ in range(count)]
        if count and rng.getrandbits(1):
            rho[0] = (1 << curve.blind_w) - 1
        return rho

    def check_commit(self, curve, count, mode, scalars=None, poison=False, same=False):
        """One COMMIT2 or COMMITN job against the Python sum. With poison, every
        y of table 0 of base 0 is off by one, and the release check must fault.
        With same, every base is one point, in slots of their own masks."""
        rng = self.rng
        bases = [curve.mul(rng.randrange(1, curve.l), curve.g) for _ in range(count)]
        if same:
            bases = [bases[0]] * count
        masks = [tuple(rng.getrandbits(5) for _ in range(4)) for _ in range(count)]
        ram = self.slot_ram(curve, bases, masks)
        if poison:
            for n in range(TABLE_ENTRIES):
                ram[3 * n + 1] = (ram[3 * n + 1] + R) % curve.p
        if scalars is None:
            scalars = [random_scalar(rng, rng.getrandbits(1)) for _ in range(count)]
            if rng.getrandbits(1):
                scalars[0] = (curve.l - 1, 0)
            if count > 1 and rng.getrandbits(1):
                scalars[1] = (0, 0)
        expect = curve.zero
        for pt, (low, high) in zip(bases, scalars):
            expect = curve.add(expect, curve.mul(((high << 256) + low) % curve.l, pt))
        order = list(range(count))
        rng.shuffle(order)
        slots = [0] * 8
        ram2 = {}
        for base, slot in enumerate(order):
            slots[base] = slot
            for n in range(SLOT_ROWS):
                ram2[slot * SLOT_ROWS + n] = ram[base * SLOT_ROWS + n]
        job = Job(MODES[mode], curve.index, num_bases=count, slots=slots,
                  opl=[s[0] for s in scalars], oph=[s[1] for s in scalars], z=rng.getrandbits(256),
                  rho=self.entropy(curve, count), masks=masks)
        name = mode if mode == "MODE_COMMIT2" else "%s_%d" % (mode, count)
        machine = self.run(name, job, ram2, fault=int(poison))
        if machine and not poison and machine.result != curve.encode(expect):
            self.fail(name, "%s result %x expected %x" % (curve.name, machine.result, curve.encode(expect)))

    def check_sw_commit(self, curve, count, mode):
        """Scalars that sum to the identity, which encodes as zero with no fault,
        and a table off the curve, which faults."""
        rng = self.rng
        l = curve.l
        wide = l * rng.getrandbits(256)
        zeros = [(0, 0), (l, 0), (wide % R, wide >> 256)]
        self.check_commit(curve, count, mode, scalars=[zeros[i % 3] for i in range(count)])
        if count > 1:
            # k P + (l - k) P, which joins P and -P on COMMIT2
            k = rng.randrange(1, l)
            self.check_commit(curve, count, mode, scalars=[(k, 0), (l - k, 0)] + [(0, 0)] * (count - 2),
                              same=True)
        self.check_commit(curve, count, mode, poison=True)

    def check_reduce(self, curve):
        rng = self.rng
        for low, high in [(rng.getrandbits(256), rng.getrandbits(256)), ((1 << 256) - 1, (1 << 256) - 1),
                          (curve.l, 0), (curve.l - 1, 0)]:
            job = Job(MODES["MODE_REDUCE"], curve.index, opl=[low, high], z=rng.getrandbits(256))
            machine = self.run("MODE_REDUCE", job, {})
            expect = ((high << 256) + low) % curve.l
            if machine and machine.result != expect:
                self.fail("MODE_REDUCE", "%s result %x expected %x" % (curve.name, machine.result, expect))

    def check_hash(self, curve):
        """The reduction of a HASH digest, read as a 512-bit little-endian integer."""
        rng = self.rng
        for length in (0, 1, 128, rng.randrange(2, 300)):
            message = bytes(rng.getrandbits(8) for _ in range(length))
            person = bytes(rng.getrandbits(8) for _ in range(16))
            digest = int.from_bytes(hashlib.blake2b(message, digest_size=64, person=person).digest(), "little")
            job = Job(MODES["MODE_HASH"], curve.index, opl=[digest % R, digest >> 256], z=rng.getrandbits(256))
            machine = self.run("MODE_HASH", job, {})
            if machine and machine.result != digest % curve.l:
                self.fail("MODE_HASH", "%s result %x expected %x" % (curve.name, machine.result, digest % curve.l))

    def point_cases(self, curve):
        """Encodings with their decoded point (None when rejected)."""
        rng = self.rng
        if isinstance(curve, Weierstrass):
            return self.weierstrass_cases(curve)
        cases = []
        pt = curve.mul(rng.randrange(1, curve.l), curve.g)
        cases.append(("valid", curve.encode(pt)))
        y = curve.p + rng.randrange(min(19, (1 << 255) - curve.p))
        cases.append(("y>=p", y | (rng.getrandbits(1) << 255)))
        while True:
            y = rng.randrange(curve.p)
            if curve.x_of(y) is None:
                break
        cases.append(("non-square", y))
        cases.append(("x=0 sign", 1 | (1 << 255)))
        cases.append(("small-order", curve.encode(curve.torsion(rng))))
        cases.append(("mixed-order", curve.encode(curve.add(pt, curve.torsion(rng)))))
        cases.append(("order-2", curve.p - 1))
        return [(label, enc, curve.decode(enc)) for label, enc in cases]

    def weierstrass_cases(self, curve):
        """Encodings of valid points of both parities and of every reject."""
        rng = self.rng
        p = curve.p
        cases = []
        for parity in (0, 1):
            while True:
                pt = curve.random_point(rng)
                if pt[1] & 1 == parity:
                    break
            cases.append(("valid y%s" % ("odd" if parity else "even"), curve.encode(pt)))
        cases.append(("generator", curve.encode(curve.g)))
        cases.append(("-generator", curve.encode((curve.g[0], p - curve.g[1]))))
        cases.append(("x>=p", (p + rng.randrange((1 << 255) - p)) | (rng.getrandbits(1) << 255)))
        cases.append(("x=p", p))
        cases.append(("x all ones", (1 << 256) - 1))
        while True:
            x = rng.randrange(p)
            if curve.y_of(x) is None:
                break
        cases.append(("non-square", x | (rng.getrandbits(1) << 255)))
        cases.append(("identity", 0))
        cases.append(("x=0 sign", 1 << 255))
        return [(label, enc, curve.decode(enc)) for label, enc in cases]

    def check_varmul(self, curve, mode):
        rng = self.rng
        cases = self.point_cases(curve)
        scalars = [random_scalar(rng, rng.getrandbits(1)) for _ in cases]
        if mode == "MODE_VARMUL":
            cases += [cases[0]] * 3
            scalars += [(0, 0), (curve.l, 0), ((1 << 256) - 1, (1 << 256) - 1)]
        writes = {}
        for (label, enc, pt), (low, high) in zip(cases, scalars):
            job = Job(MODES[mode], curve.index, opl=[low], oph=[high], pt=enc, z=rng.getrandbits(256),
                      rho=self.entropy(curve, 1), mask_word=rng.getrandbits(32))
            ram = {}
            if mode == "MODE_BUILD":
                job.build_slot = rng.randrange(8)
            machine = self.run(mode, job, ram)
            if not machine:
                continue

            # the rows written, and for BUILD every row, do not depend on the masks
            moved = [(row - (machine.slot_row(job.build_slot) if row < job.num_slots * SLOT_ROWS else 0),
                      rows, write) for row, rows, write in machine.rows
                     if write or mode == "MODE_BUILD"]
            if writes.setdefault("rows", moved) != moved:
                self.fail(mode, "%s %s row sequence depends on the data" % (curve.name, label))
            if machine.verdict != (pt is None):
                self.fail(mode, "%s %s verdict %d" % (curve.name, label, machine.verdict))
                continue
            if isinstance(curve, Weierstrass) and mode == "MODE_VALIDATE":
                point = curve.g if pt is None else pt
                if machine.bank[:2] != [curve.mont(point[0]), curve.mont(point[1])]:
                    self.fail(mode, "%s %s decompressed point differs" % (curve.name, label))
            if pt is None:
                continue
            if mode == "MODE_VARMUL":
                k = ((high << 256) + low) % curve.l
                expect = curve.encode(curve.mul(k, pt))
                if machine.result != expect:
                    self.fail(mode, "%s result %x expected %x" % (curve.name, machine.result, expect))
            if mode == "MODE_BUILD":
                if machine.build_failed:
                    self.fail(mode, "%s on-curve check failed on a valid table" % curve.name)
                masks = [machine.table_mask(t) for t in range(4)]
                base = job.build_slot * SLOT_ROWS
                for n, entry in enumerate(comb_table(curve, pt, masks)):
                    got = [ram.get(base + 3 * n + c) for c in range(3)]
                    if got != entry:
                        self.fail(mode, "%s entry %d differs" % (curve.name, n))
                        break

    def check_sw_varmul(self, curve):
        """VARMUL on a Weierstrass curve against affine arithmetic.

        Every encoding case runs with a random scalar, and a valid point with
        k = 0, 1, q - 1, q, a random 512-bit k and the all-ones 512-bit k of a
        key slot. The masks take every value in turn. A rejected point must
        set the verdict and give k P of the generator, which the context
        then clears.
        """
        rng = self.rng
        q = curve.l
        cases = self.weierstrass_cases(curve)
        scalars = [random_scalar(rng, rng.getrandbits(1)) for _ in cases]
        valid = [case for case in cases if case[2] is not None]
        for low, high in [(0, 0), (1, 0), (q - 1, 0), (q, 0), (rng.getrandbits(256), rng.getrandbits(256)),
                          ((1 << 256) - 1, (1 << 256) - 1)]:
            cases.append(rng.choice(valid))
            scalars.append((low, high))
        writes = None
        for n, ((label, enc, pt), (low, high)) in enumerate(zip(cases, scalars)):
            mask = (rng.getrandbits(29) << 3) | (n % VAR_ENTRIES)
            job = Job(MODES["MODE_VARMUL"], curve.index, opl=[low], oph=[high], pt=enc, z=rng.getrandbits(256),
                      rho=self.entropy(curve, 1), mask_word=mask)
            machine = self.run("MODE_VARMUL", job, {})
            if not machine:
                continue
            moved = [item for item in machine.rows if item[2]]
            if writes is None:
                writes = moved
            elif moved != writes:
                self.fail("MODE_VARMUL", "%s %s row sequence depends on the data" % (curve.name, label))
            if machine.verdict != (pt is None):
                self.fail("MODE_VARMUL", "%s %s verdict %d" % (curve.name, label, machine.verdict))
            k = ((high << 256) + low) % q
            expect = curve.encode(curve.mul(k, curve.g if pt is None else pt))
            if machine.result != expect:
                self.fail("MODE_VARMUL", "%s %s k=%x mask %d result %x expected %x" % (
                    curve.name, label, k, mask & 7, machine.result, expect))

    def batch_ram(self, curve, encodings, scalars, num_slots):
        """Batch area as the intake leaves it, padding records included."""
        n = len(encodings)
        first = num_slots * SLOT_ROWS + NUM_CTX * SCRATCH_ROWS
        ram = {}
        for i in range(padded(n)):
            enc, c = (encodings[i], scalars[i]) if i < n else (curve.encode(curve.g), 0)
            ram[first + BATCH_REC_ROWS * i] = enc
            ram[first + BATCH_REC_ROWS * i + 1] = c
        return ram

    def check_batch(self, curve, encodings, scalars, label):
        """One BATCH job against the Python sum; returns the machine."""
        rng = self.rng
        n = len(encodings)
        num_slots = rng.choice((2, 8))
        ram = self.batch_ram(curve, encodings, scalars, num_slots)
        job = Job(MODES["MODE_BATCH"], curve.index, num_bases=n, z=rng.getrandbits(256),
                  num_slots=num_slots)
        name = "MODE_BATCH_%d" % n
        machine = self.run(name, job, ram)
        if not machine:
            return None
        self.batch_phases[(curve.name, n)] = self.phases(machine)
        points = [curve.batch_decode(enc) for enc in encodings]
        rejected = [i for i, pt in enumerate(points) if pt is None]
        what = "%s %s n=%d" % (curve.name, label, n)
        if machine.verdict != bool(rejected):
            self.fail(name, "%s verdict %d" % (what, machine.verdict))
            return machine
        if rejected:
            if machine.first_index != rejected[0]:
                self.fail(name, "%s first index %d expected %d" % (what, machine.first_index, rejected[0]))
            return machine
        if machine.first_index != 127:
            self.fail(name, "%s first index %d without a rejected base" % (what, machine.first_index))
        total = (0, 1)
        for pt, c in zip(points, scalars):
            total = curve.add(total, curve.mul(c % curve.l, pt))
        mismatch = curve.mul(8, total) != (0, 1)
        if machine.mismatch != mismatch:
            self.fail(name, "%s mismatch %d expected %d" % (what, machine.mismatch, mismatch))
        if machine.result != curve.encode(total):
            self.fail(name, "%s result %s expected %x" % (what, machine.result, curve.encode(total)))
        for i in range(n):
            row = machine.batch_row() + BATCH_REC_ROWS * i + 1
            if ram.get(row) != scalars[i] % curve.l:
                self.fail(name, "%s scalar %d not reduced in place" % (what, i))
                break
        return machine

    def phases(self, machine):
        """Cycles of each BATCH phase, from the start of one top-level call to the next."""
        names = {index: label for label, index in self.program.labels.items()}
        starts = {}
        for target, start, _, depth in machine.profile:
            phase = BATCH_PHASES.get(names[target].rsplit("_", 1)[0] if names[target].startswith(
                "batch_decomp") else names[target])
            if depth == 1 and phase and phase not in starts:
                starts[phase] = start
        order = sorted(starts, key=starts.get)
        ends = [starts[phase] for phase in order[1:]] + [machine.timing.last + L_MUL]
        return {phase: end - starts[phase] for phase, end in zip(order, ends)}

    def batch_cases(self, curve, counts, big):
        """(label, encodings, scalars) of the BATCH checks."""
        rng = self.rng
        l = curve.l
        special = [0, l - 1, l, (1 << 256) - 1, 6]
        cases = []

        def valid(count):
            return [curve.mul(rng.randrange(1, l), curve.g) for _ in range(count)]

        def related(count):
            # scalars summing the bases to the identity
            r = [rng.randrange(1, l) for _ in range(count)]
            c = [rng.getrandbits(256) for _ in range(count)]
            if count > 1:
                rest = sum(ci * ri for ci, ri in zip(c[:-1], r[:-1])) % l
                c[-1] = (-rest * pow(r[-1], -1, l)) % l + l * rng.randrange(2)
            else:
                c[0] = l * rng.randrange(2)
            return [curve.mul(ri, curve.g) for ri in r], c

        for n in counts:
            pts, c = related(n)
            cases.append(("related", [curve.encode(pt) for pt in pts], c))
            pts = valid(n)
            c = [rng.getrandbits(256) for _ in range(n)]
            for i in range(min(n, len(special))):
                c[(i * 7) % n] = special[i]
            cases.append(("random", [curve.encode(pt) for pt in pts], c))

        # a torsion component, scalar l + 1, and a related sum with torsion
        n = 4
        pts, c = related(n)
        torsion = curve.torsion(rng)
        pts[1] = curve.add(pts[1], torsion)
        cases.append(("torsion", [curve.encode(pt) for pt in pts], c))
        pts = valid(3)
        pts[2] = curve.add(pts[2], torsion)
        cases.append(("torsion l+1", [curve.encode(pt) for pt in pts], [rng.getrandbits(256), l + 1, l + 1]))

        # rejected bases at the first, a middle and the last index
        y = curve.p + rng.randrange(min(19, (1 << 255) - curve.p))
        while True:
            square = rng.randrange(curve.p)
            if curve.x_of(square) is None:
                break
        bad = [("y>=p", y | (rng.getrandbits(1) << 255)), ("non-square", square),
               ("x=0 sign", 1 | (1 << 255)), ("small order", curve.encode(curve.torsion(rng)))]
        for k, (why, enc) in enumerate(bad):
            for n in (1, 5, 8):
                for index in sorted({0, n // 2, n - 1}):
                    encs = [curve.encode(pt) for pt in valid(n)]
                    encs[index] = enc
                    if k == 3 and index < n - 1 and n > 4:
                        encs[n - 1] = bad[(index + 1) % 3][1]
                    cases.append(("reject %s at %d" % (why, index), encs,
                                  [rng.getrandbits(256) for _ in range(n)]))
        for n in (16, 32):
            pts, c = related(n)
            cases.append(("related", [curve.encode(pt) for pt in pts], c))
        if big:
            pts, c = related(64)
            c[63] = c[63] % l
            encs = [curve.encode(pt) for pt in pts]
            cases.append(("related", encs, c))
        return cases

    def check_batches(self, curve, big):
        digits = set()
        for label, encodings, scalars in self.batch_cases(curve, BATCH_COUNTS, big):
            for c in scalars:
                digits.update(booth_digit(c % curve.l, w) for w in range(64))
            self.check_batch(curve, encodings, scalars, label)
        if digits != set(range(-8, 9)):
            self.fail("MODE_BATCH", "%s digits %s not covered" % (curve.name, sorted(digits)))

    def ped_pool(self, curve):
        """Eight generator slots with random masks, and the RAM that holds them."""
        rng = self.rng
        points = [curve.mul(rng.randrange(1, curve.l), curve.g) for _ in range(8)]
        masks = [tuple(rng.getrandbits(5) for _ in range(4)) for _ in range(8)]
        return points, masks, self.slot_ram(curve, points, masks)

    def ped_message(self, length):
        """Message bytes with random bits past the length up to the end of its last beat."""
        rng = self.rng
        size = 8 * -(-length // 64)
        tail = (1 << (8 * size)) - (1 << length)
        if rng.getrandbits(1):
            tail &= rng.getrandbits(8 * size)
        bits = [rng.getrandbits(1) for _ in range(length)]
        value = sum(bit << k for k, bit in enumerate(bits)) | tail
        return bits, value.to_bytes(size, "little")

    def ped_length(self, segments):
        rng = self.rng
        low, high = PED_SEG_BITS * (segments - 1) + 1, PED_SEG_BITS * segments
        return rng.choice([low, high, rng.randint(low, high), rng.randint(low, high)])

    def check_pedhash(self, curve, pool, segments, commit, u_out, length=None, wide_r=False):
        """One PEDHASH job against the sum of <M_i> G_i + r R."""
        rng = self.rng
        points, masks, ram = pool
        n = segments + commit
        length = length or self.ped_length(segments)
        bits, message = self.ped_message(length)
        opl = ped_lanes(message, length)
        slots = [rng.randrange(8) for _ in range(n)]
        oph = [curve.ped_high] * segments
        scalars = ped_hash_scalars(bits)
        if commit:
            low = rng.choice([rng.getrandbits(256), curve.l - 1, 0, (1 << 256) - 1])
            high = rng.getrandbits(256) if wide_r else 0
            opl.append(low)
            oph.append(high)
            scalars.append((high << 256) + low)
        expect = curve.zero
        for base, k in enumerate(scalars):
            expect = curve.add(expect, curve.mul(k % curve.l, points[slots[base]]))
        mode = "MODE_PEDHASH_U" if u_out else "MODE_PEDHASH"
        job = Job(MODES[mode], curve.index, num_bases=n, slots=slots + [0] * (8 - n), opl=opl, oph=oph,
                  z=rng.getrandbits(256), rho=self.entropy(curve, n),
                  masks=[masks[slot] for slot in slots])
        name = "%s_%d" % (mode, n)
        machine = self.run(name, job, dict(ram))
        result = (0 if expect is None else expect[0]) if u_out else curve.encode(expect)
        if machine and machine.result != result:
            self.fail(name, "%s N=%d c=%d %s result %x expected %x" % (
                curve.name, length, commit, "key r" if wide_r else "r", machine.result, result))

    def check_pedhashes(self, curve):
        for n in range(1, 9):
            self.check_commit(curve, n, "MODE_COMMITN")
        pool = self.ped_pool(curve)
        named = {(ped_segments(length), commit): length
                 for index, length, commit, _ in PED_NAMED.values() if index == curve.index}
        for u_out in (0, 1):
            for commit in (0, 1):
                for segments in range(1, 9 - commit):
                    length = named.get((segments, commit)) if u_out else None
                    for wide_r in ((0, 1) if commit else (0,)):
                        self.check_pedhash(curve, pool, segments, commit, u_out, length, wide_r)

    def check_formulas(self, curve):
        """Projective formulas of the program against affine arithmetic.

        Every case starts from operands with random Z, the identity being
        (0 : Y : 0), and checks the product count and the sum: a point on the
        curve with the expected affine form, or (0 : Y : 0) with Y nonzero.
        """
        rng = self.rng
        p = curve.p

        def projective(pt):
            z = rng.randrange(1, p)
            return (0, z, 0) if pt is None else (pt[0] * z % p, pt[1] * z % p, z)

        def neg(pt):
            return (pt[0], (-pt[1]) % p)

        first = curve.random_point(rng)
        cases = []
        for kind in ("add", "madd"):
            second = curve.random_point(rng)
            cases += [(kind, "P + Q", first, second), (kind, "P + P", second, second),
                      (kind, "P + (-P)", second, neg(second)), (kind, "O + P", None, second),
                      (kind, "G + P", curve.g, second), (kind, "P + G", second, curve.g)]
        cases += [("add", "P + O", first, None), ("add", "O + O", None, None),
                  ("dbl", "2 P", first, None), ("dbl", "2 G", curve.g, None), ("dbl", "2 O", None, None)]
        for kind, label, one, two in cases:
            for source in self.program.formula_sources(kind):
                words, first_regs, second_srcs, result_regs, products = self.program.formula(kind, source)
                name = "formula %s %s" % (kind, source)
                job = Job(MODES["MODE_VALIDATE"], curve.index, ctx=self.ctx)
                machine = Machine([decode(value) for value in words], job, {}, self.tsqrt[curve.index], None)
                for reg, value in zip(first_regs, projective(one)):
                    machine.bank[reg] = curve.mont(value)
                second = () if kind == "dbl" else two if kind == "madd" else projective(two)
                for src, value in zip(second_srcs, [curve.mont(v) for v in second]):
                    if eb_src(src):
                        machine.eb[machine.cur][src - SRC_EB] = value
                    else:
                        machine.bank[src] = value
                try:
                    cycles = machine.run(0)
                except SimError as err:
                    self.fail(name, "simulator stopped: %s" % err)
                    continue
                key = (name, curve.name, self.ctx)
                if key in self.cycles and self.cycles[key][0] != cycles:
                    self.fail(name, "cycle count varies with the data")
                self.cycles[key] = (cycles, machine.mul_issues, machine.issues)
                if machine.mul_issues != products:
                    self.fail(name, "%d products, expected %d" % (machine.mul_issues, products))
                rinv = pow(R, -1, p)
                x, y, z = (machine.bank[reg] * rinv % p for reg in result_regs)
                if kind == "dbl":
                    expect = curve.add(one, one)
                else:
                    expect = curve.add(one, two)
                if expect is None:
                    good = x == 0 and z == 0 and y != 0
                else:
                    good = (z != 0 and (y * y * z - x ** 3 - curve.b * z ** 3) % p == 0 and
                            curve.affine((x, y, z)) == expect)
                if not good:
                    self.fail(name, "%s %s gives (%x : %x : %x)" % (curve.name, label, x, y, z))

    def check_inversion(self, curve):
        """The inversion subroutine alone: r4 = r2^(p-2), r0 and r1 kept."""
        rng = self.rng
        p = curve.p
        words, entry = self.program.call_program("inv", curve.index)
        rom = [decode(value) for value in words]
        names = {index: label for label, index in self.program.labels.items()}
        for z in (0, 1, p - 1, rng.randrange(p), rng.randrange(p)):
            job = Job(MODES["MODE_VALIDATE"], curve.index, ctx=self.ctx)
            machine = Machine(rom, job, {}, self.tsqrt[curve.index], None)
            kept = [rng.randrange(p), rng.randrange(p)]
            machine.bank[:3] = kept + [curve.mont(z)]
            try:
                machine.run(entry)
            except SimError as err:
                self.fail("inversion", "simulator stopped: %s" % err)
                return
            for target, start, stop, _ in machine.profile:
                key = (names[target], curve.name, self.ctx)
                if key in self.calls and self.calls[key] != stop - start:
                    self.fail("inversion", "cycle count varies with the data")
                self.calls[key] = stop - start
            expect = curve.mont(pow(z, p - 2, p))
            if machine.bank[4] != expect or machine.bank[:2] != kept:
                self.fail("inversion", "%s inverse of %x differs or r0, r1 not kept" % (curve.name, z))

    def check_release(self, curve):
        """Release checks and encoding of projective results, with the true inverse
        of Z or a forced one. Only a curve point, or (0 : Y : 0) with Y nonzero
        and an inverse of zero, passes without a fault."""
        rng = self.rng
        p = curve.p
        pt = curve.random_point(rng)
        z = rng.randrange(1, p)
        good = (pt[0] * z % p, pt[1] * z % p, z)
        ident = (0, rng.randrange(1, p), 0)
        cases = [("point", good, None, 0, curve.encode(pt)),
                 ("identity", ident, None, 0, 0),
                 ("identity, inverse 0", ident, 0, 0, 0),
                 ("point, inverse 0", good, 0, 1, None),
                 ("identity, inverse 1", ident, 1, 1, None),
                 ("Y = 0", (0, 0, 0), None, 1, None),
                 ("X nonzero, Z = 0", (1, 1, 0), None, 1, None),
                 ("off the curve", (good[0], (good[1] + 1) % p, z), None, 1, None)]
        names = {index: label for label, index in self.program.labels.items()}
        for label, xyz, inverse, fault, result in cases:
            words, entry = self.program.release_program(curve.index, inverse is not None)
            job = Job(MODES["MODE_VALIDATE"], curve.index, ctx=self.ctx)
            machine = Machine([decode(value) for value in words], job, {}, self.tsqrt[curve.index], None)
            machine.bank[:3] = [curve.mont(v) for v in xyz]
            machine.bank[13] = curve.mont(inverse or 0)
            try:
                machine.run(entry)
            except SimError as err:
                self.fail("release", "simulator stopped: %s" % err)
                return
            # the forced inverse adds a word, so only the plain runs are timed
            for target, start, stop, _ in machine.profile if inverse is None else ():
                key = (names[target], curve.name, self.ctx)
                if key in self.calls and self.calls[key] != stop - start:
                    self.fail("release", "cycle count varies with the data")
                self.calls[key] = stop - start
            if machine.fault != fault:
                self.fail("release", "%s %s fault %d, expected %d" % (curve.name, label, machine.fault, fault))
            elif result is not None and machine.result != result:
                self.fail("release", "%s %s result %x expected %x" % (curve.name, label, machine.result, result))

    def check_build_back(self, curve):
        """Backward pass of a Weierstrass BUILD alone, on a slot in the form that
        the forward pass leaves: the affine rows, and build-failed for an entry
        off the curve."""
        rng = self.rng
        p = curve.p
        points = [curve.random_point(rng) for _ in range(COMB_TABLES * TABLE_ENTRIES)]
        words, entry = self.program.label_program("build_back_sw")
        rom = [decode(value) for value in words]
        for bad in (None, rng.randrange(len(points))):
            ram = {}
            product = 1
            slot = rng.randrange(8)
            for n, (x, y) in enumerate(points):
                if n == bad:
                    y = (y + 1) % p
                z = rng.randrange(1, p)
                row = slot * SLOT_ROWS + 3 * n
                ram[row] = curve.mont(x * z * product % p)
                ram[row + 1] = curve.mont(y * z * product % p)
                ram[row + 2] = curve.mont(z)
                product = product * z % p
            job = Job(MODES["MODE_BUILD"], curve.index, build_slot=slot, ctx=self.ctx)
            machine = Machine(rom, job, ram, self.tsqrt[curve.index], None)
            machine.bank[4] = curve.mont(pow(product, p - 2, p))
            try:
                machine.run(entry)
            except SimError as err:
                self.fail("build_back", "simulator stopped: %s" % err)
                return
            if machine.build_failed != (bad is not None):
                self.fail("build_back", "%s build-failed %d with entry %s off the curve" % (
                    curve.name, machine.build_failed, bad))
            if bad is None:
                for n, pt in enumerate(points):
                    row = slot * SLOT_ROWS + 3 * n
                    if [ram[row + c] for c in range(3)] != curve.comb_row(pt):
                        self.fail("build_back", "%s entry %d differs" % (curve.name, n))
                        break

    def count(self, name, curve):
        """Cycle count of a routine in context 0, None when it did not run."""
        return self.cycles.get((name, CURVES[curve].name, 0), (None,))[0]

    def ped_budgets(self):
        """PEDHASH counts against COMMITN plus the margin, and the named Jubjub jobs."""
        rows = []
        for curve in CURVES:
            for n in range(1, 9):
                commitn = self.count("MODE_COMMITN_%d" % n, curve.index)
                counts = [self.count("MODE_PEDHASH_%d" % n, curve.index),
                          self.count("MODE_PEDHASH_U_%d" % n, curve.index)]
                if commitn is None or None in counts:
                    continue
                rows.append((curve.name, n, commitn, counts))
                for mode, count in zip(("MODE_PEDHASH", "MODE_PEDHASH_U"), counts):
                    if count > commitn + PED_MARGIN:
                        self.fail(mode, "%s n=%d count %d above COMMITN %d + %d" % (
                            curve.name, n, count, commitn, PED_MARGIN))
        for job, (curve, length, commit, budget) in PED_NAMED.items():
            count = self.count("MODE_PEDHASH_U_%d" % (ped_segments(length) + commit), curve)
            if count is not None and count > budget:
                self.fail("MODE_PEDHASH_U", "%s count %d above %d" % (job, count, budget))
        return rows

    def check_tables(self):
        """The square-root tables of the model against the constant package."""
        try:
            package = ts_package()
        except (OSError, ValueError, AssertionError, AttributeError) as err:
            self.fail("tables", "%s does not parse: %s" % (TSQRT_PKG.name, err))
            return
        if len(package) != len(TS_SELECT):
            self.fail("tables", "%d square-root tables, expected %d" % (len(package), len(TS_SELECT)))
            return
        for sel, name in enumerate(TS_SELECT):
            curve = next(curve for curve in CURVES if curve.name == name)
            if package[sel] != tuple(self.tsqrt[curve.index]):
                self.fail("tables", "square-root table %d differs from the %s tables" % (sel, name))

    def check_all(self, only=None):
        """Every mode that a curve takes, and the formulas and the inversion of a
        Weierstrass curve (FORMULAS in only)."""
        self.check_tables()
        for curve in CURVES:
            for mode in ["MODE_REDUCE", "MODE_HASH", "MODE_COMMIT2", "MODE_COMMITN", "MODE_VALIDATE",
                         "MODE_VARMUL", "MODE_BUILD", "MODE_BATCH", "MODE_PEDHASH"]:
                if only and mode not in only or mode not in PK.curve_modes[curve.index]:
                    continue
                if not self.program.has(MODES[engine_mode(mode)], curve.index):
                    self.fail(mode, "%s takes the mode and has no routine" % curve.name)
                    continue
                for run in range(self.runs):
                    self.ctx = run % 2
                    if mode == "MODE_REDUCE":
                        self.check_reduce(curve)
                    elif mode == "MODE_HASH":
                        self.check_hash(curve)
                    elif mode == "MODE_COMMIT2":
                        self.check_commit(curve, 2, mode)
                        if isinstance(curve, Weierstrass):
                            self.check_sw_commit(curve, 2, mode)
                    elif mode == "MODE_COMMITN":
                        for count in (1, 2, 8):
                            self.check_commit(curve, count, mode)
                        if isinstance(curve, Weierstrass):
                            self.check_sw_commit(curve, 2, mode)
                    elif mode == "MODE_BATCH":
                        self.check_batches(curve, big=run == 0)
                    elif mode == "MODE_PEDHASH":
                        self.check_pedhashes(curve)
                    elif mode == "MODE_VARMUL" and isinstance(curve, Weierstrass):
                        self.check_sw_varmul(curve)
                    else:
                        self.check_varmul(curve, mode)
            if isinstance(curve, Weierstrass) and (not only or "FORMULAS" in only):
                for run in range(self.runs):
                    self.ctx = run % 2
                    self.check_formulas(curve)
                    self.check_inversion(curve)
                    self.check_release(curve)
                    self.check_build_back(curve)
        self.ped_rows = self.ped_budgets()
        return self.errors

    def report(self):
        def table(title, rows, extra):
            print("%-18s %-8s %8s %8s%s" % (title, "curve", "ctx 0", "ctx 1", extra))
            keys = sorted({(name, curve) for name, curve, _ in rows})
            for name, curve in keys:
                cells = [rows.get((name, curve, ctx)) for ctx in (0, 1)]
                counts = ["%8s" % ("-" if cell is None else (cell[0] if isinstance(cell, tuple) else cell))
                          for cell in cells]
                first = next(cell for cell in cells if cell is not None)
                more = " %6d %7d" % first[1:] if isinstance(first, tuple) else ""
                print("%-18s %-8s %s %s%s" % (name, curve, counts[0], counts[1], more))

        table("routine", self.cycles, " %6s %7s" % ("mults", "issues"))
        print()
        table("subroutine", self.calls, "")
        if self.batch_phases:
            print()
            names = ["reduction", "decompression", "tables", "normalization", "main loop", "finish"]
            print("%-8s %4s %8s %s" % ("batch", "n", "total", " ".join("%13s" % name for name in names)))
            for (curve, n), phases in sorted(self.batch_phases.items()):
                if n in BATCH_TIMED:
                    print("%-8s %4d %8d %s" % (curve, n, sum(phases.values()),
                                              " ".join("%13d" % phases.get(name, 0) for name in names)))
        if self.ped_rows:
            print()
            print("%-8s %4s %8s %8s %8s %8s" % ("pedhash", "n", "commitn", "encoding", "u", "budget"))
            for curve, n, commitn, counts in self.ped_rows:
                print("%-8s %4d %8d %8d %8d %8d" % (curve, n, commitn, counts[0], counts[1], commitn + PED_MARGIN))
            for job, (curve, length, commit, budget) in PED_NAMED.items():
                n = ped_segments(length) + commit
                count = self.count("MODE_PEDHASH_U_%d" % n, curve)
                if count is not None:
                    print("%-10s %-8s N=%d n=%d u output %d cycles, budget %d" % (
                        job, CURVES[curve].name, length, n, count, budget))


def main():
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
    import gen_ucode
    return gen_ucode.main(["--check"] + sys.argv[1:])


if __name__ == "__main__":
    sys.exit(main())
