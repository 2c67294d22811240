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

This is release 1.0 of the block, and the VERSION register reads
0x0001_0000. Its features are listed below.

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

The test command, which continuous integration runs through `.ci/run`, is:

```
make lint elab test formal coverage mutants
```

The targets are listed below. `make synth`, `make synth-mul`, `make pnr` and
`make gate` run outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 8-slot top and the 2-slot layout wrapper |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test of `dv/tests.txt` in the simulator, with the known issues of `dv/known_issues.txt` reported apart |
| `make formal` | SymbiYosys proofs of slot isolation, ring order and the zeroization bound, all unbounded, two at a time (`dv/formal/README.rst`) |
| `make coverage` | every test of `dv/tests.txt` under Verilator from a random initial state with assertions on, then the merged line and branch coverage of `rtl/` and the cover bins of `dv/top/bdl_cover.sv`; fails below 90 %, on a missing data file or on a bin never hit |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.tsv`, each in a copy of the tree, against its test or an equivalence check (`dv/mutants/README.rst`) |
| `make synth` | synthesis and timing of the 8-slot top at 80 MHz, slow corner, with a report of slack, cells and area per unit; fails while the clock is missed |
| `make synth-mul` | synthesis and timing of one multiplier at 80 MHz, slow corner |
| `make pnr` | layout of the two-slot build unit by unit, with the equivalence of each routed netlist (see Layout) |
| `make gate` | synthesis of the two-slot top from the current RTL, then its gate-level tests |

The simulator, synthesis, layout and equivalence tools and their commands
are described in `tools/README.rst`. The microcode ROM is generated by
`python3 scripts/gen_ucode.py`, and `python3 scripts/gen_ucode.py --check`
runs every routine in an instruction-level model against Python curve
arithmetic.

## Measured results

### Cycles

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

### Synthesis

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
| Worst setup slack | +0.499 ns | at least 0 |
| Total negative slack | 0.000 ns | 0 |
| Cells | 731,084 | |
| Registers | 44,951 | |
| Area, cells and macros | 12.23 mm2 | |

The units keep their hierarchy, so each is reported with its own cells. The
area of each unit, summed over its instances, is given in the table below.

| Unit | Instances | Cells | Registers | Area (um2) |
|---|---|---|---|---|
| multiplier (`bdl_mont_mul`) | 2 | 389,170 | 11,352 | 4,194,292 |
| table RAM with macros and slot claims (`bdl_comb`) | 1 | 3,682 | 315 | 3,588,217 |
| register bank (`bdl_frf`) | 2 | 138,206 | 12,290 | 1,814,140 |
| context controller with its engine glue (`bdl_ctx`) | 2 | 41,827 | 6,482 | 632,541 |
| modular ALU (`bdl_alu`) | 2 | 57,986 | 1,158 | 568,790 |
| key slots (`bdl_keyslot`) | 1 | 28,531 | 4,224 | 438,574 |
| scalar unit (`bdl_scalar`) | 2 | 24,312 | 4,824 | 414,061 |
| descriptor ring (`bdl_ring`) | 2 | 10,876 | 2,224 | 184,311 |
| microcode ROM (`bdl_ucode_rom`) | 1 | 19,737 | 0 | 172,974 |
| slot scheduler (`bdl_slot_sched`) | 1 | 5,273 | 346 | 58,395 |
| memory-op unit (`bdl_memop`) | 2 | 3,534 | 580 | 54,500 |
| sequencer (`bdl_pseq`) | 2 | 2,598 | 566 | 45,185 |
| AXI4 manager (`bdl_axi_mgr`) | 1 | 1,304 | 317 | 24,274 |
| register port (`bdl_csr`) | 1 | 1,377 | 258 | 22,691 |
| top level glue, bus and fault unit | 1 | 2,316 | 11 | 13,876 |
| table builder (`bdl_tbuild`) | 2 | 355 | 4 | 3,498 |

The microcode ROM holds the scoreboard mask of every word beside the word,
so the sequencer loads the mask without decoding it after the lookup. The
ten worst endpoints, as `make synth` prints them, all lie in the two
multipliers, from the reduced word to the settled word.

| Start | End | Slack |
|---|---|---|
| `u_mul1/reduced_q[577]` | `u_mul1/settled_q[503]` | +0.499 ns |
| `u_mul0/reduced_q[577]` | `u_mul0/settled_q[503]` | +0.499 ns |
| `u_mul1/reduced_q[577]` | `u_mul1/settled_q[502]` | +0.618 ns |
| `u_mul0/reduced_q[577]` | `u_mul0/settled_q[502]` | +0.618 ns |
| `u_mul1/reduced_q[836]` | `u_mul1/settled_q[457]` | +0.632 ns |
| `u_mul0/reduced_q[836]` | `u_mul0/settled_q[457]` | +0.632 ns |
| `u_mul1/reduced_q[836]` | `u_mul1/settled_q[264]` | +0.655 ns |
| `u_mul0/reduced_q[836]` | `u_mul0/settled_q[264]` | +0.655 ns |
| `u_mul1/reduced_q[836]` | `u_mul1/settled_q[163]` | +0.684 ns |
| `u_mul0/reduced_q[836]` | `u_mul0/settled_q[163]` | +0.684 ns |

Successive runs of `make synth` on the same RTL have given worst slacks
between +0.251 ns and +0.499 ns, because the tool trades the slack it
estimates for area. The figures above are from the last run, on the
released RTL, which took one minute with four threads.

No layout of the whole design has been run, so these slacks are not a
timing sign-off.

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

The figures were measured by one `make pnr` run on four cores of a
shared 8-core machine, which took 44 minutes. Every unit was synthesized and
laid out from commit d39f704c4c. Later commits change only assertions
and formatting in the RTL.
Cells exclude fillers, and the cell area includes the SRAM macros.

| Unit | Commit | Cells | Cell area (um2) | Util. | Setup slow | Hold slow | Setup fast | Hold fast | DRC | Unrouted | Equal | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mul | d39f704c4c | 188,830 | 2,081,570 | 47% | +1.993 | +0.457 | +5.305 | +0.194 | 0 | 0 | yes | pass |
| comb | d39f704c4c | 6,397 | 1,179,090 | 51% | +2.584 | +0.492 | +4.259 | +0.205 | 0 | 0 | yes | pass |
| ctx | d39f704c4c | 166,197 | 2,019,669 | 50% | +0.343 | +0.275 | +3.246 | +0.197 | 0 | 0 | yes | pass |
| rom | d39f704c4c | 17,273 | 147,551 | 46% | +1.315 | +0.501 | +3.466 | +0.211 | 0 | 0 | yes | pass |
| bus | d39f704c4c | 14,182 | 231,205 | 52% | +3.547 | +0.348 | +4.460 | +0.197 | 0 | 0 | yes | pass |
| keyslot | d39f704c4c | 34,658 | 478,684 | 51% | +1.873 | +0.349 | +3.714 | +0.198 | 0 | 0 | yes | pass |
| csr | d39f704c4c | 2,308 | 30,101 | 62% | +4.939 | +0.237 | +6.457 | +0.187 | 0 | 0 | yes | pass |
| sched | d39f704c4c | 10,776 | 97,571 | 13% | +2.011 | +0.331 | +3.747 | +0.189 | 0 | 0 | yes | pass |
| fault | d39f704c4c | 56 | 911 | 7% | +6.957 | +0.284 | +7.279 | +0.209 | 0 | 0 | yes | pass |
| rstsync | d39f704c4c | 8 | 158 | 1% | +8.895 | +0.527 | +9.533 | +0.220 | 0 | 0 | yes | pass |

## Gate level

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

The figures below were measured by one run of `make gate` on the released
RTL, on 8 cores shared with other work, with synthesis on 4 threads and the
simulator on 2. The netlist carries only the 12.5 ns clock of
`syn/bdl_ecp_pnr_gate.sdc`, with no setup margin and no port delays, so its
slack is a synthesis report and not a timing sign-off.

| Quantity | Value |
|---|---|
| two-slot netlist, cells (registers) | 724,529 (44,906) |
| worst setup slack reported by synthesis, slow corner | -3.631 ns, in the multipliers |
| synthesis run time | 110 s |
| test `reset`, run time | 2 s |
| test `commit2_ed25519`, run time (73,827 cycles) | 23 s |
| `make gate`, whole run | 2 min 20 s |
| BUILD compute cycles, Ed25519, on the netlist | 64,457 |
| COMMIT2 compute cycles, Ed25519, on the netlist | 9,163 |
| rising clock edges from reset release to the first register transfer | 4 (two in the synchronizer, one for the port's ready) |

## Verification

`make test` runs ten unit testbenches (multiplier, register bank and ALU,
slot scheduler, sequencer, scalar unit, memory-op unit with the table
builder, register port with key slots and fault unit, table RAM, rings with
the AXI4 manager, context controller), a random run of the slot-isolation
miter with its property as concurrent SVA (`slot_iso`), and 31 top-level
tests, listed with the review findings they cover in `dv/top/README.rst`.
All 42 pass, and `dv/known_issues.txt` is empty. Expected values come from
the reference model `dv/model/bdl_ref_pkg.sv` and from Ed25519 public keys
derived by Python's cryptography package
(`dv/scripts/gen_ed25519_vectors.py`, vectors in
`dv/tests/cases/ed25519_vectors.txt`).

`make coverage` runs the same tests under Verilator 5.052 with assertions
on. Every flop, RAM word and variable without an initial value starts from
a random two-state value drawn before reset, and each log gives the seed
(`INIT_SEED`, derived from the test name and `SEED`). Every test passes in
both simulators. Lines and branches are counted in `rtl/` only, over all
instances of a module, and merged over the tests. A branch is one arm of an
if, a case item or a conditional operator. The ranges of
`dv/coverage_exclusions.txt`, each with its reason, are left out. They are
function bodies whose arms return (Verilator counts no such arm), functions
called only by assertions or at elaboration, and one property.

The figures below were measured by `make coverage` within one run of
`.ci/run` on a clean clone, on 8 cores shared with other work.

| Quantity | Value | Target |
|---|---|---|
| RTL lines covered | 99.5 % (4,252 of 4,275) | at least 90 % |
| RTL branches covered | 99.6 % (3,120 of 3,132) | at least 90 % |
| cover bins of `dv/top/bdl_cover.sv` hit | 130 of 130 | every bin |
| tests merged | 42 | |
| largest process (the C++ compile of the top-level testbench) | 3.4 GB | |

An earlier run of the target at `JOBS=2` took 22 minutes, of which the image
builds took 9, and the longest tests were `ring_wrap` (451 s) and
`validate_invalid` (213 s).

`make formal` proves the properties below with SymbiYosys, each also bound
into the simulation as concurrent assertions (`dv/formal/README.rst` gives
the abstractions and the reduced sizes). Every proof is unbounded, and an
undecided proof fails the target. One run took 4 min 27 s on 8 cores shared
with other work.

| Job | Property | Engine |
|---|---|---|
| `slot_iso` | context 0 issues in the same cycles whatever context 1 does | abc pdr |
| `ring_order` | descriptor reads in ring order, one offer a descriptor, CONS equal to the status writes with OKAY, for both rings | abc pdr |
| `ring_status` | one status write per descriptor read, to its status address, with its tag and a legal code | abc pdr |
| `zero_ctx` | a context is idle or done with its operand buffer, key copies and entropy word zero within 64 cycles of a job end or an abort (5 cycles measured) | abc pdr |
| `zero_eng` | a cleared engine holds only zeros (bank, entry buffer, ALU, scalar unit, table builder, memory-op latches, result) until its next start | k-induction, depth 2 |
| `zero_mgr` | the AXI4 manager's data registers are zero whenever they hold no beat | abc pdr |

`make mutants` applies each of the 30 one-line faults of
`dv/mutants/table.tsv` to its own copy of the tree. These are deliberate test
faults, never a switch in the product. 27 are killed by their tests, 3 (the
loop bounds over the register bank) are proved equivalent by eqy on
`bdl_frf` alone, and none is waived. The run took 4 min 52 s with `JOBS=4`
on a shared machine. Rows M04 and M09 left the table when their lines were
rewritten, and M31 and M32 were drawn in their place (`dv/mutants/README.rst`).

`.ci/run` on a clean clone with an empty HOME passed in 22 min 29 s of
wall-clock time on 8 cores shared with other work, using 70 min 44 s of
processor time, so a two-core machine needs at least 35 minutes. It ran
lint, elab, 42 tests, six proofs, coverage and the 30 mutants.
## Known issues

Each item below is a limit of this release, with its reason. None of them
corrupts data or hangs a job in normal operation.

- The two-slot build is laid out unit by unit, because it is far past the
  size of one router run. The few gates of the top level between the units
  (the descriptor hand-off check and the entropy arbitration) are laid out
  by no run. The port budgets of the layout SDC do not add up to one period
  (a unit may drive an output as late as 10.0 ns, while its neighbour
  assumes its inputs settle by 5.0 ns), so the paths that cross units are
  timed only by the whole-design synthesis, with ideal clocks and estimated
  wires. The hold slack at the fast corner is 0.14 to 0.21 ns, at or just
  below the 0.2 ns margin that the layout aims at, though never negative.
- No gate-level test runs on the routed netlists, and neither the kit's DRC
  deck nor LVS has been run on the layouts. The gate-level tests of
  `make gate` run the synthesized two-slot netlist without timing.
- The formal proofs leave out the following (`dv/formal/README.rst`,
  sections 2.4 and 3.4). Ring order is proved as safety only, so that every
  descriptor is eventually fetched and answered rests on the tests. The
  check that the commit point decides between ABORTED and the job's code
  runs in simulation only, because its proof did not finish. The ring proof
  runs with at most 8 entries and compares 2 tag bits, status address bits
  4 and 3 and read address bits 9 to 0 (the simulation checker compares all
  bits). The zeroization bound does not cover a result held after a clean
  end until the ring has written it, nor a W beat offered before an abort
  and not yet taken by the bus, and the multiplier pipeline and table RAM
  are outside it. Reset is applied only at the start of each proof.
- Some lines and branches are reached by no test (`build/cov/uncovered.txt`
  lists them after `make coverage`): an abort in the ring's descriptor,
  result and status request states while the AXI4 manager holds off the
  request, a new register write while the previous write response is still
  held, the default arms of two fully decoded case statements, and the
  header lines of three multiplier functions and one scalar-unit function
  that run only at elaboration. Dropping the ABORTED code in the ring's
  status-request abort branch is caught by no test for the same reason.
- Verilator 5.052 counts no case or if arm that returns from a function, so
  such function bodies are excluded from the coverage figures
  (`dv/coverage_exclusions.txt`) and are not measured at all.
- The random two-state start state is run under Verilator (`make
  coverage`). The simulator runs every test from unknown values only.
- CI takes longer than the half hour it aims at on two cores (at least 35
  minutes by its processor time), mostly in `make coverage`, whose
  top-level tests run at about 5,000 cycles a second under Verilator.
- The fairness of the AXI4 manager is asserted as a bound in grants (a
  waiting request sees at most one grant to the other context), not in
  cycles, because the wait in cycles follows the subordinate. The write
  bound holds but was not seen to fire on a copy with the AW round-robin
  frozen, because a ring has only one write in flight.
- An illegal state of the register port's write channel drops a write that
  the host may still wait for, so the host must then reset the block.
- After an illegal ring state, the same descriptor runs again once the
  alarm is cleared and the ring restarted. If its status beat had already
  been offered, that status word is written a second time.
- Mutant row M22 changes a function that only an assertion calls, and the
  register-bank test kills it by checking that function directly, not by
  making the assertion fire.
- Each multiplier takes about 2 mm2 of cell area because the partial
  products are not Booth-recoded.
- There is no separate codec unit. Compression, decompression and the
  canonical checks run as microcode on ALU operations (range compare, bit
  test, sign-bit clear and the result write that inserts the sign).
- The microcode ROM, a combinational constant table, carries no assertions
  of its own. The sequencer checks the stored scoreboard mask of every word
  it loads against the mask decoded from the word.
