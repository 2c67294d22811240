#!/usr/bin/env python3
# =============================================================================
# gen_ucode.py : microcode assembler, routines and ROM writer
# =============================================================================
"""Assemble the engine microcode and write the ROM package and module."""
import argparse
import copy
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import ucode_sim as sim  # noqa: E402

import ucode_pallas_varmul as pallas_varmul  # noqa: E402
from ucode_batch_decomp import batch_decompress  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
ADDR_W = 14
REP_MAX = 32
SLACK = 6
HALVES = True
SPREAD_SLACK = (0, 1)
STEADY_ROUNDS = 6
STEADY_RUNS = 3

# l windows of each curve (Ed25519, Jubjub) that run under the final
# inversion. The others are spread over the k chain in SPREAD_GROUPS groups
# of equal size, so the count is L_WINDOWS less a multiple of the group
# count. Ed25519 loops over equal steps of its inversion, and Jubjub, whose
# p - 2 has no long run of ones, unrolls its chain beside the windows. With
# 32 windows either tail would be bound by the l chain and grow by more than
# the spread saves.
L_TAIL = (16, 16)

ALU = sim.ALU
CTL = sim.CTL
AM = sim.AM
AM_SHIFT = sim.AM_SHIFT
KC = sim.KC
FLOP = sim.PK.enums["flag_fn_e"]
TB = sim.TB_KINDS
TBF = sim.TB_FLAGS
DIG = sim.DIG


# =============================================================================
# Sources
# =============================================================================
def K(name):
    return sim.SRC_K + KC[name]


def EB(coord):
    return sim.SRC_EB + coord


def OPL(index):
    return sim.SRC_OPL + index


def OPH(index):
    return sim.SRC_OPH + index


ZERO = K("K_ZERO")
ONE = K("K_ONE")
MONE = K("K_MONE")
PT = sim.SRC_PT
ENTROPY = sim.SRC_Z
OPLI = sim.SRC_OPLI
OPHI = sim.SRC_OPHI
FONE = 7


def blank():
    return {
        "ctl": {"op": CTL["C_NEXT"], "cnt": 0, "nbase": 0, "rep": 0, "target": 0},
        "mul": {"en": 0, "order": 0, "dst": 0, "a": ZERO, "b": ZERO},
        "alu": {"op": ALU["A_NOP"], "order": 0, "dst": 0, "a": ZERO, "b": ZERO, "flag": 0, "imm": 0},
    }


# =============================================================================
# Block scheduler
# =============================================================================
class Op:
    """One multiply or ALU field with its dependences."""

    def __init__(self, kind, fields, extra_reads=(), extra_writes=()):
        self.kind = kind
        self.fields = fields
        self.blind = "SCL" in extra_reads or "SCL" in extra_writes
        self.starts_blind = kind == "alu" and fields.get("op") == ALU["S_BLND"]
        word = blank()
        word[kind] = dict(word[kind], **fields)
        reads, writes, eb_rd, ram = sim.sb_view(word)
        self.reads = set(reads) | set(extra_reads)
        self.writes = dict(writes)
        for res in extra_writes:
            self.writes[res] = 1
        if eb_rd:
            self.reads.add("EB")


def make_word(ops):
    word = blank()
    for op in ops:
        word[op.kind] = dict(word[op.kind], **op.fields)
    return word


class Scheduler:
    """Orders a straight-line block for in-order issue and pairs fields."""

    def __init__(self, ops, timing, slack=0, guard=False):
        self.ops = ops
        self.timing = timing
        self.slack = slack
        self.guard = guard
        n = len(ops)
        self.preds = [dict() for _ in range(n)]
        self.succs = [dict() for _ in range(n)]
        last_write = {}
        readers = {}
        for j, op in enumerate(ops):
            for res in op.reads:
                if res in last_write:
                    i = last_write[res]
                    self._edge(i, j, "raw", ops[i].writes[res])
            for res in op.writes:
                for i in readers.get(res, ()):
                    if i != j:
                        strict = isinstance(res, str) and res.startswith("EB")
                        self._edge(i, j, "strict" if strict else "war", 0)
                if res in last_write:
                    self._edge(last_write[res], j, "raw", 1)
            for res in op.reads:
                readers.setdefault(res, []).append(j)
            for res in op.writes:
                last_write[res] = j
                readers[res] = []
        self.prio = [0] * n
        for i in range(n - 1, -1, -1):
            own = sim.L_MUL if ops[i].kind == "mul" else sim.L_ALU
            self.prio[i] = max([own] + [lat + self.prio[j] for j, (kind, lat) in self.succs[i].items()])

    def _edge(self, i, j, kind, lat):
        old = self.preds[j].get(i)
        if old:
            kind = "raw" if "raw" in (kind, old[0]) else ("strict" if "strict" in (kind, old[0]) else kind)
            lat = max(lat, old[1])
        self.preds[j][i] = (kind, lat)
        self.succs[i][j] = (kind, lat)

    def _earliest(self, j, timing=None):
        """Issue cycle of op j alone, after any running blinding for scalar-unit ops."""
        timing = timing or self.timing
        t = timing.earliest(make_word([self.ops[j]]))
        if self.ops[j].blind:
            t = max(t, timing.blind_ready)
        return t

    def _pad(self, words, until, timing=None):
        """Empty words so that the next word issues no earlier than cycle until."""
        timing = timing or self.timing
        while timing.last + 1 < until:
            word = blank()
            run = min(until - timing.last - 1, REP_MAX)
            word["ctl"]["rep"] = run - 1
            for _ in range(run):
                timing.commit(word, timing.earliest(word))
            words.append(word)

    def _delays_critical(self, state, group, t):
        """Whether issuing group in cycle t delays the ready op of the longest path."""
        timing, done, remaining = state
        ready = [j for j in remaining if j not in group and all(i in done for i in self.preds[j])]
        if not ready:
            return False
        critical = max(ready, key=lambda j: self.prio[j])
        if max(self.prio[k] for k in group) >= self.prio[critical]:
            return False
        word = make_word([self.ops[critical]])
        trial = copy.copy(timing)
        trial.ready = dict(timing.ready)
        trial.slot_last = list(timing.slot_last)
        trial.half_ready = list(timing.half_ready)
        trial.commit(make_word([self.ops[k] for k in group]), t)
        return trial.earliest(word) > timing.earliest(word)

    def _ranked(self, state):
        """Ready ops by earliest issue, then by critical path."""
        timing, done, remaining = state
        ranked = []
        for j in remaining:
            if all(i in done for i in self.preds[j]):
                ranked.append((self._earliest(j, timing), -self.prio[j], j))
        ranked.sort()
        return ranked

    def _step(self, state, words, chosen, t_best):
        """Issue op chosen with the best partner field that fits its cycle."""
        timing, done, remaining = state
        if self.ops[chosen].blind and timing.earliest(make_word([self.ops[chosen]])) < t_best:
            self._pad(words, t_best, timing)
        group = [chosen]
        partner = None
        for j in remaining:
            if j == chosen or self.ops[j].kind == self.ops[chosen].kind:
                continue
            pending = [i for i in self.preds[j] if i not in done]
            if pending and (pending != [chosen] or self.preds[j][chosen][0] != "war"):
                continue
            if set(self.ops[j].writes) & set(self.ops[chosen].writes):
                continue
            word = make_word([self.ops[chosen], self.ops[j]])
            t_pair = timing.earliest(word)
            if self.ops[j].blind and t_pair < timing.blind_ready:
                continue
            if self.guard and self._delays_critical(state, [chosen, j], t_pair):
                continue
            # An ALU field may wait a few cycles for a multiply to share its
            # word, which keeps the ROM small at almost no cost in cycles.
            wait = self.slack if self.ops[chosen].kind == "alu" else 0
            if t_pair <= t_best + wait:
                key = (t_pair, -self.prio[j], j)
                if partner is None or key < partner[0]:
                    partner = (key, j)
        if partner:
            group.append(partner[1])
        word = make_word([self.ops[k] for k in group])
        t_issue = timing.earliest(word)
        timing.commit(word, t_issue)
        if any(self.ops[k].starts_blind for k in group):
            timing.blind_ready = t_issue + sim.BLIND_LAT
        words.append(word)
        for k in group:
            done.add(k)
            remaining.remove(k)

    def run(self):
        state = (self.timing, set(), list(range(len(self.ops))))
        words = []
        while state[2]:
            ranked = self._ranked(state)
            t_best, _, chosen = ranked[0]
            if self.guard:
                # A field off the longest path must not take the slot or
                # the issue cycle that the next op of that path waits for.
                t_best, _, chosen = next((item for item in ranked
                                          if not self._delays_critical(state, [item[2]], item[0])),
                                         ranked[0])
            self._step(state, words, chosen, t_best)
        return words


# =============================================================================
# Assembler
# =============================================================================
def replay(words, timing):
    """Issue words in order on timing, as the engine would."""
    for word in words:
        for _ in range(word["ctl"]["rep"] + 1):
            timing.commit(word, timing.earliest(word))


class LatePortTiming(sim.Timing):
    """Issue rules with every first port cycle as late as it can be."""

    def _first_port(self, t):
        return t + 2


class Asm:
    def __init__(self):
        self.words = []
        self.labels = {}
        self.fixups = []
        self.block = []
        self.timing = sim.Timing()
        self.timing.blind_ready = 0
        self.slack = SLACK
        self.guard = False
        self.halves = HALVES
        self.half = 0
        self.barrier = 0
        self.loop_starts = []
        self.row_order = False

    # fields
    def _op(self, kind, fields, extra_reads=(), extra_writes=()):
        op = Op(kind, fields, extra_reads, extra_writes)
        if self.halves and ("EB" in op.reads or "EB" in op.writes):
            # Track the two entry-buffer halves apart. A read fills the idle
            # half after the last swap, and a swap follows every field that
            # reads the current half, so a lookup need not wait for the
            # fields of the other chain's entry.
            name = sim.OP_NAME[fields["op"]] if kind == "alu" else None
            op.reads.discard("EB")
            op.writes.pop("EB", None)
            if name == "M_RD":
                op.reads.add("EBSW")
                op.writes["EBH%d" % (self.half ^ 1)] = 1
            elif name == "M_SWAP":
                op.reads.add("EBH%d" % (self.half ^ 1))
                op.writes["EBSW"] = 1
                self.half ^= 1
            else:
                op.reads.update(("EBSW", "EBH%d" % self.half))
        self.block.append(op)

    def mul(self, dst, a, b, order=0):
        self._op("mul", {"en": 1, "order": order, "dst": dst, "a": a, "b": b})

    def alu(self, op, dst=0, a=ZERO, b=ZERO, flag=0, imm=0, order=0, reads=(), writes=()):
        self._op("alu", {"op": ALU[op], "order": order, "dst": dst, "a": a, "b": b,
                         "flag": flag, "imm": imm}, reads, writes)

    def add(self, dst, a, b, order=0):
        self.alu("A_ADD", dst, a, b, order=order)

    def sub(self, dst, a, b, order=0):
        self.alu("A_SUB", dst, a, b, order=order)

    def mov(self, dst, a):
        self.alu("A_MOV", dst, a)

    def cneg(self, dst, a, flag):
        self.alu("A_CNEG", dst, a, flag=flag)

    def csel(self, dst, a, b, flag):
        self.alu("A_CSEL", dst, a, b, flag=flag)

    def eq(self, flag, a, b):
        self.alu("A_EQ", a=a, b=b, flag=flag)

    def ltm(self, flag, a):
        self.alu("A_LTM", a=a, flag=flag)

    def bit(self, flag, a, index):
        self.alu("A_BIT", a=a, flag=flag, imm=index)

    def flop(self, flag, fn, first, second):
        self.alu("A_FLOP", flag=flag, imm=(FLOP[fn] << 8) | (second << 3) | first)

    def fset(self, flag, value):
        self.alu("A_FSET", flag=flag, imm=value)

    def root16(self, flag, digit, a):
        self.alu("A_ROOT16", a=a, flag=flag, imm=digit)

    def lut(self, dst, row, digit):
        self.alu("A_LUT", dst, imm=(row << 4) | digit)

    def mrd(self, mode, param, rows=None):
        reads = ["SCL"] if mode in ("AM_COMB",) else []
        if rows is None:
            self.alu("M_RD", imm=(AM[mode] << AM_SHIFT) | param, reads=reads + ["EB"], writes=["EB", "MEM"])
        else:
            self.alu("M_RD", imm=(AM[mode] << AM_SHIFT) | param, reads=reads + ["EB"] + rows, writes=["EB"])

    def mrd_tb(self, kind, index=0):
        self.mrd("AM_TB", (TB[kind] + index) << 2)

    def mwr_tb(self, kind, coord, src, index=0):
        self.mwr("AM_TB", ((TB[kind] + index) << 2) + coord, src)

    def mwr(self, mode, param, src, rows=None):
        self.alu("M_WR", a=src, imm=(AM[mode] << AM_SHIFT) | param, writes=rows or ["MEM"])

    def swap(self):
        self.alu("M_SWAP", writes=["EB"])

    # batch records of base batch base + j. With row_order set, record
    # reads and writes are ordered only against those of the same row.
    def _bat_rows(self, j, offset, rows):
        return [("ROW", j, offset + k) for k in range(rows)] if self.row_order else None

    def mrd_bat(self, j, offset, rows=1):
        assert 0 <= j < 4 and 1 <= rows <= 4 and 0 <= offset < sim.BATCH_REC_ROWS
        self.mrd("AM_BAT", (j << 7) | ((rows - 1) << 5) | offset, self._bat_rows(j, offset, rows))

    def mwr_bat(self, j, offset, src):
        assert 0 <= j < 4 and 0 <= offset < sim.BATCH_REC_ROWS
        self.mwr("AM_BAT", (j << 7) | offset, src, self._bat_rows(j, offset, 1))

    def mrd_bdig(self, j):
        assert 0 <= j < 4
        self.mrd("AM_BDIG", j << 7)

    def scl(self, reg, src, by_counter=False):
        self.alu("S_SCL", a=src, imm=8 if by_counter else reg, writes=["SCLW"])

    def blnd(self, reg, by_counter=False):
        self.alu("S_BLND", imm=8 if by_counter else reg, reads=["SCL", "SCLW"], writes=["SCL"])

    def dig_k(self, flag, offset):
        self.alu("S_DIG", flag=flag, imm=(DIG["DIG_K"] << 8) | offset, reads=["SCL"])

    def dig_l(self, flag, offset):
        self.alu("S_DIG", flag=flag, imm=(DIG["DIG_L"] << 8) | offset)

    def dig_comb(self, flag, select):
        self.alu("S_DIG", flag=flag, imm=(DIG["DIG_COMB"] << 8) | select, reads=["SCL"])

    def wait_blind(self):
        """Empty words until the running blinding has ended."""
        self.flush()
        Scheduler([], self.timing)._pad(self.words, self.timing.blind_ready)

    def assume_blind(self):
        """Schedule the next block as if a blinding started in the last word."""
        self.flush()
        self.timing.blind_ready = self.timing.last + sim.BLIND_LAT

    def res(self, src, flag):
        self.alu("S_RES", a=src, flag=flag, writes=["RES"])

    def verd(self, flag, kind="VERD_POINT", j=0):
        self.alu("S_VERD", flag=flag, imm=(j << 7) | sim.VERD[kind], writes=["VERD"])

    def tb(self, action, flag):
        self.alu("S_TB", flag=flag, imm=action, writes=["TB"])

    def tb_flag(self, flag, source, index=0):
        self.alu("S_TB", flag=flag, imm=(index << 5) | (TBF[source] << 2), writes=["TB"])

    # squaring runs
    def sqr(self, dst, src, count, order=0):
        if count == 0:
            if dst != src:
                self.mov(dst, src)
            return
        if dst != src:
            self.mul(dst, src, src, order)
            count -= 1
        while count:
            run = min(count, REP_MAX)
            self.flush()
            word = blank()
            word["mul"].update(en=1, order=order, dst=dst, a=dst, b=dst)
            word["ctl"]["rep"] = run - 1
            for _ in range(run):
                self.timing.commit(word, self.timing.earliest(word))
            self.words.append(word)
            count -= run

    # control
    def flush(self):
        if self.block:
            self.words.extend(Scheduler(self.block, self.timing, self.slack, self.guard).run())
            self.block = []

    def flush_steady(self, rounds=STEADY_ROUNDS):
        """Schedule a loop body for the state its own last iteration leaves.

        The block is rescheduled from the state that the previous schedule
        reaches after a few iterations, and the schedule with the shortest
        iteration is kept. The cycle modulo four at the loop and the current
        half of the entry buffer depend on the phases before it, so every
        schedule is measured in each of them.
        """
        if not self.block:
            return

        def run(words, state):
            timing = copy.deepcopy(state)
            for _ in range(STEADY_RUNS):
                start = timing.last
                replay(words, timing)
            return timing.last - start, timing

        def variant(state, flip):
            state = copy.deepcopy(state)
            shift = flip & 3
            state.last += shift
            state.ready = {res: t + shift for res, t in state.ready.items()}
            state.slot_last = [state.slot_last[(slot - shift) % 4] + shift for slot in range(4)]
            state.ram_free += shift
            state.half_ready = [t + shift for t in state.half_ready]
            if flip & 4:
                state.cur ^= 1
                state.half_ready.reverse()
            return state

        def late(state):
            state = copy.deepcopy(state)
            state.__class__ = LatePortTiming
            return state

        best = None
        for flip in range(16):
            state = variant(self.timing, flip & 7)
            for _ in range(rounds):
                words = Scheduler(self.block, late(state) if flip & 8 else copy.deepcopy(state),
                                  self.slack).run()
                periods = [run(words, variant(state, other))[0] for other in range(8)]
                key = (max(periods), sum(periods))
                if best is None or key < best[0]:
                    best = (key, words)
                state = run(words, state)[1]
        self.words.extend(best[1])
        replay(best[1], self.timing)
        self.block = []

    def label(self, name):
        self.flush()
        assert name not in self.labels, name
        self.labels[name] = len(self.words)
        self.barrier = len(self.words)
        self.timing.blind_ready = 0

    def _control(self, op, **fields):
        self.flush()
        last = self.words[-1] if self.words else None
        if (last is None or len(self.words) <= self.barrier or last["ctl"]["op"] != CTL["C_NEXT"]
                or (op == "C_LOOP" and last["ctl"]["rep"])):
            last = blank()
            self.words.append(last)
            self.timing.commit(last, self.timing.earliest(last))
        last["ctl"].update(op=CTL[op], **fields)
        return len(self.words) - 1

    def loop(self, cnt, count=None, nbase=False, batch_shift=None, ascending=False):
        """Counted loop; nbase counts n, batch_shift padded(n) >> shift with the batch base."""
        if batch_shift is not None:
            assert 0 <= batch_shift <= 2 and count is None
            nbase, target = True, 8 | (4 if ascending else 0) | batch_shift
        else:
            target = 0 if nbase else count
        self._control("C_LOOP", cnt=cnt, nbase=int(nbase), target=target)
        self.barrier = len(self.words)
        self.loop_starts.append(cnt)

    def endl(self, cnt, steady=False):
        assert self.loop_starts.pop() == cnt
        if steady:
            self.flush_steady()
        self._control("C_ENDL", cnt=cnt)
        self.barrier = len(self.words)

    def call(self, name):
        index = self._control("C_CALL")
        self.fixups.append((index, name))
        self.barrier = len(self.words)

    def ret(self):
        self._control("C_RET")
        self.barrier = len(self.words)

    def end(self):
        self._control("C_END")
        self.barrier = len(self.words)

    def resolve(self):
        self.flush()
        for index, name in self.fixups:
            self.words[index]["ctl"]["target"] = self.labels[name]


# =============================================================================
# Point arithmetic
# =============================================================================
# A point is five bank entries (X, Y, Z, T, scratch) in extended coordinates.
def madd_first(a, pt, yp, ym, t2d, plain_z=True, z2=None, neg=None):
    x, y, z, t, u = pt
    a.sub(u, y, x)
    a.add(y, y, x)
    if neg is not None:
        a.cneg(t, t, neg)
    a.mul(x, u, ym)
    a.mul(y, y, yp)
    a.mul(t, t, t2d)
    if plain_z:
        a.add(z, z, z)
    else:
        a.mul(z, z, z2)


def madd_second(a, pt, need_t=True):
    x, y, z, t, u = pt
    a.sub(u, y, x)
    a.add(y, y, x)
    a.sub(x, z, t)
    a.add(z, z, t)
    if need_t:
        a.mul(t, u, y)
    a.mul(y, z, y)
    a.mul(z, x, z)
    a.mul(x, u, x)


def madd(a, pt, entry, need_t=True):
    madd_first(a, pt, *entry)
    madd_second(a, pt, need_t)


def add_cached(a, pt, entry, need_t=True, neg=None):
    """Full addition with (Y+X, Y-X, 2Z, 2dT); neg flags a subtracted entry."""
    yp, ym, z2, t2d = entry
    madd_first(a, pt, yp, ym, t2d, plain_z=False, z2=z2, neg=neg)
    madd_second(a, pt, need_t)


def dbl(a, pt, need_t=True):
    dbl_from(a, pt, pt[:3], need_t)


def select_entry(a, flag, temps):
    """Entry-buffer sums swapped for a negative digit."""
    a.csel(temps[0], EB(1), EB(0), flag)
    a.csel(temps[1], EB(0), EB(1), flag)
    return (temps[0], temps[1], EB(2), EB(3))


def negated_entry(a, flag, temps):
    """Cached entry negated under flag, 2dT negated off the accumulator's path."""
    a.csel(temps[0], EB(1), EB(0), flag)
    a.csel(temps[1], EB(0), EB(1), flag)
    a.cneg(temps[2], EB(3), flag)
    return (temps[0], temps[1], EB(2), temps[2])


def to_extended(a, pt):
    x, y, z, t, _ = pt
    a.mul(t, x, y)
    a.mul(x, x, z)
    a.mul(y, y, z)
    a.mul(z, z, z)


def store_cached(a, pt, mode, param, temps, kind=None, index=0):
    """(Y+X, Y-X, 2Z, 2dT) written coordinate by coordinate; temps may repeat."""
    x, y, z, t, _ = pt
    for coord in range(4):
        dst = temps[coord]
        if coord == 0:
            a.add(dst, y, x)
        elif coord == 1:
            a.sub(dst, y, x)
        elif coord == 2:
            a.add(dst, z, z)
        else:
            a.mul(dst, t, K("K_D2"))
        if kind:
            a.mwr_tb(kind, coord, dst, index=index)
        else:
            a.mwr(mode, param + coord, dst)


def identity(a, pt, zm):
    x, y, z, t, _ = pt
    a.mov(x, ZERO)
    a.mov(y, zm)
    a.mov(z, zm)
    a.mov(t, ZERO)


def reduce_scalar(a, dst, low, high, temp):
    a.mul(dst, low, K("K_R2"), order=1)
    a.mul(temp, high, K("K_R3"), order=1)
    a.add(dst, dst, temp, order=1)
    a.mul(dst, dst, ONE, order=1)


def negate_flag(a, flag):
    a.flop(flag, "FN_ANDN", FONE, flag)


# =============================================================================
# Exponentiation chains
# =============================================================================
def pow_2k1(a, out, base, temp):
    """out = base^(2^250 - 1), Ed25519 chain; also returns base^11 in temp[0]."""
    t0, t1, t2, t3 = temp
    a.mul(t0, base, base)
    a.sqr(t1, t0, 2)
    a.mul(t1, base, t1)
    a.mul(t0, t0, t1)
    a.mul(t2, t0, t0)
    a.mul(t1, t1, t2)
    a.sqr(t2, t1, 5)
    a.mul(t1, t2, t1)
    a.sqr(t2, t1, 10)
    a.mul(t2, t2, t1)
    a.sqr(t3, t2, 20)
    a.mul(t2, t3, t2)
    a.sqr(t2, t2, 10)
    a.mul(t1, t2, t1)
    a.sqr(t2, t1, 50)
    a.mul(t2, t2, t1)
    a.sqr(t3, t2, 100)
    a.mul(t2, t3, t2)
    a.sqr(t2, t2, 50)
    a.mul(out, t2, t1)


def windows(exponent, width):
    """Sliding windows, most significant first: (squarings before, odd value)."""
    bits = bin(exponent)[2:]
    out = []
    i = 0
    pending = 0
    while i < len(bits):
        if bits[i] == "0":
            pending += 1
            i += 1
            continue
        j = min(i + width, len(bits))
        while bits[j - 1] == "0":
            j -= 1
        out.append((pending + (j - i) if out else 0, int(bits[i:j], 2)))
        pending = 0
        i = j
    return out, pending


def pow_window(a, out, base, exponent, temps, width):
    # odd powers by levels: x^(2^k + v) = x^v x^(2^k), with x^(2^k) squared in place
    square = temps[0]
    odd = {1: base}
    for level in range(1, width):
        a.mul(square, square if level > 1 else base, square if level > 1 else base)
        for value in range((1 << level) + 1, 1 << (level + 1), 2):
            odd[value] = temps[value // 2]
            a.mul(odd[value], odd[value - (1 << level)], square)
    runs, tail = windows(exponent, width)
    first = True
    for squares, value in runs:
        if first:
            a.mov(out, odd[value])
            first = False
            continue
        a.sqr(out, out, squares)
        a.mul(out, out, odd[value])
    a.sqr(out, out, tail)


def window_cost(exponent, width):
    runs, tail = windows(exponent, width)
    return sum(s for s, _ in runs) + tail + len(runs) - 1 + (1 << (width - 1) if width > 1 else 0)


def best_width(exponent, temps):
    widths = [w for w in range(1, 7) if (1 << (w - 1)) <= temps]
    return min(widths, key=lambda w: window_cost(exponent, w))


# =============================================================================
# Routines
# =============================================================================
A_PT = (0, 1, 2, 3, 4)
B_PT = (5, 6, 7, 8, 9)
ZM = 14
KTBL = 0
TBL = sim.LTBL_ROW
SAVE = 116
CURVE_TAGS = ["ed", "jj", "pa"]


def inversion(a, curve):
    """r4 = r2^(p-2); clobbers r2..r15 apart from r0, r1."""
    a.label("inv_" + CURVE_TAGS[curve.index])
    if curve.index == 0:
        pow_2k1(a, 6, 2, (5, 7, 8, 9))
        a.sqr(6, 6, 5)
        a.mul(4, 6, 5)
    else:
        temps = list(range(5, 16))
        exponent = curve.p - 2
        pow_window(a, 4, 2, exponent, temps, best_width(exponent, len(temps)))
    a.ret()


def sqrt_ratio(a, curve):
    """r0 = sqrt(u/v) for u = r3, v = r4, flag 4 = root found; keeps r1."""
    u, v = 3, 4
    if curve.index == 0:
        a.mul(5, v, v)
        a.mul(6, 5, 5)
        a.mul(5, 5, v)
        a.mul(5, u, 5)
        a.mul(6, 5, 6)
        pow_2k1(a, 7, 6, (8, 9, 10, 11))
        a.sqr(7, 7, 2)
        a.mul(7, 7, 6)
        a.mul(0, 5, 7)
        a.mul(2, 0, 0)
        a.mul(2, v, 2)
        a.eq(4, 2, u)
        a.sub(7, ZERO, u)
        a.eq(3, 2, 7)
        a.mul(2, 0, K("K_SQRTM1"))
        a.csel(0, 2, 0, 3)
        a.flop(4, "FN_OR", 4, 3)
        return

    p = curve.p
    two_adic = 32
    odd = (p - 1) >> two_adic
    assert odd & 1 and odd << two_adic == p - 1

    # tv2 = v^(2^32 - 1)
    a.mul(5, v, v)
    a.mul(5, 5, v)
    for k in (2, 4, 8, 16):
        a.sqr(6, 5, k)
        a.mul(5, 6, 5)

    # tv5 = (u v^(2^33 - 1))^((t-1)/2) tv2
    a.mul(6, 5, 5)
    a.mul(6, 6, v)
    a.mul(6, u, 6)
    exponent = (odd - 1) // 2
    temps = list(range(8, 16))
    pow_window(a, 7, 6, exponent, temps, best_width(exponent, len(temps)))
    a.mul(7, 7, 5)

    # candidate root x0 and the root of unity b
    a.mul(0, 7, u)
    a.mul(5, 7, v)
    a.mul(8, 0, 5)
    ts_digits(a)

    # the root holds only for a square
    a.mul(2, 0, 0)
    a.mul(2, v, 2)
    a.eq(4, 2, u)


def ts_digits(a):
    """r0 = x0 c^(-k/2) for b = c^k in r8, with the powers of b in r8 to r15."""
    for i in range(1, 8):
        a.sqr(8 + i, 7 + i, 4)

    # digits of log_c(b), four bits at a time
    temps = [2, 5, 6, 7]
    partial = {j: 15 - j for j in range(1, 8)}
    spin = 0

    def lut_temp():
        nonlocal spin
        spin += 1
        return temps[spin % len(temps)]

    a.root16(3, 0, 15)
    for i in range(7):
        for j in range(i + 1, 8):
            reg = lut_temp()
            a.lut(reg, i + 7 - j, i)
            a.mul(partial[j], partial[j], reg)
        reg = lut_temp()
        a.lut(reg, 8 + i, i)
        a.mul(0, 0, reg)
        a.root16(3, i + 1, partial[i + 1])
    reg = lut_temp()
    a.lut(reg, 15, 7)
    a.mul(0, 0, reg)


def decompress(a, curve):
    """r0, r1 = x, y of the point (the generator when rejected)."""
    a.label("decomp_" + CURVE_TAGS[curve.index])
    a.fset(FONE, 1)
    a.bit(6, PT, 255)
    a.alu("A_CLR255", 1, PT)
    a.ltm(5, 1)
    a.mul(1, 1, K("K_R2"))
    a.csel(1, 1, K("K_GY"), 5)
    a.mul(2, 1, 1)
    a.sub(3, 2, MONE)
    a.mul(4, 2, K("K_D"))
    a.add(4, 4, MONE)
    sqrt_ratio(a, curve)

    a.eq(3, 0, ZERO)
    a.flop(3, "FN_AND", 3, 6)
    a.mul(2, 0, ONE)
    a.bit(2, 2, 0)
    a.flop(2, "FN_XOR", 2, 6)
    a.cneg(0, 0, 2)

    a.flop(5, "FN_AND", 5, 4)
    a.flop(5, "FN_ANDN", 5, 3)
    negate_flag(a, 5)
    a.verd(5)
    a.csel(0, K("K_GX"), 0, 5)
    a.csel(1, K("K_GY"), 1, 5)
    a.ret()


# =============================================================================
# Short-Weierstrass curve
# =============================================================================
# Squarings of a split power that its block holds beyond the depth of the
# second chain, so that the chain has ended before the repeat words issue
SPLIT_MARGIN = 4


def pow_block(a, out, base, exponent, temps, width):
    """out = base^exponent by sliding windows, every product a field of the block.

    Returns the depth of the chain in dependent products.
    """
    square = temps[0]
    odd = {1: base}
    for level in range(1, width):
        a.mul(square, square if level > 1 else base, square if level > 1 else base)
        for value in range((1 << level) + 1, 1 << (level + 1), 2):
            odd[value] = temps[value // 2]
            a.mul(odd[value], odd[value - (1 << level)], square)
    runs, tail = windows(exponent, width)
    a.mov(out, odd[runs[0][1]])
    for squares, value in runs[1:]:
        for _ in range(squares):
            a.mul(out, out, out)
        a.mul(out, out, odd[value])
    for _ in range(tail):
        a.mul(out, out, out)
    return width + sum(squares for squares, _ in runs) + len(runs) - 1 + tail


def split_power(a, out, base, exponent, side, temps):
    """out = base^exponent for an exponent 2^k + m with m far below 2^k.

    base^(2^k) is one run of k squarings and base^m a second chain beside it,
    so the dependent chain is k + 1 products. The squarings that the second
    chain overlaps share its block, which is scheduled so that no field of the
    second chain delays them, and the others are repeat words.
    """
    k = exponent.bit_length() - 1
    low = exponent - (1 << k)
    assert low and low.bit_length() < k
    a.flush()
    a.guard = True
    probe = Asm()
    depth = pow_block(probe, side, base, low, temps, best_width(low, len(temps)))
    overlap = min(k, depth + SPLIT_MARGIN)
    a.mul(out, base, base)
    for _ in range(overlap - 1):
        a.mul(out, out, out)
    pow_block(a, side, base, low, temps, best_width(low, len(temps)))
    a.flush()
    a.guard = False
    a.sqr(out, out, k - overlap)
    a.mul(out, out, side)


def inversion_sw(a, curve):
    """r4 = r2^(p-2) for p = 2^254 + m; keeps r0, r1."""
    a.label("inv_" + CURVE_TAGS[curve.index])
    split_power(a, 4, 2, curve.p - 2, 3, list(range(5, 13)))
    a.ret()


def sqrt_sw(a, curve):
    """r0 = sqrt(u) for u = r3, flag 4 = root found; keeps r1.

    p - 1 = 2^32 t with t odd, and c = 5^t generates the 2-Sylow subgroup.
    tv5 = u^((t-1)/2) gives x0 = tv5 u = u^((t+1)/2) and b = x0 tv5 = u^t,
    whose logarithm to the base c the digit stage finds as for Jubjub.
    """
    u = 3
    odd = (curve.p - 1) >> 32
    assert odd & 1 and odd << 32 == curve.p - 1
    split_power(a, 7, u, (odd - 1) // 2, 6, list(range(8, 16)))
    a.mul(0, 7, u)
    a.mul(8, 0, 7)
    ts_digits(a)
    a.mul(2, 0, 0)
    a.eq(4, 2, u)


def decompress_sw(a, curve):
    """r0, r1 = x, y of the point (the generator when rejected).

    x must be below p and x^3 + b a square. The identity's encoding and x = 0
    need no test of their own, since b is not a square.
    """
    assert curve.b == 5
    a.label("decomp_" + CURVE_TAGS[curve.index])
    a.fset(FONE, 1)
    a.bit(6, PT, 255)
    a.alu("A_CLR255", 1, PT)
    a.ltm(5, 1)
    a.mul(1, 1, K("K_R2"))
    a.csel(1, 1, K("K_GX"), 5)

    # u = x^3 + 5
    a.mul(2, 1, 1)
    a.mul(3, 2, 1)
    a.add(4, MONE, MONE)
    a.add(4, 4, 4)
    a.add(4, 4, MONE)
    a.add(3, 3, 4)
    sqrt_sw(a, curve)

    # y of the parity in bit 255
    a.mul(2, 0, ONE)
    a.bit(2, 2, 0)
    a.flop(2, "FN_XOR", 2, 6)
    a.cneg(4, 0, 2)

    a.flop(5, "FN_AND", 5, 4)
    negate_flag(a, 5)
    a.verd(5)
    a.csel(0, K("K_GX"), 1, 5)
    a.csel(1, K("K_GY"), 4, 5)
    a.ret()


# Complete formulas for a = 0 (Renes, Costello and Batina, algorithms 7 to 9)
# on projective (X : Y : Z), with the identity (0 : Y : 0). A point is three
# bank entries, and the result replaces the first operand.
def times_b3(a, dst, src):
    """dst = 3b src = 15 src for b = 5, by four doublings and a subtraction."""
    assert dst != src
    a.add(dst, src, src)
    for _ in range(3):
        a.add(dst, dst, dst)
    a.sub(dst, dst, src)


def sw_add(a, pt, other, temps):
    """pt + other, both projective, 12 products; other may be entry-buffer sources."""
    x, y, z = pt
    x2, y2, z2 = other
    ta, tb, tc, td, te = temps
    a.add(ta, x, y)
    a.add(tb, x2, y2)
    a.add(tc, y, z)
    a.add(td, y2, z2)
    a.add(te, x, z)
    a.mul(x, x, x2)
    a.mul(y, y, y2)
    a.mul(z, z, z2)
    a.mul(ta, ta, tb)
    a.add(tb, x2, z2)
    a.mul(tc, tc, td)
    a.mul(te, te, tb)

    # t3 = (X1+Y1)(X2+Y2) - X1X2 - Y1Y2, t4 and Y3 alike
    a.add(tb, x, y)
    a.sub(ta, ta, tb)
    a.add(td, y, z)
    a.sub(tc, tc, td)
    a.add(tb, x, z)
    a.sub(te, te, tb)
    sw_finish(a, pt, (ta, tb, tc, td, te))


def sw_finish(a, pt, temps):
    """Second half of the additions from X1X2, Y1Y2 and the Z term in pt, t3 in
    temps[0], t4 in temps[2] and the unscaled Y3 in temps[4]."""
    x, y, z = pt
    ta, tb, tc, td, te = temps
    a.add(tb, x, x)
    a.add(x, tb, x)
    times_b3(a, td, z)
    a.add(z, y, td)
    a.sub(y, y, td)
    times_b3(a, td, te)
    a.mul(te, tc, td)
    a.mul(tb, ta, y)
    a.mul(td, td, x)
    a.mul(y, y, z)
    a.mul(x, x, ta)
    a.mul(z, z, tc)
    a.add(z, z, x)
    a.sub(x, tb, te)
    a.add(y, y, td)


def sw_madd(a, pt, other, temps):
    """pt + (x2, y2), 11 products; the affine operand must not be the identity."""
    x, y, z = pt
    x2, y2 = other
    ta, tb, tc, td, te = temps
    a.add(ta, x2, y2)
    a.add(tb, x, y)
    a.mul(ta, ta, tb)
    a.mul(tc, y2, z)
    a.mul(te, x2, z)
    a.add(tc, tc, y)
    a.add(te, te, x)
    a.mul(x, x, x2)
    a.mul(y, y, y2)
    a.add(tb, x, y)
    a.sub(ta, ta, tb)
    sw_finish(a, pt, (ta, tb, tc, td, te))


def sw_dbl(a, pt, temps):
    """2 pt, 8 products."""
    x, y, z = pt
    ta, tb, tc, td = temps
    a.mul(ta, y, y)
    a.mul(tb, y, z)
    a.mul(x, x, y)
    a.mul(z, z, z)
    a.add(tc, ta, ta)
    a.add(tc, tc, tc)
    a.add(tc, tc, tc)
    times_b3(a, td, z)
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


# Jobs of the short-Weierstrass curve. A comb entry is affine (x, y) in rows
# 0 and 1 of its slot entry, with a copy of x in row 2, so that no stored row
# is a constant. A negative digit negates y.
SW_A = (0, 1, 2)
SW_B = (8, 9, 10)
SW_A_TEMPS = (3, 4, 5, 6, 7)
SW_B_TEMPS = (11, 12, 13, 14, 15)


def five(a, dst):
    """dst = 5 R, the Montgomery form of b, by three ALU adds."""
    a.add(dst, MONE, MONE)
    a.add(dst, dst, dst)
    a.add(dst, dst, MONE)


def sw_identity(a, pt, zm):
    a.mov(pt[0], ZERO)
    a.mov(pt[1], zm)
    a.mov(pt[2], ZERO)


def sw_lookup(a, pt, flag, temps, x_copy=None):
    """Mixed addition of the comb entry in the current half, y negated under flag.

    The negated y takes the fourth temporary, which the formula first writes
    after its last read of y. With x_copy, x leaves the entry buffer at once.
    """
    a.cneg(temps[3], EB(1), flag)
    x = EB(0)
    if x_copy is not None:
        a.mov(x_copy, EB(0))
        x = x_copy
    sw_madd(a, pt, (x, temps[3]), temps)


def sw_store(a, pt, mode=None, param=0, kind=None, index=0):
    """Projective point to four scratch rows, Z again in the fourth."""
    for coord, src in enumerate(tuple(pt) + (pt[2],)):
        if kind:
            a.mwr_tb(kind, coord, src, index=index)
        else:
            a.mwr(mode, param + coord, src)


def sw_commit2(a, curve):
    tag = CURVE_TAGS[curve.index]
    a.label("commit2_" + tag)
    a.fset(FONE, 1)
    for base in range(2):
        reduce_scalar(a, 10 + base, OPL(base), OPH(base), 12 + base)
    for base in range(2):
        a.scl(base, 10 + base)
    for base in range(2):
        a.blnd(base)
    a.mul(SW_A[1], ENTROPY, K("K_R2"))
    a.mov(SW_A[0], ZERO)
    a.mov(SW_A[2], ZERO)
    sw_identity(a, SW_B, SW_A[1])
    a.wait_blind()

    a.loop(0, curve.cols)
    a.call("commit2_column_sw")
    a.endl(0)

    # join the two accumulators
    sw_add(a, SW_A, SW_B, SW_A_TEMPS)
    a.ret()


def sw_commitn(a, curve):
    """Scalars of every base, then the comb, for COMMITN and PEDHASH."""
    tag = CURVE_TAGS[curve.index]
    a.label("commitn_" + tag)
    a.fset(FONE, 1)
    a.loop(1, nbase=True)
    a.assume_blind()
    reduce_scalar(a, 10, OPLI, OPHI, 11)
    a.scl(0, 10, by_counter=True)
    a.blnd(0, by_counter=True)
    a.endl(1)
    a.mul(SW_A[1], ENTROPY, K("K_R2"))
    a.mov(SW_A[0], ZERO)
    a.mov(SW_A[2], ZERO)
    a.wait_blind()

    a.loop(0, curve.cols)
    a.call("commitn_column_sw")
    a.endl(0)
    a.ret()


SW_CN_TEMPS = (((3, 4, 5, 6, 7), 8), ((9, 10, 11, 12, 13), 14))


def sw_comb_columns(a):
    """One comb column on the Weierstrass curve, two accumulators or one.

    An ALU field never waits for a multiply to share its word here, which
    saves 14 cycles per COMMIT2 column for a few more words.
    """
    a.label("commit2_column_sw")
    a.slack = 0
    lookups = ((1, SW_B, 1, SW_B_TEMPS), (0, SW_A, 0, SW_A_TEMPS))
    sw_dbl(a, SW_A, SW_A_TEMPS[:4])
    sw_dbl(a, SW_B, SW_B_TEMPS[:4])
    for table in range(4):
        for base, pt, flag, temps in lookups:
            a.dig_comb(flag, comb_select(table, base))
            a.mrd("AM_COMB", comb_select(table, base))
            a.swap()
            sw_lookup(a, pt, flag, temps)
    a.ret()

    a.label("commitn_column_sw")
    sw_dbl(a, SW_A, SW_CN_TEMPS[0][0][:4])
    a.loop(1, nbase=True)
    for table in range(4):
        flag = table & 1
        temps, x_copy = SW_CN_TEMPS[table & 1]
        a.dig_comb(flag, comb_select(table))
        a.mrd("AM_COMB", comb_select(table))
        a.swap()
        sw_lookup(a, SW_A, flag, temps, x_copy)
    a.endl(1)
    a.ret()
    a.slack = SLACK


def sw_release(a):
    """Y^2 Z = X^3 + 5 Z^3 and Y nonzero on r0..r2, else a fault.

    Flags 5 (Z = 0) and 6 (X = 0) are left for the affine check, which ties
    the identity's exemption to Z.
    """
    a.label("release_sw")
    a.fset(FONE, 1)
    x, y, z = SW_A
    a.mul(4, y, y)
    a.mul(4, 4, z)
    a.mul(10, x, x)
    a.mul(10, 10, x)
    a.mul(11, z, z)
    a.mul(11, 11, z)
    a.add(12, 11, 11)
    a.add(12, 12, 12)
    a.add(12, 12, 11)
    a.add(10, 10, 12)
    a.eq(0, 4, 10)
    a.eq(1, y, ZERO)
    a.flop(0, "FN_ANDN", 0, 1)
    negate_flag(a, 0)
    a.tb(2, 0)
    a.eq(5, z, ZERO)
    a.eq(6, x, ZERO)
    a.ret()


def sw_affine_check(a):
    """Affine x and y in r0, r1 from the inverse in r4, a fault unless the point
    is on the curve, or Z = 0 with X = x = y = 0."""
    a.mul(0, 0, 4)
    a.mul(1, 1, 4)
    a.mul(2, 0, 0)
    a.mul(2, 2, 0)
    a.mul(3, 1, 1)
    five(a, 5)
    a.add(2, 2, 5)
    a.eq(0, 3, 2)
    a.eq(1, 0, ZERO)
    a.eq(2, 1, ZERO)
    a.flop(1, "FN_AND", 1, 2)
    a.flop(1, "FN_AND", 1, 6)
    a.flop(0, "FN_ANDN", 0, 5)
    a.flop(1, "FN_AND", 1, 5)
    a.flop(0, "FN_OR", 0, 1)
    negate_flag(a, 0)
    a.tb(2, 0)


def sw_encode(a):
    """x with the parity of y in bit 255, zero for the identity."""
    a.label("encode_sw")
    sw_affine_check(a)
    a.mul(6, 0, ONE)
    a.mul(7, 1, ONE)
    a.bit(1, 7, 0)
    a.res(6, 1)
    a.ret()


def sw_encode_u(a):
    """Plain affine x, zero for the identity, after the checks of the encoding."""
    a.label("encode_u_sw")
    sw_affine_check(a)
    a.mul(6, 0, ONE)
    a.fset(1, 0)
    a.res(6, 1)
    a.ret()


def sw_build(a, curve):
    """Chain, masked Gray walk and forward pass of the slot from P = (r0, r1)."""
    tag = CURVE_TAGS[curve.index]
    a.label("build_walk_" + tag)
    a.fset(FONE, 1)
    x, y, z = SW_A
    a.mul(3, ENTROPY, K("K_R2"))
    a.mul(x, x, 3)
    a.mul(y, y, 3)
    a.mov(z, 3)

    # bases 2^(C m) P, m = 0 to 23
    sw_store(a, SW_A, "AM_SCR", 0)
    a.loop(1, sim.CHAIN_BASES - 1)
    a.loop(0, curve.cols)
    sw_dbl(a, SW_A, SW_A_TEMPS[:4])
    a.endl(0)
    sw_store(a, SW_A, kind="CHAIN")
    a.endl(1)
    a.call("build_tables_sw")
    a.ret()


def sw_build_tables(a):
    """Masked Gray walk of tables 3 to 0 in projective form and the forward pass."""
    a.label("build_tables_sw")
    a.loop(1, 4)

    # doubled teeth in B, start entry m_t in A
    negated = 15
    a.mrd_tb("TOOTH", sim.COMB_TEETH - 1)
    a.swap()
    for coord in range(3):
        a.mov(SW_A[coord], EB(coord))
    for i in range(sim.COMB_TEETH - 1):
        a.tb_flag(0, "TOOTH", i)
        a.mrd_tb("TOOTH", i)
        a.swap()
        for coord in range(3):
            a.mov(SW_B[coord], EB(coord))
        a.cneg(negated, EB(1), 0)
        sw_add(a, SW_A, (EB(0), negated, EB(2)), SW_A_TEMPS)
        sw_dbl(a, SW_B, (11, 12, 13, 14))
        sw_store(a, SW_B, kind="TWICE", index=i)
    for coord in range(3):
        a.mwr_tb("START", coord, SW_A[coord])

    # Gray walk over the doubled teeth
    a.loop(0, 31)
    a.tb_flag(0, "GRAY")
    a.mrd_tb("STEP")
    a.swap()
    a.cneg(negated, EB(1), 0)
    sw_add(a, SW_A, (EB(0), negated, EB(2)), SW_A_TEMPS)
    for coord in range(3):
        a.mwr_tb("GRAY", coord, SW_A[coord])
    a.endl(0)
    a.endl(1)

    # forward pass of Montgomery's trick
    a.mov(4, MONE)
    a.loop(1, 4)
    a.loop(0, 32)
    a.mrd_tb("FWD")
    a.swap()
    a.mul(0, EB(0), 4)
    a.mul(1, EB(1), 4)
    a.mul(4, 4, EB(2))
    a.mwr_tb("FWD", 0, 0)
    a.mwr_tb("FWD", 1, 1)
    a.endl(0)
    a.endl(1)
    a.mov(2, 4)
    a.ret()


def sw_build_back(a):
    """Backward pass: affine (x, y, x) written and y^2 = x^3 + 5 checked."""
    a.label("build_back_sw")
    a.fset(FONE, 1)
    five(a, 9)
    a.loop(1, 4)
    a.loop(0, 32)
    a.mrd_tb("BWD")
    a.swap()
    a.mul(0, EB(0), 4)
    a.mul(1, EB(1), 4)
    a.mul(4, 4, EB(2))
    a.mwr_tb("BWD", 0, 0)
    a.mwr_tb("BWD", 1, 1)
    a.mwr_tb("BWD", 2, 0)
    a.mul(5, 0, 0)
    a.mul(5, 5, 0)
    a.mul(6, 1, 1)
    a.add(5, 5, 9)
    a.eq(0, 6, 5)
    negate_flag(a, 0)
    a.tb(1, 0)
    a.endl(0)
    a.endl(1)
    a.ret()


def comb_select(table, base=None):
    """imm of AM_COMB and S_DIG comb: table, and base imm or [loop 1]."""
    return table | (0x20 if base is None else base << 2)


def comb_entry(a, flag, temps):
    """Affine-Niels entry of a comb lookup, negated under flag."""
    a.csel(temps[0], EB(1), EB(0), flag)
    a.csel(temps[1], EB(0), EB(1), flag)
    a.cneg(temps[2], EB(2), flag)
    return tuple(temps)


def load_affine(a, pt, x, y):
    """Extended point (x, y, 1, x y) from affine coordinates."""
    if pt[0] != x:
        a.mov(pt[0], x)
    if pt[1] != y:
        a.mov(pt[1], y)
    a.mov(pt[2], MONE)
    a.mul(pt[3], x, y)


def cached_to_projective(a, pt):
    """(2X, 2Y, 2Z) of the cached entry in the current half."""
    a.sub(pt[0], EB(0), EB(1))
    a.add(pt[1], EB(0), EB(1))
    a.mov(pt[2], EB(2))


def save_point(a):
    a.mwr("AM_SCR", SAVE, 0)
    a.mwr("AM_SCR", SAVE + 1, 1)
    a.mwr("AM_SCR", SAVE + 2, ZERO)
    a.mwr("AM_SCR", SAVE + 3, ZERO)


def tables(a):
    """Multiples 0 P to 8 P at rows 80 to 115 and the masked k table.

    The doubling chain P, 2P, 4P, 8P runs in A, then A takes P again for 3P,
    6P, 7P and 5P. B starts from P, adds the mask-selected 2P, 4P and 8P and
    walks the odd multiples in Gray-code order. A walk step shares Y+X and
    Y-X with the store of the entry before it and negates the 2dT of its
    entry.
    """
    two = 14
    a.add(two, MONE, MONE)
    for coord, src in enumerate((MONE, MONE, two, ZERO)):
        a.mwr("AM_SCR", TBL + coord, src)
    load_affine(a, A_PT, 0, 1)
    store_a = (A_PT[4], 15, A_PT[4], 15)
    store_cached(a, A_PT, "AM_SCR", TBL + 4, store_a)
    for k in range(4):
        a.mov(B_PT[k], A_PT[k])

    def k_select(bit, row):
        a.tb_flag(0, "VBIT", bit)
        a.mrd("AM_SCR", row)
        a.swap()
        temps = (10, 11, 12, 13)
        for coord, ident in enumerate((MONE, MONE, two, ZERO)):
            a.csel(temps[coord], EB(coord), ident, 0)
        add_cached(a, B_PT, temps)

    # 2P, 4P, 8P, with the start of the k walk
    for bit, row in enumerate((TBL + 8, TBL + 16, TBL + 32)):
        dbl(a, A_PT)
        store_cached(a, A_PT, "AM_SCR", row, store_a)
        k_select(bit, row)

    # small order: 8P is the identity
    a.eq(2, A_PT[0], ZERO)
    a.verd(2)

    def l_add(row, negate=False):
        a.mrd("AM_SCR", row)
        a.swap()
        if negate:
            add_cached(a, A_PT, (EB(1), EB(0), EB(2), EB(3)), neg=FONE)
        else:
            add_cached(a, A_PT, (EB(0), EB(1), EB(2), EB(3)))

    def k_read(step):
        bit = (step & -step).bit_length() - 1
        flag = step & 1
        a.tb_flag(flag, "VSTEP", step)
        a.mrd("AM_SCR", TBL + (8 << bit))
        a.swap()
        temps = (10, 11, 12, 13)
        select_entry(a, flag, temps)
        a.mov(temps[2], EB(2))
        a.cneg(temps[3], EB(3), flag)

    def k_add(step):
        # The sums Y+X and Y-X were formed by the previous store. T times
        # 2dT of the step goes to entry 14, so T lasts until 2dT of the
        # previous entry is written.
        x, y, z, t, u = B_PT
        row = 4 * ((step - 1) ^ ((step - 1) >> 1))
        a.mul(x, u, 11)
        a.mul(14, t, 13)
        a.mul(y, y, 10)
        a.add(10, z, z)
        a.mwr("AM_SCR", row + 2, 10)
        a.mul(13, t, K("K_D2"))
        a.mwr("AM_SCR", row + 3, 13)
        a.mul(z, z, 12)
        a.sub(u, y, x)
        a.add(y, y, x)
        a.sub(x, z, 14)
        a.add(z, z, 14)
        a.mul(t, u, y)
        a.mul(y, z, y)
        a.mul(z, x, z)
        a.mul(x, u, x)

    def k_store(step):
        row = 4 * (step ^ (step >> 1))
        if step == sim.VAR_ENTRIES - 1:
            store_cached(a, B_PT, "AM_SCR", row, (B_PT[4], 10, 11, 12))
            return
        # 2Z and 2dT are written by the next step
        x, y, _, _, u = B_PT
        a.sub(u, y, x)
        a.add(y, y, x)
        a.mwr("AM_SCR", row, y)
        a.mwr("AM_SCR", row + 1, u)

    # the rest of the l table, then the k walk with each read ahead of the
    # previous store, since memory operations keep their program order
    a.mrd("AM_SCR", SAVE)
    a.swap()
    load_affine(a, A_PT, EB(0), EB(1))
    for kind, arg in PLAN:
        if kind == "l":
            row, negate, dst = arg
            if row is None:
                dbl(a, A_PT)
            else:
                l_add(row, negate)
            # the last entry of A takes free entries, so its 2dT product
            # does not wait for the writes of the others
            last = (kind, arg) == PLAN[-2]
            store_cached(a, A_PT, "AM_SCR", dst, (A_PT[4], 15, 13, 14) if last else store_a)
        else:
            {"read": k_read, "add": k_add, "store": k_store}[kind](arg)


SPREAD_SHIFT = (((0.0, 0.0), (0.5, 0.5)), ((0.0, 0.0), (0.0, 0.25)))

PLAN = ([("l", (TBL + 8, False, TBL + 12)), ("store", 0), ("read", 1), ("add", 1), ("read", 2),
         ("l", (None, False, TBL + 24)), ("store", 1), ("add", 2), ("read", 3),
         ("l", (TBL + 4, False, TBL + 28))] +
        [item for step in range(2, 7) for item in [("store", step), ("add", step + 1)] +
         ([("read", step + 2)] if step < 6 else [])] +
        [("l", (TBL + 8, True, TBL + 20)), ("store", 7)])


def l_window(a, pt, flag, offset, temps, add=True, need_t=False, doubles=4):
    """Four doublings and the addition of the l-table entry of one l window."""
    if add:
        a.dig_l(flag, offset)
        a.mrd("AM_SDIG", TBL)
    for n in range(doubles):
        dbl(a, pt, need_t=add and n == 3)
    if add:
        a.swap()
        if doubles == 0 and not need_t:
            identity_sum(a, pt, flag, temps)
            return
        add_cached(a, pt, negated_entry(a, flag, temps), need_t=need_t)


def identity_sum(a, pt, flag, temps):
    """Entry scaled by Z, three products in place of an addition to the identity."""
    yp, ym = select_entry(a, flag, temps)[:2]
    x, y, z, _, u = pt
    a.sub(u, yp, ym)
    a.add(y, yp, ym)
    a.mul(x, u, ZM)
    a.mul(y, y, ZM)
    a.mul(z, EB(2), ZM)


def k_window(a, pt, flag, offset, temps, need_t=False, doubles=4):
    a.dig_k(flag, offset)
    a.mrd("AM_SDIG", KTBL)
    for n in range(doubles):
        dbl(a, pt, need_t=n == 3)
    a.swap()
    if doubles == 0 and not need_t:
        # the accumulator is still the randomized identity
        identity_sum(a, pt, flag, temps)
        return
    add_cached(a, pt, negated_entry(a, flag, temps), need_t=need_t)


def l_group(curve):
    """l windows per group of the spread."""
    spread = sim.L_WINDOWS - L_TAIL[curve.index]
    assert spread % sim.SPREAD_GROUPS == 0
    return spread // sim.SPREAD_GROUPS


def l_segments(curve):
    """(first group, groups, additions of the group's l windows) of the spread.

    A group whose l windows hold one nonzero digit of l or more adds in
    every window, except the top group, so the segments stay few.
    """
    digits = sim.recode(curve.l)
    per = l_group(curve)
    plan = []
    for g in range(sim.SPREAD_GROUPS - 1, -1, -1):
        adds = tuple(digits[per * g + L_TAIL[curve.index] + i] != 0 for i in range(per))
        if any(adds) and (sum(adds) > 1 or g != sim.SPREAD_GROUPS - 1):
            adds = (True,) * per
        if plan and plan[-1][2] == adds:
            plan[-1] = (g, plan[-1][1] + 1, adds)
        else:
            plan.append((g, 1, adds))
    return plan


def l_check(a):
    """l P in B must be the identity."""
    a.eq(2, B_PT[0], ZERO)
    a.eq(3, B_PT[1], B_PT[2])
    a.flop(2, "FN_AND", 2, 3)
    negate_flag(a, 2)
    a.verd(2)


def var_spread(a, curve):
    """k P in A, l windows spread over the k chain, then the tail under the inversion."""
    tag = CURVE_TAGS[curve.index]
    a.label("var_" + tag)
    a.fset(FONE, 1)
    a.call("vtable")
    a.mul(ZM, ENTROPY, K("K_R2"))
    identity(a, A_PT, ZM)
    identity(a, B_PT, ZM)
    per_k = curve.windows // sim.SPREAD_GROUPS
    per_l = l_group(curve)
    tail = L_TAIL[curve.index]
    # ALU fields of the spread wait less for a multiply to share their word,
    # since the k chain is latency-bound
    a.slack = SPREAD_SLACK[curve.index]
    for first, count, adds in l_segments(curve):
        a.loop(0, count)
        # windows in the order of their share of the group, l shifted by a
        # fraction of a window found by trial per curve
        k_shift, l_shift = SPREAD_SHIFT[curve.index][all(adds)]
        order = [((n + k_shift) / per_k, 0, per_k - 1 - n) for n in range(per_k)]
        order += [((n + l_shift) / per_l, 1, per_l - 1 - n) for n in range(per_l)]
        # The top windows of a group run once start from the identity, whose
        # doublings are left out.
        top = first + count == sim.SPREAD_GROUPS and count == 1
        for _, chain, i in sorted(order):
            if chain == 0:
                doubles = 0 if top and i == per_k - 1 else 4
                k_window(a, A_PT, 0, per_k * first + i, (10, 11, 14), doubles=doubles)
            else:
                doubles = 0 if top and i == per_l - 1 else 4
                l_window(a, B_PT, 1, per_l * first + tail + i, (12, 13, 15), add=adds[i],
                         doubles=doubles)
        a.endl(0)
    a.slack = SLACK
    to_extended(a, A_PT)
    if tail:
        release_ops(a)
        tail_inversion(a, curve)
    l_check(a)
    a.ret()


# =============================================================================
# Inversion under the tail of the l chain
# =============================================================================
# Registers of the inversion while the l chain runs in B with temps 12, 13
# and 15. Entries 0 and 1 keep X and Y of k P, z comes in entry 2.
TAIL_REGS = (3, 4, 10, 11, 14)


def ones_plan(targets):
    """Steps (n, x, y) with a(n) = a(x)^(2^y) a(y) that reach every target from a(1)."""
    have = {1}
    plan = []

    def build(n):
        if n in have:
            return
        pairs = [(n - x, x) for x in have if n - x in have and n - x <= x]
        if pairs:
            y, x = min(pairs)
        else:
            y = n // 2
            x = n - y
            build(x)
            build(y)
        plan.append((n, x, y))
        have.add(n)

    for n in sorted(targets):
        build(n)
    return plan


def ones_chain(a, base, targets, regs):
    """Emit ones_plan(targets) on base; returns the entry of each target."""
    plan = ones_plan(targets)
    last = {}
    for i, (n, x, y) in enumerate(plan):
        last[x] = last[y] = i
    free = list(regs)
    where = {1: base}
    for i, (n, x, y) in enumerate(plan):
        src = where[x]
        if last.get(x) == i and x != 1 and x not in targets and src != where[y]:
            dst = where.pop(x)
        else:
            dst = free.pop(0)
        a.sqr(dst, src, y)
        a.mul(dst, dst, where[y])
        where[n] = dst
        for value in (x, y):
            if value in where and value != 1 and value not in targets and last[value] == i:
                free.append(where.pop(value))
    return {n: where[n] for n in targets}


def tail_step(a, acc, factor, step, offset):
    """One l window beside acc = acc^(2^step) factor."""
    l_window(a, B_PT, 1, offset, (12, 13, 15))
    for _ in range(step):
        a.mul(acc, acc, acc)
    a.mul(acc, acc, factor)


def tail_inversion(a, curve):
    """r4 = r2^(p-2) with the l windows of the tail interleaved.

    Ed25519 has p - 2 = (2^250 - 1) 2^5 + 11, so the chain is a(start)
    followed by one step a(n + step) = a(n)^(2^step) a(step) per l window,
    with start + windows * step = 250. Jubjub's chain is unrolled.
    """
    if curve.index:
        tail_chain(a, curve)
        return
    windows = L_TAIL[curve.index]
    assert curve.p - 2 == ((1 << 250) - 1 << 5) + 11
    step = 249 // windows
    start = 250 - step * windows
    square, eleven = TAIL_REGS[:2]
    a.mul(square, 2, 2)
    a.sqr(eleven, square, 2)
    a.mul(eleven, eleven, square)
    a.mul(eleven, eleven, 2)
    regs = (square,) + TAIL_REGS[2:]
    powers = ones_chain(a, 2, (start, step), regs)
    acc, factor = powers[start], powers[step]

    # The first step shares its block with the powers, so its squarings
    # overlap the last of them and its l window the whole block. Counters 0
    # and 2 are zero here, so the window index is the offset plus counter 2.
    tail_step(a, acc, factor, step, windows - 1)
    a.loop(2, windows - 1)
    tail_step(a, acc, factor, step, 0)
    a.endl(2)
    a.sqr(acc, acc, 5)
    a.mul(4, acc, eleven)


# Powers of z that the Jubjub tail multiplies in, chosen by trying sets of
# five that fit TAIL_REGS beside the running power. The odd powers cover the
# short runs of p - 2 and z^(2^15 - 1) its runs of 15, 31 and 32 ones. The
# running power then takes 254 squarings and 46 multiplies, 300 dependent
# products against 313 for the 4-bit windows of the lone inversion.
JJ_POWERS = (1, 3, 5, 29, (1 << 15) - 1)


def power_windows(exponent, powers):
    """Fewest windows of exponent with values in powers: (squarings before, value)."""
    bits = bin(exponent)[2:]
    n = len(bits)
    best = [(0, None)] * (n + 1)
    for i in range(n - 1, -1, -1):
        if bits[i] == "0":
            best[i] = (best[i + 1][0], None)
            continue
        best[i] = min((1 + best[i + width][0], width) for width in range(1, n - i + 1)
                      if bits[i + width - 1] == "1" and int(bits[i:i + width], 2) in powers)
    out = []
    i = squarings = 0
    while i < n:
        width = best[i][1]
        if width is None:
            squarings += 1
            i += 1
            continue
        out.append((squarings + width if out else 0, int(bits[i:i + width], 2)))
        squarings = 0
        i += width
    return out, squarings


def tail_chain(a, curve):
    """r4 = r2^(p-2) unrolled, with the l windows of the tail spread along it.

    The running power stays in r4, and the powers of z are built beside it.
    The whole tail is one block, scheduled so that no l field takes the slot
    or the cycle that the next product of the chain waits for, and the chain
    keeps its dependent latency.
    """
    windows = L_TAIL[curve.index]
    a.guard = True
    z, third, fifth, power29, run15 = 2, 3, 10, 11, 14
    acc = 4
    exponent = curve.p - 2
    runs, last = power_windows(exponent, JJ_POWERS)
    where = {1: z, 3: third, 5: fifth, 29: power29, (1 << 15) - 1: run15}
    assert set(where) == set(JJ_POWERS) and runs[0][0] == 0
    assert sorted(list(where.values()) + [acc]) == sorted((z,) + TAIL_REGS)

    # chain as a list of products
    chain = []
    source = where[runs[0][1]]
    for squarings, value in runs[1:]:
        for _ in range(squarings):
            chain.append((acc, source, source))
            source = acc
        chain.append((acc, acc, where[value]))
    for _ in range(last):
        chain.append((acc, acc, acc))

    # Odd powers, then z^29 = (z^3)^8 z^5 and z^(2^15 - 1) by steps of two
    # ones. The chain starts from z, so the square of z is its first product.
    assert chain[0] == (acc, z, z)
    a.mul(*chain.pop(0))
    a.mul(third, acc, z)
    a.mul(fifth, third, acc)
    a.mul(power29, third, third)
    a.mul(power29, power29, power29)
    a.mul(power29, power29, power29)
    a.mul(power29, power29, fifth)
    a.mul(run15, third, third)
    a.mul(run15, run15, z)
    for _ in range(6):
        a.mul(run15, run15, run15)
        a.mul(run15, run15, run15)
        a.mul(run15, run15, third)

    # Counters 0 and 2 are zero here, so a window's index is its offset.
    share = len(chain) / windows
    done = 0
    for n in range(windows):
        l_window(a, B_PT, 1, windows - 1 - n, (12, 13, 15))
        stop = round(share * (n + 1))
        for dst, first, second in chain[done:stop]:
            a.mul(dst, first, second)
        done = stop
    a.flush()
    a.guard = False


def vtable(a):
    a.label("vtable")
    save_point(a)
    tables(a)
    a.ret()


def l_point(a):
    """l P and 8 P checks for P = (r0, r1), without a k chain."""
    a.label("lp")
    a.fset(FONE, 1)
    a.call("vtable")
    a.mul(ZM, ENTROPY, K("K_R2"))
    identity(a, B_PT, ZM)
    a.loop(2, sim.L_WINDOWS)
    l_window(a, B_PT, 1, 0, (12, 13, 15))
    a.endl(2)
    l_check(a)
    a.ret()


def release_checks(a):
    a.label("release")
    release_ops(a)
    a.ret()


def release_ops(a):
    """Extended point r0..r3 on the curve and X Y = Z T, else a fault.

    Entries 5 to 9 are left alone, since VARMUL runs this while the l chain
    holds its accumulator there.
    """
    a.fset(FONE, 1)
    a.mul(4, 0, 0)
    a.mul(10, 1, 1)
    a.mul(11, 2, 2)
    a.mul(12, 3, 3)
    a.mul(12, 12, K("K_D"))
    a.mul(13, 0, 1)
    a.mul(14, 2, 3)
    a.sub(10, 10, 4)
    a.sub(10, 10, 11)
    a.sub(10, 10, 12)
    a.eq(0, 10, ZERO)
    a.eq(1, 13, 14)
    a.flop(0, "FN_AND", 0, 1)
    negate_flag(a, 0)
    a.tb(2, 0)


def affine_check(a):
    """Affine x and y in r0, r1, a fault unless the point is on the curve."""
    a.mul(0, 0, 4)
    a.mul(1, 1, 4)
    a.mul(2, 0, 0)
    a.mul(3, 1, 1)
    a.mul(5, 2, 3)
    a.mul(5, 5, K("K_D"))
    a.sub(3, 3, 2)
    a.add(5, 5, MONE)
    a.eq(0, 3, 5)
    negate_flag(a, 0)
    a.tb(2, 0)


def encode(a):
    """Affine result from r0, r1 and the inverse in r4, checked and written."""
    a.label("encode")
    affine_check(a)
    a.mul(6, 0, ONE)
    a.mul(7, 1, ONE)
    a.bit(1, 6, 0)
    a.res(7, 1)
    a.ret()


def encode_u(a):
    """Plain affine x with bit 255 clear, after the checks of the encoding."""
    a.label("encode_u")
    affine_check(a)
    a.mul(6, 0, ONE)
    a.fset(1, 0)
    a.res(6, 1)
    a.ret()


def commit2(a, curve):
    tag = CURVE_TAGS[curve.index]
    a.label("commit2_" + tag)
    a.fset(FONE, 1)
    for base in range(2):
        reduce_scalar(a, 10 + base, OPL(base), OPH(base), 12 + base)
    for base in range(2):
        a.scl(base, 10 + base)
    for base in range(2):
        a.blnd(base)
    a.mul(ZM, ENTROPY, K("K_R2"))
    identity(a, A_PT, ZM)
    identity(a, B_PT, ZM)
    a.wait_blind()

    a.loop(0, curve.cols)
    a.call("commit2_column")
    a.endl(0)

    # join the two accumulators
    to_extended(a, A_PT)
    to_extended(a, B_PT)
    x, y, z, t, u = B_PT
    a.add(u, y, x)
    a.sub(y, y, x)
    a.add(z, z, z)
    a.mul(t, t, K("K_D2"))
    add_cached(a, A_PT, (u, y, z, t))
    a.ret()


def commitn(a, curve):
    """Scalars of every base, then the comb, for COMMITN and PEDHASH."""
    tag = CURVE_TAGS[curve.index]
    a.label("commitn_" + tag)
    a.fset(FONE, 1)
    a.loop(1, nbase=True)
    a.assume_blind()
    reduce_scalar(a, 10, OPLI, OPHI, 11)
    a.scl(0, 10, by_counter=True)
    a.blnd(0, by_counter=True)
    a.endl(1)
    a.mul(ZM, ENTROPY, K("K_R2"))
    identity(a, A_PT, ZM)
    a.wait_blind()

    a.loop(0, curve.cols)
    a.call("commitn_column")
    a.endl(0)
    a.ret()


def comb_columns(a):
    """One column of the comb, two accumulators (COMMIT2) or one (COMMITN)."""
    a.label("commit2_column")
    # the two accumulators' lookups pack better in strict buffer order
    a.halves = False
    lookups = ((1, B_PT, 1, (12, 13, 14)), (0, A_PT, 0, (10, 11, 15)))
    dbl(a, A_PT)
    dbl(a, B_PT)
    for table in range(4):
        for base, pt, flag, temps in lookups:
            a.dig_comb(flag, comb_select(table, base))
            a.mrd("AM_COMB", comb_select(table, base))
            a.swap()
            madd(a, pt, comb_entry(a, flag, temps), need_t=table < 3)
    a.halves = HALVES
    a.ret()

    a.label("commitn_column")
    temps = ((10, 11, 12), (13, 5, 6))
    dbl(a, A_PT)
    a.loop(1, nbase=True)
    for table in range(4):
        flag = table & 1
        a.dig_comb(flag, comb_select(table))
        a.mrd("AM_COMB", comb_select(table))
        a.swap()
        madd(a, A_PT, comb_entry(a, flag, temps[table & 1]))
    a.endl(1)
    a.ret()


def build(a, curve):
    """Chain, masked Gray walk and forward pass of the slot from P = (r0, r1)."""
    tag = CURVE_TAGS[curve.index]
    a.label("build_walk_" + tag)
    a.fset(FONE, 1)
    a.mul(ZM, ENTROPY, K("K_R2"))
    x, y, z, t, u = A_PT
    a.mul(t, x, y)
    a.mul(t, t, ZM)
    a.mul(x, x, ZM)
    a.mul(y, y, ZM)
    a.mov(z, ZM)

    # bases 2^(C m) P, m = 0 to 23
    store_cached(a, A_PT, "AM_SCR", 0, (5, 6, 7, 8))
    a.loop(1, sim.CHAIN_BASES - 1)
    a.loop(0, curve.cols - 1)
    dbl(a, A_PT, need_t=False)
    a.endl(0)
    dbl(a, A_PT)
    store_cached(a, A_PT, "AM_TB", 0, (5, 6, 7, 8), kind="CHAIN")
    a.endl(1)
    a.call("build_tables")
    a.ret()


def build_tables(a):
    """Masked Gray walk of tables 3 to 0 and the forward pass."""
    a.label("build_tables")
    a.loop(1, 4)

    # doubled teeth in B, start entry m_t in A
    identity(a, A_PT, ZM)
    a.mrd_tb("TOOTH", sim.COMB_TEETH - 1)
    a.swap()
    add_cached(a, A_PT, (EB(0), EB(1), EB(2), EB(3)))
    for i in range(sim.COMB_TEETH - 1):
        a.tb_flag(0, "TOOTH", i)
        a.mrd_tb("TOOTH", i)
        a.swap()
        cached_to_projective(a, B_PT)
        add_cached(a, A_PT, select_entry(a, 0, (10, 11)), neg=0)
        dbl(a, B_PT)
        store_cached(a, B_PT, "AM_TB", 0, (12, 13, 12, 13), kind="TWICE", index=i)
    for coord in range(3):
        a.mwr_tb("START", coord, A_PT[coord])

    # Gray walk over the doubled teeth
    a.loop(0, 31)
    a.tb_flag(0, "GRAY")
    a.mrd_tb("STEP")
    a.swap()
    add_cached(a, A_PT, select_entry(a, 0, (10, 11)), neg=0)
    for coord in range(3):
        a.mwr_tb("GRAY", coord, A_PT[coord])
    a.endl(0)
    a.endl(1)

    # forward pass of Montgomery's trick
    a.mov(4, MONE)
    a.loop(1, 4)
    a.loop(0, 32)
    a.mrd_tb("FWD")
    a.swap()
    a.mul(0, EB(0), 4)
    a.mul(1, EB(1), 4)
    a.mul(4, 4, EB(2))
    a.mwr_tb("FWD", 0, 0)
    a.mwr_tb("FWD", 1, 1)
    a.endl(0)
    a.endl(1)
    a.mov(2, 4)
    a.ret()


def build_back(a):
    a.label("build_back")
    a.fset(FONE, 1)
    a.add(9, MONE, MONE)
    a.loop(1, 4)
    a.loop(0, 32)
    a.mrd_tb("BWD")
    a.swap()
    a.mul(0, EB(0), 4)
    a.mul(1, EB(1), 4)
    a.mul(4, 4, EB(2))
    a.add(2, 1, 0)
    a.sub(3, 1, 0)
    a.mwr_tb("BWD", 0, 2)
    a.mwr_tb("BWD", 1, 3)
    a.mul(5, 0, 1)
    a.mul(6, 5, K("K_D2"))
    a.mwr_tb("BWD", 2, 6)
    a.mul(7, 2, 3)
    a.mul(8, 6, 5)
    a.add(7, 7, 7)
    a.add(8, 8, 9)
    a.eq(0, 7, 8)
    negate_flag(a, 0)
    a.tb(1, 0)
    a.endl(0)
    a.endl(1)
    a.ret()


# =============================================================================
# Batch
# =============================================================================
# Record rows of a base: encoding, scalar, then entries 1P to 8P
def entry_row(e, coord=0):
    return 2 + 3 * (e - 1) + coord


# On-curve check of every normalized entry in the backward pass
BATCH_ENTRY_CHECK = True


def batch_reduce(a):
    """Identity rows, then every scalar row c -> c mod l, plain."""
    a.label("batch_reduce")
    a.fset(FONE, 1)
    for coord, src in enumerate((MONE, MONE, ZERO)):
        a.mwr("AM_SCR", sim.BATCH_IDENT + coord, src)
    a.loop(1, batch_shift=2)
    for j in range(4):
        a.mrd_bat(j, 1)
        a.swap()
        a.mul(j, EB(0), K("K_R2"), order=1)
    for j in range(4):
        a.mul(j, j, ONE, order=1)
        a.mwr_bat(j, 1, j)
    a.endl(1)
    a.ret()


def dbl_from(a, pt, src, need_t=True):
    """Doubling of (X, Y, Z) read from src into pt."""
    x, y, z, t, u = pt
    sx, sy, sz = src
    a.add(u, sx, sy)
    a.mul(x, sx, sx)
    a.mul(y, sy, sy)
    a.mul(z, sz, sz)
    a.mul(u, u, u)
    a.add(t, x, y)
    a.sub(y, y, x)
    a.sub(u, u, t)
    a.add(z, z, z)
    a.sub(z, z, y)
    a.mul(x, u, z)
    a.mul(z, z, y)
    a.mul(y, y, t)
    if need_t:
        a.mul(t, u, t)


def table_steps(a, j, regs, flag):
    """Steps of the table chain of base j: 2P, 3P, 6P, 7P, 4P, 5P, 8P."""
    pt, niels = regs[:5], regs[5:]
    x, y, z = pt[:3]

    def store(e):
        for coord in range(3):
            a.mwr_bat(j, entry_row(e, coord), pt[coord])

    def start():
        a.mrd_bat(j, entry_row(1), 3)
        a.swap()
        for coord in range(3):
            a.mov(niels[coord], EB(coord))
        a.sub(x, EB(0), EB(1))
        a.add(y, EB(0), EB(1))
        a.add(z, MONE, MONE)

    def double(e, need_t=True):
        dbl(a, pt, need_t=need_t)
        store(e)

    def add(e):
        madd(a, pt, niels, need_t=False)
        store(e)

    def reload(src, e, need_t):
        a.mrd_bat(j, entry_row(src), 3)
        a.swap()
        dbl_from(a, pt, (EB(0), EB(1), EB(2)), need_t=need_t)
        store(e)

    def small_order():
        a.eq(flag, x, ZERO)
        a.verd(flag, "VERD_BASE", j)

    return [start, lambda: double(2), lambda: add(3), lambda: double(6), lambda: add(7),
            lambda: reload(2, 4, True), lambda: add(5), lambda: reload(4, 8, False), small_order]


def batch_tables(a):
    """Entries 2P to 8P of every base, projective, two chains of two bases."""
    a.label("batch_tables")
    a.row_order = True
    a.loop(1, batch_shift=2)
    chains = []
    for k in range(2):
        regs = tuple(range(8 * k, 8 * k + 8))
        chains.append(table_steps(a, k, regs, 2 + k) + table_steps(a, k + 2, regs, 2 + k))
    for steps in zip(*chains):
        for step in steps:
            step()
    a.endl(1, steady=True)
    a.row_order = False
    a.ret()


def lagged(a, items, lag):
    """Emit reads with each write lag items after its own read.

    An item is a read and a list of (lag, write), or a read and one write
    taking lag. Memory operations keep their program order, so a write
    placed right after its read would hold every later read until its
    product is done.
    """
    pending = []
    for index, (read, writes) in enumerate(items):
        read()
        if callable(writes):
            writes = [(lag, writes)]
        pending += [(index + delay, order, write) for order, (delay, write) in enumerate(writes)]
        pending.sort(key=lambda item: item[:2])
        while pending and pending[0][0] <= index:
            pending.pop(0)[2]()
    for _, _, write in pending:
        write()


FWD_LAG = 3
BWD_LAG = (1, 2)


def batch_forward(a):
    """Forward pass of Montgomery's trick, one chain per base of a group.

    Chain j keeps its running product c_j in entry j. The four products are
    saved to scratch rows 0 to 3, and the inversion gets their product in
    entry 2 with c_0 c_1 in entry 0 and c_2 c_3 in entry 1.
    """
    a.label("batch_fwd")
    a.row_order = True
    for j in range(4):
        a.mov(j, MONE)
    a.loop(1, batch_shift=2)
    pool = list(range(4, 16))
    items = []
    for k, (e, j) in enumerate((e, j) for e in range(2, 9) for j in range(4)):
        tx, ty = pool[(2 * k) % len(pool)], pool[(2 * k + 1) % len(pool)]
        row = entry_row(e)

        def read(j=j, row=row, tx=tx, ty=ty):
            a.mrd_bat(j, row, 3)
            a.swap()
            a.mul(tx, EB(0), j)
            a.mul(ty, EB(1), j)
            a.mul(j, j, EB(2))

        def write(j=j, row=row, tx=tx, ty=ty):
            a.mwr_bat(j, row, tx)
            a.mwr_bat(j, row + 1, ty)
        items.append((read, write))
    lagged(a, items, FWD_LAG)
    a.endl(1, steady=True)
    a.row_order = False
    for j in range(4):
        a.mwr("AM_SCR", j, j)
    a.mul(0, 0, 1)
    a.mul(1, 2, 3)
    a.mul(2, 0, 1)
    a.ret()


def batch_backward(a):
    """Backward pass from the inverse in entry 4: affine Niels entries, checked."""
    a.label("batch_bwd")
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
    a.loop(1, batch_shift=2, ascending=True)
    sets = [tuple(range(4 + 4 * i, 8 + 4 * i)) for i in range(3)]
    items = []
    for k, (e, j) in enumerate((e, j) for e in range(8, 1, -1) for j in range(3, -1, -1)):
        x, y, p, m = sets[k % len(sets)]
        row = entry_row(e)
        flag = k % 4

        def read(j=j, row=row, x=x, y=y, p=p, m=m):
            a.mrd_bat(j, row, 3)
            a.swap()
            a.mul(x, EB(0), j)
            a.mul(y, EB(1), j)
            a.mul(j, j, EB(2))
            a.add(p, y, x)
            a.sub(m, y, x)
            a.mul(y, x, y)
            a.mul(x, y, K("K_D2"))

        def write_sums(j=j, row=row, p=p, m=m):
            a.mwr_bat(j, row, p)
            a.mwr_bat(j, row + 1, m)

        def write_product(j=j, row=row, x=x, y=y, p=p, m=m, flag=flag):
            a.mwr_bat(j, row + 2, x)
            if BATCH_ENTRY_CHECK:
                # 2 (y+x)(y-x) = 2 + 2dxy xy
                a.mul(p, p, m)
                a.mul(y, x, y)
                a.add(p, p, p)
                a.sub(p, p, y)
                a.sub(p, p, MONE)
                a.eq(flag, p, MONE)
                negate_flag(a, flag)
                a.tb(2, flag)
        items.append((read, [(BWD_LAG[0], write_sums), (BWD_LAG[1], write_product)]))
    lagged(a, items, BWD_LAG)
    a.endl(1, steady=True)
    a.row_order = False
    a.ret()


def batch_lookup(a, j, flag, temps):
    """Booth entry of base j at window [loop 0], negated for a negative digit."""
    a.mrd_bdig(j)
    a.swap()
    a.bit(flag, EB(3), 0)
    return comb_entry(a, flag, temps)


# A point left open holds E, F, G and H of its last operation in u, x, y
# and t, so the four products that close it can start the next block
def close_point(a, pt, need_t=True):
    x, y, z, t, u = pt
    a.mul(z, x, y)
    a.mul(x, u, x)
    a.mul(y, y, t)
    if need_t:
        a.mul(t, u, t)


def open_identity(a, pt, zm):
    x, y, z, t, u = pt
    a.mov(u, ZERO)
    a.mov(x, MONE)
    a.mov(y, zm)
    a.mov(t, MONE)


def dbl_open(a, pt):
    x, y, z, t, u = pt
    a.add(u, x, y)
    a.mul(x, x, x)
    a.mul(y, y, y)
    a.mul(z, z, z)
    a.mul(u, u, u)
    a.add(t, x, y)
    a.sub(y, y, x)
    a.sub(u, u, t)
    a.add(z, z, z)
    a.sub(x, z, y)


def madd_open(a, pt, entry):
    x, y, z, t, u = pt
    yp, ym, t2d = entry
    a.sub(u, y, x)
    a.add(y, y, x)
    a.add(x, z, z)
    a.mul(u, u, ym)
    a.mul(y, y, yp)
    a.mul(z, t, t2d)
    a.add(t, y, u)
    a.sub(u, y, u)
    a.add(y, x, z)
    a.sub(x, x, z)


def batch_main(a):
    """64 windows: four doublings of A and B, then one addition per base."""
    a.label("batch_main")
    a.fset(FONE, 1)
    a.mul(ZM, ENTROPY, K("K_R2"))
    identity(a, A_PT, ZM)
    open_identity(a, B_PT, ZM)
    temps = ((10, 11, 12), (13, 14, 15))
    # ALU fields do not wait for a multiply here, since both chains are
    # close to their latency
    a.slack = 0
    a.loop(0, 64)
    close_point(a, B_PT, need_t=False)
    for n in range(3):
        dbl(a, A_PT, need_t=False)
        dbl(a, B_PT, need_t=False)
    dbl(a, A_PT)
    dbl_open(a, B_PT)

    # B is left open at the end of a group, so its products fill the
    # multiplier while the next lookups are read
    a.loop(1, batch_shift=2)
    close_point(a, B_PT)
    for j in range(4):
        entry = batch_lookup(a, j, j & 1, temps[j & 1])
        if j & 1:
            madd_open(a, B_PT, entry)
            if j == 1:
                close_point(a, B_PT)
        else:
            madd(a, A_PT, entry)
    a.endl(1, steady=True)
    a.endl(0)
    close_point(a, B_PT)
    a.slack = SLACK
    a.ret()


def batch_join(a):
    """S = A + B in entries 0 to 3, and the verdict of 8 S."""
    a.label("batch_join")
    x, y, z, t, u = B_PT
    a.add(u, y, x)
    a.sub(y, y, x)
    a.add(z, z, z)
    a.mul(t, t, K("K_D2"))
    add_cached(a, A_PT, (u, y, z, t))
    for k in range(3):
        a.mov(B_PT[k], A_PT[k])
    for _ in range(3):
        dbl(a, B_PT, need_t=False)
    a.eq(2, x, ZERO)
    a.eq(3, y, z)
    a.flop(2, "FN_AND", 2, 3)
    negate_flag(a, 2)
    a.verd(2, "VERD_MISMATCH")
    a.ret()


def batch_subroutines(a):
    batch_reduce(a)
    batch_tables(a)
    batch_forward(a)
    batch_backward(a)
    batch_main(a)
    batch_join(a)


# =============================================================================
# Program
# =============================================================================
MODE_ORDER = ["MODE_COMMIT2", "MODE_COMMITN", "MODE_VARMUL", "MODE_BUILD", "MODE_REDUCE", "MODE_VALIDATE",
              "MODE_BATCH", "MODE_PEDHASH", "MODE_PEDHASH_U"]
FIRST_MODES = MODE_ORDER[:6]
LATE_MODES = MODE_ORDER[7:]
SW_MODES = ["MODE_REDUCE", "MODE_VALIDATE"]
SW_COMB_MODES = ["MODE_COMMIT2", "MODE_COMMITN", "MODE_BUILD", "MODE_PEDHASH", "MODE_PEDHASH_U"]

# Operands of the formula checks: the first point, the second in the bank or
# in the entry buffer, and the temporaries
SW_PT = (0, 1, 2)
SW_OTHER = (10, 11, 12)
SW_TEMPS = (5, 6, 7, 8, 9)
SW_PRODUCTS = {"add": 12, "madd": 11, "dbl": 8}


class Program:
    def __init__(self):
        a = Asm()
        self.asm = a
        self.entries = {}
        self.tsqrt = [sim.ts_tables(curve) for curve in sim.CURVES]

        a.label("none")
        a.end()

        # job routines, one per mode and curve
        for curve in sim.EDWARDS:
            tag = CURVE_TAGS[curve.index]
            for mode in FIRST_MODES:
                a.label("%s_%s" % (mode, tag))
                self.entries[(sim.MODES[mode], curve.index)] = "%s_%s" % (mode, tag)
                getattr(self, "_" + mode.lower())(a, tag)

        # shared subroutines
        for curve in sim.EDWARDS:
            commit2(a, curve)
            commitn(a, curve)
            var_spread(a, curve)
            build(a, curve)
        vtable(a)
        comb_columns(a)
        build_tables(a)
        l_point(a)
        release_checks(a)
        encode(a)
        build_back(a)
        for curve in sim.EDWARDS:
            inversion(a, curve)
            decompress(a, curve)

        # BATCH after every other routine, so their schedules stay as they were
        for curve in sim.EDWARDS:
            tag = CURVE_TAGS[curve.index]
            a.label("MODE_BATCH_" + tag)
            self.entries[(sim.MODES["MODE_BATCH"], curve.index)] = "MODE_BATCH_" + tag
            self._mode_batch(a, tag)
        batch_subroutines(a)
        for curve in sim.EDWARDS:
            a.label("batch_decomp_" + CURVE_TAGS[curve.index])
            batch_decompress(a, curve)
            a.ret()

        # PEDHASH after BATCH, for the same reason
        for curve in sim.EDWARDS:
            tag = CURVE_TAGS[curve.index]
            for mode in LATE_MODES:
                a.label("%s_%s" % (mode, tag))
                self.entries[(sim.MODES[mode], curve.index)] = "%s_%s" % (mode, tag)
                getattr(self, "_" + mode.lower())(a, tag)
        encode_u(a)

        # the short-Weierstrass curve last, for the same reason
        for curve in sim.CURVES:
            if curve in sim.EDWARDS:
                continue
            tag = CURVE_TAGS[curve.index]
            for mode in SW_MODES:
                a.label("%s_%s" % (mode, tag))
                self.entries[(sim.MODES[mode], curve.index)] = "%s_%s" % (mode, tag)
                getattr(self, "_sw_" + mode.lower())(a, tag)
            decompress_sw(a, curve)
            inversion_sw(a, curve)

        # its comb modes after its first routines, for the same reason
        for curve in sim.CURVES:
            if curve in sim.EDWARDS:
                continue
            tag = CURVE_TAGS[curve.index]
            for mode in SW_COMB_MODES:
                a.label("%s_%s" % (mode, tag))
                self.entries[(sim.MODES[mode], curve.index)] = "%s_%s" % (mode, tag)
                getattr(self, "_sw_" + mode.lower())(a, tag)
            sw_commit2(a, curve)
            sw_commitn(a, curve)
            sw_build(a, curve)
        sw_comb_columns(a)
        sw_build_tables(a)
        sw_build_back(a)
        sw_release(a)
        sw_encode(a)
        sw_encode_u(a)

        # its VARMUL after every other routine, for the same reason
        for curve in sim.CURVES:
            if curve in sim.EDWARDS:
                continue
            tag = CURVE_TAGS[curve.index]
            a.label("MODE_VARMUL_" + tag)
            self.entries[(sim.MODES["MODE_VARMUL"], curve.index)] = "MODE_VARMUL_" + tag
            pallas_varmul.job(a, tag)
            pallas_varmul.varmul(a, curve)
        a.resolve()
        self.words = a.words
        self.labels = a.labels
        self.l_group = [l_group(curve) if curve in sim.EDWARDS else None for curve in sim.CURVES]
        assert len(self.words) <= 1 << ADDR_W

    # job routines
    @staticmethod
    def _finish(a, tag):
        a.call("release")
        a.call("inv_" + tag)
        a.call("encode")
        a.end()

    def _mode_commit2(self, a, tag):
        a.call("commit2_" + tag)
        self._finish(a, tag)

    def _mode_commitn(self, a, tag):
        a.call("commitn_" + tag)
        self._finish(a, tag)

    def _mode_pedhash(self, a, tag):
        a.call("commitn_" + tag)
        self._finish(a, tag)

    @staticmethod
    def _mode_pedhash_u(a, tag):
        a.call("commitn_" + tag)
        a.call("release")
        a.call("inv_" + tag)
        a.call("encode_u")
        a.end()

    def _mode_varmul(self, a, tag):
        a.fset(FONE, 1)
        reduce_scalar(a, 10, OPL(0), OPH(0), 11)
        a.scl(0, 10)
        a.blnd(0)
        a.call("decomp_" + tag)
        a.call("var_" + tag)
        if L_TAIL[CURVE_TAGS.index(tag)]:
            a.call("encode")
            a.end()
        else:
            self._finish(a, tag)

    def _mode_validate(self, a, tag):
        a.call("decomp_" + tag)
        a.call("lp")
        a.end()

    def _mode_build(self, a, tag):
        a.call("decomp_" + tag)
        a.call("lp")
        a.mrd("AM_SCR", SAVE)
        a.swap()
        a.mov(0, EB(0))
        a.mov(1, EB(1))
        a.call("build_walk_" + tag)
        a.call("inv_" + tag)
        a.call("build_back")
        a.end()

    @staticmethod
    def _mode_batch(a, tag):
        a.call("batch_reduce")
        a.call("batch_decomp_" + tag)
        a.call("batch_tables")
        a.call("batch_fwd")
        a.call("inv_" + tag)
        a.call("batch_bwd")
        a.call("batch_main")
        a.call("batch_join")
        a.call("release")
        a.call("inv_" + tag)
        a.call("encode")
        a.end()

    @staticmethod
    def _sw_finish(a, tag, encoder="encode_sw"):
        a.call("release_sw")
        a.call("inv_" + tag)
        a.call(encoder)
        a.end()

    def _sw_mode_commit2(self, a, tag):
        a.call("commit2_" + tag)
        self._sw_finish(a, tag)

    def _sw_mode_commitn(self, a, tag):
        a.call("commitn_" + tag)
        self._sw_finish(a, tag)

    def _sw_mode_pedhash(self, a, tag):
        a.call("commitn_" + tag)
        self._sw_finish(a, tag)

    def _sw_mode_pedhash_u(self, a, tag):
        a.call("commitn_" + tag)
        self._sw_finish(a, tag, "encode_u_sw")

    @staticmethod
    def _sw_mode_build(a, tag):
        a.call("decomp_" + tag)
        a.call("build_walk_" + tag)
        a.call("inv_" + tag)
        a.call("build_back_sw")
        a.end()

    def _sw_mode_reduce(self, a, tag):
        self._mode_reduce(a, tag)

    @staticmethod
    def _sw_mode_validate(a, tag):
        a.call("decomp_" + tag)
        a.end()

    @staticmethod
    def _mode_reduce(a, tag):
        reduce_scalar(a, 0, OPL(0), OPL(1), 1)
        a.fset(0, 0)
        a.res(0, 0)
        a.end()

    def call_program(self, name, curve):
        """Encoded ROM with a call of subroutine name_<curve> appended, and its entry."""
        word = blank()
        word["ctl"].update(op=CTL["C_CALL"], target=self.labels["%s_%s" % (name, CURVE_TAGS[curve])])
        stop = blank()
        stop["ctl"]["op"] = CTL["C_END"]
        return self.encoded() + [sim.encode(word), sim.encode(stop)], len(self.words)

    def label_program(self, label):
        """Encoded ROM with a call of subroutine label appended, and its entry."""
        word = blank()
        word["ctl"].update(op=CTL["C_CALL"], target=self.labels[label])
        stop = blank()
        stop["ctl"]["op"] = CTL["C_END"]
        return self.encoded() + [sim.encode(word), sim.encode(stop)], len(self.words)

    def release_program(self, curve, override):
        """Encoded ROM with the release checks, the inversion and the encoding of
        r0..r2 appended, and its entry. With override, r13 replaces the inverse."""
        tag = CURVE_TAGS[curve]
        words = []
        for name in ("release_sw", "inv_" + tag, "encode_sw"):
            if name == "encode_sw" and override:
                word = blank()
                word["alu"].update(op=ALU["A_MOV"], dst=4, a=13)
                words.append(word)
            word = blank()
            word["ctl"].update(op=CTL["C_CALL"], target=self.labels[name])
            words.append(word)
        stop = blank()
        stop["ctl"]["op"] = CTL["C_END"]
        return self.encoded() + [sim.encode(word) for word in words + [stop]], len(self.words)

    # formulas of the short-Weierstrass curve, alone in a program
    @staticmethod
    def formula_sources(kind):
        return ("bank",) if kind == "dbl" else ("bank", "entry")

    @staticmethod
    def formula(kind, source):
        """Encoded words, first operand, second operand's sources, result and products."""
        a = Asm()
        a.label("formula")
        other = SW_OTHER if source == "bank" else (EB(0), EB(1), EB(2))
        if kind == "add":
            sw_add(a, SW_PT, other, SW_TEMPS)
        elif kind == "madd":
            other = other[:2]
            sw_madd(a, SW_PT, other, SW_TEMPS)
        else:
            other = ()
            sw_dbl(a, SW_PT, SW_TEMPS[:4])
        a.end()
        a.resolve()
        return [sim.encode(word) for word in a.words], SW_PT, other, SW_PT, SW_PRODUCTS[kind]

    # queries
    def encoded(self):
        return [sim.encode(word) for word in self.words]

    def entry(self, mode, curve):
        return self.labels[self.entries.get((mode, curve), "none")]

    def has(self, mode, curve):
        return (mode, curve) in self.entries


# =============================================================================
# Writers
# =============================================================================
BANNER = "// " + "=" * 76


def check_layout():
    """The packed word layout against the field widths of bdl_pkg."""
    layout = sim.UOP_LAYOUT
    assert list(layout) == ["ctl", "mul", "alu"]
    assert layout["alu"] == (0, 39) and layout["mul"] == (39, 20) and layout["ctl"] == (59, 25)
    alu = {name: (lsb, width) for name, lsb, width in sim.SUB_LAYOUT["alu"]}
    assert alu["imm"] == (0, 12) and alu["flag"] == (12, 3) and alu["op"] == (34, 5)
    ctl = {name: (lsb, width) for name, lsb, width in sim.SUB_LAYOUT["ctl"]}
    assert ctl["target"] == (0, ADDR_W) and ctl["op"] == (22, 3)
    assert sim.UOP_W == 84
    probe = blank()
    probe["ctl"]["op"] = CTL["C_END"]
    expect = CTL["C_END"] << 81
    for lsb in (46, 39, 22, 15):
        expect |= ZERO << lsb
    assert sim.encode(probe) == expect


def write_pkg(program, path):
    modes = sim.PK.enums["mode_e"]
    lines = [BANNER, "// bdl_ucode_pkg.sv : microcode entry points (generated)", BANNER, "",
             "// Generated by scripts/gen_ucode.py. Do not edit.", "", "package bdl_ucode_pkg;", ""]
    lines.append("  localparam int unsigned UCODE_DEPTH = %d;" % len(program.words))
    lines.append("  localparam int unsigned UCODE_AW = %d;" % ADDR_W)
    lines.append("")
    lines.append("  // l windows per group of the VARMUL spread")
    for curve in sim.EDWARDS:
        lines.append("  localparam int unsigned L_GROUP_%s = %d;" % (curve.name.upper(),
                                                                   program.l_group[curve.index]))
    lines.append("")
    lines.append("  localparam logic [UCODE_AW-1:0] ENTRY_NONE = %d'd%d;" % (ADDR_W, program.labels["none"]))
    for mode in MODE_ORDER:
        for curve in sim.CURVES:
            if program.has(modes[mode], curve.index):
                lines.append("  localparam logic [UCODE_AW-1:0] ENTRY_%s_%s = %d'd%d;" % (
                    mode[5:], curve.name.upper(), ADDR_W, program.entry(modes[mode], curve.index)))
    lines.append("")
    lines.append("  // A mode without a routine on the curve starts at ENTRY_NONE, which ends")
    lines.append("  // at once")
    lines.append("  function automatic logic [UCODE_AW-1:0] entry(input bdl_pkg::mode_e mode,")
    lines.append("                                                input bdl_pkg::curve_e curve);")
    lines.append("    unique case (curve)")
    curve_enum = {value: name for name, value in sim.PK.enums["curve_e"].items()}
    for curve in sim.CURVES:
        routines = [mode for mode in MODE_ORDER if program.has(modes[mode], curve.index)]
        width = max(len(mode) for mode in routines) + len("bdl_pkg::") + 1
        lines.append("      bdl_pkg::%s: begin" % curve_enum[curve.index])
        lines.append("        unique case (mode)")
        for mode in routines:
            lines.append("          %-*s return ENTRY_%s_%s;" % (
                width, "bdl_pkg::%s:" % mode, mode[5:], curve.name.upper()))
        lines.append("          %-*s return ENTRY_NONE;" % (width, "default:"))
        lines.append("        endcase")
        lines.append("      end")
    lines.append("      default: return ENTRY_NONE;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("endpackage")
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# Scoreboard mask
# =============================================================================
SB_LAYOUT = {name: (lsb, width) for name, lsb, width in sim.PK.layout("bdl_sb_req_t")}
SB_W = sum(width for _, width in SB_LAYOUT.values())
SB_FLAG = sim.PK.consts["BANK_DEPTH"]
SB_DIGIT = SB_FLAG + sim.PK.consts["NUM_FLAGS"]


def sb_fields(word):
    """Scoreboard request of a word as the sequencer decodes it, valid clear."""
    mul, alu = word["mul"], word["alu"]
    name = sim.OP_NAME[alu["op"]]
    imm = alu["imm"]
    flag = SB_FLAG + alu["flag"]
    sdig = (imm >> AM_SHIFT) == AM["AM_SDIG"]
    rd, alu_wr = set(), set()
    eb_rd = False

    # Multiply field
    if mul["en"]:
        for src in (mul["a"], mul["b"]):
            if sim.bank_src(src):
                rd.add(src)
            eb_rd |= sim.eb_src(src)

    # ALU sources
    used = []
    if name in sim.READS_A:
        used.append(alu["a"])
    if name in sim.READS_B:
        used.append(alu["b"])
    for src in used:
        if sim.bank_src(src):
            rd.add(src)
        eb_rd |= sim.eb_src(src)

    # Flags and digits read
    if name in ("A_CNEG", "A_CSEL", "S_RES", "S_VERD"):
        rd.add(flag)
    elif name == "A_FLOP":
        rd |= {SB_FLAG + (imm & 7), SB_FLAG + ((imm >> 3) & 7)}
    elif name == "A_LUT":
        rd.add(SB_DIGIT + (imm & 7))
    elif name in ("M_RD", "M_WR") and sdig:
        rd.add(SB_DIGIT)
    elif name == "S_TB" and imm & 3:
        rd.add(flag)

    # ALU destinations
    if name in sim.WRITES_BANK:
        alu_wr.add(alu["dst"])
    if name in ("A_EQ", "A_LTM", "A_BIT", "A_FLOP", "A_FSET"):
        alu_wr.add(flag)
    elif name == "A_ROOT16":
        alu_wr |= {flag, SB_DIGIT + (imm & 7)}
    elif name == "S_DIG":
        alu_wr |= {flag, SB_DIGIT}
    elif name == "S_TB" and not imm & 3:
        alu_wr.add(flag)

    return {
        "valid": 0,
        "rd": sum(1 << res for res in rd),
        "mul_en": mul["en"],
        "mul_dst": mul["dst"] if mul["en"] else 0,
        "alu_wr": sum(1 << res for res in alu_wr),
        "eb_rd": int(eb_rd),
        "ram": int(name in ("M_RD", "M_WR")),
    }


def sb_mask(word):
    """Packed scoreboard mask of a word, checked against the model's view."""
    fields = sb_fields(word)
    reads, writes, eb_rd, ram = sim.sb_view(word)
    rd = {res for res in range(32) if fields["rd"] >> res & 1}
    alu_wr = {res for res in range(32) if fields["alu_wr"] >> res & 1}
    mul_wr = {fields["mul_dst"]} if fields["mul_en"] else set()
    agree = (rd == set(reads) and alu_wr | mul_wr == set(writes) and
             all(writes[res] == sim.L_ALU for res in alu_wr) and
             bool(fields["eb_rd"]) == bool(eb_rd) and bool(fields["ram"]) == bool(ram))
    assert agree, "scoreboard mask differs from the model's view: %s" % word
    value = 0
    for name, (lsb, width) in SB_LAYOUT.items():
        assert 0 <= fields[name] < (1 << width), (name, fields[name])
        value |= fields[name] << lsb
    return value


def comment(word):
    parts = []
    ctl, mul, alu = word["ctl"], word["mul"], word["alu"]
    if mul["en"]:
        parts.append("mul%s r%d" % ("l" if mul["order"] else "", mul["dst"]))
    if alu["op"]:
        parts.append(sim.OP_NAME[alu["op"]].lower())
    if ctl["op"]:
        parts.append(sim.CTL_NAME[ctl["op"]][2:].lower())
    if ctl["rep"]:
        parts.append("x%d" % (ctl["rep"] + 1))
    return ", ".join(parts) or "nop"


def write_rom(program, path):
    names = {}
    for name, index in program.labels.items():
        names.setdefault(index, []).append(name)
    lines = [BANNER, "// bdl_ucode_rom.sv : microcode ROM, two read ports (generated)", BANNER, "",
             "// Generated by scripts/gen_ucode.py. Do not edit.", "",
             "module bdl_ucode_rom",
             "  import bdl_pkg::*;",
             "(",
             "    input  logic        [1:0][bdl_ucode_pkg::UCODE_AW-1:0] addr_i,",
             "    output uop_t        [1:0]                              word_o,",
             "    output bdl_sb_req_t [1:0]                              sb_o,",
             "    output logic        [1:0]                              illegal_o",
             ");", "",
             "  // " + "-" * 74,
             "  // Words",
             "  // " + "-" * 74,
             "  function automatic uop_t rom_word(input logic [bdl_ucode_pkg::UCODE_AW-1:0] addr);",
             "    uop_t word;",
             "    unique case (addr)"]
    for index, value in enumerate(program.encoded()):
        for name in names.get(index, []):
            lines.append("      // %s" % name)
        text = comment(program.words[index])
        lines.append("      %d'd%-4d: word = %d'h%0*x;  // %s" % (
            ADDR_W, index, sim.UOP_W, (sim.UOP_W + 3) // 4, value, text))
    lines += ["      default: word = '0;",
              "    endcase",
              "    return word;",
              "  endfunction", "",
              "  // " + "-" * 74,
              "  // Scoreboard masks",
              "  // " + "-" * 74,
              "  // The sequencer loads the mask of a word from here rather than decoding",
              "  // the word, since the decode after the ROM lookup does not fit the cycle.",
              "  // Words without a mask are left to the default.",
              "  function automatic bdl_sb_req_t rom_sb(input logic [bdl_ucode_pkg::UCODE_AW-1:0] addr);",
              "    bdl_sb_req_t sb;",
              "    unique case (addr)"]
    digits = (SB_W + 3) // 4
    for index, word in enumerate(program.words):
        value = sb_mask(word)
        if value:
            lines.append("      %-9s sb = %d'h%0*x;  // %s" % (
                "%d'd%d:" % (ADDR_W, index), SB_W, digits, value, comment(word)))
    lines += ["      default:  sb = '0;",
              "    endcase",
              "    return sb;",
              "  endfunction", "",
              "  // " + "-" * 74,
              "  // Read ports",
              "  // " + "-" * 74,
              "  for (genvar port = 0; port < 2; port++) begin : g_port",
              "    assign word_o[port]    = rom_word(addr_i[port]);",
              "    assign sb_o[port]      = rom_sb(addr_i[port]);",
              "    assign illegal_o[port] = 32'(addr_i[port]) >= bdl_ucode_pkg::UCODE_DEPTH;",
              "  end", "",
              "endmodule"]
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# Schedule lengths
# =============================================================================
def schedule_cycles(emit):
    """Cycles from the first issue of a lone schedule to its last result."""
    a = Asm()
    emit(a)
    a.flush()
    return max(a.timing.ready.values()) - 1


def schedule_report():
    entry = (EB(0), EB(1), EB(2))
    cached = (EB(0), EB(1), EB(2), EB(3))
    print("%-18s %-8s %8s" % ("schedule", "curve", "cycles"))
    rows = [
        ("madd", "both", lambda a: madd(a, A_PT, entry)),
        ("dbl", "both", lambda a: dbl(a, A_PT)),
        ("add", "both", lambda a: add_cached(a, A_PT, cached)),
    ]
    rows.append(("k window", "both", lambda a: k_window(a, A_PT, 0, 0, (10, 11, 14))))
    rows.append(("tables of P", "both", tables))

    def group(a, curve, adds):
        a.slack = SPREAD_SLACK[curve.index]
        per_k = curve.windows // sim.SPREAD_GROUPS
        per_l = l_group(curve)
        k_shift, l_shift = SPREAD_SHIFT[curve.index][all(adds)]
        order = [((n + k_shift) / per_k, 0, per_k - 1 - n) for n in range(per_k)]
        order += [((n + l_shift) / per_l, 1, per_l - 1 - n) for n in range(per_l)]
        for _, chain, i in sorted(order):
            if chain == 0:
                k_window(a, A_PT, 0, i, (10, 11, 14))
            else:
                l_window(a, B_PT, 1, i, (12, 13, 15), add=adds[i])

    for curve in sim.EDWARDS:
        tag = curve.name
        rows.append(("inv", tag, lambda a, c=curve: inversion(a, c)))
        rows.append(("sqrt", tag, lambda a, c=curve: sqrt_ratio(a, c)))
        rows.append(("spread group", tag, lambda a, c=curve: group(a, c, (True,) * 4)))
        if any(not all(adds) for _, _, adds in l_segments(curve)):
            rows.append(("group, no l adds", tag, lambda a, c=curve: group(a, c, (False,) * 4)))
        tail = L_TAIL[curve.index]
        if tail and curve.index == 0:
            rows.append(("tail step", tag, lambda a, t=tail: tail_step(a, 10, 11, 249 // t, 0)))
        elif tail:
            rows.append(("tail", tag, lambda a, c=curve: tail_chain(a, c)))
    for curve in sim.CURVES:
        if curve in sim.EDWARDS:
            continue
        tag = curve.name
        rows.append(("inv", tag, lambda a, c=curve: inversion_sw(a, c)))
        rows.append(("sqrt", tag, lambda a, c=curve: sqrt_sw(a, c)))
        rows.append(("decompression", tag, lambda a, c=curve: decompress_sw(a, c)))
        rows.append(("add", tag, lambda a: sw_add(a, SW_PT, SW_OTHER, SW_TEMPS)))
        rows.append(("add, entry", tag, lambda a: sw_add(a, SW_PT, (EB(0), EB(1), EB(2)), SW_TEMPS)))
        rows.append(("madd", tag, lambda a: sw_madd(a, SW_PT, SW_OTHER[:2], SW_TEMPS)))
        rows.append(("dbl", tag, lambda a: sw_dbl(a, SW_PT, SW_TEMPS[:4])))
    for name, tag, emit in rows:
        print("%-18s %-8s %8d" % (name, tag, schedule_cycles(emit)))
    print()
    print("%-18s %-8s %8s %8s %8s" % ("l windows", "curve", "spread", "group", "tail"))
    for curve in sim.EDWARDS:
        tail = L_TAIL[curve.index]
        print("%-18s %-8s %8d %8d %8d" % ("split", curve.name, sim.L_WINDOWS - tail, l_group(curve), tail))


def main(argv=None):
    parser = argparse.ArgumentParser(description="microcode assembler")
    parser.add_argument("--check", action="store_true", help="simulate every routine")
    parser.add_argument("--only", nargs="*", help="modes to check (MODE_...), FORMULAS for the Weierstrass formulas and inversion")
    parser.add_argument("--runs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=str(ROOT / "rtl"))
    args = parser.parse_args(argv)
    check_layout()
    program = Program()
    if args.check:
        checker = sim.Checker(program, seed=args.seed, runs=args.runs)
        errors = checker.check_all(args.only)
        checker.report()
        print()
        schedule_report()
        print("%d words, %d errors" % (len(program.words), errors))
        return 1 if errors else 0
    out = pathlib.Path(args.out)
    write_pkg(program, out / "bdl_ucode_pkg.sv")
    write_rom(program, out / "bdl_ucode_rom.sv")
    print("%d words" % len(program.words))
    return 0


if __name__ == "__main__":
    sys.exit(main())
