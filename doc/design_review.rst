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
documents. Each finding below was shown with a failing case. The fix is the
one now in the architecture and the interface datasheet, and the last column
names the test or run that covers it. The tests are named as in
``dv/tests.txt``, and their current results are listed in the README.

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
       job ends INVALID without a result and without a fault.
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
   * - DR9
     - A REDUCE descriptor with a key select copies a key slot into the
       scalar unit and writes the key mod l to memory.
     - high
     - REDUCE, BUILD and VALIDATE take no key select, and such a descriptor
       ends with BAD_DESC before any key is copied.
     - ``bus`` unit test (descriptor checks), top test ``keys``
   * - DR10
     - The clean-up read of a never-written RAM row after power-up fails its
       parity check and raises a false alarm.
     - high
     - The clean-up read ignores parity and data.
     - ``memop`` unit test, top test ``powerup_ram``
   * - DR11
     - A result address such as 0x1FF0 makes the 32-byte result burst cross
       a 4 KiB boundary.
     - medium
     - The result address must be 32-byte aligned, else BAD_DESC.
     - ``bus`` unit test, top test ``result_align``
   * - DR12
     - An abort after the OK status beat was accepted, with its response
       stalled, could write a second status and advance the index twice.
     - medium
     - The commit point is the cycle the status write is first offered. A
       later abort lets it finish, advances the index once and halts the
       ring.
     - ``bus`` unit test, top test ``abort``
   * - DR13
     - A slot still BUILDING while the status write response is stalled makes
       a job that the host started after seeing OK end with SLOT.
     - medium
     - Claims are released, and a built slot is READY, before the status
       write is offered.
     - top test ``slot_release``
