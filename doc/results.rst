.. ===========================================================================
.. results.rst : measured cycles, synthesis, layout and verification
.. ===========================================================================

#############################
Badile-ECP results datasheet
#############################

This datasheet gives the measured figures of release 1.5 of the block, its
cycle counts, synthesis, layout, gate-level tests and verification, and its
known issues. Each figure names the make target or script command that
measured it. The cycle targets are those of the interface datasheet
(``doc/interface.rst``, section 12) and the budgets of the architecture.

1. Cycles
=========

1.1 COMMIT2, VARMUL and aborts
------------------------------

The figures below are the ``MEASURED`` lines of the ``make test`` of one
``.ci/run`` of the final tree of release 1.4.1 (commit cc5e5c4), which gave
the same figures as a ``make test JOBS=2`` of the RTL before the last two
changes of the register bank (commit 71acde7), from
the logs of the top-level tests ``timing`` (in the group ``group_spans``),
``varmul_span_ed``, ``varmul_span_jj``, ``batch_claims``, ``hash_span``,
``ped_span``, ``abort_tail`` and ``abort_hardened``, with the hardening on. Compute cycles are
the status-word count. The span runs from descriptor accepted to status
written at the ports. Spans under backpressure vary from run to run, and
the figures are those of one run. Release 1.4.2 leaves every Ed25519 and
Jubjub routine as it was (the ROM words of those routines are unchanged and
``python3 scripts/gen_ucode.py --check`` prints the same counts), and its
``make test ONLY=top_group_spans,top_varmul_span_ed,top_varmul_span_jj``,
with Pallas jobs in the background loop, measured the same compute counts
and idle spans. The rows of the loaded spans marked 1.4.2 are from that run.

For the loaded spans, context 1 runs a background loop of real jobs
(VARMUL, COMMIT2, COMMITN with one to eight bases, REDUCE, HASH and
PEDHASH of random shape in turn, every other one on Pallas,
each checked against the reference model, on slots built by the test) under
the same backpressure as the measured jobs. The loop starts before the
first measured job is accepted and stops after the last one has ended, and
the test fails if any gap between two of its jobs inside a measured span is
over 64 cycles. The longest gap seen was 27 cycles (23 in release 1.4.2).
In the run of release 1.4.2, Pallas jobs ran inside 12 of the 14 measured
COMMIT2 spans and all 4 measured VARMUL spans; a background VARMUL can cover
a whole COMMIT2 span, and the test requires a Pallas job inside at least one
span of each group.

The counts, spans and abort times of both Edwards curves are listed below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Ed25519
     - Jubjub
     - Target
   * - COMMIT2 compute cycles
     - 10,189
     - 10,350
     -
   * - COMMIT2 span, idle
     - 10,224
     - 10,385
     -
   * - COMMIT2 span, other context running jobs, four start phases
     - 10,288
     - 10,405
     - at most 11,000
   * - the same, Pallas jobs in the background loop (1.4.2)
     - 10,280
     - 10,405
     - at most 11,000
   * - COMMIT2 span, random AXI backpressure, other context running jobs
     - 10,277
     - 10,417
     - at most 11,000
   * - the same, Pallas jobs in the background loop (1.4.2)
     - 10,281
     - 10,412
     - at most 11,000
   * - COMMIT2 span, 30 % stalls, other context reading 64 BATCH records (test ``batch_claims``)
     - 10,279
     - 10,421
     - at most 11,000
   * - COMMIT2 span, 30 % stalls, other context streaming a 65,535-byte HASH (test ``hash_span``)
     - 10,283
     - 10,413
     - at most 11,000
   * - COMMIT2 span, 30 % stalls, other context running PEDHASH jobs (test ``ped_span``)
     - 10,274
     - 10,403
     - at most 11,000
   * - VARMUL compute cycles
     - 35,421
     - 34,290
     -
   * - VARMUL span, idle
     - 35,456
     - 34,325
     - at most 36,000
   * - VARMUL span, random AXI backpressure, other context running jobs
     - 35,492
     - 34,340
     - at most 36,000
   * - the same, Pallas jobs in the background loop (1.4.2)
     - 35,486
     - 34,346
     - at most 36,000
   * - abort to aborted status written (test ``timing``)
     - 12
     - 12
     - at most 64
   * - abort while the scalars are blinded, to idle (test ``abort_hardened``)
     - 15 to 20
     - 17 to 23
     - at most 64
   * - abort of VARMUL in its final inversion, to idle (test ``abort_tail``)
     - 21 to 25
     - 17 to 24
     - at most 64
   * - abort of PEDHASH with eight segments, to idle (test ``ped_span``)
     - 21
     - 18
     - at most 64

On Pallas, test ``pallas_abort`` measured the aborts below (seeds 1, 7 and 23,
both contexts), against the same bound of 64 cycles. The abort reached the
ABORTED status write in 12 to 15 cycles in every case.

.. list-table::
   :header-rows: 1

   * - Abort of a Pallas job, to idle
     - Cycles
   * - COMMIT2 in its operand read, with the entropy held, in the blinding, in the comb or in the final inversion
     - 15 to 24
   * - BUILD at half its count
     - 17 to 20
   * - PEDHASH in its comb
     - 17 to 23

Every span meets its target. The first operand read of every mode now
leaves in the cycle the context starts its fetch, one cycle earlier than in
release 1.3, which shortened every idle span by four cycles. The status-word counts showed zero spread over random inputs, rho
at both extremes, all four start phases and the other context's load, and
the idle span showed zero spread (tests ``timing``, ``varmul_span_ed`` and
``varmul_span_jj``). Every top-level test also compares each job's count with
the earlier jobs of the same mode, curve and base count in either context.
Waiting for entropy lengthens the span by the wait and leaves the count
unchanged (test ``entropy_stall``).

1.2 BATCH
---------

BATCH computes on the base count n rounded up to a multiple of four, so its
compute count is a constant per curve and padded count (n = 1 to 4 share one
count, as do 61 to 64). The counts below are
the status-word counts of ``make test ONLY=top_batch_model_ed,top_batch_model_jj``
(test ``batch_model``, ``MEASURED`` lines), with n = 32 and n = 63 from one run of
the same test with ``+batch_long=1``, which CI leaves out. Every count showed
zero spread over its jobs, both contexts, random and corner scalars and the
other context's load, and ``python3 scripts/gen_ucode.py --check`` gives one
cycle less for each (its count ends at the last write). The architecture's
budget for 64 bases is about 250,000 cycles on Ed25519 and 275,000 on
Jubjub, and a count above 300,000 fails the test. Both curves stay below
300,000 and miss the budget (section 6).

.. list-table::
   :header-rows: 1

   * - Bases n
     - Ed25519
     - Jubjub
   * - 1
     - 40,474
     - 44,218
   * - 2
     - 40,474
     - 44,218
   * - 8
     - 55,194
     - 61,085
   * - 16
     - 84,634
     - 94,817
   * - 32
     - 143,514
     - 162,281
   * - 64
     - 261,274
     - 297,209

The phases of a 64-base batch take the cycles below, as printed by
``python3 scripts/gen_ucode.py --check``, against the architecture's
estimates for Ed25519.

.. list-table::
   :header-rows: 1

   * - Phase
     - Ed25519
     - Jubjub
     - Estimate
   * - reduction of the scalars
     - 967
     - 967
     - about 600
   * - decompression, four chains interleaved
     - 81,858
     - 116,195
     - about 78,000 (Jubjub about 102,000)
   * - tables 2P to 8P
     - 13,890
     - 13,889
     - about 14,000
   * - normalization, one shared inversion
     - 24,876
     - 25,682
     - about 21,000
   * - main loop, 64 windows
     - 134,549
     - 134,549
     - about 131,000
   * - finish
     - 5,133
     - 5,926
     - about 5,200

An abort ended a BATCH within 16 to 32 cycles in every phase (intake,
decompression, main loop, finish and the wait for the batch area, test
``batch_abort`` and ``batch_claims``), against the bound of 64, and the other
context's waiting batch read its first record 9 to 12 cycles after the abort.

1.3 HASH
--------

HASH counts 50 cycles per 128-byte block of prefix and message, and the
58 cycles of the REDUCE routine when the result goes to memory, so its
compute count is a constant per curve, output kind and block count. The
figures below are the ``MEASURED`` lines of ``make test
ONLY=top_hash_model_ed,top_hash_model_jj,top_hash_span,top_hash_span_line``,
the same on both curves, with the budgets of the architecture. Every count
showed zero spread over the data, the prefix, random backpressure and both
contexts. The spans were measured with an idle other context, a memory that
never stalls and entropy always offered.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
     - Budget
   * - one block to a scalar in memory, compute count
     - 108
     - at most 150
   * - one block with a 64-byte prefix to a key slot, compute count
     - 50
     - at most 60
   * - 65,535 bytes (512 blocks) to a scalar, compute count
     - 25,658
     - at most 27,000
   * - 65,535 bytes with a 32-byte prefix (513 blocks) to a key slot, compute count
     - 25,650
     -
   * - span of that job at a read latency of 32 cycles
     - 25,710
     - at most the count plus 100
   * - span of 8 KiB starting 32 bytes off a 64-byte line to a scalar (count 3,258), latency 8, context 0 / 1
     - 3,310 / 3,307
     - at most the count plus 100
   * - the same, latency 16, context 0 / 1
     - 3,326 / 3,323
     - at most the count plus 100
   * - the same, latency 32, context 0 / 1
     - 3,358 / 3,355
     - at most the count plus 100
   * - COMMIT2 span, 30 % stalls, other context streaming a 65,535-byte HASH, Ed25519 / Jubjub
     - 10,283 / 10,413
     - at most 11,000

Release 1.3 missed the 8 KiB budget in context 1 by one cycle, because the
first block needs three bursts (4, 8 and 4 of its beats) and the third
waited for the first under the limit of two reads per context (finding
RH1). The first message read now leaves in the cycle the context starts the
fetch, the manager grants a context's next read in the cycle that the last
beat of one of its reads is taken, and a block starts in the cycle after its
last beat is written. Context 0 now meets the budget with no cycle to spare
(section 6).
An abort ended a HASH within 18 to 23 cycles in the message stream, the
final block and the REDUCE routine (test ``hash_errors``), and the hash unit
held only zeros 5 to 8 cycles after the abort.

1.4 PEDHASH
-----------

PEDHASH runs COMMITN's routine, so its compute count is a constant per
curve and base count n = S + c and equals COMMITN's. Release 1.4 took two
cycles per base more, for the product of the N magnitudes that release 1.4.1
removed. The counts below are the ``MEASURED`` lines of
``make test ONLY=top_ped_span`` (test ``ped_span``), and ``python3
scripts/gen_ucode.py --check`` prints the same figures. Every count showed
zero spread over the data, N within S, the source of r, the output kind,
both contexts and the other context's load (tests ``ped_span``, ``ped_model``,
``ped_sapling``). The budget is COMMITN's count for n bases plus 300.

.. list-table::
   :header-rows: 1

   * - n = S + c
     - Ed25519
     - COMMITN, Ed25519
     - Jubjub
     - COMMITN, Jubjub
   * - 1
     - 8,838
     - 8,838
     - 9,151
     - 9,151
   * - 2
     - 11,952
     - 11,952
     - 11,881
     - 11,881
   * - 3
     - 15,064
     - 15,064
     - 14,609
     - 14,609
   * - 4
     - 18,178
     - 18,178
     - 17,339
     - 17,339
   * - 5
     - 21,290
     - 21,290
     - 20,067
     - 20,067
   * - 6
     - 24,404
     - 24,404
     - 22,797
     - 22,797
   * - 7
     - 27,516
     - 27,516
     - 25,525
     - 25,525
   * - 8
     - 30,630
     - 30,630
     - 28,255
     - 28,255

The two Sapling jobs and the spans are listed below, with the budgets of the
architecture. The idle spans were measured with an idle other context, no
stalls, read and write latencies of 32 cycles and entropy always offered.
Each is a constant within its context, and context 1's is one cycle longer,
because each context starts its compute phase in its own frame phase.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
     - Budget
   * - note commitment on Jubjub (582 bits, S = 4, c = 1, u output), compute count
     - 20,067
     - at most 20,500
   * - Merkle-tree hash on Jubjub (516 bits, S = 3, c = 0, u output), compute count
     - 14,609
     - at most 15,000
   * - note commitment, r from memory (14 beats), idle span, context 0 / 1
     - 20,201 / 20,202
     - at most the count plus 250
   * - note commitment, r from a key slot (10 beats), idle span, context 0 / 1
     - 20,197 / 20,198
     - at most the count plus 250
   * - Merkle-tree hash (9 beats), idle span, context 0 / 1
     - 14,739 / 14,740
     - at most the count plus 250
   * - Ed25519, S = 8, c = 0, 24 beats from 24 bytes into a line, idle span, context 0 / 1
     - 30,800 / 30,801
     - at most the count plus 250
   * - Ed25519, S = 1, c = 1, 5 beats from 40 bytes into a line, idle span, context 0 / 1
     - 12,078 / 12,079
     - at most the count plus 250

An abort ended a PEDHASH within 18 to 24 cycles in the operand read, the
segment scalars, the comb and the final inversion (tests ``ped_errors`` and
``ped_span``).

1.5 Pallas
----------

Pallas runs every mode. The figures below are the ``MEASURED`` lines of ``make test
ONLY=top_pallas_commit,top_pallas_pedhash,top_pallas_scalar,top_pallas_validate``,
and the model prints the same counts. Every count showed zero spread over
the data, both contexts and the other context's load, and the PEDHASH
counts equal COMMITN's for n = S + c. REDUCE and HASH take the counts of
the other curves (58 for REDUCE, 108 for a one-block HASH to a scalar).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
     - Budget
   * - COMMIT2 compute count
     - 13,283
     -
   * - COMMIT2 span, idle
     - 13,318
     -
   * - COMMIT2 span, 30 % stalls, other context running jobs
     - 13,381
     - at most 15,000
   * - COMMITN compute count, n = 1 / 2 / 8
     - 11,939 / 18,029 / 54,563
     -
   * - PEDHASH compute count, S = 1 and c = 0 / S = 1 and c = 1 / S = 2 and c = 1 / S = 3 and c = 1
     - 11,939 / 18,029 / 24,117 / 30,207
     - at most COMMITN's for n = S + c plus 300
   * - VALIDATE compute count
     - 4,853
     -
   * - BUILD compute count
     - 60,362
     -

A Pallas COMMIT2 column takes 462 cycles for its 104 products, against 416
at the slot bound.

Release 1.5 adds VARMUL and BATCH on Pallas. The figures below are the
``MEASURED`` lines of ``make test
ONLY=top_pallas_varmul,top_pallas_varmul_rows,top_pallas_varmul_abort,top_pallas_batch,top_pallas_batch_claims,top_pallas_batch_abort``
on the release tree, and ``python3 scripts/gen_ucode.py --check`` gives the
same counts one cycle lower, because it counts to the last write landed.
Every count showed zero spread over the data and both contexts.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
     - Budget
   * - VARMUL compute count
     - 39,627
     -
   * - VARMUL span, idle, context 0 / context 1
     - 39,662 / 39,663
     - at most 46,000
   * - abort of a Pallas VARMUL in each phase, to idle
     - 15 to 23
     - at most 64
   * - BATCH compute count, n = 1 to 4 / 5 to 8 / 16
     - 51,877 / 74,533 / 119,845
     -
   * - BATCH compute count, n = 64 (``gen_ucode.py --check``, not run at the
       top level)
     - 391,716
     - at most 400,000
   * - abort of a Pallas BATCH in each phase, to idle
     - 16 to 23
     - at most 64

The microcode check prints the phases of a Pallas BATCH below
(``python3 scripts/gen_ucode.py --check --only MODE_BATCH``).

.. list-table::
   :header-rows: 1

   * - n
     - Reduction
     - Decompression
     - Tables
     - Normalization
     - Main loop
     - Finish
     - Total
   * - 1
     - 67
     - 6,048
     - 1,170
     - 5,838
     - 33,941
     - 4,812
     - 51,876
   * - 8
     - 127
     - 12,092
     - 2,338
     - 7,014
     - 48,149
     - 4,812
     - 74,532
   * - 16
     - 247
     - 24,180
     - 4,674
     - 9,366
     - 76,565
     - 4,812
     - 119,844
   * - 32
     - 487
     - 48,356
     - 9,346
     - 14,070
     - 133,397
     - 4,812
     - 210,468
   * - 64
     - 967
     - 96,708
     - 18,690
     - 23,478
     - 247,061
     - 4,812
     - 391,716

The 64-base Pallas BATCH runs at the top level with ``make sim-run
TEST_F=dv/top/files.f TEST_TOP=tb_top TEST_OBJ=build/test/top_tb_top
TEST_ARGS="+test=pallas_batch +batch_long=1"``, outside CI. It has not been
run, so the 64-base count rests on the microcode simulator, whose counts for
n = 1 to 16 the top-level tests confirm.

1.6 Routines and schedules
--------------------------

The compute cycles of every routine are constants. The table below is
printed by the instruction-level model (``python3 scripts/gen_ucode.py
--check``), and the top-level tests measured the same COMMIT2 and VARMUL
figures in the status words. Each blinded scalar takes 40 cycles of
blinding in the scalar unit.

.. list-table::
   :header-rows: 1

   * - Job
     - Ed25519
     - Jubjub
     - Pallas
   * - REDUCE
     - 58
     - 58
     - 58
   * - COMMIT2
     - 10,189
     - 10,350
     - 13,283
   * - COMMITN, 1 base
     - 8,838
     - 9,151
     - 11,939
   * - COMMITN, 2 bases
     - 11,952
     - 11,881
     - 18,029
   * - COMMITN, 8 bases
     - 30,630
     - 28,255
     - 54,563
   * - PEDHASH, 1 base
     - 8,838
     - 9,151
     - 11,939
   * - PEDHASH, 8 bases
     - 30,630
     - 28,255
     - 54,563
   * - VARMUL
     - 35,421
     - 34,290
     - 39,627
   * - VALIDATE
     - 20,310
     - 21,762
     - 4,853
   * - BUILD
     - 67,319
     - 67,495
     - 60,362

The lone point schedules, inversions, square roots and VARMUL pieces take
the cycles below, from the first issue to the last result, as printed by the
same model (``python3 scripts/gen_ucode.py --check``, table ``schedule``).
Inside the job routines they overlap with other work, so a job is not the
sum of them. VARMUL runs 16 spread groups. A group is six k windows and
three l windows on Ed25519, five k and three l windows on Jubjub. Ed25519
then runs its last 16 l windows as 16 tail steps of its final inversion,
where each step raises the running power to 2^15 and multiplies it by
z^(2^15 - 1) beside one l window. Jubjub's p - 2 has no such run of equal
steps, so its final inversion is one unrolled chain of 300 products, and
its last 16 l windows are placed at equal shares of that chain, in gaps
that never delay the chain's next product. The split is described in
``doc/microcode.rst``.

.. list-table::
   :header-rows: 1

   * - Schedule
     - Ed25519
     - Jubjub
   * - mixed addition with an affine-Niels entry (madd)
     - 49
     - 49
   * - doubling (dbl)
     - 46
     - 46
   * - full addition with a cached entry (add)
     - 47
     - 47
   * - one k window, alone
     - 226
     - 226
   * - k and l tables of P
     - 842
     - 842
   * - spread group of VARMUL
     - 1,559
     - 1,338
   * - tail step of VARMUL (inversion step and l window)
     - 294
     -
   * - tail of VARMUL (unrolled inversion and 16 l windows)
     -
     - 5,419
   * - inversion by the fixed addition chain
     - 4,770
     - 5,563
   * - square root of u/v
     - 4,864
     - 6,318

On Pallas the same model gives the schedules below, each alone, from the
first issue to the last result. The square root is of x^3 + 5 alone, and
both long exponents run as a chain of squarings with a second chain for the
low part beside it (``doc/microcode.rst``, section 10).

.. list-table::
   :header-rows: 1

   * - Schedule
     - Pallas
   * - full addition, complete a = 0 formula (12 products)
     - 81
   * - mixed addition with an affine entry (11 products)
     - 82
   * - doubling (8 products)
     - 58
   * - inversion by the fixed chain for p - 2
     - 4,590
   * - square root, windowed Tonelli-Shanks
     - 4,750
   * - decompression (range check, x^3 + 5, square root, sign)
     - 4,833

2. Synthesis
============

One multiplier synthesized alone (``make synth-mul``, IHP SG13G2 slow corner,
1.08 V, 125 C, 12.5 ns) has a worst setup slack of +1.885 ns with 188,899
cells and 2.09 mm2 of cell area with six moduli (release 1.4.1: +1.475 ns,
180,367 cells, 2.0 mm2).

The whole design with all eight table slots was synthesized by ``make synth``
on the same corner, with the SRAM macros' own slow-corner timing, one
12.5 ns clock and 5.0 ns maximum and 0.5 ns minimum delays on every data
port (``syn/bdl_ecp_top.sdc``). The reset input has no delay, since it enters
through the reset synchronizer. The synthesis tool's timing estimates the
length of every wire from the area of the netlist it times, so the same
gates timed inside the 16.8 mm2 top get longer wires than in the 2.0 mm2
multiplier alone. Release 1.3 reported +0.018 ns for a multiplier path that
``make synth-mul`` timed at +1.475 ns, and that gap came from the wires alone
(finding RH4). ``make synth`` therefore times each unit of the top alone from
the top's netlist, with wires from that unit's own area, and the paths
between units in the whole netlist, and fails on the lesser of the two
slacks. It prints the slack of the whole netlist as well. The slacks below
are those of the netlist with ideal clocks, from one run of ``make synth
JOBS=2`` on the RTL of release 1.5.1 (commit 80b8fed), on a machine that ran
other work on its other cores. Release 1.5 gave +1.411 ns between units,
+1.406 ns inside them, +0.288 ns on the whole netlist, 1,077,077 cells,
70,577 registers and 18.05 mm2 (commit ca259f1), and a run of 5a53daf,
which lacks only the lost-grant term of the clearing cycles, gave +1.424 ns
between units. The path between units that now limits the slack, from the
job decode of context 0 to the slot masks of the table unit, does not run
through the logic that release 1.5.1 changed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
     - Target
   * - Worst setup slack (``make synth``, lesser of the two below)
     - +0.712 ns
     - at least 0
   * - inside units, each timed alone
     - +1.406 ns (multiplier, reduced word to settled word)
     -
   * - between units, whole netlist
     - +0.712 ns (job decode of context 0 to the slot masks of the table unit)
     -
   * - whole netlist, every path, for reference
     - +0.288 ns, total negative 0
     -
   * - Cells
     - 1,076,436
     -
   * - Registers
     - 70,579
     -
   * - Area, cells and macros
     - 18.05 mm2
     -

The multiplier path that the whole netlist times at +0.184 ns is the one
that ``make synth-mul`` times at +1.475 ns and the unit timing at +1.404 ns,
with the same gates. Only the paths between units keep the wires of the
whole area, which is pessimistic for units that abut. Release 1.4.1 gave
+0.522 ns between units and +0.184 ns on the whole netlist, on the
multiplier path that release 1.4.2 shortened with its one-hot modulus
select. Pallas adds about 0.75 mm2: the multipliers' six moduli, the
register banks' third set of curve constants, the wider scalar units, the
second set of square-root tables in the ALUs and the longer ROM.

The units keep their hierarchy, so each is reported with its own cells. The
area of each unit, summed over its instances, is given in the table below
for release 1.4.2 (commit a45198d). The run of release 1.5 prints the same
table in its log and was not copied here.
The ring's read side (``bdl_ring_fetch``) is counted in the ring, and the
context's job decode, intake, HASH control and segment decoder
(``bdl_ctx_job``, ``bdl_ctx_intake``, ``bdl_ctx_hash``, ``bdl_segdec``) in the
context controller.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Registers
     - Area (um2)
   * - multiplier (``bdl_mont_mul``)
     - 2
     - 406,556
     - 11,384
     - 4,363,522
   * - table RAM with macros, slot claims, masks and the batch-area grant (``bdl_comb``)
     - 1
     - 5,698
     - 532
     - 5,207,897
   * - register bank with the curve-constant registers and the products in flight (``bdl_frf``)
     - 2
     - 150,006
     - 16,796
     - 2,149,853
   * - context controller with its job decode, intake, HASH control, segment decoder and engine glue (``bdl_ctx``)
     - 2
     - 90,907
     - 11,734
     - 1,274,756
   * - hash unit (``bdl_hash``)
     - 2
     - 78,240
     - 9,926
     - 1,141,172
   * - scalar unit with blinding (``bdl_scalar``)
     - 2
     - 62,688
     - 9,830
     - 980,947
   * - microcode ROM (``bdl_ucode_rom``)
     - 1
     - 117,736
     - 0
     - 1,026,384
   * - modular ALU (``bdl_alu``)
     - 2
     - 59,148
     - 1,202
     - 591,566
   * - key slots with the HASH reservations (``bdl_keyslot``)
     - 1
     - 36,698
     - 4,262
     - 527,493
   * - descriptor ring (``bdl_ring``)
     - 2
     - 13,156
     - 2,592
     - 219,774
   * - memory-op unit (``bdl_memop``)
     - 2
     - 5,164
     - 620
     - 71,021
   * - sequencer (``bdl_pseq``)
     - 2
     - 3,629
     - 754
     - 62,488
   * - slot scheduler (``bdl_slot_sched``)
     - 1
     - 5,339
     - 346
     - 59,259
   * - top level with the glue, bus, fault and reset units
     - 1
     - 4,014
     - 12
     - 28,515
   * - AXI4 manager (``bdl_axi_mgr``)
     - 1
     - 1,312
     - 317
     - 24,503
   * - register port (``bdl_csr``)
     - 1
     - 1,519
     - 258
     - 24,244
   * - table builder (``bdl_tbuild``)
     - 2
     - 497
     - 4
     - 4,736

The curve-constant registers of release 1.4.1 add 1,433 kept flops and 44
kept copies of the job curve to each register bank, and the products in
flight add 101 flops, about 0.12 mm2 a context in all. The operand beat
register adds 74 flops to each context controller. With three curves the
bank holds 2,064 constant flops and 44 two-bit copies of the curve, and the
copies of the operand selects add 56 flops a bank.

The microcode ROM holds the scoreboard mask of every word beside the word,
so the sequencer loads the mask without decoding it after the lookup. It
grew from about 2,400 to 4,012 words with the hardened routines, to 4,017
words with the VARMUL tail of release 1.1.1, to 6,288 words with BATCH,
whose address is 13 bits wide, to 7,542 words with the unrolled Jubjub
inversion under the l tail, and to 7,610 words with the PEDHASH routines,
and shrank to 7,574 words when PEDHASH took COMMITN's routine.
The batch area adds 1,664 rows to the table RAM, built from two 2048x64 and
one 1024x64 macro per 64-bit lane and one 4096x8 macro for the parity bits.
HASH adds about 1.15 mm2 in the two hash units. The segment decoder adds
about 11,700 cells and 0.12 mm2 to each context (a synthesis of the decoder
alone), most of it the digit logic of the 504 chunks and the lane select.
Its 519 registers are one per chunk, two for the last chunk's bit count,
the commitment flag, and the length of 11 bits with its load flag.

No layout of the whole design has been run, so these slacks are not a
timing sign-off.

3. Layout
=========

3.1 Units
---------

``make pnr`` lays out the two-slot build (``syn/bdl_ecp_pnr.sv``, configuration
``BDL_CFG_PNR``, a 2,688-row table RAM) on IHP SG13G2 at 12.5 ns. The build
is far larger than one run of the router should take (a synthesis of the
eight-slot top gave 816,325 cells), so it is laid out unit by unit. Each
unit is synthesized alone, placed and routed by the stock
OpenROAD-flow-scripts flow on the ``ihp-sg13g2`` platform from the one
``pnr/config.mk`` and the one ``pnr/constraint.sdc``, and its routed netlist is
proved equal to its RTL by the equivalence checker. ``make pnr
PNR_UNITS="mul comb"`` runs a subset, on up to four cores (``PNR_CORES``).
The synthesis, router and checker commands are listed in ``tools/``.

The units below are laid out. Together they hold every module instance of
the top level, and ``bdl_ecp_top`` itself holds only instances and wires, so
every gate of the build is in one layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances in the build
     - Reason
   * - ``mul``
     - ``bdl_mont_mul``
     - ``u_mul0``, ``u_mul1``
     - largest unit, one run covers both copies
   * - ``comb``
     - ``bdl_comb``
     - ``u_comb``
     - table RAM with its thirteen SRAM macros (a 2048x64, a 512x64 and a 256x64 per 64-bit lane, one 4096x8 for parity)
   * - ``ctx``
     - ``bdl_ctx``, context 0
     - ``u_ctx0``, ``u_ctx1``
     - job control and the engine (sequencer, register bank and ALU, scalar unit, table builder, memory-op unit); context 1 differs only in its identifier constant
   * - ``rom``
     - ``bdl_ucode_rom``
     - ``u_rom``
     - combinational, timed against a virtual clock
   * - ``bus``
     - ``bdl_bus``
     - ``u_bus``
     - both descriptor rings with their read sides and the AXI4 manager
   * - ``keyslot``
     - ``bdl_keyslot``
     - ``u_keyslot``
     - eight 512-bit key registers and the HASH destination reservations
   * - ``csr``
     - ``bdl_csr``
     - ``u_csr``
     - register port and interrupts
   * - ``sched``
     - ``bdl_slot_sched``
     - ``u_sched``
     - die enlarged to 900 um for its 3,286 pins
   * - ``fault``
     - ``bdl_fault``
     - ``u_fault``
     - smallest core that the power ring allows
   * - ``rstsync``
     - ``bdl_rst_sync``
     - ``u_rst_sync``
     - its reset input stays untimed
   * - ``glue``
     - ``bdl_glue``
     - ``u_glue``
     - the descriptor hand-off check, the entropy arbiter and the fault cause vector, all combinational, on a 200 um die for its 554 pins
   * - ``hash``
     - ``bdl_hash``
     - ``u_hash0``, ``u_hash1``
     - BLAKE2b core and block buffers of one context, the same for both

3.2 Port budget
---------------

The units share one port budget, so that a path from a register of one
unit to a register of its neighbour fits one period when the two are
joined. Every time counts from the clock edge at the unit's clock port. An
output must be valid by its valid time, and the neighbour's input arrives
one wire allowance later. The top level must therefore bring the clock to
every unit's clock port at the same time, and any skew between unit clock
ports must come out of the wire allowance. The allowance holds for units
that abut. For hold no wire delay is assumed, so an output must hold for
0.2 ns after the edge and an input may change 0.2 ns after it. The same
figures apply at the ports of the block, but for ``entropy_ready_o``, which
passes through the glue and is valid by 7.5 ns.

The figures of the budget are the variables below, which ``pnr/constraint.sdc``
sets once.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Variable
     - Value
   * - clock period
     - ``clk_period``
     - 12.5 ns
   * - output valid, ordinary port (T_out)
     - ``out_valid``
     - 4.5 ns
   * - wire allowance between two units (W)
     - ``wire_delay``
     - 0.5 ns
   * - input arrival, ordinary port
     - ``in_arrive``
     - 5.0 ns
   * - output valid, register port that starts a path through a feed-through
     - ``early_valid``
     - 1.5 ns
   * - input arrival from such a port
     - ``early_arrive``
     - 2.0 ns
   * - output hold and earliest input arrival
     - ``hold_valid``
     - 0.2 ns
   * - late derate of data paths in unit synthesis, removed for the reports
     - ``PNR_DERATE``
     - 1.30

A feed-through is a path from an input of a unit to one of its outputs
with no register between. Each path through one or more of them gets its
own split of the period, and only its ports differ from the ordinary
budget. The splits are listed below as the time each port is valid
(outputs) or arrives (inputs), in ns after the edge.

.. list-table::
   :header-rows: 1

   * - Path
     - Split
   * - microcode lookup
     - context ``rom_addr_o`` 3.0, ROM ``addr_i`` 3.5, ROM ``word_o``, ``sb_o`` and ``illegal_o`` 8.5 (5.0 ns in the ROM), context ``rom_word_i``, ``rom_sb_i`` and ``rom_illegal_i`` 9.0, which leaves 3.5 ns to the context's registers
   * - multiplier forwarding
     - multiplier ``rsp_o`` 1.75, scheduler ``mul_rsp_i`` 2.25, scheduler ``ctx_rsp_o`` 4.5, context ``mul_rsp_i`` 5.0, context ``mul_o`` 8.75, scheduler ``ctx_mul_i`` 9.25, scheduler ``mul_req_o`` 10.0, multiplier ``req_i`` 10.5
   * - table claim
     - key slots ``rd_valid_o`` 4.0, context ``key_valid_i`` 4.5, context ``claim_o`` 5.75, table ``claim_i`` 6.25, table ``claim_o`` 8.25, context ``claim_i`` 8.75
   * - key read
     - key slots ``rd_data_o`` 5.5, context ``key_data_i`` and hash unit ``job_i`` 6.0
   * - HASH reservation
     - context ``key_res_o`` 5.75, key slots ``res_i`` 6.25, key slots ``res_busy_o`` 8.25, context ``key_busy_i`` 8.75
   * - issue rule
     - context ``sb_o``, ``eb_busy_o`` and ``ram_busy_o`` 3.0, scheduler ``sb_i``, ``eb_busy_i`` and ``ram_busy_i`` 3.5, scheduler ``issue_o`` 6.0, context ``issue_i`` 6.5
   * - frame phase and abort
     - scheduler ``phase_o`` and bus ``abort_o`` 1.5, every ``phase_i`` and context ``abort_i`` 2.0
   * - glue and ring gate
     - glue outputs and bus ``done_ready_o`` 7.5, fault ``fault_i`` and context ``done_ready_i`` and ``entropy_valid_i`` 8.0

The table claim and the key read start at registers of the key slots,
which take their read selects from the descriptor that the ring offers in
the cycle the context takes it. The selects are therefore ordinary inputs
of the key slots, and the key and valid bit seen in the context's start
cycle are those of that cycle.

For every net of ``bdl_ecp_top``, the input time of each load is exactly the
output time of its driver plus 0.5 ns, and every feed-through has a
positive share between its input and output times.

The feed-throughs are found by ``make pnr-ports``, which times each unit's
synthesized netlist in OpenSTA at the slow corner with zero port delays
and no wires, and lists every input that reaches an output without a
register. They are listed below with that delay. The rows of the context and
the ROM are those of the netlists of release 1.4.1, and the others those of
the units' last layouts. The multiplier forwarding through the context fell
from 1.65 to 0.49 ns, because the forward select now comes from a register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Input
     - Outputs
     - Delay (ns)
   * - ``rom``
     - ``addr_i``
     - ``word_o``
     - 2.52
   * - ``rom``
     - ``addr_i``
     - ``sb_o``
     - 2.43
   * - ``rom``
     - ``addr_i``
     - ``illegal_o``
     - 1.13
   * - ``ctx``
     - ``mul_rsp_i``
     - ``mul_o``
     - 0.49
   * - ``ctx``
     - ``phase_i``
     - ``ram_req_o``
     - 1.04
   * - ``ctx``
     - ``phase_i``
     - ``ram_busy_o``
     - 0.22
   * - ``ctx``
     - ``abort_i``
     - ``key_res_o``
     - 0.58
   * - ``ctx``
     - ``abort_i``
     - ``claim_o``
     - 0.55
   * - ``ctx``
     - ``abort_i``
     - ``release_o``
     - 0.51
   * - ``ctx``
     - ``key_valid_i``
     - ``claim_o``
     - 0.31
   * - ``ctx``
     - ``key_valid_i``
     - ``key_res_o``
     - 0.18
   * - ``sched``
     - ``sb_i``
     - ``mul_req_o``, ``issue_o``
     - 2.74
   * - ``sched``
     - ``eb_busy_i``, ``ram_busy_i``
     - ``mul_req_o``, ``issue_o``
     - 2.37
   * - ``sched``
     - ``mul_rsp_i``
     - ``ctx_rsp_o``
     - 1.00
   * - ``sched``
     - ``ctx_mul_i``
     - ``mul_req_o``
     - 0.19
   * - ``comb``
     - ``drop_i``
     - ``claim_o``
     - 1.62
   * - ``comb``
     - ``claim_i``
     - ``claim_o``
     - 0.88
   * - ``keyslot``
     - ``res_i``
     - ``res_busy_o``
     - 0.78
   * - ``bus``
     - ``ring_cfg_i``
     - ``done_ready_o``
     - 0.53
   * - ``glue``
     - ``desc_i``, ``desc_valid_i``, ``desc_ready_i``
     - ``fault_o``
     - 0.81
   * - ``glue``
     - ``entropy_valid_i``, ``entropy_ready_i``
     - ``entropy_valid_o``, ``entropy_ready_o``
     - 0.21
   * - ``glue``
     - ``ctx_fault_i``, ``mask_fault_i``, ``comb_fault_i``, ``ring_fault_i``, ``axi_fault_i``, ``csr_fault_i``
     - ``fault_o``
     - 0.17

The ``mul``, ``csr``, ``fault`` and ``rstsync`` units have none.

3.3 Results
-----------

A run passes when every net is routed, the router reports no DRC violation,
the worst setup and hold slacks are not negative at either corner, and the
routed netlist is proved equal to the RTL. The layout repairs setup with a
0.1 ns margin and hold with a 0.2 ns margin at two corners, slow (1.08 V,
125 C) and fast (1.32 V, -40 C, macros -55 C). The table unit repairs hold
with a 0.3 ns margin, because its first layout of release 1.1 left one SRAM
data pin 18 ps short of the macro's 0.98 ns hold time at the slow corner.
The context repairs hold with a 0.1 ns margin and has its clock port at the
middle of the top edge of its die (``pnr/pins.tcl``); the reasons are given
below the table. Fill cells are used without decap cells. The reset input is
untimed until placement has buffered it, and a hook restores its recovery
and removal checks before the clock tree is built.

``scripts/pnr_report.py`` reads the reports of each run and prints the table
below. It fails on a missing or unparsed section and on a run that does not
pass. The input and output columns give the worst setup slack at the slow
corner of the paths that start at an input port and of those that end at
an output port. The commit column names the commit that each unit was
synthesized and laid out from, with a plus sign where ``rtl/``, ``syn/`` or
``pnr/`` held uncommitted changes at the time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Cell area (um2)
     - Util.
     - Setup slow
     - Hold slow
     - Setup fast
     - Hold fast
     - Input slow
     - Output slow
     - DRC
     - Unrouted
     - Equal
     - Result
   * - mul
     - 2f62a5ed4f
     - 198,176
     - 2,167,522
     - 47%
     - +0.111
     - +0.176
     - +1.086
     - +0.160
     - +0.111
     - +0.335
     - 0
     - 0
     - yes
     - pass
   * - comb
     - 2f62a5ed4f
     - 11,179
     - 3,199,436
     - 63%
     - +0.040
     - +0.370
     - +1.242
     - +0.251
     - +0.198
     - +0.040
     - 0
     - 0
     - yes
     - pass
   * - ctx
     - 1f72c21ba1
     - 229,414
     - 2,898,676
     - 50%
     - +0.143
     - +0.087
     - +0.823
     - +0.126
     - +0.143
     - +0.143
     - 0
     - 0
     - yes
     - pass
   * - rom
     - 7e7c066ff3
     - 160,250
     - 1,384,286
     - 49%
     - +0.522
     - +0.848
     - +3.139
     - +0.354
     - +0.522
     - +0.522
     - 0
     - 0
     - yes
     - pass
   * - bus
     - 7e7c066ff3
     - 17,501
     - 270,478
     - 52%
     - +0.519
     - +0.301
     - +1.065
     - +0.197
     - +1.413
     - +0.519
     - 0
     - 0
     - yes
     - pass
   * - keyslot
     - f065a13c2a
     - 45,715
     - 593,539
     - 54%
     - +0.898
     - +0.388
     - +1.534
     - +0.199
     - +0.898
     - +0.898
     - 0
     - 0
     - yes
     - pass
   * - csr
     - 5a53dafb19
     - 2,441
     - 31,322
     - 60%
     - +1.633
     - +0.231
     - +3.301
     - +0.173
     - +3.088
     - +1.633
     - 0
     - 0
     - yes
     - pass
   * - sched
     - 2f62a5ed4f
     - 10,596
     - 98,201
     - 13%
     - +0.077
     - +0.287
     - +0.472
     - +0.168
     - +0.077
     - +0.077
     - 0
     - 0
     - yes
     - pass
   * - fault
     - 428ac2c255
     - 60
     - 998
     - 7%
     - +3.282
     - +0.281
     - +3.989
     - +0.209
     - +3.958
     - +3.282
     - 0
     - 0
     - yes
     - pass
   * - rstsync
     - 428ac2c255
     - 8
     - 158
     - 1%
     - +3.395
     - +0.527
     - +4.033
     - +0.220
     - none
     - +3.395
     - 0
     - 0
     - yes
     - pass
   * - glue
     - 7e7c066ff3
     - 100
     - 927
     - 4%
     - +0.677
     - +0.464
     - +1.749
     - +0.196
     - +0.677
     - +0.677
     - 0
     - 0
     - yes
     - pass
   * - hash
     - 299f9cacca
     - 40,191
     - 601,250
     - 49%
     - +1.698
     - +0.313
     - +3.326
     - +0.199
     - +1.698
     - +1.740
     - 0
     - 0
     - yes
     - pass

Every unit passes. Release 1.5.1 changed two units, each laid out again by
``make pnr PNR_UNITS=<unit>`` with three or four cores on the 8-core
machine: the context (the batch area held through the clearing cycles,
finding RW1, and its layout settings) and the register port (VERSION). The
other units keep their layouts of earlier releases, whose RTL and settings
release 1.5.1 does not change. The context's RTL is that of commit 80b8fed.

The context's clock tree reaches 20,477 registers, and its insertion delay
is 1.31 to 1.34 ns at the slow corner (the clock tree step's estimate). An
input of any unit may change 0.2 ns after the edge at the clock port, so
each input path to a register of the context must take at least the tree's
insertion delay at the fast corner less 0.2 ns, plus the repair margin, and
the hold repair pads those that are shorter. The input net of the multiplier
response ``mul_rsp_i`` feeds both the forwarding multiplexer to ``mul_o``, a
path without a register, and the register bank's capture flops, and its
input buffer is a delay cell of the hold repair (1.15 ns at the slow
corner). The worst setup path of the layout is that forwarding path, +0.143
ns, and the least hold slack +0.087 ns (slow corner). Both settings of the
context serve this padding: the clock port at the middle of an edge gives a
shorter tree than one at a corner, and the hold margin of 0.1 ns pads less
than 0.2 ns.

In release 1.4.2 the multiplier's first layout (16582fa) missed by 0.01 ns
on its response output, whose registers sit behind the block's deepest clock
tree (RP1). With the split moved by 0.25 ns it passes by 0.111 ns, against
0.030 ns in release 1.4.1. The context was laid out three times. The RTL
before the copies of RP2 passed by 0.006 ns (2f62a5e, 237,684 cells), from
the micro-op word through the fanout of the operand select. With the copies
of RP2 it missed by 0.43 ns (e71a53f) on the key pick (RP3), and with the
copies of RP3 it passes by 0.006 ns (a45198d), its worst path now running
from an operand lane register through one weak inverter to ``mul_o``. That
was the least setup slack of any unit then.

In release 1.1.2 the first layout of the context missed by 0.09 ns on
``mul_o`` and by 0.06 ns on the key select, and both splits then moved 0.25
ns to the context, from the scheduler's operand gate and from the key slot
read, so each path still fits one period.

The hold slacks lie between +0.087 and +0.848 ns. The least is the
context's at the slow corner, under its 0.1 ns repair margin, and several
others, at both corners, are below the 0.2 ns margin of their units, though
none is negative.

3.4 Outside a layout
--------------------

No gate of the two-slot build is outside a layout. ``bdl_ecp_top`` holds
only instances, the nets between them and one alias (``alarm_o``), and the
table masks and slot drops pass between units on plain nets. Still
outside every run are the top-level nets themselves, the clock and reset
distribution to the unit ports, and a floorplan of the units. The budget
assumes that the units abut, so that 0.5 ns covers every net between two
units, and that the clock reaches every unit's clock port at the same
time. No run checks either assumption.

4. Gate level
=============

``make gate`` synthesizes the two-slot top (``syn/bdl_ecp_pnr.sv``,
configuration ``BDL_CFG_PNR``) from the current RTL by the recipe of ``make
synth`` (the same script, SDC, kept units and 3 ns setup margin) and runs the
netlist in the simulator from unknown values, with the PDK's cell models,
timing checks off and the SRAM macros' functional models. It runs outside
CI, and no netlist is committed. The testbench ``dv/gate/tb_gate.sv`` drives
the block at its ports with the bus models of the top-level testbench, and
shares its run-control and register tasks with it through
``dv/common/bdl_tb_control.svh``. It holds seven tests, listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``reset``
     - Some control output is unknown before reset. From the first cycle of reset on, every control output is known: the register port's ready and valid signals, every AXI4 valid and ready, ``entropy_ready_o``, ``irq_done_o``, ``irq_error_o`` and ``alarm_o``. In reset and for the two synchronizer cycles after it, no register ready or response, AXI4 request or entropy ready is high while requests are offered. The held ID read and IRQ_ENABLE write are then served, and a second reset is applied in mid-run.
   * - ``commit2_ed25519``
     - Slot 0 is built from the base point and slot 1 from a public key of the vector file, both contexts at once, with 20 % random stalls on every AXI4 channel. Two COMMIT2 jobs then run at once, hardened as every job is. Scalars (a, 0) must give the vector's public key aB, and two random scalars must give the reference model's result. Both take the same count, and the control outputs stay known throughout.
   * - ``batch4``
     - On Ed25519 and then on Jubjub, the two contexts each queue a BATCH of four records at once, with 20 % random stalls on every AXI4 channel, so that one batch waits for the batch area while the other computes. The bases are random multiples of the generator. In the batch of context 0 the last record cancels the sum of the other three, and the job must end OK with the encoding of the identity. The batch of context 1 has random scalars, two of which together hold every Booth digit from -8 to 8, and must end MISMATCH with the reference model's sum. Status, index byte and result are checked against the model, and both batches of a curve take the same count.
   * - ``hash2``
     - A random key is written into key slot 5 and an old key into key slot 6 through the key window, and KEY_VALID must show both. Both contexts then run a HASH at once, with 20 % random stalls on every AXI4 channel. Context 0 hashes 300 bytes (three blocks) with the personalization ``Zcash_RedJubjubH`` to a Jubjub scalar, which must equal the reference model's digest reduced mod l. Context 1 hashes a 32-byte prefix of slot 5 and 129 bytes (two blocks) into slot 6 on Ed25519 and must leave its result area untouched. Both end OK with compute counts of 50 cycles per block, plus 58 for the REDUCE routine of the scalar output. KEY_VALID must then show slot 6 valid, and a VARMUL of context 1 with key select 0 on slot 6 must give the model's product of a random point and the digest reduced mod l, which depends on every bit of the digest.
   * - ``notecommit``
     - Two Jubjub slots are built from the real Sapling generators G_0 and R, both contexts at once, with 20 % random stalls on every AXI4 channel. The two-slot build holds only two generators, so the test runs the shape of Sapling's note commitment (582 bits, S = 4, c = 1, u output) with its five bases on those two slots, both contexts at once: context 0 with the message and rcm of a note-commitment vector and r read from memory, context 1 with a random message and r from key slot 3, which holds r plus a multiple of l, beside random bytes in operand bytes 0 to 31. Then both contexts run the shape of the Merkle-tree hash (516 bits, S = 3, c = 0, u output). Every operand bit past N is one. Results are checked against the reference model, the counts of each pair must be equal and within the targets, and the control outputs stay known.
   * - ``commit2_pallas``
     - Slot 0 is built from the Pallas generator (-1, 2) and slot 1 from a random Pallas point, both contexts at once, with 20 % random stalls on every AXI4 channel. Both builds must end OK with the same count, and SLOT_CURVE must then show curve 2 for both slots. Two COMMIT2 jobs on Pallas then run at once. Scalars (a, 0) must give the product aG of a multiplication record on the generator from the Pallas vector file, and two random scalars must give the reference model's result. Both end OK with the same count, and the control outputs stay known throughout.
   * - ``varmul_pallas``
     - Both contexts run a Pallas VARMUL at once, with 20 % random stalls on every AXI4 channel: the generator with the scalar of a multiplication record of the Pallas vector file, and a random point with a random scalar against the reference model. Both end OK with the same count, and the control outputs stay known throughout.

The tables are built by real BUILD jobs, not loaded through the RAM models,
so ``commit2_ed25519`` spends 67,400 of its 77,800 cycles on the two builds,
and ``commit2_pallas`` 60,400 of its 74,000.
A stuck register in a multiplier and an alarm register without reset, each
planted by hand in a copy of the netlist of release 1.0, made
``commit2_ed25519`` and ``reset`` fail.

The figures below were measured by one run of ``make gate GATE_SYN_JOBS=2``
on the RTL of release 1.5.1 (commit 80b8fed), on a machine that ran layouts
and other work on its other cores. The slack is that of the synthesized netlist
with ideal clocks, not a timing sign-off.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - two-slot netlist, cells (registers)
     - 1,076,088 (70,392)
   * - worst setup slack reported by synthesis, slow corner
     - +1.057 ns (units alone +1.380, between units +1.057), whole netlist +0.144 ns, total negative 0
   * - synthesis run time
     - 118 s
   * - test ``reset``, run time
     - 3 s
   * - test ``commit2_ed25519``, run time (77,805 cycles)
     - 21 s
   * - test ``batch4``, run time (169,756 cycles)
     - 38 s
   * - test ``hash2``, run time (36,055 cycles)
     - 9 s
   * - test ``notecommit``, run time (102,731 cycles)
     - 27 s
   * - test ``commit2_pallas``, run time (73,976 cycles)
     - 22 s
   * - test ``varmul_pallas``, run time (39,829 cycles)
     - 13 s
   * - BUILD and COMMIT2 compute cycles, Ed25519, on the netlist
     - 67,319 and 10,189
   * - BUILD, COMMIT2 and VARMUL compute cycles, Pallas, on the netlist
     - 60,362, 13,283 and 39,627
   * - BATCH compute cycles for four bases, Ed25519 and Jubjub, on the netlist
     - 40,474 and 44,218
   * - HASH compute cycles on the netlist, three blocks to a Jubjub scalar and two blocks to a key slot
     - 208 and 100
   * - PEDHASH compute cycles on the netlist, note-commitment and Merkle-tree shapes, Jubjub
     - 20,067 and 14,609
   * - rising clock edges from reset release to the first register transfer
     - 4 (two in the synchronizer, one for the port's ready)

Every test passed. Test ``batch4`` runs 5 cycles longer than on release 1.5
(169,751), because the batch that waits for the area is granted it after
the clearing cycles of the other context's batch, and every compute count
is unchanged.

5. Verification
===============

5.1 Tests
---------

``make test`` runs twelve unit testbenches (multiplier, register bank and
ALU, slot scheduler, sequencer, scalar unit with the blinding, memory-op
unit with the table builder, register port with key slots and fault unit,
table RAM with the slot masks, rings with the AXI4 manager, context
controller, hash unit, segment decoder), the self-check of the reference
model against its vector files (``model_check``), the statistics test of the
blinding (``blind_stats``), a random run of the
slot-isolation miter with its property as concurrent SVA (``slot_iso``), and
67 top-level runs, listed with the review findings they cover in
``dv/top/README.rst``. Tests that only
need READY slots as the ground for their checks run in three groups
(``group_spans``, ``group_faults``, ``group_claims``), one run per group, so that
the slots built for one test serve the next. Each test of a group prints its
own PASS line, and any test still runs alone with ``+test=NAME``. Every run
passes, and ``dv/known_issues.txt`` is empty.

New in release 1.4.1 are the top-level test ``mask_failed_start`` in
``group_faults`` (a READY slot with a flipped mask bit, named by COMMIT2 and
COMMITN of both contexts beside an EMPTY slot, a slot being built, a slot of
the other curve and a cleared key slot, must end with SLOT or KEY, no
result, no operand read and no alarm, and the slot stays READY), failing
starts of every claiming mode in the ``ctx`` unit test, the curve-constant
registers with their lag in the ``frf`` unit test, and the segment lanes with
the constant high half in the ``segdec`` test, checked against the hash's
definition mod l. The reference model also holds the Pallas curve
(``dv/model/bdl_ref_pallas_pkg.sv``), with the constants typed in from the
published Pasta definition. ``model_check`` checks that G lies on the curve,
that q G is the identity and that no comb, VARMUL or BATCH table multiple of
a valid base is zero mod q, and compares the model with every record of
``dv/tests/cases/pallas_vectors.txt``. ``dv/scripts/gen_pallas_vectors.py``
writes that file from the curve definition, checks the complete projective
formulas for a = 0 against the affine law, and with ``--check --crate``
compares it with the ``pasta_curves`` crate 0.6.1
(``dv/scripts/pallas_vectors``), which agreed on all 186 records and 58
constants. ``blind_stats`` blinds four keys of each curve 10,000 times and
fails when two keys of Jubjub or of Pallas (with its 160-bit rho) differ in
any comb index bit or VARMUL digit by more than 5 standard deviations, and
prints the Ed25519 bias of review finding DR30 (section 6).

New in release 1.4.2 are six top-level tests of Pallas, run against the
job-level model of Pallas in ``dv/model/bdl_ref_pkg.sv``, in both contexts
and under random backpressure:

- ``pallas_scalar``: REDUCE of 0, q - 1, q, q + 1, 2^512 - 1 and random
  values and the vector file's records, HASH of 0 to 4,100 bytes with and
  without a prefix, counts equal to the other curves'.
- ``pallas_validate``: valid points and every rejected encoding (x = p, x
  above p with and without bit 255, x = 0 with bit 255, the identity,
  non-squares), one VALIDATE count for all, and the descriptors refused
  (a Pallas BATCH of 65 bases, curve 3 and above).
- ``pallas_commit``: BUILD of Pallas slots, COMMIT2 and COMMITN with corner
  scalars and key slots, identity sums (v = r = 0, a and q - a on one slot
  named twice), the homomorphism, slots of other curves in both directions,
  an invalid BUILD, and the COMMIT2 span.
- ``pallas_pedhash``: PEDHASH with S = 1 to 3, hash and commitment, both
  outputs, an identity sum, counts equal to COMMITN's.
- ``pallas_fault`` (review finding DR29): one product of a Pallas COMMIT2
  zeroed in the final inversion, and one in the comb, each ending FAULT with
  the alarm and no result write while the other context's job ends right.
- ``pallas_abort``: aborts of Pallas COMMIT2 in every phase, of BUILD and of
  PEDHASH, a parity fault in a Pallas slot that empties it, and a reset
  under Pallas jobs.

The span test ``timing`` runs Pallas jobs in its background loop (test
``group_spans``), and the unit tests of the multiplier, register bank and
ALU, scalar unit, rings, register port, table unit and context cover six
moduli, the Tonelli-Shanks tables of Pallas, 160-bit rho with 18 comb
columns, the curve and mode rules of the ring and SLOT_CURVE.

The PEDHASH tests of release 1.4 are the ``segdec`` unit test (every N from 1 to 1,512 and the
segment and byte edges with all-ones, random and zero bytes past the
message, against a reference of the segment scalars written from the hash's
definition), PEDHASH jobs in the ``ctx`` unit test, ``ped_model`` on each curve
(every S and c, the DR24 lengths, both r sources and output kinds, both
contexts, against the model), ``ped_sapling`` (every note commitment and
Merkle-tree hash of the Sapling vectors on slots built from the real
generators), ``ped_errors`` (every refused descriptor, slot and key statuses,
bus errors, aborts in each phase, a parity fault in a generator slot, resets)
and ``ped_span`` (counts, budgets, idle spans, the COMMIT2 span beside
PEDHASH jobs, aborts), and ``hash_span_line`` now runs both contexts at three
read latencies. The background loop of ``group_spans`` also runs PEDHASH jobs.
The PEDHASH vectors come from ``dv/scripts/gen_pedersen_vectors.py``, an
implementation of the Sapling Pedersen hash and windowed commitment from the
Zcash protocol specification with the generators found by its group hash
into Jubjub (Python's ``hashlib.blake2s``). It reproduces the published
encodings of the first generators and the published note commitments, and
``--check --crate`` compares its note-commitment and Merkle-tree vectors with
those printed by the ``sapling-crypto`` crate 0.9.0 (``dv/scripts/sapling_vectors``),
which agreed on all 57 vectors the crate can compute (the crate holds six
generators, so S = 7 and 8 and the Ed25519 vectors rest on the Python alone).
The model's PEDHASH must match every vector before a test trusts it. The
HASH digests come from ``dv/scripts/gen_blake2b_vectors.py``, which writes
Python's ``hashlib.blake2b`` with the personalization set. The memory monitor
also fails a run when a context has more than two reads outstanding or a
record or message read is longer than 8 beats. The top-level tests
are static methods of one class of the testbench (``tb_suite`` in
``dv/top/tb_top.sv``), because Verilator compiles a class method as a function
of its own, where it inlines a module task into every caller.
Expected values come from the reference model ``dv/model/bdl_ref_pkg.sv``,
which also predicts every secret-indexed table-RAM row of a job from its
scalars and entropy words, and from Ed25519 public keys derived by Python's
cryptography package (``dv/scripts/gen_ed25519_vectors.py``, vectors in
``dv/tests/cases/ed25519_vectors.txt``). Every testbench reset falls after
time zero, so the in-reset checks hold from the first cycle of reset.

5.2 Coverage
------------

``make coverage`` runs every test of ``dv/tests.txt`` under Verilator 5.052
with assertions on. The nine long top-level tests that release 1.1.1 ran in
the simulator only run under Verilator again. Every flop, RAM word and
variable without an initial value starts from a random two-state value
drawn before reset, and each log gives the seed (``INIT_SEED``, derived from
the test name and ``SEED``). Lines and branches are counted in ``rtl/`` only,
over all instances of a module, and merged over the tests. A branch is one
arm of an if, a case item or a conditional operator. The ranges of
``dv/coverage_exclusions.txt``, each with its reason, are left out. They are
functions called only at elaboration and one property.

The figures below are those of the ``make coverage`` of one ``.ci/run`` of the
final tree of release 1.4.1 (commit cc5e5c4) on all eight cores of a
machine with no other work. All 68 runs passed under Verilator, and no known
issue is listed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
     - Target
   * - RTL lines covered
     - 99.8 % (17,747 of 17,784)
     - at least 90 %
   * - RTL branches covered
     - 99.9 % (16,091 of 16,113)
     - at least 90 %
   * - cover bins of ``dv/top/bdl_cover.sv`` hit
     - 263 of 263
     - every bin
   * - runs merged
     - 68
     -

No line or branch of the segment decoder, the context's job decode and
intake, or the register bank's products in flight is left uncovered. The
opening lines of the two functions that build the bank's constant table at
elaboration are counted as uncovered, as those of the scalar unit's
elaboration functions are.

The bins include each hardened mode on each curve, the mask-parity fault,
short and long entropy stalls, for BATCH each outcome (OK, MISMATCH,
INVALID) on each curve, 1 and 64 bases, and a batch accepted while the other
context held the area, for PEDHASH each curve, segment count with and
without a commitment, r source, output kind and N mod 3 and mod 8, and for
HASH each curve, both output kinds, no,
32-byte and 64-byte prefixes, L = 0, L a multiple of 128, each cancel event
(a host word, KEY_CLEAR of the destination and of the prefix, the alarm)
and the BUSY reservation. The context line and branch of a fault that meets
a job held in its done state, which earlier releases reached only under
some random start states, are now reached by the directed test
``done_fault``. Two Verilator limits were met by the BATCH tests and worked
around in the testbench: a struct member as a target of ``$sscanf`` was not
written, and a suspending task called with a concatenated name, a job by
reference and an output argument crashed in a free.

5.3 Formal proofs
-----------------

``make formal`` proves the nine properties below with SymbiYosys, each also bound
into the simulation as concurrent assertions (``dv/formal/README.rst`` gives
the abstractions and the lemmas). Every proof is unbounded, and an undecided
proof fails the target. The ring proofs run at the full ring, tag and
address sizes. Lemmas that tie the checkers' state to the ring, fetch and
manager registers let the ring and slot-isolation proofs close by
k-induction of depth 2, so their run time no longer follows the load of the
machine as PDR's retries did. With the CONS write of release 1.1.2 the ring
checker restarts its count from each write that the ring takes, and a lemma
requires that a ring reporting idle has no transfer in flight. In a
two-core ``.ci/run`` of release 1.4 the nine proofs took 4 min 17 s of solver
time. In the eight-core ``.ci/run`` of release 1.4.1 they took 6 min 17 s
(``zero_ctx`` 198 s, ``key_res`` 65 s, ``zero_eng`` 55 s, ``ring_order`` 26 s,
``ring_status`` 19 s, ``batch_own`` 6 s, ``zero_hash`` 5 s, ``slot_iso`` 2 s,
``zero_mgr`` 1 s), two at a time on one core beside the other work. The
zero_eng proof now includes the bank's record of the products in flight.

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Engine
   * - ``slot_iso``
     - context 0 issues in the same cycles whatever context 1 does
     - k-induction, depth 2
   * - ``ring_order``
     - descriptor reads in ring order, one offer a descriptor, CONS equal to the last CONS write taken plus the status writes with OKAY since, no transfer in flight while a ring reports idle, for both rings
     - k-induction, depth 2
   * - ``ring_status``
     - one status write per descriptor read, to its status address, with its tag and a legal code, and ABORTED exactly when the abort came before the commit point
     - k-induction, depth 2
   * - ``zero_ctx``
     - a context is idle or done with its operand buffer, key copies, entropy word, rho words, mask word and every register of its segment decoder zero, and its engine and hash unit cleared, within 64 cycles of a job end or an abort (5 cycles measured)
     - abc pdr, anytime schedule off
   * - ``zero_eng``
     - a cleared engine holds only zeros (bank with its products in flight, entry buffer, ALU, scalar unit with k', the blinding state and the mask copies, table builder, memory-op latches, result) until its next start or mask load
     - k-induction, depth 2
   * - ``zero_hash``
     - a cleared hash unit holds only zeros (block buffers with the prefix copy, chaining value, working vector, message words, byte counts, digest) until its next start
     - k-induction, depth 2
   * - ``zero_mgr``
     - the AXI4 manager's data registers are zero whenever they hold no beat
     - abc pdr
   * - ``batch_own``
     - the batch area is never granted to both contexts, a grant follows a request and ends the cycle after it drops, a lone request on a free area is granted the next cycle, a tie goes to the context not granted last, and a wait is bounded by the other context's hold
     - k-induction, depth 2
   * - ``key_res``
     - no key slot is reserved by both contexts, a cancelled reservation never writes, a digest is written exactly when an intact reservation completes, and the records stay legal
     - k-induction, depth 2 (bitwuzla)

5.4 Mutants
-----------

``make mutants`` applies each of the 93 one-line faults of
``dv/mutants/table.tsv`` to its own copy of the tree. These are deliberate test
faults, never a switch in the product. The draw of release 1.4.1 added eight
rows on the lines changed since release 1.4 (M96 to M103), four in the
context's control (the mask-copy load, the key pick, the intake's key copy
and beat register) and four in datapath units (the register bank's
constant bits, the decoder's digits, the scalar unit's mask check). M102
registers the constant bits that are equal on every curve as well, which
changes only their value in reset and up to the first clock edge after it,
and is waived with that reason, the second of the two waivers allowed. The
rows of release 1.4 (M80 to M95) drew six lines of the context's job decode,
two of the ring's PEDHASH checks and eight of the segment decoder. M91, M92
and M94 widen a loop of the decoder one pass past its array, which writes
nothing, and eqy proves each equal to the original. M95 sets a bit-count
register of the decoder at reset, which an assertion on the decoder's idle
registers kills. The outcome of every row is listed in ``dv/mutants/README.rst``.
The ROM and the packages are not among the drawn units.

5.5 Run times
-------------

``make check``, which ``.ci/run`` calls, runs the proofs on one core in the
background and ``make lint elab coverage test mutants`` beside them, one
after the other. The runs of ``LONG_TESTS`` in the Makefile start first in
``make test`` and ``make coverage``, and the unit images compile on a side
worker at a lower priority.

The top-level Verilator image compiles from 124 generated C++ files of at
most 4.4 MB, which compile side by side. The compile of the image of
release 1.1.1, with its one file of 57 MB, took 2,324 s in a ``.ci/run`` under
``taskset -c 4,5``. The unit images are compiled at -O0. The top-level image
unrolls loops of up to 64 passes and is compiled at -O3, so that the wide
shifts of the multipliers are inlined. Both settings of the top-level image
were compiled by ``make vl-build`` from a clean folder under ``taskset -c 6,7``
with two compile jobs, and three tests were run by ``make vl-run``, one on
each core, with the processor times below.

.. list-table::
   :header-rows: 1

   * - Level
     - Unroll count
     - Compile, wall
     - Compile, processor
     - ``group_spans``
     - ``batch_model +curve=ed25519``
     - ``varmul_span +curve=jubjub``
   * - -O1
     - 4
     - 267 s
     - 450 s
     - 427 s
     - 103 s
     - 36 s
   * - -O3
     - 64
     - 441 s
     - 821 s
     - 302 s
     - 71 s
     - 21 s

A ``make coverage JOBS=2`` of the tree before HASH with the -O3 image, under
``taskset -c 6,7`` on a loaded machine, took 22 min 40 s and 2,556 s of
processor time, of which 680 s went to the top-level compile and 1,519 s to
the 41 top-level runs. At the ratios of the table the -O1 image would have
taken about 3,100 s, so the -O3 image saves about 4.5 minutes of a two-core
``make coverage``. Unrolling moves the line points of an unrolled
combinational loop to the first evaluation of its block, so their counts
drop to one a pass. The three runs hit the same points on both images.

A profile of the coverage build (perf and callgrind on ``varmul_span
+curve=jubjub``) showed that before the split about 31 % of the run went to
the write-commit checks of the register host's nonblocking assignments, one
per inlined call site, which the split removed. A force on the synchronized
reset net routed every flop's read of it through Verilator's force table,
and the start-up force now sits on the synchronizer's flops (3 % fewer
instructions a cycle, identical coverage data). What remains is the RTL
itself (wide shifts of 322-bit values in the multipliers' rolled loops took
46 % of the instructions) and Verilator's assertion control (11 %), and the
testbench's own processes take under 1 %. With the -O1 image the top level
ran at the rates below, each measured on a loaded 8-core machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Verilator, coverage build
     - Simulator
   * - ``varmul_span +curve=jubjub`` (142,960 cycles)
     - 5,823 cycles/s (24.6 s)
     - about 49,000 cycles/s (2.9 s)
   * - ``group_spans`` (3,096,103 cycles)
     - 7,142 cycles/s (433 s)
     - about 40,000 cycles/s (75 to 82 s)

From these rates release 1.1.2 planned a budget of 3,000,000 simulated
cycles for the batch tests in CI, with one 64-record batch per curve and
every other batch test at 16 records or fewer. The seven BATCH runs
simulate 3,482,813 cycles (``batch_model`` 660,129 and 736,744,
``batch_reject`` 667,427, ``batch_claims`` 579,385 with 134,930 in slot builds,
``batch_faults`` 313,072, ``batch_abort`` 301,086 and ``batch_sig`` 224,970, as
their logs print them), over the plan by 16 %. The HASH runs add 971,579
cycles (``hash_keys`` 315,383, ``hash_span`` 221,285, ``hash_model`` 209,619 and
209,343, ``hash_errors`` 15,949, each with about 67,500 cycles of slot builds
but ``hash_errors``), and ``hash_span_line`` about 30,000 more. The PEDHASH
runs add 3,469,324 cycles (``ped_span`` 1,343,572, ``ped_model`` 683,456 and
661,853, ``ped_sapling`` 424,079, ``ped_errors`` 356,364), each building the
slots it needs once. Test ``batch_abort_area`` of release
1.5.1 adds 1,774,014 cycles, most of them in about 200 aborted 48-record
batches per curve, each stopped within 550 cycles of its start (283 s under
Verilator and 80 s in the simulator, ``dv/top/README.rst``).

5.6 CI runs
-----------

A ``.ci/run`` of release 1.5.1 (commit 9846228, whose RTL and tests are those
of the release, with ``CI=true`` and an empty HOME on a clean clone) passed
on all eight cores of the machine, with no other work beside it, in 2,409 s
(40 min 9 s). Lint and elaboration passed. ``make coverage`` ran 82 of 82
runs under Verilator and merged 99.8 % of the lines (26,033 of 26,083) and
99.9 % of the branches (24,310 of 24,338), with 337 of 337 cover bins hit.
``make test`` passed 82 of 82 runs in the simulator. ``make mutants``
settled all 108 rows in 473 s (96 killed, 10 proved, 2 waived), and ``make
formal`` proved all nine properties on one core beside them (``zero_ctx``
97 s, ``key_res`` 52 s, ``zero_eng`` 44 s, ``ring_order`` 21 s,
``ring_status`` 18 s, the rest under 10 s).

A ``.ci/run`` of release 1.5 (commit 6c28a8d, whose RTL and tests are those
of the release) was started on a clean clone with an empty HOME and
``CI=true`` on the shared eight-core machine, beside synthesis, a layout and
the gate-level tests. Lint and elaboration passed. ``make coverage`` ran
81 of 81 runs under Verilator in about 42 minutes and merged 99.8 % of the
lines (26,031 of 26,081) and 99.9 % of the branches (24,310 of 24,338),
with 337 of 337 cover bins hit. ``make formal`` proved all nine properties
on one core beside it (``key_res`` 99 s, ``zero_ctx`` 161 s, ``zero_eng``
67 s, ``ring_order`` 29 s, ``ring_status`` 25 s, the rest under 10 s).
``make test`` passed 81 of 81 runs in the simulator. ``make mutants`` had
not ended when these figures were written.

Release 1.4.2 has no complete ``.ci/run``. One was started on a clean clone
of commit 91e3426 with an empty HOME on a shared eight-core machine. Its
lint and elaboration passed, and 74 of its 76 runs under Verilator passed.
The register-port unit test (``csr``) failed on its new SLOT_CURVE pattern,
which the testbench wrote slot by slot with non-blocking assignments that
Verilator applied late, and ``ped_errors`` failed because it still expected
a Pallas PEDHASH to be refused. Commit 07ecb3d mends both tests, which then
passed in the simulator and under Verilator. The same run's ``make test``
passed 73 of 74 runs (``ped_errors`` as above), its ``make formal`` proved all
nine properties (``zero_eng`` took about 57 minutes, most of it building its
model, against 55 s in release 1.4.1, see section 6), and its ``make
mutants`` killed 86 rows, proved 6 and waived 2, while 7 rows failed as gone
because edits of the register bank and the job decode had moved their lines.
Commit 8a97843 follows those rows to their lines, and ``python3
scripts/mutants.py run --only`` then killed five of them and proved M27 and
M30 (208 s). The run took 67 min 22 s of wall-clock time
and failed. No coverage merge over all runs of the final tree was made, so
the coverage figures of section 5.2 are those of release 1.4.1.

A ``.ci/run`` of release 1.4.1 (commit cc5e5c4) passed on a clean clone with
an empty HOME on all eight cores of a machine with no other work, in 28 min
35 s of wall-clock time: lint and elaboration, 68 of 68 runs under
Verilator with the coverage of section 5.2, 68 of 68 runs in the simulator, the 93
mutant rows settled in 434 s (84 killed, 7 proved, 2 waived) and the nine
proofs. The two-core ``.ci/run`` of release 1.4 had taken 80 min 28 s under
``taskset -c 6,7`` on a loaded machine, and no two-core run of release 1.4.1
was made, so CI on a two-core machine is expected to take about as long.

6. Known issues
===============

Each item below is a limit of this release, with its reason. None of them
corrupts data or hangs a job in normal operation.

- VARMUL meets its target on both curves, but not the architecture's
  estimate of about 33,200 cycles on Ed25519 and 32,200 on Jubjub (35,421
  and 34,290 compute cycles). Each l window in a spread group still adds
  about 75 cycles, because a doubling issues four products at once and
  holds every slot of the context, and the in-order schedule finds few gaps
  for the l chain. Moving 32 windows to the tail would cost more than it
  saves on either curve (on Jubjub the tail would take about 2,460 cycles
  more and the spread save about 1,170).
- BATCH stays below the 300,000-cycle limit for 64 bases but misses the
  architecture's budget: 261,274 cycles on Ed25519 against about 250,000,
  and 297,209 on Jubjub against about 275,000 (section 1.2). The first
  schedule took 277,509 and 313,808. A second round of scheduling brought
  the main loop, tables and normalization close to their slot bounds, and
  the largest gap left is the Jubjub decompression (116,195 against about
  102,000). Four interleaved square-root chains issue four products per 18
  cycles at the dependent latency, against four per 16 at the slot bound,
  and its Tonelli-Shanks digits run in two pairs of chains. The main loop's
  doublings take about 246 cycles a window against 228, and the backward
  normalization pass is bound by its three register sets. Fewer products in
  the Jubjub power chain, or a fifth chain, are the next levers.
- A BATCH job computes on n rounded up to a multiple of four, with the
  missing records filled with the generator and scalar 0, so n = 1 takes as
  long as n = 4. Its main loop also doubles the randomized identity in its
  first window (about 250 cycles), and every normalized table entry is
  checked on the curve (about 3,100 cycles at n = 64), a check that a failed
  entry turns into a fault.
- The context's HASH span of an 8 KiB message 32 bytes off a 64-byte line
  at a read latency of 32 cycles is the compute count plus exactly 100 in
  context 0, the whole budget (3,358 against a count of 3,258), and plus 97
  in context 1. The REDUCE routine starts on the context's frame phase, so
  the span moves in steps of four cycles, and context 0 needs one cycle less
  to gain a step. Issuing the result write in the cycle the ring takes the
  job's end would save it, and the ring-order proof's checker would then
  have to accept a result write before the job's end is recorded.
- The gate-level test of PEDHASH runs the shapes of Sapling's note
  commitment and Merkle-tree hash on the two slots of the two-slot build,
  not the real note commitment with its five generators, which runs at the
  RTL level only (test ``ped_sapling``).
- PEDHASH runs COMMITN's routine, so its compute count equals COMMITN's for
  n = S + c bases, and shapes with the same S + c (S = 1 with c = 1 and
  S = 2 with c = 0) take the same count. The segment decoder adds about
  0.12 mm2 to each context. Its chunk mask keeps one flop a chunk, which the
  timing of the N magnitudes of release 1.4 needed. A mask per segment with
  the last segment's count would save about 420 flops a context, and was
  not built.
- A Pallas BATCH of 64 bases takes 391,716 cycles by the microcode
  simulator, 8,284 below its budget of 400,000, against the architecture's
  estimate of about 357,000. Its main loop takes about 55.5 cycles a mixed
  addition against 44 for the products, because each accumulator waits for
  its own addition, and its normalization takes 23,478 cycles against about
  16,000. A zero Booth digit reads entry 1P and five selects turn the
  addition into one with the identity, which costs the products of a full
  addition. The 64-base run at the top level is outside CI (section 1.5).
- Release 1.5 found that the context filled the padding records of a Pallas
  BATCH with the Edwards form of the generator's encoding, which does not
  decode on Pallas, so a Pallas BATCH with n not a multiple of four ended
  INVALID. The microcode check models the padding itself and did not see
  it. Test ``pallas_batch`` found it, and the fix is in the RTL
  (``doc/design_review.rst``, section 13).
- The rule that q times a validated point is the identity is checked at the
  top level by a Pallas VARMUL with k = q, which writes 32 zero bytes, and
  by k = q - 1, which gives -P. A Pallas VARMUL reads scratch row 0 once on
  its own after the k-table walk, outside a four-row lookup, which the rows
  test prints but does not fail.
- A Pallas COMMIT2 column takes 462 cycles for its 104 products against
  416 at the slot bound, so COMMIT2 takes 13,283 cycles against the
  architecture's estimate of about 14,000 for the span, inside its budget of
  15,000. COMMITN with 8 bases takes 54,563 cycles on Pallas.
- Test ``pallas_fault`` zeroes one product of a Pallas COMMIT2 in the comb
  and one in the final inversion. A fault in the comb fails the projective
  release check and ends the job about 4,700 cycles early, so a faulted
  job's end is not at the fixed count. The entropy words of Pallas jobs are
  checked by count only, not by the order in which their bits reach the
  comb.
- Ed25519's 128-bit rho leaves a bias in the top bits of k' (review finding
  DR30). Test ``blind_stats`` measured bit 251 of k' set in 38.4 % of 10,000
  jobs for k = 1 and in 61.7 % for k = 2^251. It also showed that bit 252
  follows bit 0 of rho, the complement of the key's parity (23 % of jobs for
  k = 1, 77 % for k = 2), which the review did not name. Averaged over many
  jobs with one key, the comb addresses reveal about the top two bits and
  the parity of an Ed25519 key (``doc/interface.rst``, section 11.7). A
  160-bit rho would put VARMUL above its target.
- Every curve-constant bit of the operand network that differs between
  curves is a register kept apart in synthesis, 2,064 flops a context with
  three curves (1,433 with two), so that the multiplier request starts at
  flops. The multiplier operands also take 56 kept copies of the
  micro-op's source selects and the scalar high halves 64 kept copies of
  the key pick per context, because one register per select drove its
  256-bit multiplexer through chains of buffers that missed the port
  budget in the context's layouts.
- Two meetings of the specification's table of concurrent requests cannot
  be reached at the ports, because both contexts start a job four cycles
  after its descriptor is accepted and the one read data channel never
  accepts two descriptors in one cycle: two HASH starts on one destination
  in one cycle, and a key copy in the cycle the other context reserves the
  slot. The key slots' unit test and the proof ``key_res`` cover them.
- A HASH job whose descriptor is refused at its start with KEY or BUSY has
  already loaded its prefix copy into the hash unit, which the context
  clears two cycles later. The context's key copies are likewise loaded in
  every start cycle and wiped by a start that fails.
- The masks give no single-trace protection. Within one run they cancel
  between lookups of one table, so an observer of every table-RAM address
  of a run has 2^20 mask candidates per slot, or 2^3 for the VARMUL k
  table, to try (``doc/interface.rst``, section 11.7).
- BUILD and VALIDATE share the table routine of VARMUL, so they also write
  the k table (with mask 0), which nothing reads. It costs about 850 cycles
  in jobs that have no cycle target.
- The two-slot build is laid out unit by unit, because it is far past the size
  of one router run. The port budget adds up for every path between units,
  but no run lays out the top-level nets, the clock distribution to the unit
  ports or a floorplan of the units, so the budget's wire allowance (0.5 ns)
  and its equal clock arrival at every unit are assumptions. The least setup
  slacks of the units are +0.040 ns (table unit) and +0.077 ns (scheduler),
  and several hold slacks are below their units' repair margins (the least
  is +0.087 ns, the context's at the slow corner, against its margin of 0.1
  ns), though none is negative. Two splits of the budget moved 0.25 ns
  toward the context after its first layout of release 1.1.2 missed, and one
  moved 0.25 ns from the scheduler to the multiplier's response in release
  1.4.2 (section 3.3). The context's worst setup path, the multiplier
  forwarding from ``mul_rsp_i`` to ``mul_o``, still runs behind a hold-delay
  cell of 1.15 ns on its input net, because the same net feeds the register
  bank's capture flops, and its +0.143 ns can move with any change of the
  context's RTL, since nothing in the RTL keeps the padding off that path.
- An illegal code in the state or curve field of a BUILDING slot empties
  the slot without keeping it for its builder, as a slot lost to a parity
  error or a drop is kept. The builder's job goes on writing the slot's
  rows, and a BUILD of the other context can claim the slot meanwhile and
  make it READY over rows that the first build still writes with good
  parity. A claim judged in the cycle the illegal code is seen can take the
  slot too. The alarm is raised (cause 6 of ``doc/interface.rst``, section
  7.3, whose rule covers a held slot only). The slot state carries no
  parity, so a flip of BUILDING to EMPTY or of the owner bit gives a legal
  code and is not detected at all. This was found by reading the table
  unit and by a probe of it alone, after release 1.5.1's change, and is
  not mended, because it needs a protected slot state.
- An illegal code of the table unit's batch-area owner frees the area at
  once, while the context that held it sees the lost grant a cycle later
  and stops its memory-op unit only in its last clearing cycle. A row
  write of that job can therefore reach the free area, and the records of
  a BATCH of the other context, granted the area meanwhile, with good
  parity. The alarm is raised and the faulted job ends with FAULT. This
  was found by reasoning, and no test injects it.
- No gate-level test runs on the routed netlists, and neither the kit's DRC
  deck nor LVS has been run on the layouts. The gate-level tests of
  ``make gate`` run the synthesized two-slot netlist without timing.
- The planted copy of the ``zero_eng`` environment without the multiplier
  rule passes its proof, so that rule no longer carries the proof
  (finding RV4). The rule stays, and ``scripts/formal_faults.py`` reports a
  copy that passes where it should fail and one that fails where it should
  pass. The proof now takes 44 s on one core (``dv/formal/README.rst``,
  section 3.2), against about 30 to 57 minutes in release 1.4.2.
- No two-core ``.ci/run`` of release 1.5 or 1.5.1 was made. A partial run of the
  release 1.4.2 tree on two cores of the shared 8-core machine (``taskset
  -c 0,1``, ``JOBS=2``, load average 7 to 13 from other work) took 60 s
  for ``make lint``, 4 s for ``make elab`` and 6,203 s for ``make
  coverage``, and was stopped in ``make test``. On a loaded two-core
  machine ``make coverage`` alone therefore takes about 100 minutes, and a
  whole ``.ci/run`` would pass the 100-minute aim and likely the 120-minute
  limit. The top-level tests run once under Verilator for coverage and
  once in the simulator, and release 1.5 adds seven Pallas tests of one to
  three minutes each.
- The formal proofs leave out the following (``dv/formal/README.rst``,
  sections 2.5 and 3.4). Ring order is proved as safety only, so that every
  descriptor is eventually fetched and answered rests on the tests. The
  simulation checks the ring lemmas only until the first illegal state code,
  which some tests force on purpose, and the lemma on legal state codes is
  proved only. The zeroization bound does not cover a result held after a clean
  end until the ring has written it, nor a W beat offered before an abort
  and not yet taken by the bus, and the multiplier pipeline and table RAM
  are outside it. The slot masks of the table unit are slot state and are
  not in it. Reset is applied only at the start of each proof.
- Some lines and branches are reached by no test (``build/cov/uncovered.txt``
  lists them after ``make coverage``): the default arms of fully decoded case
  statements, an abort while the ring requests the status write of a
  descriptor that started no job, the arm of a table-unit check that only a
  build with fewer than eight slots can reach (the tests run eight), and
  case arms of package functions that return. A fault that clears the
  ring's aborted flag in the status-request abort branch changes nothing at
  the ports: the flag is read there only by the operand fetch, and it is
  set again before the next job. A miter of the ring with and without the
  fault was proved equal once with SymbiYosys, outside the project's
  targets, and ``abort_status_req`` exercises the branch in both rings.
- The random two-state start state is run under Verilator (``make
  coverage``), over every test. The simulator runs every test from unknown
  values only. The top-level testbench holds the synchronizer's flops high
  for the first 2 ns, so that the asynchronous reset falls after a random
  start in Verilator too.
- The equivalence runs of the register bank's mutants took up to 624 s of
  their 900 s limit on two loaded cores in release 1.1.2, so a slower
  machine could end one as a time-out.
- The fairness of the AXI4 manager is asserted as a bound in grants (a
  waiting request sees at most one grant to the other context), not in
  cycles, because the wait in cycles follows the subordinate. The write
  bound holds but was not seen to fire on a copy with the AW round-robin
  frozen, because a ring has only one write in flight.
- An illegal state of the register port's write channel drops a write that
  the host may still wait for, so the host must then reset the block and its
  register-port interconnect.
- After an illegal ring state, the same descriptor runs again once the
  alarm is cleared and the ring restarted, unless the host writes CONS past
  it while the ring is stopped. If its status beat had already been
  offered, that status word is written a second time.
- An abort in the ring's status-request state, after the result write was
  acknowledged, ends the job with ABORTED while the complete result is
  already in memory. The interface datasheet's "no result" for an abort
  before the commit point means that no result is released as valid.
- Each multiplier takes about 2 mm2 of cell area because the partial
  products are not Booth-recoded.
- There is no separate codec unit. Compression, decompression and the
  canonical checks run as microcode on ALU operations (range compare, bit
  test, sign-bit clear and the result write that inserts the sign).
- The microcode ROM, a combinational constant table, carries no assertions
  of its own. The sequencer checks the stored scoreboard mask of every word
  it loads against the mask decoded from the word.
