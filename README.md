<!-- ======================================================================= -->
<!-- README.md : Badile-ECP overview, build and measured results             -->
<!-- ======================================================================= -->

# Badile-ECP

Badile-ECP is a Pedersen-commitment and twisted-Edwards scalar-multiplication
engine for the Jubjub and Ed25519 curves, written in SystemVerilog for one
80 MHz clock on IHP SG13G2. Two job contexts take 64-byte descriptors from
their own rings in host memory and share two interleaved Montgomery
multipliers through a fixed slot pattern, so every job of a mode takes the
same number of cycles whatever its operands or the other context are doing.

```
           AXI4-Lite                                  AXI4 manager
               |                                            ^
        +------v------+   ring registers   +---------------+--------------+
        |  bdl_csr    |------------------->| bdl_bus: bdl_ring x2,        |
        |  registers, |                    |          bdl_axi_mgr         |
        |  interrupts |                    +------+----------------^------+
        +--+-------+--+                 operands  |        results |
           |       |                       +------v----------------+------+
   +-------v----+ +v----------+            | bdl_ctx x2: job control,     |
   |bdl_keyslot | | bdl_fault |<-----------| bdl_engine: pseq, frf, ALU,  |
   | 8 x 512 b  | | alarm_o   |            | scalar, tbuild, memop        |
   +------------+ +-----------+            +----+-------------------+-----+
                                                | micro-ops         | rows
                                       +--------v--------+   +------v------+
                                       | bdl_slot_sched  |   |  bdl_comb   |
                                       | slots, RAW      |   | table RAM,  |
                                       | scoreboards     |   | parity,     |
                                       +---+---------+---+   | slot states |
                                           |         |       +-------------+
                                    +------v---+ +---v------+
                                    |mont_mul 0| |mont_mul 1|
                                    +----------+ +----------+
```

## Features

- Job modes on both curves: two-base value commitment (COMMIT2), vector
  commitment over one to eight resident bases with shared doublings
  (COMMITN), variable-base multiplication of a compressed point with
  validation (VARMUL), comb-slot build from a compressed base (BUILD), wide
  reduction of a 512-bit value (REDUCE) and point validation (VALIDATE).
- Complete extended-coordinate formulas, no branch on data, a randomized
  starting Z from the entropy port, canonical 32-byte encodings.
- Decompression rejects y at or above p, non-squares, x = 0 with the sign
  bit set, small-order points and points outside the prime-order subgroup. A
  rejected point ends the job with an invalid status after the same number
  of cycles, without an alarm.
- Two Montgomery multipliers (four moduli, 256 x 64 bits per pass, four
  products in flight, 18-cycle dependent latency), a 16-entry bank and a
  two-cycle modular ALU per context, and a microcode sequencer with counted
  loops and calls.
- Eight Lim-Lee comb slots (five teeth, four tables) in a 3,328-row table
  RAM with parity on every 64-bit word, slot states and atomic claims.
- Eight write-only 512-bit key slots with valid bits, zeroization of every
  secret register on completion or abort, release checks on every result, a
  sticky alarm, and level interrupts.
- Descriptor rings on a 64-bit AXI4 manager with up to four reads
  outstanding, and a 32-bit AXI4-Lite register port. The software header is
  `sw/bdl_regs.h`.

The specification is `doc/interface.rst`. The architecture, the microcode
and the review findings are in `doc/architecture.rst`, `doc/microcode.rst`
and `doc/design_review.rst`.

## Build and test

The test command, which continuous integration runs, is:

```
make lint elab test formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 8-slot top and the 2-slot layout wrapper |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test of `dv/tests.txt` in the simulator, with the known issues of `dv/known_issues.txt` reported apart |
| `make formal` | SymbiYosys proof of slot isolation (unbounded, abc pdr) |
| `make synth` | synthesis and timing of the 8-slot top at 80 MHz, slow corner, with a report of slack, cells and area per unit; fails while the clock is missed |
| `make formal` | SymbiYosys proofs of slot isolation, ring order and the zeroization bound, all unbounded, two at a time (`dv/formal/README.rst`) |
| `make synth-mul` | synthesis and timing of one multiplier at 80 MHz, slow corner |
| `make gate` | synthesis of the two-slot top from the current RTL, then its gate-level tests (not in CI) |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.tsv` against their tests |
| `make coverage`, `make pnr` | not provided, see the known issues |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.tsv`, each in a copy of the tree, against its test or an equivalence check, see `dv/mutants/README.rst` |
| `make coverage`, `make synth`, `make pnr` | not provided, see the known issues |
| `make pnr` | layout of the two-slot build unit by unit, with the equivalence of each routed netlist (see Layout) |
| `make coverage`, `make synth` | not provided, see the known issues |
| `make coverage` | every test of `dv/tests.txt` under Verilator from a random initial state with assertions on, then the merged line and branch coverage of `rtl/` and the cover bins of `dv/top/bdl_cover.sv`; fails below 90 %, on a missing data file or on a bin never hit |
| `make pnr` | not provided, see the known issues |

The simulator, synthesis, layout and equivalence tools and their commands
are described in `tools/README.rst`. The microcode ROM is generated by
`python3 scripts/gen_ucode.py`, and `python3 scripts/gen_ucode.py --check`
runs every routine in an instruction-level model against Python curve
arithmetic.

## Measured results

The figures below were measured by `make test` (top-level test `timing`,
which prints them as `MEASURED` lines in `build/test/top_timing.log`) unless
another target is named. Compute cycles are the status-word count. The span
runs from descriptor accepted to status written at the ports.

| Quantity | Ed25519 | Jubjub | Target |
|---|---|---|---|
| COMMIT2 compute cycles | 9,163 | 10,010 | |
| COMMIT2 span, other context busy | 9,202 | 10,049 | at most 11,000 |
| COMMIT2 span, random AXI backpressure | 9,212 | 10,064 | at most 11,000 |
| VARMUL compute cycles | 29,885 | 32,217 | |
| VARMUL span, random AXI backpressure | 29,936 | 32,274 | at most 36,000 |
| abort to aborted status written (test `abort`) | 12 | | at most 64 |

The status-word counts showed zero spread over random inputs, all four start
phases and the other context's load, and the idle span showed zero spread
(test `timing`). Every top-level test also compares each job's count with
the earlier jobs of the same mode, curve and base count in either context.

The compute cycles of every routine are constants. The table below is
printed by the instruction-level model (`python3 scripts/gen_ucode.py
--check`), and the top-level tests measured the same COMMIT2 and VARMUL
figures in the status words.

| Job | Ed25519 | Jubjub |
|---|---|---|
| REDUCE | 58 | 58 |
| COMMIT2 | 9,163 | 10,010 |
| COMMITN, 1 base | 8,043 | 8,890 |
| COMMITN, 2 bases | 10,566 | 11,413 |
| COMMITN, 8 bases | 25,704 | 26,551 |
| VARMUL | 29,885 | 32,217 |
| VALIDATE | 24,941 | 26,434 |
| BUILD | 64,457 | 66,793 |

The lone point schedules, inversions and square roots take the cycles
below, from the first issue to the last result, as printed by the same model
(`python3 scripts/gen_ucode.py --check`, table `schedule`). Inside the job
routines they overlap with other work, so a job is not the sum of them.

| Schedule | Ed25519 | Jubjub |
|---|---|---|
| mixed addition with an affine-Niels entry (madd) | 47 | 47 |
| doubling (dbl) | 46 | 46 |
| full addition with a cached entry (add) | 47 | 47 |
| inversion by the fixed addition chain | 4,770 | 5,617 |
| square root of u/v | 4,881 | 6,372 |

One multiplier synthesized alone (`make synth-mul`, IHP SG13G2 slow corner,
1.08 V, 125 C, 12.5 ns) has a worst setup slack of +1.475 ns with 180,367
cells and 2.0 mm2 of cell area.

The whole design with all eight table slots was synthesized by `make synth`
on the same corner, with the SRAM macros' own slow-corner timing, one
12.5 ns clock and 5.0 ns maximum and 0.5 ns minimum delays on every data
port (`syn/bdl_ecp_top.sdc`). The reset input has no delay, since it enters
through the reset synchronizer. The slacks below are those of the netlist
with ideal clocks, as `make synth` prints them.

| Quantity | Value | Target |
|---|---|---|
| Worst setup slack | +0.251 ns | at least 0 |
| Total negative slack | 0.000 ns | 0 |
| Cells | 728,377 | |
| Registers | 44,951 | |
| Area, cells and macros | 12.21 mm2 | |

The units keep their hierarchy, so each is reported with its own cells. The
area of each unit, summed over its instances, is given in the table below.

| Unit | Instances | Cells | Registers | Area (um2) |
|---|---|---|---|---|
| multiplier (`bdl_mont_mul`) | 2 | 388,402 | 11,352 | 4,183,113 |
| table RAM with macros and slot claims (`bdl_comb`) | 1 | 3,669 | 315 | 3,588,612 |
| register bank (`bdl_frf`) | 2 | 138,118 | 12,290 | 1,812,184 |
| context controller with its engine glue (`bdl_ctx`) | 2 | 40,851 | 6,482 | 628,973 |
| modular ALU (`bdl_alu`) | 2 | 57,324 | 1,158 | 563,945 |
| key slots (`bdl_keyslot`) | 1 | 28,429 | 4,224 | 439,136 |
| scalar unit (`bdl_scalar`) | 2 | 24,066 | 4,824 | 411,749 |
| descriptor ring (`bdl_ring`) | 2 | 10,878 | 2,224 | 184,064 |
| microcode ROM (`bdl_ucode_rom`) | 1 | 19,892 | 0 | 174,576 |
| slot scheduler (`bdl_slot_sched`) | 1 | 5,286 | 346 | 58,463 |
| memory-op unit (`bdl_memop`) | 2 | 3,542 | 580 | 54,441 |
| sequencer (`bdl_pseq`) | 2 | 2,540 | 566 | 45,030 |
| AXI4 manager (`bdl_axi_mgr`) | 1 | 1,300 | 317 | 24,143 |
| register port (`bdl_csr`) | 1 | 1,382 | 258 | 22,722 |
| top level glue, bus and fault unit | 1 | 2,329 | 11 | 14,009 |
| table builder (`bdl_tbuild`) | 2 | 369 | 4 | 3,596 |

The microcode ROM holds the scoreboard mask of every word beside the word,
so the sequencer loads the mask without decoding it after the lookup. The
worst path of each group among the 200 worst endpoints is listed below.

| Path | Worst slack |
|---|---|
| multiplier, reduced word to settled word | +0.251 ns |
| sequencer 1 word, memory-op row register | +0.823 ns |
| sequencer 0 word, memory-op row register | +0.936 ns |
| multiplier, partial product to quotient | +0.963 ns |
| sequencer 1 loop registers, microcode ROM, scoreboard mask | +1.121 ns |
| multiplier, quotient to reduced word | +1.164 ns |

No layout has been run, so these slacks are not a timing sign-off.

The gate-level figures below were measured by one run of `make gate` on 8
cores shared with other work (load average about 20), with synthesis on 4
threads and the simulator on 2. The netlist carries only the 12.5 ns clock
of `syn/bdl_ecp_pnr_gate.sdc`, so its slack is a synthesis report, not a
timing sign-off.
The gate-level figures below were measured by two runs of `make gate` on 8
cores shared with other work (load average 9 to 16), with synthesis on 4
threads and the simulator on 2. The run times varied with the load, so both
are given. The netlist carries only the 12.5 ns clock of
`syn/bdl_ecp_pnr_gate.sdc`, so its slack is a synthesis report, not a timing
sign-off.

| Quantity | Value |
|---|---|
| two-slot netlist, cells (registers) | 717,811 (44,766) |
| worst setup slack reported by synthesis, slow corner | -3.290 ns, in the multipliers |
| synthesis run time | 72 s and 152 s |
| simulation image build | 3 s and 5 s |
| test `reset`, run time | 2 s in both |
| test `commit2_ed25519`, run time (73,827 cycles) | 14 s and 19 s |
| `make gate`, whole run | 1 min 31 s and 3 min 0 s |
| BUILD compute cycles, Ed25519, on the netlist | 64,457 |
| COMMIT2 compute cycles, Ed25519, on the netlist | 9,163 |
| rising clock edges from reset release to the first register transfer | 4 (two in the synchronizer, one for the port's ready) |
## Layout

`make pnr` lays out the two-slot build (`syn/bdl_ecp_pnr.sv`, configuration
`BDL_CFG_PNR`, a 1,024-row table RAM) on IHP SG13G2 at 12.5 ns. The build
is far larger than one run of the router should take (a synthesis of the
eight-slot top gave 724,051 cells), so it is laid out unit by unit. Each
unit is synthesized alone, placed and routed by the stock
OpenROAD-flow-scripts flow on the `ihp-sg13g2` platform from the one
`pnr/config.mk` and the one `pnr/constraint.sdc`, and its routed netlist is
proved equal to its RTL by the equivalence checker. `make pnr
PNR_UNITS="mul comb"` runs a subset, on up to four cores (`PNR_CORES`).

The units below are laid out. Together they hold every module instance of
the top level, so every unit of the build is covered by one run. Only the
few gates of the top level itself lie outside them (see the known
issues).

| Unit | Module | Instances in the build | Reason |
|---|---|---|---|
| `mul` | `bdl_mont_mul` | `u_mul0`, `u_mul1` | largest unit, one run covers both copies |
| `comb` | `bdl_comb` | `u_comb` | table RAM with its five SRAM macros (four 1024x64, one 1024x8 for parity) |
| `ctx` | `bdl_ctx`, context 0 | `u_ctx0`, `u_ctx1` | job control and the engine (sequencer, register bank and ALU, scalar unit, table builder, memory-op unit); context 1 differs only in its identifier constant |
| `rom` | `bdl_ucode_rom` | `u_rom` | combinational, timed against a virtual clock |
| `bus` | `bdl_bus` | `u_bus` | both descriptor rings and the AXI4 manager |
| `keyslot` | `bdl_keyslot` | `u_keyslot` | eight 512-bit key registers |
| `csr` | `bdl_csr` | `u_csr` | register port and interrupts |
| `sched` | `bdl_slot_sched` | `u_sched` | die enlarged to 900 um for its 3,286 pins |
| `fault` | `bdl_fault` | `u_fault` | smallest core that the power ring allows |
| `rstsync` | `bdl_rst_sync` | `u_rst_sync` | its reset input stays untimed |

Every unit is constrained by the same SDC. The clock port `clk_i` carries
the 12.5 ns clock. Inputs arrive at most 5.0 ns (40 % of the period) and at
least 0.2 ns after the edge, and outputs must be valid 2.5 ns (20 %) before
the next edge and held 0.2 ns after it, into a 10 fF load. The reset input
is untimed until placement has buffered it, and a hook restores its
recovery and removal checks before the clock tree is built. Synthesis keeps
a 3 ns setup margin. The layout repairs setup with a 0.1 ns margin and hold
with a 0.2 ns margin at two corners, slow (1.08 V, 125 C) and fast (1.32 V,
-40 C, macros -55 C). Fill cells are used without decap cells.

A run passes when every net is routed, the router reports no DRC
violation, the worst setup and hold slacks are not negative at either
corner, and the routed netlist is proved equal to the RTL.
`scripts/pnr_report.py` reads the reports of each run and prints the table
below. It fails on a missing or unparsed section and on a run that does
not pass. The commit column names the commit that each unit was
synthesized and laid out from, with a plus sign where `rtl/`, `syn/` or
`pnr/` held uncommitted changes at the time.

The figures were measured by `make pnr`, which took 48 minutes on four
cores, 31 of them in the multiplier's equivalence proof. Both commits
named hold the same RTL. Cells exclude fillers, and the cell area includes
the SRAM macros.

| Unit | Commit | Cells | Cell area (um2) | Util. | Setup slow | Hold slow | Setup fast | Hold fast | DRC | Unrouted | Equal | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mul | c7fbaae24f | 188,830 | 2,081,570 | 47% | +1.993 | +0.457 | +5.305 | +0.194 | 0 | 0 | yes | pass |
| comb | 1c19a2c520 | 6,288 | 1,172,801 | 50% | +1.721 | +0.087 | +4.211 | +0.144 | 0 | 0 | yes | pass |
| ctx | 1c19a2c520 | 163,564 | 2,005,293 | 49% | +1.040 | +0.121 | +3.423 | +0.140 | 0 | 0 | yes | pass |
| rom | 1c19a2c520 | 10,462 | 89,325 | 46% | +0.744 | +0.599 | +3.296 | +0.251 | 0 | 0 | yes | pass |
| bus | 1c19a2c520 | 13,867 | 219,815 | 52% | +3.672 | +0.264 | +4.718 | +0.197 | 0 | 0 | yes | pass |
| keyslot | 1c19a2c520 | 34,658 | 478,684 | 51% | +1.873 | +0.349 | +3.714 | +0.198 | 0 | 0 | yes | pass |
| csr | 1c19a2c520 | 2,296 | 29,731 | 61% | +4.919 | +0.208 | +6.450 | +0.186 | 0 | 0 | yes | pass |
| sched | 1c19a2c520 | 10,776 | 97,571 | 13% | +2.011 | +0.331 | +3.747 | +0.189 | 0 | 0 | yes | pass |
| fault | 1c19a2c520 | 31 | 501 | 4% | +7.010 | +0.338 | +7.309 | +0.210 | 0 | 0 | yes | pass |
| rstsync | 1c19a2c520 | 8 | 158 | 1% | +8.895 | +0.527 | +9.533 | +0.220 | 0 | 0 | yes | pass |

The coverage figures below were measured by `make coverage JOBS=2`, which
ran every test of `dv/tests.txt` under Verilator 5.052 and merged the 35
data files. Lines and branches are counted in `rtl/` only, over all
instances of a module. A branch is one arm of an if, a case item or a
conditional operator. The ranges of `dv/coverage_exclusions.txt` (18
ranges, each with its reason) are left out. They are arms that return from
a function, which Verilator does not count, functions called only by
assertions or at elaboration, and one property.

| Quantity | Value | Target |
|---|---|---|
| RTL lines covered | 99.1 % (3,119 of 3,146) | at least 90 % |
| RTL branches covered | 99.2 % (1,980 of 1,996) | at least 90 % |
| lines and branches without the exclusions | 97.1 % and 96.9 % | |
| cover bins of `dv/top/bdl_cover.sv` hit | 124 of 126 | every bin |
| `make coverage JOBS=2`, whole run | 21 min 55 s | |
| `make coverage JOBS=2`, processor time | 40 min 39 s | |
| largest process (the C++ compile of the top-level testbench) | 3.4 GB | |

The run shared 8 cores with other work (load average 4 to 6), so the whole
run would take at least half its processor time on two free cores. The
image builds took the first 9 minutes, and the longest tests were `ring_wrap`
(451 s) and `validate_invalid` (213 s).

## Tests

`make test` runs ten unit testbenches (multiplier, register bank and ALU,
slot scheduler, sequencer, scalar unit, memory-op unit with the table
builder, register port with key slots and fault unit, table RAM, rings with
the AXI4 manager, context controller), a random run of the slot-isolation
miter with its property as concurrent SVA (`slot_iso`), and eighteen
top-level tests, listed with the review findings they cover in
`dv/top/README.rst`. All 29 pass. Expected values
come from the reference model `dv/model/bdl_ref_pkg.sv` and from Ed25519
public keys derived by Python's cryptography package
(`dv/scripts/gen_ed25519_vectors.py`, vectors in
`dv/tests/cases/ed25519_vectors.txt`).

`make coverage` runs the same tests under Verilator with assertions on.
Every flop, RAM word and variable without an initial value starts from a
random two-state value drawn before reset, and each log gives the seed
(`INIT_SEED`, derived from the test name and `SEED`). All 35 tests pass
there.

`make gate` synthesizes the two-slot top (`syn/bdl_ecp_pnr.sv`,
configuration `BDL_CFG_PNR`) from the current RTL and runs the netlist in the
simulator from unknown values, with the PDK's cell models, timing checks off
and the SRAM macros' functional models. It runs outside CI, and no netlist
is committed. The testbench `dv/gate/tb_gate.sv` drives the block at its
ports with the bus models of the top-level testbench and holds two tests,
listed below.

| Test | Checks |
|---|---|
| `reset` | Some control output is unknown before reset. From the first cycle of reset on, every control output is known: the register port's ready and valid signals, every AXI4 valid and ready, `entropy_ready_o`, `irq_done_o`, `irq_error_o` and `alarm_o`. In reset and for the two synchronizer cycles after it, no register ready or response, AXI4 request or entropy ready is high while requests are offered. The held ID read and IRQ_ENABLE write are then served, and a second reset is applied in mid-run. |
| `commit2_ed25519` | Slot 0 is built from the base point and slot 1 from a public key of the vector file, both contexts at once, with 20 % random stalls on every AXI4 channel. Two COMMIT2 jobs then run at once. Scalars (a, 0) must give the vector's public key aB, and two random scalars must give the reference model's result. Both take the same count, and the control outputs stay known throughout. |

The tables are built by real BUILD jobs, not loaded through the RAM models,
so the test spends 64,500 of its 73,800 cycles on the two builds. A stuck
register in a multiplier and an alarm register without reset, each planted
by hand in a copy of the netlist, made `commit2_ed25519` and `reset` fail.

## Known issues

- `make pnr` (layout, equivalence of the routed netlist, gate-level test)
  is not provided.
- `make synth` (the whole design with eight slots) is not provided. Only
  the multiplier has been synthesized alone and timed.
- The two-slot build has been laid out only unit by unit. The few gates
  of the top level between the units (the descriptor hand-off check and
  the entropy arbitration) are laid out by no run. The port budgets of
  the SDC do not add up to one period: a unit may drive an output as late
  as 10.0 ns, while its neighbour assumes its inputs settle by 5.0 ns, so
  the paths that cross units are not proved by these runs.
- No gate-level test runs on the routed netlists, and neither the kit's
  DRC deck nor LVS has been run on the layouts.
- `make coverage` is not provided, so no line or branch figure exists. The
  top-level testbench has been run only in the simulator, not under
  Verilator, whose C++ build of it needed more memory than was free.
- The formal proofs leave out the following (`dv/formal/README.rst`, section
  2.4 and 3.4). Ring order is proved as safety only, so that every
  descriptor is eventually fetched and answered rests on the tests. The
  check that the commit point decides between ABORTED and the job's code
  runs in simulation only, because its proof did not finish. The ring
  proof runs with at most 8 entries and compares 2 tag bits, status address
  bits 4 and 3 and read address bits 9 to 0 (the simulation checker compares
  all bits). The zeroization bound does not cover a result held after a
  clean end until the ring has written it, nor a W beat offered before an
  abort and not yet taken by the bus, and the multiplier pipeline and table
  RAM are outside it. Reset is applied only at the start of each proof.
- `make synth` (the whole design with eight slots) and `make pnr` (layout,
  equivalence of the routed netlist, gate-level test) are not provided.
  Only the multiplier is synthesized for timing. `make gate` synthesizes
  the two-slot top for its gate-level tests, which run that netlist before
  layout and without timing.
- `make coverage` fails, because two bins of the ALARM cause cover point are
  never hit: table RAM (bit 6, an illegal state of a table slot) and other
  (bit 7, a refused descriptor mode at the hand-off to a context). No test
  forces either state. The same handoff check in `rtl/bdl_ecp_top.sv`
  (lines 160 to 166) is the largest uncovered block.
- Lines and branches never reached by any test: abort in the ring's
  descriptor request, result request and status request states while the
  AXI4 manager holds off the request (`rtl/bdl_ring.sv` lines 451, 536 to
  542 and 569 to 574), an engine fault while a context fetches operands or
  holds a finished job (`rtl/bdl_ctx.sv` lines 382 to 384 and 443 to 444),
  a new register write while the previous response is still held
  (`rtl/bdl_csr.sv` lines 152 to 154 and 209 to 211), and the default arms
  of two fully decoded case statements (`rtl/bdl_memop.sv` line 86,
  `rtl/bdl_pseq.sv` line 316).
- Verilator 5.052 counts no case or if arm that returns from a function, so
  such arms are excluded from the coverage figures
  (`dv/coverage_exclusions.txt`) and are not measured at all.
- `make coverage` took 22 minutes at `JOBS=2` (see the measured results),
  so together with the other checks it exceeds the half hour that CI aims
  at on two cores. The top-level tests take most of it, at about 5,000
  cycles a second under Verilator.
- `make formal` proves only slot isolation (a miter of two schedulers in
  `dv/formal/`, unbounded by abc pdr; the same property runs as concurrent
  SVA in the test `slot_iso`). Ring ordering and the zeroization bound have
  no proof yet. The zeroization bound is asserted in simulation only.
- `make mutants` does not run in CI, because it does not pass yet. Of the 30
  faults of `dv/mutants/table.tsv`, 24 were killed and 6 survived. Three
  survivors change functions that only assertions call (frf lines 73, 79
  and 89) and three widen a loop over the bank past its last entry (frf
  lines 104, 227 and 238). None has a new test or an equivalence proof yet
  (an equivalence run on frf line 73 did not finish within 15 minutes).
- The 16-bit index wrap of the rings is not reached by any test. The
  fairness of the AXI4 manager is asserted as a bound in grants, not in
  cycles, because the wait in cycles follows the subordinate.
- An illegal state of the register port's write channel drops a write that
  the host may still wait for, so the host must then reset the block.
- `make formal` proves only slot isolation (a miter of two schedulers in
  `dv/formal/`, unbounded by abc pdr; the same property runs as concurrent
  SVA in the test `slot_iso`). Ring ordering and the zeroization bound have
  no proof yet. The zeroization bound is asserted in simulation only.
- `make mutants` passes but does not run in CI yet. Of the 30 faults of
  `dv/mutants/table.tsv`, 27 are killed by their tests and 3 are proved
  equivalent by eqy on the register bank alone, and none is waived. It took
  8 min 11 s with `JOBS=2`, most of it in the three equivalence runs, whose
  largest partition (the 4,096 bank bits) needs abc's PDR because induction
  does not close on it. Row M22 changes a function that only an assertion
  calls, and the register-bank test catches it by checking that function
  directly, not by making the assertion fire. The equivalence runs box the
  ALU and start both sides at zero, which is the reset state of every
  register bank flop.
- A descriptor whose status address is not 8-byte aligned ends with
  BAD_DESC written to that address rounded down to 8 bytes, which the
  datasheet does not state. The ring should halt instead.
- The ring and the register port have no fault output, so an illegal state
  there returns the unit to idle without an alarm. Fault cause 3 is driven
  by a descriptor check in the top level.
- The 16-bit index wrap of the rings is not reached by any test (the
  ring-order proof covers it), and the round-robin fairness of the AXI4
  manager is not checked.
- Each multiplier takes about 2 mm2 of cell area because the partial
  products are not Booth-recoded.
- There is no separate codec unit. Compression, decompression and the
  canonical checks run as microcode on ALU operations (range compare, bit
  test, sign-bit clear and the result write that inserts the sign).
- The microcode ROM, a combinational constant table, carries no
  assertions.
