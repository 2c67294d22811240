<!-- ======================================================================= -->
<!-- README.md : Badile-ECP overview, headline figures and build             -->
<!-- ======================================================================= -->

# Badile-ECP

Badile-ECP is a Pedersen-commitment and twisted-Edwards scalar-multiplication
engine for the Jubjub and Ed25519 curves, with the short-Weierstrass curve
Pallas as a third curve in most modes, written in SystemVerilog for one
80 MHz clock on IHP SG13G2. Two job contexts take 64-byte descriptors from
their own rings in host memory and share two interleaved Montgomery
multipliers through a fixed slot pattern, so every job of a mode takes the
same number of cycles whatever its operands or the other context are doing.
Every secret scalar is blinded by a random multiple of the group order, and
the comb and window tables are read at masked positions.

```
           AXI4-Lite                                     AXI4 manager
               |                                               ^
        +------v------+   ring registers   +-------------------+--------------+
        |  bdl_csr    |------------------->| bdl_bus: bdl_ring x2 (fetch and  |
        |  registers, |                    | write-back), bdl_axi_mgr         |
        |  interrupts |                    +----+-------------+-----------^---+
        +--+-------+--+                 message |    operands |   results |
           |       |                     +------v------+  +---v-----------+----+
           |       |                     | bdl_hash x2 |  | bdl_ctx x2: job    |
           |       |                     | BLAKE2b,    +->| control, lanes,    |
           |       |                     | 3 blocks    |  | bdl_segdec,        |
           |       |                     +------+------+  | bdl_engine: pseq,  |
           |       |                    digests |         | frf, ALU, scalar,  |
   +-------v----+ +v----------+                 |         | tbuild, memop      |
   |bdl_keyslot |<------------------------------+         +--+-------------+---+
   | 8 x 512 b  | | bdl_fault |<-----------------------------+             |
   +------------+ | alarm_o   |                  micro-ops   |        rows |
                  +-----------+             +----------------v+   +--------v----+
                                            | bdl_slot_sched  |   |  bdl_comb   |
                                            | slots, RAW      |   | table RAM,  |
                                            | scoreboards     |   | parity,     |
                                            +---+---------+---+   | slots, masks|
                                                |         |       +-------------+
                                         +------v---+ +---v------+
                                         |mont_mul 0| |mont_mul 1|
                                         +----------+ +----------+
```


## Features

This is release 1.5.1 of the block, and the VERSION register reads
0x0001_0501. The minor number counts new job modes, and the patch number
releases that fix or verify without one. Release 1.4.2 added Pallas, the
short-Weierstrass curve of Zcash's Orchard protocol, as curve value 2 in
seven job modes, and release 1.5 completed it with VARMUL and BATCH, so
every mode runs on every curve. Release 1.5.1 holds the batch area of a
BATCH that ends or is aborted until its context has stopped writing it
(`doc/design_review.rst`, section 14). The multipliers and the ALU take six
moduli, the slots hold tables of three curves, and the scalar unit blinds
with up to 160 bits of rho. Its features are listed below.

- Job modes on every curve: two-base value commitment (COMMIT2), vector
  commitment over one to eight resident bases with shared doublings
  (COMMITN), variable-base multiplication of a compressed point with
  validation (VARMUL), comb-slot build from a compressed base (BUILD), wide
  reduction of a 512-bit value (REDUCE) and point validation (VALIDATE).
- Pallas (y^2 = x^3 + 5, prime order q, cofactor 1) in every mode, with the
  Zcash encoding (x with the parity of y in bit 255, the identity as 32 zero
  bytes). Points are projective and use the complete a = 0 formulas of
  Renes, Costello and Batina (12, 11 and 8 products), comb entries are
  affine, rho has 160 bits and the comb 18 columns. VARMUL runs 104 signed
  odd windows of 4 bits over a masked table of P to 15P by full additions,
  and BATCH keeps affine tables of 1P to 8P, with status OK when the sum S
  is the identity and MISMATCH when it is not. Decompression rejects x at or
  above p and non-squares, which covers the identity's encoding. Every
  result is checked by Y^2 Z = X^3 + 5 Z^3 and Y != 0, and then on the
  affine curve or, when Z = 0, by X = x = y = 0, so an identity result
  writes 32 zero bytes with status OK.
- Hash to scalar (HASH): the BLAKE2b-512 digest of an optional 32- or
  64-byte key prefix and a message of up to 65,535 bytes, with a 16-byte
  personalization in the parameter block (as RedJubjub's H* and Sapling's
  key expansion use), reduced modulo l into a 32-byte scalar in memory or
  written whole into a key slot that the job reserves. A host write or
  KEY_CLEAR of the destination or prefix, or the alarm, cancels the write.
  Each context has its own hash unit, which takes 50 cycles per 128-byte
  block and reads the message only into its free buffer space.
- Windowed Pedersen hash (PEDHASH): the Sapling Pedersen hash of a message
  of 1 to 1,512 bits over up to eight generator slots, optionally with the
  commitment term r R, as Sapling's note commitment (582 bits, five slots)
  and Merkle-tree hash (516 bits, three slots) use it, on both curves. The
  result is the encoding or the affine x-coordinate. A segment decoder beside
  each context forms every segment's scalar in one cycle from fixed bit
  positions of the operand lanes, with the bits past N forced to zero, and
  the job then runs as COMMITN with blinded scalars, r coming from memory or
  from a key slot.
- Batch verification (BATCH) over 1 to 64 records of a compressed point and
  a 256-bit scalar: the encoding of S, the sum of (c_i mod l) P_i, by an
  interleaved product with shared doublings and radix-16 Booth digits, with
  status OK when 8S is the identity and MISMATCH when it is not. A rejected
  base ends the job INVALID with the index of the first rejected base in the
  status word. The records and the tables of the bases lie in a 1,664-row
  batch area of the table RAM that one context owns at a time, granted in
  turn when both wait. Records are read in bursts of at most 8 beats, with
  at most two reads outstanding per context.
- Complete extended-coordinate formulas on the Edwards curves, no branch on
  data, a randomized starting Z from the entropy port, canonical 32-byte
  encodings.
- Edwards decompression rejects y at or above p, non-squares, x = 0 with the sign
  bit set, small-order points and points outside the prime-order subgroup. A
  rejected point ends the job with an invalid status and the compute count
  of a valid point, without an alarm.
- Side-channel hardening, always on. Every secret scalar k of COMMIT2,
  COMMITN, PEDHASH and VARMUL becomes k' = k + rho*l after its reduction,
  with a fresh rho of 128 bits on Ed25519, 64 bits on Jubjub and 160 bits on
  Pallas from the entropy port. The comb uses signed digits with no zero
  (six teeth, four tables of 32 entries, 16 columns on Ed25519, 14 on Jubjub
  and 18 on Pallas), and each table of a slot
  is stored under its own 5-bit mask, drawn by BUILD and kept with a parity
  bit beside the slot state. VARMUL's k chain reads a table of odd multiples
  under a fresh 3-bit mask, with the l chain spread over it. On Ed25519 the
  last 16 windows of the l chain run beside the final inversion, and the
  subgroup verdict then ends a job on a point with a torsion component as
  INVALID, with no result and a cleared result buffer. A mask parity
  error is a fault with its own alarm cause, and a mask or table-word parity
  error also empties the slot. The masks give no single-trace protection
  (`doc/interface.rst`, section 11.7).
- Two Montgomery multipliers (six moduli, 256 x 64 bits per pass, four
  products in flight, 18-cycle dependent latency), a 16-entry bank and a
  two-cycle modular ALU per context, and a microcode sequencer with counted
  loops and calls.
- Eight comb slots (four tables of 32 entries) and the batch area in a
  4,992-row table RAM with parity on every 64-bit word, slot states and
  atomic claims.
- Eight write-only 512-bit key slots with valid bits, zeroization of every
  secret register on completion or abort, release checks on every result, a
  sticky alarm, and level interrupts.
- Descriptor rings on a 64-bit AXI4 manager with up to four reads
  outstanding, and a 32-bit AXI4-Lite register port. A driver can set the
  producer and consumer indices of a stopped ring. The software header is
  `sw/bdl_regs.h`.

The specification is `doc/interface.rst`. The architecture, the microcode,
the review findings and the measured results are in `doc/architecture.rst`,
`doc/microcode.rst`, `doc/design_review.rst` and `doc/results.rst`.

## Headline figures

The headline figures are listed below, one a row. Each row names the make
target or script command that measured it, and `doc/results.rst` gives the
release, the conditions of every run and the full tables. Rows marked
(1.5.1) and the synthesis and gate-level rows were measured on release
1.5.1, the layout rows on each unit's last layout of an RTL that release
1.5.1 holds unchanged (`doc/results.rst`, section 3.3), rows marked (1.5)
and the Pallas VARMUL and BATCH rows on release 1.5, and the others on
earlier releases whose counts the later ones do not change.
Cycle targets are those of the interface datasheet (`doc/interface.rst`,
section 12) and the architecture. Spans run from descriptor accepted to
status written, with the hardening on and, where stated, the other context
running jobs.

| Quantity | Target | Measured | Measured by |
|---|---|---|---|
| COMMIT2 span, Ed25519, 30 % stalls, a Pallas VARMUL among the other context's jobs (1.5) | at most 11,000 | 10,287 | `make coverage`, test `top_group_spans` |
| COMMIT2 span, Jubjub, 30 % stalls, other context reading 64 BATCH records (1.5) | at most 11,000 | 10,411 | `make coverage`, test `top_batch_claims` |
| VARMUL span, Ed25519, random AXI backpressure, other context running jobs (1.5) | at most 36,000 | 35,487 | `make coverage`, test `top_varmul_span_ed` |
| VARMUL span, Jubjub, the same with Pallas jobs in the background loop (1.5) | at most 36,000 | 34,347 | `make coverage`, test `top_varmul_span_jj` |
| abort while the scalars are blinded, to idle, Ed25519 / Jubjub | at most 64 | 15 to 20 / 17 to 23 | `make test ONLY=top_abort_hardened` |
| abort of VARMUL in its final inversion, to idle, Ed25519 / Jubjub | at most 64 | 21 to 25 / 17 to 24 | `make test ONLY=top_abort_tail` |
| abort to the end of a BATCH, every phase | at most 64 | 16 to 32 | `make test ONLY=top_batch_abort,top_batch_claims` |
| abort to the end of a HASH | at most 64 | 18 to 23 | `make test ONLY=top_hash_errors` |
| abort to the end of a PEDHASH | at most 64 | 18 to 24 | `make test ONLY=top_ped_errors,top_ped_span` |
| abort of a Pallas COMMIT2, BUILD or PEDHASH, to idle | at most 64 | 15 to 24 | `make test ONLY=top_pallas_abort` |
| Pallas COMMIT2 span, 30 % stalls, other context running jobs (1.5) | at most 15,000 | 13,380 | `make coverage`, test `top_pallas_commit` |
| Pallas PEDHASH compute count, n = S + c bases | COMMITN's count for n plus 300 | COMMITN's count for n | `make test ONLY=top_pallas_pedhash` |
| Pallas VARMUL span, idle | at most 46,000 | 39,663 | `make test ONLY=top_pallas_varmul_rows` |
| abort of a Pallas VARMUL in each phase, to idle | at most 64 | 15 to 23 | `make test ONLY=top_pallas_varmul_abort` |
| Pallas BATCH compute count, 64 bases | at most 400,000 | 391,717 | `make sim-run ... TEST_ARGS="+test=pallas_batch +batch_long=1"` (`doc/results.rst`, section 1.5) |
| abort of a Pallas BATCH in each phase, to idle | at most 64 | 16 to 23 | `make test ONLY=top_pallas_batch_abort` |
| BATCH compute count, 64 bases, Ed25519 | about 250,000, limit 300,000 | 261,274 | `make test ONLY=top_batch_model_ed` |
| BATCH compute count, 64 bases, Jubjub | about 275,000, limit 300,000 | 297,209 | `make test ONLY=top_batch_model_jj` |
| HASH of one block to a scalar, compute count | at most 150 | 108 | `make test ONLY=top_hash_model_ed,top_hash_model_jj` |
| HASH of one block with a 64-byte prefix to a key slot, compute count | at most 60 | 50 | `make test ONLY=top_hash_model_ed,top_hash_model_jj` |
| HASH of 65,535 bytes to a scalar, compute count | at most 27,000 | 25,658 | `make test ONLY=top_hash_model_ed,top_hash_model_jj` |
| HASH span, 8 KiB 32 bytes off a line, read latency 32, context 0 | at most the count plus 100 | 3,358 (count 3,258) | `make test ONLY=top_hash_span_line` |
| PEDHASH compute count, n = S + c bases | COMMITN's count for n plus 300 | COMMITN's count for n | `make test ONLY=top_ped_span` |
| PEDHASH note commitment on Jubjub, compute count | at most 20,500 | 20,067 | `make test ONLY=top_ped_span` |
| PEDHASH Merkle-tree hash on Jubjub, compute count | at most 15,000 | 14,609 | `make test ONLY=top_ped_span` |
| PEDHASH idle span, Ed25519, S = 8, c = 0, context 1 | at most the count plus 250 | 30,801 (count 30,630) | `make test ONLY=top_ped_span` |
| worst setup slack, 8-slot top, 80 MHz, slow corner | at least 0 | +0.712 ns | `make synth` |
| worst setup slack, one multiplier alone | at least 0 | +1.885 ns | `make synth-mul` |
| least setup slack of the layout units, slow corner (table unit; context +0.143 ns) | at least 0 | +0.040 ns | `make pnr` |
| least hold slack of the layout units (context, slow corner) | at least 0 | +0.087 ns | `make pnr` |
| gate-level tests of the two-slot netlist, Pallas VARMUL among them | every test passes | 7 of 7 | `make gate` |
| RTL lines covered (1.5.1) | at least 90 % | 99.8 % (26,033 of 26,083) | `make coverage` |
| RTL branches covered (1.5.1) | at least 90 % | 99.9 % (24,310 of 24,338) | `make coverage` |
| cover bins hit (1.5.1) | every bin | 337 of 337 | `make coverage` |
| formal properties proved, unbounded (1.5.1, `zero_eng` in 44 s on one core beside the rest of CI) | every property | 9 of 9 | `make formal` |
| mutant rows settled (1.5.1) | every row killed, proved or waived, at most two waived | 96 killed, 10 proved, 2 waived | `make mutants` |
| unit and top-level runs under Verilator, random initial state (1.5.1) | every run passes | 82 of 82 | `make coverage` |
| unit and top-level runs in the simulator (1.5.1) | every run passes | 82 of 82 | `make test` |
| CI wall-clock time, eight cores (1.5.1, passed) | | 40 min 9 s | `.ci/run` |
| CI wall-clock time, two cores (1.5.1) | at most 100 min | not measured; `make coverage` alone took 103 min on two loaded cores (1.4.2 tree) | `taskset -c 0,1 make coverage JOBS=2` |

The two-core CI time is a known issue of this release (`doc/results.rst`,
section 6).

## Build and test

The test command, which continuous integration runs through `.ci/run`, is:

```
make check
```

It runs `make lint elab coverage test mutants`, each to its end whatever
the others give, with `make formal` beside them on one core, and fails if
any of them fails.

The targets are listed below. `make synth`, `make synth-mul`, `make pnr` and
`make gate` run outside CI.

| Target | What it does |
|---|---|
| `make check` | the test command above |
| `make lint` | Verilator `-Wall` and slang on the 8-slot top and the 2-slot layout wrapper |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test of `dv/tests.txt` in the simulator, with the known issues of `dv/known_issues.txt` reported apart |
| `make formal` | SymbiYosys proofs of slot isolation, ring order, the zeroization bound, the batch area's single owner and the HASH key-slot reservations, all unbounded, two at a time (`dv/formal/README.rst`) |
| `make coverage` | every test of `dv/tests.txt` under Verilator from a random initial state with assertions on, then the merged line and branch coverage of `rtl/` and the cover bins of `dv/top/bdl_cover.sv`; fails below 90 %, on a missing data file (other than that of a listed known issue that failed) or on a bin never hit |
| `make mutants` | the 108 one-line faults of `dv/mutants/table.tsv`, each in a copy of the tree, against its test or an equivalence check (`dv/mutants/README.rst`) |
| `make synth` | synthesis and timing of the 8-slot top at 80 MHz, slow corner, each unit timed alone and the paths between units in the whole netlist, with a report of slack, cells and area per unit; fails while either misses the clock |
| `make synth-mul` | synthesis and timing of one multiplier at 80 MHz, slow corner |
| `make pnr` | layout of the two-slot build unit by unit, with the equivalence of each routed netlist (`doc/results.rst`, section 3) |
| `make pnr-ports` | the paths from an input to an output of each layout unit, timed without wires |
| `make gate` | synthesis of the two-slot top from the current RTL by the recipe of `make synth`, then its gate-level tests |

The simulator, synthesis, layout and equivalence tools and their commands
are described in `tools/README.rst`. The microcode ROM is generated by
`python3 scripts/gen_ucode.py`, and `python3 scripts/gen_ucode.py --check`
runs every routine in an instruction-level model against Python curve
arithmetic.

## Known issues

The known issues of this release, each with its reason, are listed in
`doc/results.rst`, section 6. None of them corrupts data or hangs a job in
normal operation.
