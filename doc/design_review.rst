.. ===========================================================================
.. design_review.rst : review findings and their coverage
.. ===========================================================================

#########################
Badile-ECP design review
#########################

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later against the same two
documents. The findings of the first review are named DR1 to DR8 and those
of the second SR1 to SR5. Each finding below was shown with a failing case.
The fix is the one now in the architecture and the interface datasheet, and
the last column names the test or run that covers it. The tests are named as in
``dv/tests.txt``, and their current results are listed in the results
datasheet.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A fault clears the key slots and the other context's next job uses a
       zero key, or a job starts during the 16 writes of a key and copies a
       torn key.
     - high
     - A valid bit per key slot, cleared by word 0, KEY_CLEAR, the alarm and
       reset, set by a complete write. A job on an invalid slot ends with KEY.
     - ``csr`` unit test (valid-bit rules), top test ``keys``
   * - DR2
     - A non-square or out-of-range y runs the schedule on an off-curve point,
       the release check fails and the alarm wipes the keys.
     - high
     - A rejected point is replaced by the generator through a select, the
       job ends INVALID without a result and without a fault. Since release
       1.1.1 this applies to the rejects found before the k chain, and DR15
       covers the later subgroup verdict of VARMUL.
     - top test ``validate_invalid``
   * - DR3
     - An abort during a stalled result burst cuts or keeps the burst, a late
       write response is taken as the next job's, and SLVERR on a result
       write stalls the ring.
     - high
     - Accepted bursts complete with WSTRB low after an abort, outstanding
       transfers are counted per context, and every write error has a
       defined status.
     - ``bus`` unit test, top tests ``abort`` and ``bus_errors``
   * - DR4
     - A REDUCE result stays in the result buffer and the manager's data
       registers, and the RAM address latch keeps part of r.
     - medium
     - The result buffer and the manager's data registers are cleared after
       use, and every job ends with a read of a fixed row.
     - proofs ``zero_ctx``, ``zero_eng`` and ``zero_mgr`` of ``make
       formal``, with the same properties as assertions in ``bus``, ``ctx``
       and every top test
   * - DR5
     - A mixed-order point passes the small-order test and VARMUL returns a
       wrong result that leaks the scalar mod 8.
     - high
     - Every mode that takes a point rejects it when lP is not the identity.
     - top test ``validate_invalid`` (mixed-order points)
   * - DR6
     - A compute phase started on an odd cycle shifts every RAM access, so
       identical jobs report counts that differ by one.
     - high
     - Descriptor fetches and compute phases start at a frame boundary, and
       the scoreboard covers the entry-buffer halves.
     - top test ``timing`` (all four start phases), ``slot_sched`` unit test
   * - DR7
     - A multiplier latency of 16 cycles cannot be built at 80 MHz.
     - high
     - L_MUL = 18, windowed Tonelli-Shanks for Jubjub, one accumulator per
       base in COMMIT2, one multiply and one ALU op per microcode word.
     - ``make synth`` (whole design at 80 MHz, slow corner), ``make pnr``
       (multiplier layout at both corners), top test ``timing``
   * - DR8
     - After an alarm the other ring kept taking descriptors that name the
       cleared key slots.
     - medium
     - The alarm halts both rings after their current jobs until cleared.
     - top test ``fault``
   * - SR1
     - A REDUCE descriptor with a key select copies a key slot into the
       scalar unit and writes the key mod l to memory.
     - high
     - REDUCE, BUILD and VALIDATE take no key select, and such a descriptor
       ends with BAD_DESC before any key is copied.
     - ``bus`` unit test (descriptor checks), top test ``keys``
   * - SR2
     - The clean-up read of a never-written RAM row after power-up fails its
       parity check and raises a false alarm.
     - high
     - The clean-up read ignores parity and data.
     - ``memop`` unit test, top test ``powerup_ram``
   * - SR3
     - A result address such as 0x1FF0 makes the 32-byte result burst cross
       a 4 KiB boundary.
     - medium
     - The result address must be 32-byte aligned, else BAD_DESC.
     - ``bus`` unit test, top test ``result_align``
   * - SR4
     - An abort after the OK status beat was accepted, with its response
       stalled, could write a second status and advance the index twice.
     - medium
     - The commit point is the cycle the status write is first offered. A
       later abort lets it finish, advances the index once and halts the
       ring.
     - ``bus`` unit test, top test ``abort``
   * - SR5
     - A slot still BUILDING while the status write response is stalled makes
       a job that the host started after seeing OK end with SLOT.
     - medium
     - Claims are released, and a built slot is READY, before the status
       write is offered.
     - top test ``slot_release``

2. Review of the side-channel hardening
=======================================

The side-channel hardening of release 1.1 changed the architecture, with
scalar blinding, a signed comb and masked table addressing, and was reviewed
on its own before design work by a reviewer who had only the requirements and
the plan. The draft under review used a 64-bit blinding factor on both curves
and the unsigned comb of release 1.0 with one mask per table. The findings
are named DR9 to DR14 and listed below in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR9
     - Ed25519's l is 2^252 plus a term below 2^125. With a 64-bit rho, bits
       189 to 251 of k' equal those of k up to one carry in every job, and
       averaging over jobs recovers them.
     - high
     - rho is 128 bits on Ed25519 and 64 bits on Jubjub. The signed comb and
       the spread l chain keep the wider scalar within the cycle targets.
     - top tests ``hard_rows`` (lookup rows against the model from k and the
       entropy words, rho at its extremes, k at 0, l - 1 and l) and
       ``hard_results``
   * - DR10
     - The identity entry of the unsigned comb has an all-zero X word. BUILD
       writes it to position m_t and every zero digit reads it there, so one
       trace gives the mask and the addresses then give the digits.
     - high
     - A signed comb with digits of +1 and -1 and six teeth per table, the
       other sign by negation, so no entry is the identity. Ed25519 takes 16
       columns and Jubjub 14. VARMUL's k chain uses signed odd digits.
     - top tests ``hard_build`` (no zero word in a built slot, the same
       access rows for two mask words, contents permuted as expected) and
       ``hard_results``
   * - DR11
     - Two lookups of one table in one run are at e1 XOR m and e2 XOR m,
       whose XOR is e1 XOR e2. For a value commitment the 2^20 mask guesses
       are checked by v < 2^64, and r then falls to 2^20 trial
       multiplications.
     - medium
     - None within the table RAM, because a mask per lookup needs both signs
       stored. The interface datasheet states what the masks protect and
       that they give no single-trace protection.
     - no test, the limit is stated in the interface datasheet (section
       11.7) and the results datasheet (section 6)
   * - DR12
     - Masks kept after the job fail a zeroization property. After a mask or
       table-word parity fault the slot stays READY, so every later job that
       names it faults again and clears the key slots again.
     - medium
     - The masks are slot state and are cleared with the slot. A parity
       error in a mask or in a table word of a slot is a fault and also
       makes the slot EMPTY.
     - top tests ``mask_fault`` (a flipped mask bit) and ``slot_parity`` (a
       flipped table-RAM bit), each with FAULT, the alarm and the slot
       EMPTY, and after the clear the next job ends with SLOT and no alarm
   * - DR13
     - The k chain reads VARMUL's table of 0P to 8P at the digit's absolute
       value, so one trace gives about three of every four bits of k', and
       the table's zero entry is the identity.
     - medium
     - The k chain has its own table of the eight odd multiples at positions
       e XOR m, with a fresh 3-bit mask per job, written by a Gray walk whose
       rows do not depend on the mask. The l chain keeps its table at public
       positions.
     - top test ``hard_rows`` (k-chain lookup rows for all eight masks,
       and the k table's written rows equal under masks 0, 3 and 5) and
       ``python3 scripts/gen_ucode.py --check`` (the same for random masks
       in the instruction-level model)
   * - DR14
     - The budget overlapped work that cannot overlap. Blinding needs the
       reduced scalar, which exists only in the compute phase, the extra
       VARMUL k windows cannot pair with the square root whose output they
       need, BUILD left out its start points, and BUILD and VALIDATE would
       run empty k windows.
     - low
     - Blinding is budgeted in the compute phase, the l chain is spread over
       the whole k chain, and BUILD and VALIDATE run the l chain without a k
       chain. Since release 1.1.1 the last l windows run under the final
       inversion instead (section 3).
     - top tests ``timing`` (COMMIT2 spans on both curves against 11,000
       cycles with zero spread), ``varmul_span_ed`` and ``varmul_span_jj``
       (VARMUL spans against 36,000 cycles, Ed25519 a listed known issue),
       ``entropy_stall`` and ``entropy_both`` (entropy waits change the span
       and not the count), in ``make test``

3. Review of the VARMUL inversion overlap
=========================================

Release 1.1.1 moves the last l windows of VARMUL from the spread over the k
chain to the final inversion, where they run interleaved with it. The change
was reviewed before design work by a reviewer who had only the requirements
and the plan, and the recomputed budget holds. The same review covered the
batch-verification mode BATCH of release 1.2. Its finding on VARMUL (DR15) and
its four findings on BATCH (DR16 to DR19) are listed below in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR15
     - Ed25519 VARMUL of P = G + T8, with T8 of order 8. P decodes and 8P is
       not the identity, so only the l chain rejects it, and its last windows
       now end with the inversion. Replacing P by the generator at that
       verdict would send the generator through the inverse Z of k'P, fail
       the affine release check and raise a false fault that clears the key
       slots.
     - high
     - Nothing is replaced at the late verdict. P lies on the curve, so k'P
       and the release checks run on it and pass. The verdict suppresses the
       result write, the job ends INVALID with no alarm, and the result
       buffer, which holds the encoding of k'P, is cleared at that
       completion. Rejects found before the k chain are still replaced by
       the generator at once.
     - top test ``varmul_torsion`` (G + T8 and a subgroup point plus T2 on
       both curves, each ending INVALID with no alarm, no result beat, the
       compute count of a valid point and a zero result buffer at
       completion)
   * - DR16
     - n = 1, P_0 = G + T2 with T2 of order 2, c_0 = l + 1. The reduction
       gives c_0 = 1, so the engine returns G + T2, while (l + 1) P_0 = G.
       The verdict on 8S is the same either way.
     - medium
     - S is defined as the sum of (c_i mod l) P_i in the datasheet and the
       reference model. It equals the sum of c_i P_i for subgroup bases.
     - top test ``batch_model`` (torsion base with c = l + 1, result and
       verdict against the model)
   * - DR17
     - Context 0 runs back-to-back 64-base batches and frees the batch area
       for only tens of cycles between them. A BATCH of context 1 that ended
       BUSY on a held area would almost never find it free.
     - medium
     - A BATCH that finds the area held waits at its request, and when both
       contexts wait the area goes to the context that did not have it
       last. The wait lengthens the span only, and an abort during it ends
       the job within 64 cycles.
     - top test ``batch_claims`` (two BATCH jobs queued in each context,
       alternating grants, constant counts, abort of the waiting job),
       ``comb`` unit test, proof ``batch_own``
   * - DR18
     - Context 0 reads 64 records (4 KiB) as long bursts just before context
       1's Jubjub COMMIT2 reads its scalars. Served in order, the COMMIT2
       read waits behind up to 512 beats and its span passes 11,000 cycles.
     - medium
     - Records are read in bursts of at most 8 beats, and each context keeps
       at most two of the four reads outstanding.
     - top test ``batch_claims`` (COMMIT2 span on both curves beside a
       64-record intake under random backpressure), ``bus`` unit test
   * - DR19
     - c_0 = 6 gives the Booth digit 6 in window 0, and the planned table of
       2P, 4P, 8P by doubling and 3P, 5P, 7P by addition had no 6P, so the
       addition read three rows never written.
     - medium
     - 6P = 2 (3P) and 7P = 6P + P, four doublings and three additions per
       base.
     - top test ``batch_model`` (scalars with every digit from -8 to 8),
       ``python3 scripts/gen_ucode.py --check``

4. Findings on release 1.1
==========================

The known issues of release 1.1 named three faults that no top-level test
caught. They are named VF1 to VF3 and listed below in the same form. The
severity is that of the fault that would go unseen. The first two are closed
by new top-level tests. The third turned out to be invisible at the ports.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VF1
     - A flipped bit in the scalar unit's copy of the VARMUL k-table mask
       makes the k chain read other entries of its table, and the wrong
       product is still a curve point that passes the release checks. Only
       the unit test of the scalar unit flipped that copy.
     - medium
     - None in the design, whose parity check of the copy ends the job with
       FAULT. A top-level test flips one bit of the copy during a running
       VARMUL.
     - top test ``varmul_mask_fault`` (FAULT, the table-mask alarm cause, no
       result beat, cleared key slots, the other context unaffected)
   * - VF2
     - A parity error in a slot row that BUILD reads back in its own
       normalization was given by no top-level test. The path from that
       error to FAULT and an empty slot was covered by the unit test of the
       table unit only.
     - medium
     - None in the design. A top-level test flips a table-RAM bit in a row
       of the slot being built, after the walk writes it and before the
       normalization reads it.
     - top test ``build_norm_parity`` (FAULT, the alarm, cleared key slots,
       the slot EMPTY, and a later job on it ending with SLOT and no second
       alarm)
   * - VF3
     - A fault that clears the ring's aborted flag when an abort meets a
       pending status-write request was caught by no test, although
       dropping the ABORTED code there is caught by ``abort_requests``.
     - low
     - None. In the status-request and status-response states the flag is
       read only by the operand fetch, and it is cleared by the status
       response and set again before the next job, so the fault changes
       nothing at the ports. A miter of the ring with and without the fault,
       from any state after a reset, was proved equal once with SymbiYosys
       (abc pdr); the miter is not part of the project. The new test
       exercises the branch in both rings.
     - top test ``abort_status_req`` (branch reached, fault not observable)

5. Findings on release 1.1.1
============================

A review of release 1.1.1 found three faults in its verification and
layout, named RF1 to RF3. A probe of the consumer-index write of release
1.1.2, worked cycle by cycle against the datasheet, found RF4. They are
listed below in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RF1
     - Verilator inlined every top-level test into the testbench's main
       process, so its image held one generated file of 57 MB whose compile
       (2,324 s on two cores) was the serial part of every CI run. With
       ``ring_wrap``'s walk of about 65,000 descriptors and the slow
       Verilator runs, a two-core CI run could pass its 120-minute limit.
     - medium
     - The tests are static methods of one testbench class, which Verilator
       compiles as functions of their own, so the image splits into files
       that compile side by side. CONS is writable on a stopped ring, and
       ``ring_wrap`` starts a few indices below the wrap.
     - ``.ci/run`` on two cores (results datasheet, section 5), top tests
       ``ring_wrap`` and ``ring_index``
   * - RF2
     - The VARMUL spans "with the other context loaded" ran beside one
       VARMUL and a COMMIT2 on slots that the test never built, which ended
       at once, so about half of each span ran beside an idle context. The
       busy COMMIT2 spans ran beside a fixed number of jobs that could end
       first.
     - medium
     - None in the design. A background loop keeps context 1 running
       VARMUL, COMMIT2, COMMITN and REDUCE on built slots, under the same
       backpressure, from before the first measured job to after the last,
       and fails the test if any gap between its jobs inside a measured span
       is over 64 cycles.
     - top tests ``varmul_span_ed``, ``varmul_span_jj`` and ``timing`` (in
       ``group_spans``)
   * - RF3
     - The layout SDC let a unit drive an output until 10.0 ns while its
       neighbour assumed inputs settled by 5.0 ns, so a path between two
       units could take 17.5 ns of a 12.5 ns period, and the top level's
       own gates were in no layout.
     - medium
     - One port budget that adds up, with its own split for every path
       through a feed-through port. The top level's gates moved into
       ``bdl_glue``, which is laid out as a unit of its own.
     - ``make pnr`` (results datasheet, section 3)
   * - RF4
     - A stopped ring that read idle and then entered an illegal state
       refused a CONS write performed in that cycle or the next, against
       the datasheet's rule that every such write is taken.
     - low
     - None in the design, since the ring has just raised a fault and
       halted. The datasheet states the exception.
     - ``bus`` unit test (CONS writes zero, one and two cycles after an
       illegal state)

6. Review of hash to scalar
===========================

The HASH mode of release 1.3 was reviewed before design work by a reviewer
who had only the requirements and the plan. The reviewer worked key-slot
events, message lengths at the limits, aborts and bus errors in mid-stream
and the budgets through the mode. Four findings, DR20 to DR23, are listed
below in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR20
     - Context 0 hashes the key of slot A into slot B over 65,535 bytes. The
       host clears every key slot at cycle 1,000, and the completion writes
       a digest of the wiped key into B and sets it valid about 25,000
       cycles later. A host that writes words 0 to 7 of B before the
       completion and 8 to 15 after it leaves B valid with half a digest
       and half a host key.
     - high
     - The destination is reserved, cleared and its record of words written
       reset when the job starts. A key-window word to it, KEY_CLEAR of it
       or of the prefix slot, or the alarm cancels the write, and the job
       ends with KEY. The other context's HASH to a reserved slot ends with
       BUSY. The completion writes the whole digest, sets the valid bit and
       clears the word record in one cycle.
     - top tests ``hash_keys`` (every event before, during, at the start
       and at the completion of a job, both contexts on one destination,
       prefix equal to destination, the slot used by a later job),
       ``hash_errors`` (forced illegal reservation), ``csr`` and ``ctx``
       unit tests, proof ``key_res``
   * - DR21
     - The budget row "up to 128 bytes with prefix to a scalar in memory"
       names a descriptor that the checks refuse, since a prefix needs a
       destination, so the figure could never be measured.
     - low
     - Two rows: one block without prefix to a scalar in memory (at most
       150 cycles) and one block with prefix to a key slot (at most 60).
     - top test ``hash_model`` on both curves (``MEASURED`` lines)
   * - DR22
     - A 32-byte prefix shifts every block across three 64-byte lines. With
       two reads outstanding the third burst waits for the first, so two
       block buffers filled a block at a time stall the core above about
       21 cycles of read latency.
     - low
     - Three block buffers, and a span budget stated at a read latency of
       32 cycles.
     - top test ``hash_span`` (65,535 bytes with a 32-byte prefix at a
       fixed latency of 32 cycles), ``hash`` unit test (slow readers)
   * - DR23
     - RFC 7693 sets the salt and personalization words of the parameter
       block to zero, so a model built from it alone cannot produce the
       personalized digests of either wallet.
     - low
     - BLAKE2 as published by its authors, with the personalization in
       parameter bytes 48 to 63.
     - ``model_check`` (42 digests of Python's ``hashlib.blake2b`` with
       ``person`` set, ``dv/scripts/gen_blake2b_vectors.py``), ``hash``
       unit test and top test ``hash_model`` against the same vectors

7. Findings on release 1.2
==========================

A review of release 1.2 found the faults below in its layout, its
verification and its code. They are named RG1 to RG6 and listed in the same
form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RG1
     - The layout of the context on the final RTL of release 1.2 missed
       setup at the slow corner by 0.142 ns from the job register to the
       multiplier request and by 0.094 ns from the table claim response to
       the key copies, so the release did not pass ``make pnr``.
     - high
     - The engine keeps its own curve register for the operand network and
       the modulus select, and the key-select decode is registered when the
       job is taken. The key copies load in every start cycle without the
       claim response in their enable, and a refused start wipes them.
     - ``make pnr PNR_UNITS=ctx`` (results datasheet, section 3)
   * - RG2
     - A context fault in the cycle the ring takes the job's end cleared the
       result buffer after the ring had taken status OK, so the ring wrote
       an all-zero result with status OK.
     - high
     - The result buffer is cleared in the done state only while the done
       is held.
     - top test ``done_fault``
   * - RG3
     - The synthesis and gate-level runs of release 1.2 came before its
       last RTL change, and BATCH ran in no gate-level test.
     - medium
     - ``make synth`` and ``make gate`` run on the final RTL, and the
       gate-level tests gained a four-base BATCH on each curve.
     - ``make synth``, ``make gate`` (test ``batch4``)
   * - RG4
     - The context line and branch where a fault meets a job held in its
       done state were reached only under some random start states, so the
       coverage figure depended on the seed.
     - low
     - None in the design. A directed test raises the fault in that state.
     - top test ``done_fault``, ``make coverage``
   * - RG5
     - The Jubjub VARMUL span under load was 35,701 cycles against the
       36,000-cycle target, a margin that any later change to the schedule
       could use up.
     - medium
     - The last 16 Jubjub l windows run beside an unrolled final
       inversion, as Ed25519's do beside its looped one.
     - top tests ``varmul_span_jj``, ``varmul``, ``varmul_torsion``,
       ``python3 scripts/gen_ucode.py --check``
   * - RG6
     - The batch record index was summed twice, in the engine and in the
       memory-op unit, and a sequencer register was read only by an
       assertion.
     - low
     - The engine forms the index once and passes it on, and the register
       sits under the assertion guard.
     - ``memop`` unit test, top tests ``batch_model``, ``batch_reject``

8. Findings on release 1.3
==========================

A review of release 1.3 found the faults below in its timing, its structure,
its documents and its synthesis recipe. They are named RH1 to RH4 and listed
in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RH1
     - An 8 KiB HASH message that starts 32 bytes off a 64-byte line, hashed
       to a scalar at a read latency of 32 cycles, had a span of its
       compute count plus 101 cycles in context 1, one over the budget. Its
       first block needs three bursts, and the third waited for the first
       under the limit of two reads per context.
     - low
     - The first message read leaves in the cycle the context starts the
       fetch, the manager grants a context's next read in the cycle that
       the last beat of an earlier one is taken, and a hash block starts on
       its last beat.
     - top test ``hash_span_line`` (both contexts at read latencies 8, 16
       and 32, ``MEASURED`` lines)
   * - RH2
     - The job controller ``bdl_ctx`` held about 660 lines of logic, past
       the limit of about 600 for one module, and checked the entropy word
       of a HASH twice.
     - low
     - The job register, mode decode, start checks and slot claims moved
       into ``bdl_ctx_job``, and the entropy word is checked once.
     - ``ctx`` unit test, proof ``zero_ctx``, the mutant rows of the moved
       lines
   * - RH3
     - The block diagrams showed no hash unit.
     - low
     - The README and the architecture document draw both hash units
       beside their contexts, fed by the ring and writing the key slots.
     - none (documents)
   * - RH4
     - ``make synth`` reported +0.018 ns on a path inside each multiplier
       for which ``make synth-mul`` reported +1.475 ns. The synthesis
       timing estimates every wire from the area of the whole netlist, so
       the same gates timed inside the 16.45 mm2 top get longer wires than
       in the 2.0 mm2 multiplier.
     - medium
     - Both targets time the multiplier alone with wires from its own
       area. ``make synth`` times each unit alone from the top's netlist
       and the paths between units in the whole netlist, and fails on the
       lesser slack. The whole-netlist figure is printed as well.
     - ``make synth``, ``make synth-mul``

9. Review of the windowed Pedersen hash
=======================================

The PEDHASH mode of release 1.4 was reviewed before design work by a
reviewer who had only the requirements and the plan. The reviewer worked
note commitments and Merkle-tree hashes, message lengths at the segment and
byte edges, the scalar formation, blinding, the u output, the descriptor
checks, slots, aborts and the budgets through the mode. Four findings, DR24
to DR27, are listed below in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR24
     - N = 188 gives a last chunk of bits 186 to 188. Bit 188 lies past N
       in the last byte, but the decoder masked only whole chunks, so a host
       that leaves that bit at 1 turns the chunk's +(1 + s0 + 2 s1) into its
       negative and the hash is wrong. N = 1, 4, 8, 190 and 1,324 fail the
       same way.
     - medium
     - The decoder forces every message bit at or past N to zero before it
       forms chunks, and chunk j is missing when 3j is at least N. Both
       masks are thermometer decodes of N.
     - top test ``ped_model`` (N = 1, 2, 4, 8, 188, 190, 1,324 with c = 0
       and all-ones bytes past the message), ``segdec`` unit test
   * - DR25
     - With r read from memory the message started at lane bit 256, and
       with r from a key slot or no commitment at lane bit 0, so a decoder
       wired to one position read r's bits as chunks, or lost the first
       256 message bits, in the other.
     - low
     - The message always starts at operand byte 32 and lane bit 256.
       Operand bytes 0 to 31 hold r and are read only when r comes from
       memory, and base S takes its scalar from lane 0 or the key copy.
     - top tests ``ped_sapling`` (note commitment with r from memory and
       from a key slot, Merkle-tree hash), ``ped_model``
   * - DR26
     - With S = 2, N = 190 reads 3 message beats and N = 378 reads 6, and r
       from memory adds 4 beats, so a testbench that checks one span per
       curve, S and c sees spread in an idle system.
     - low
     - The compute count is a constant per curve, S and c. The idle span is
       a constant per curve, S, c, source of r, operand beat count and line
       offset, and the budget states read and write latencies up to 32.
     - top test ``ped_span`` (zero spread of the count over N within S, r
       source and data, and of the idle span within each group of equal
       reads)
   * - DR27
     - A segment count formed by compares against multiples of 189
       saturates at 8, so N = 1,600 with no commitment and n = 8 passed the
       check n = S + c and hashed bits 0 to 1,511 only.
     - low
     - N above 1,512 is BAD_DESC.
     - top test ``ped_errors`` (N = 0, 1,513, 2,047, n one above and one
       below S + c), ``bus`` unit test

10. Findings on release 1.4
===========================

A review of release 1.4 found that the layout of the context missed setup at
the slow corner on four paths, in the three layouts of its final RTL or the
RTL one change before it. They are named RI1 to RI4. RI5 and RI6 were found
in the layouts and the synthesis of the fixes, and all six are listed in the
same form.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RI1
     - The claim response ``claim_i`` arrives 8.75 ns after the edge and
       enabled the copies of the slot masks in the scalar unit, whose D pins
       also carried 1.8 ns of hold buffers. The path missed by 0.157 ns.
     - medium
     - The copies load in every start cycle of a job that claims slots for
       its bases, with an enable of registered terms only, and a start that
       fails wipes them in its clearing cycles. Their parity is checked only
       while the claim is held, so a failed start with a bad mask still ends
       with its own status and no fault.
     - ``make pnr PNR_UNITS=ctx``, ``ctx`` and ``scalar`` unit tests, top
       test ``mask_failed_start``, proof ``zero_eng``
   * - RI2
     - One bit of the multiplier request ``mul_o`` missed by 0.146 ns, from
       the engine's curve register through the curve constants of the
       operand network, where one register drove every constant bit of the
       four operand ports.
     - medium
     - Every constant bit that differs between curves is a register of its
       own, loaded from the job curve in every cycle and kept apart in
       synthesis, and the bits that are equal on every curve are wired. The
       constant leg of each operand mux starts at a flop, for any number of
       curves.
     - ``make pnr PNR_UNITS=ctx``, ``frf`` unit test, the assertion that the
       registers hold the running curve's constants in every top test
   * - RI3
     - The N magnitudes of the segment decoder were a 2,048-bit source of
       the operand network used by PEDHASH alone, which widened every
       operand mux of the context and added to its congestion.
     - low
     - A missing chunk of a present segment gets the field 4, so every
       segment's magnitude P_i has all 63 fields and P_i - N is the segment
       scalar for one constant N. The offset enters as the constant high
       half -N 2^-256 mod l through the key copy that PEDHASH never uses, and
       the segment runs the reduction of every COMMITN scalar. The source and
       its constant are gone.
     - ``segdec`` and ``ctx`` unit tests, top tests ``ped_model``,
       ``ped_sapling``, ``ped_span``
   * - RI4
     - An operand beat ``opnd_i`` into a lane of the intake missed by
       0.326 ns after a congested global route.
     - low
     - The beat is registered before its index is decoded and the lane is
       written, so the port ends at one register. The compute counts are
       unchanged.
     - ``make pnr PNR_UNITS=ctx``, ``ctx`` unit test, proof ``zero_ctx``
       (the beat register is a secret)
   * - RI5
     - The constant registers of RI2 loaded straight from the job curve,
       one net to about 1,400 D pins. Synthesis leaves the buffers of such a
       net to the layout, so ``make synth``, which times each unit alone as
       written, failed the context by 7.6 ns on a path that the layout
       buffers.
     - low
     - The registers load through 44 kept copies of the job curve, one per
       64 constant bits, so that no net of the bank drives more than 64 of
       them.
     - ``make synth``, ``frf`` unit test (two-cycle lag of the constants)
   * - RI6
     - A layout of the context with the fixes of RI1 to RI5 missed by
       0.277 ns from the destination tag of the multiplier response
       ``mul_rsp_i`` (arriving at 5.0 ns) through the decode of the bank's
       write enables and their fanout to 256 flops each, behind 2.4 ns of
       hold buffers. The layout one change before had passed the same path
       by 0.060 ns.
     - medium
     - A product returns exactly L_MUL cycles after its issue, so the bank
       keeps the destinations of its products in flight and decodes the
       write and forward enables into registers a cycle ahead. A kill drops
       them as the multipliers drop the products. The response carries only
       its data into the bank, and an assertion checks that it arrives
       exactly when a product is due.
     - ``make pnr PNR_UNITS=ctx``, ``frf`` unit test (loads by issued
       products, the kill), proof ``zero_eng`` (the products in flight of a
       cleared engine), the assertion in every top test

11. Review of the short-Weierstrass curve mode
==============================================

A third curve, Pallas, in every job mode was reviewed before design work by
a reviewer who had only the requirements and the plan. Three findings, DR28
to DR30, are listed below in the same form. Release 1.4.2 built Pallas in
every mode but VARMUL and BATCH, and release 1.5 adds those two. The rows
name the tests that cover each finding.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR28
     - q = 2^254 + delta with delta about 2^125.1, so with a rho below 2^128
       the term rho delta covers only about half of 2^254. Over 20,000
       blindings bit 253 of k' was set in 6.6 % of jobs for k = 1 and in
       93.6 % for k = 2^253 + 1, and the comb address bit that carries it
       follows the key.
     - high
     - Pallas takes a rho of 160 bits (five entropy words a scalar), so
       rho delta wraps about 2^31 times. k' < 2^415 gives 18 comb columns.
     - model test ``blind_stats`` (every comb index bit and VARMUL digit of
       four keys over 10,000 blindings, and a control run with a 128-bit rho
       that must show the bias), unit test ``scalar`` (k' = k + rho q with
       160-bit rho, 18 comb columns, 104 VARMUL windows of 4 bits),
       top-level tests ``pallas_commit`` (five entropy words a scalar) and
       ``pallas_varmul`` (seven entropy words a VARMUL)
   * - DR29
     - A fault that zeroes one product of the final inversion gives
       Z^-1 = 0 and x = y = 0. The projective result still passes
       Y^2 Z = X^3 + 5 Z^3 with Y nonzero, and an affine check that accepts
       (0, 0) as the identity passes too, so the job writes 32 zero bytes
       with status OK.
     - medium
     - The affine exemption holds only when the projective Z is zero, and
       then X must be zero too. With Z nonzero the affine result must lie on
       the curve. A BUILD entry gets no exemption.
     - top-level test ``pallas_fault`` (one product of a Pallas COMMIT2
       zeroed in the final inversion, and one in the comb, each ending FAULT
       with the alarm and no result write), ``pallas_varmul_fault`` (one
       product of a Pallas VARMUL's final inversion zeroed while the other
       context runs a Jubjub VARMUL), ``pallas_commit``, ``pallas_pedhash``,
       ``pallas_varmul`` (k = 0 and k = q) and ``pallas_batch`` (identity
       sums written as 32 zero bytes with OK)
   * - DR30
     - Ed25519's l = 2^252 + delta with delta about 2^124.4, so rho delta
       below 2^252.4 wraps only about 1.3 times. Bit 251 of k' is set in
       about 38 % of jobs for k = 1 and 61 % for k = 2^251, which reveals
       about two top bits of a key over many jobs.
     - low
     - None in the RTL. A 160-bit rho would add two comb columns and eight
       VARMUL windows and put Ed25519's VARMUL above its target. The bias is
       stated in the specification and listed as a known issue.
     - model test ``blind_stats`` (prints the Ed25519 frequencies, 38.4 %
       and 61.7 %)

12. Findings of release 1.4.2
=============================

The layouts, synthesis and checks of the Pallas release found the faults
below. They are listed in the same form as the review findings.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RP1
     - The multiplier with six moduli has a deeper clock tree (1.03 ns to
       its response registers at the slow corner), and its response output
       missed its valid time of 1.5 ns by 0.01 ns.
     - low
     - The multiplier response is valid at 1.75 ns and the scheduler's input
       arrives at 2.25 ns, taken from the scheduler's share of the
       forwarding path (1.00 ns of logic in 2.25 ns).
     - ``make pnr PNR_UNITS="mul sched"``
   * - RP2
     - The context passed by only 0.006 ns, from bit 0 of the micro-op
       word's source field through 3.6 ns of buffers that spread the decoded
       select over the 256 bits of the operand multiplexer.
     - medium
     - Each 64-bit slice of both multiplier operands decodes its select from
       a kept copy of the source field, loaded with the word.
     - ``make pnr PNR_UNITS=ctx``, assertion ``a_mul_copies`` in the
       sequencer and the bank, ``frf`` and ``pseq`` unit tests
   * - RP3
     - With RP2 fixed, the context missed by 0.43 ns from the key-pick
       register through a chain of four buffers to the scalar high halves
       of the operand network.
     - medium
     - Each 64-bit word of the high halves takes a kept copy of the pick.
     - ``make pnr PNR_UNITS=ctx``, assertion ``a_key_pick_copies``, ``ctx``
       unit test
   * - RP4
     - The slice decode of RP2 read the curve constants inside a function
       called from a continuous assignment, which synthesis follows but the
       simulator does not re-evaluate when only the constants change.
     - medium
     - The constants are an argument of the function.
     - found by the warning of ``make synth`` on the tree before the fix,
       ``frf`` unit test after it; no synthesis of the fixed tree was run


13. Findings of release 1.5
===========================

The tests, layouts and proofs of release 1.5, which adds VARMUL and BATCH
on Pallas, found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV1
     - The context filled the padding records of a BATCH with y and the
       sign of x of the generator, the Edwards encoding. On Pallas that
       word does not decode, so a Pallas BATCH of one base with scalar q
       ended INVALID instead of OK.
     - high
     - The padding takes x and the parity of y of the generator on a
       short-Weierstrass curve.
     - top-level tests ``pallas_batch`` (n = 1, 3, 5 among others) and
       ``pallas_batch_claims``, ``ctx`` unit test (padding rows of every
       curve)
   * - RV2
     - The context missed its layout by 0.220 ns at the slow corner, from
       the port ``key_busy_i`` through the next-state decode to the enables
       of the 512 lane flops that take a HASH digest, behind hold buffers
       on their data pins.
     - medium
     - A HASH to memory copies the digest in every cycle of its fetch
       state, so the enable is decoded from registers only. The last copy
       is the one of the cycle that leaves the fetch state, as before.
     - ``make pnr PNR_UNITS=ctx``, top-level tests ``hash_model_ed``,
       ``hash_keys``, ``hash_span``
   * - RV3
     - The engine's zeroization proof took about 30 to 57 minutes, because
       the blinding resolve wrote each of the 432 scalar bits through the
       register index, which elaborated into a write of all eight scalar
       registers per bit (7.6 million wire bits in the proof model).
     - medium
     - The loop over the registers stands outside the loop over the bits,
       with the same writes in the same order, and the proof gives the
       constant tables a free value in every cycle.
     - ``make formal`` (``zero_eng`` in 44 s on one core), unit test
       ``scalar``, ``python3 scripts/formal_faults.py zero_eng``
   * - RV4
     - The planted copy of the engine proof's environment without the
       multiplier rule no longer fails, because the register bank takes its
       write enables from its own record of the products in flight, which
       the kill clears (finding RI6).
     - low
     - None. The rule stays in the environment, and the fault script
       expects that copy to pass, so a proof that comes to depend on the
       rule is reported.
     - ``python3 scripts/formal_faults.py zero_eng``

14. Findings on release 1.5
===========================

A top-level probe of release 1.5 found the fault below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RW1
     - An Ed25519 BATCH of 48 records is aborted 443 cycles after its
       descriptor is accepted, as the reduced scalars are written back. The
       context dropped its area request in the first clearing cycle, the
       table unit freed the area, and two cycles later the memory-op unit,
       cleared only in the last clearing cycle, wrote the reduced-scalar
       row of record 44 into the freed area (assertion
       ``a_batch_write_owned``). Aborts in the compute phase of 40- to
       64-record batches failed the same way on every curve.
     - medium
     - The context holds a granted area request through its clearing
       cycles, by a registered flag of the grant, so the area is freed in
       the cycle after the memory-op unit is cleared.
     - top-level test ``batch_abort_area``, ``ctx`` unit test, assertions
       ``a_batch_req_clearing``, ``a_batch_req_released`` and
       ``a_engine_area_held``, ``make pnr PNR_UNITS=ctx``
