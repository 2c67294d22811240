.. ===========================================================================
.. architecture.rst : units, pipelines and schedules
.. ===========================================================================

##########################
Badile-ECP architecture
##########################

1. Structure
============

The engine runs two job contexts on one clock. Each context owns a descriptor
ring, a job controller, a microcode sequencer, a register bank with its
modular ALU, a scalar unit and a table-builder address unit. The contexts share
two Montgomery multipliers, the table RAM, the AXI4 manager, the register port,
the key slots and the microcode ROM. Every shared resource is divided in time
by a fixed pattern, so a context never waits on the other one.

.. code-block:: text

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

The units are listed below.

==================  =========  ================================================
Unit                Instances  Role
==================  =========  ================================================
``bdl_csr``         1          AXI4-Lite registers, interrupts, key writes
``bdl_keyslot``     1          eight write-only 512-bit key slots
``bdl_bus``         1          two rings and the AXI4 manager
``bdl_ctx``         2          job controller, operand and result buffers
``bdl_ctx_job``     2          job register, mode decode, start checks and
                               slot claims inside ``bdl_ctx``
``bdl_engine``      2          microcode side of one context
``bdl_pseq``        2          sequencer: program counter, loops, calls
``bdl_frf``         2          16 x 256-bit bank, entry buffer, operand network
``bdl_alu``         2          modular ALU, flags and digits
``bdl_scalar``      2          scalar registers, blinding, masked comb
                               positions, window digits, mask checks
``bdl_tbuild``      2          table-builder addresses, masked walks
``bdl_memop``       2          table-RAM access and entry-buffer loads
``bdl_slot_sched``  1          frame counter, slot pattern, scoreboards
``bdl_mont_mul``    2          interleaved Montgomery multiplier
``bdl_comb``        1          table RAM, parity, port phases, slot states
                               and masks
``bdl_fault``       1          fault aggregation and alarm
``bdl_ucode_rom``   1          microcode ROM with one read port per context
``bdl_hash``        2          BLAKE2b-512 core and message buffers of one
                               context
``bdl_ctx_hash``    2          HASH job control inside ``bdl_ctx``
``bdl_segdec``      2          PEDHASH segment decoder inside ``bdl_ctx``
``bdl_glue``        1          descriptor hand-off check, entropy arbiter
                               and fault causes
==================  =========  ================================================

RAMs and the reset synchronizer sit behind the wrappers ``bdl_sram_sp`` and
``bdl_rst_sync``. Every constant lives in the configuration struct
``bdl_cfg_t`` of ``bdl_pkg``.

2. Arithmetic
=============

2.1 Multipliers
---------------

A multiplier computes a b 2^-256 mod M for one of six moduli chosen per
product (p and l of each curve). A four-stage loop makes one 256 x 64-bit pass
per cycle, and a product makes four passes, one per 64-bit word of b. A
product therefore holds its loop slot for 16 cycles, and four products are in
flight. Partial products stay in carry-save form, and no carry-propagate adder
is wider than 64 bits. With the operand register and the carry resolution, the
dependent-issue latency L_MUL is 18 cycles. Operand a may be any 256-bit value
and b must be below M. The result is fully reduced.

2.2 Issue slots
---------------

Each multiplier takes one product per cycle, in the slot of the frame phase
(cycle mod 4). The slots are pinned as shown below, so each context owns one
slot in every cycle and at most one result returns to a context per cycle.

=====  ============  ============
Phase  Multiplier 0  Multiplier 1
=====  ============  ============
0      context 0     context 1
1      context 1     context 0
2      context 0     context 1
3      context 1     context 0
=====  ============  ============

An idle context leaves its slots empty. They are never lent.

2.3 Register bank and ALU
-------------------------

Each context has 16 entries of 256 bits in flip-flops, all in Montgomery form
with R = 2^256. The ALU adds, subtracts, negates and selects under a flag,
compares, and looks up the Jubjub square-root constants. Its dependent-issue
latency is two cycles. The bank has a multiplier write port with a bypass to
the operand network, an ALU write port and an entry-buffer load port, and is
cleared in one cycle. The curve constants that a micro-op can name (R, R^2
and R^3 mod p and mod l, and d, 2d, sqrt(-1) and the generator in Montgomery
form) sit in registers of their own, which load the constants of the job
curve from the configuration struct in every cycle, so every input of the
operand network leaves a flop. The job curve is set when the descriptor is
taken, well before the engine starts. The constants are public and are not
cleared.

3. Microcode
============

A microcode word holds a multiply field, an ALU or memory field and a control
field. A context issues at most one word per cycle, in program order. The
scoreboard in ``bdl_slot_sched`` holds a word until its sources are written
(18 cycles after a multiply, 2 after an ALU op) and, for a multiply, until the
context's slot of the current phase is free. Control flow has counted loops,
calls, a repeat count and no branch on data. Flags steer selects and
negations only. The routines and their cycle counts are described in
Badile-ECP microcode.

Context k starts every compute phase in frame phase k, so the multiplier
slots and the table-RAM port present the same pattern to every run of a
routine in either context, and a job's compute time depends only on its mode,
curve and base count.

4. Memory
=========

The table RAM has 260-bit rows: 256 data bits and one even parity bit per
64-bit word. A slot takes 384 rows (128 entries of three coordinates), and
each context has 128 scratch rows after the slots. The port alternates, with
context 0 on even cycles and context 1 on odd cycles. Read data is checked and
presented two cycles after the request. Each context has a two-half entry
buffer, so the next table entry is read while the current addition runs.

5. Jobs
=======

The job controller checks key slots and claims table slots in the cycle a job
starts. The key slots register their read selects from the descriptor that
the ring offers as the context takes it, so their read ports name the job's
slots in the start cycle and start at their own registers rather than behind
the context's clock tree. The masks of the named slots are copied into the
scalar unit in the same cycle, whether or not the claim succeeds, because
the claim response arrives too late for the enable of the copies, and a
start that fails wipes them in its clearing cycles. The controller then fetches the operands and takes the job's
entropy words (the starting Z of the projective accumulator, the blinding
factors and the mask word of BUILD and VARMUL). It starts the routine at the next frame boundary once all are in.
When the routine ends it releases the slot claims and hands the status and
result to the ring. On completion or abort the context clears its bank,
flags, scalar registers, blinding factors, mask copies, entry buffers,
operand buffer and key copies, and reads one fixed table row so that the
RAM's address latches hold no secret index. The result buffer is cleared
once its last beat is taken, or at the end of a job that writes no result.

6. Side-channel hardening
=========================

6.1 Scalar unit
---------------

After a secret scalar k is reduced modulo l, the scalar unit replaces it by
k' = k + rho l in its own 384-bit register. The blinding factor rho has 128
bits on Ed25519 and 64 on Jubjub, with bit 0 set to the complement of bit 0
of k, so that k' is odd. The unit
adds a few bits of rho times l per cycle into a carry-save accumulator and
resolves the carries word by word, so no adder is wider than 64 bits. One
blinding takes 40 cycles on either curve, and the next can start in the
cycle its result is readable. REDUCE, BUILD, VALIDATE and the l chain are not
blinded.

The comb positions and the window digits are wiring from the k' registers and
the mask copies, with no recoding pipeline. For a comb lookup the unit takes
the base, the table and the column, and returns the masked position and a
negate flag. For VARMUL it returns the sign and masked position of a k digit,
or the sign and magnitude of an l digit. It checks the parity of every mask
copy in every cycle and reports a bad copy to the job controller, which ends
the job with FAULT and has the slot dropped.

6.2 Signed comb
---------------

The comb recodes an odd k' of n = 24C bits into digits of +1 and -1, split
into six rows of 4C bits and four blocks of C bits, so each of the four
tables has six teeth. Entry e of table t holds the sum of the signed teeth
with the top tooth positive. A lookup whose top digit is negative reads the
complemented index and negates the affine-Niels entry by swapping y + x and
y - x and negating 2dxy. No digit is zero, so no entry is the identity.
Ed25519 uses C = 16 and Jubjub C = 14, derived in ``bdl_pkg`` from the
blinding width and the bit length of l. A base costs C - 1 doublings and 4C mixed additions.

6.3 Masks in the table unit
---------------------------

``bdl_comb`` holds four 5-bit masks with their parity bits per slot, beside
the slot state, so entry e of table t sits at position e XOR m_t. The masks
are written at the slot's READY transition from the release of its BUILD, and
cleared by reset, a failed BUILD, an illegal slot state and a drop request
from a context after a mask fault. A parity error on a read of a slot's rows
also empties the slot, which ``bdl_comb`` finds from the row.

6.4 BUILD
---------

BUILD decompresses and checks P with the l chain alone, then forms the 24
bases 2^(Cm) P, m = 0 to 23, by one doubling chain into 96 scratch rows. Each
table is written by a Gray-code walk that starts at the masked entry, formed
from the bases through selects on the mask bits, and writes position g(i) at
step i. The step signs are flags from the mask, so the rows read and written
do not depend on it. Normalization with one inversion follows in position
order.

6.5 VARMUL
----------

VARMUL recodes k' into 4-bit signed odd digits (96 windows on Ed25519 and 80
on Jubjub) and adds entries of its own table of P, 3P, up to 15P, written to
scratch positions e XOR m by a Gray walk over 2P, 4P and 8P with a 3-bit mask
per job. The l chain keeps its table of 0P to 8P at public positions.

Release 1.1 spread all 64 l windows over the k chain and ran the final
inversion alone. The inversion is one dependent chain that issues into about
one multiplier slot in four, while the spread groups were bound by the slots,
and Ed25519 VARMUL missed its target by 220 cycles (top-level test
``varmul_span_ed`` of ``make test``). The last l windows therefore move behind
the k chain and run interleaved with the inversion of the Z coordinate of k'P.
A lone k window is bound by its latency (226 cycles, printed by ``python3
scripts/gen_ucode.py --check``), so the spread keeps only as many l windows as
fit into the slots that the k chain leaves free. About 20 l windows are
expected to fit under the Ed25519 inversion (4,770 cycles) and about 24 under
the Jubjub one (5,563 cycles), a saving of about 3,000 cycles on either curve.
The split is a constant of each curve, chosen by the microcode generator and
listed in Badile-ECP microcode, section 5.4.

The subgroup verdict now arrives after the inversion. Decompression, the range
checks and the small-order test still end before the k chain, and a point that
fails one of them is replaced by the generator through a select at once. A
point that fails only the subgroup test has a torsion component but lies on
the curve, so the k chain, the inversion and the release checks run on it as
on a valid point and pass. Replacing it by the generator at that stage would
send the generator through the inverse Z of k'P, fail the affine check and
raise a false fault that clears the key slots (DR15). The verdict instead
suppresses the result write, the job ends INVALID, and the clean-up at the job
end clears the result buffer, which holds the encoding of k'P.

7. Batch verification
=====================

BATCH computes S, the sum of (c_i mod l) P_i over n = 1 to 64 variable bases,
with shared doublings, and reports whether 8S is the identity. The host folds
its random coefficients and the signature scalars into the c_i and passes the
generator as one of the bases. Points and scalars are public, so BATCH is not
blinded and its table rows follow the digits.

The operands and tables of 64 bases (about 54 KiB) do not fit the scratch
rows, and comb slots hold resident tables, so the table RAM grows by a batch
area of 1,664 rows after the scratch rows (4,992 rows with 8 slots, 2,688
with 2). Each base has a record of 26 rows: its encoding, its scalar and the
entries P to 8P in three rows each. The area has one owner. A BATCH job
requests it before its records are read and waits while the other context
holds it, and the area alternates between the contexts when both wait
(DR17). The wait lengthens only the span. A job that ends or is aborted
holds the area through its clearing cycles, because a row access of the
memory-op unit that is under way goes on until the unit is cleared in the
last of them.

The records do not pass through the operand buffer. The intake of the
context assembles each 32-byte half of a record from four beats and writes it
to its row in the context's own table-RAM cycles. Records are read in bursts
of at most 8 beats, and each context keeps at most two reads outstanding, so
a 4 KiB intake delays the other context's reads by about two bursts (DR18).
The intake also fills the records of the last group of four bases with the
generator and scalar 0, so every loop of the routine runs over whole groups.

The compute phase runs these steps with fixed counts per curve and n:
reduction of every c_i modulo l, decompression of four bases at a time with
their square-root chains interleaved, the table of each base (2P, 4P, 6P and
8P by doubling, 3P, 5P and 7P by mixed addition with P, DR19), normalization
of every entry to affine-Niels form by Montgomery's trick with one shared
inversion, the main loop and the finish. The main loop runs 64 windows from
the top. Two accumulators, one for the even and one for the odd bases, are
each doubled four times, and then every base adds the entry of its radix-16
Booth digit d = -8 b[4j+3] + 4 b[4j+2] + 2 b[4j+1] + b[4j] + b[4j-1], which
lies in [-8, 8] and needs no carry chain. One memory operation reads the
scalar row, forms the digit and reads the entry's three rows, or three rows
of the identity (1, 1, 0) kept in the scratch rows for a zero digit, and marks
a negative digit in the fourth coordinate of the entry buffer. The entry
buffer's prefetch hides these reads behind the running addition. The finish
joins the accumulators, forms 8S by three doublings for the verdict, and
encodes S after its inversion and release checks.

A base rejected at decompression is replaced by the generator, and a base
whose 8P entry is the identity has small order. Either ends the job INVALID
after the full schedule, with the lowest rejected index in the status word.
BATCH does not test lP, because the cofactored verdict is blind to torsion
components and 64 subgroup tests would cost more than the batch. S is
therefore defined with c_i mod l (DR16).

8. Hash to scalar
=================

HASH computes the personalized BLAKE2b-512 digest of an optional key prefix
and a message of up to 65,535 bytes, and either reduces it modulo l into a
scalar or writes it into a key slot. Each context has its own hash unit
beside it at the top level, so the two contexts' timing stays apart without
a slot pattern, and the unit is laid out on its own.

The core computes one half of the G function on four columns or four
diagonals per cycle: a = a + b + m, d = (d ^ a) >>> 32 or 16, c = c + d and
b = (b ^ c) >>> 24 or 63. No cycle holds more than two 64-bit adders in
series. After each column step the rows of v are rotated so that the
diagonals stand in the columns, and rotated back after the diagonal step.
The four message words of a cycle are picked by the round's sigma one cycle
ahead into registers, so the buffer select stays off the adder path. A block
takes one set-up cycle, 48 half-step cycles and one feed-forward cycle.

The message streams through a ring of three 128-byte block buffers. The
prefix is loaded in the start cycle, and the beats follow in message order.
The unit offers its free space to the ring, and the ring reads only into
that space, with at most two reads of up to 8 beats outstanding per context
and no burst across a 64-byte line (DR22). A block starts only when all its
beats are in, so a stall waits before a block and never inside one, and each
block costs 50 cycles whatever the bus does. The bytes past the message end
and the padding of the final block read as zero.

The context's HASH control sits in ``bdl_ctx_hash``. It starts the unit in
the start cycle, reserves the destination key slot and counts the unit's
working cycles. Without a destination the digest becomes the 64-byte operand
of the REDUCE routine, which then runs as in a REDUCE job. With a
destination the digest goes straight from the unit to the key slots, which
write it only if no host event has cancelled the reservation since the start
(DR20). Every job end and abort clears the unit in one cycle.

The key slots keep one reservation record per context, with even-weight
state codes, so that a flipped bit ends the context's job with FAULT. A
record holds the destination and the prefix slot, whose KEY_CLEAR also
cancels the write, and it takes a written digest back when an abort comes
before the commit point.

9. Windowed Pedersen hash
=========================

PEDHASH computes the Sapling Pedersen hash of a message of up to 1,512 bits,
or its windowed Pedersen commitment, as a COMMITN over generator slots whose
scalars are formed from the message. The ring reads r into operand lane 0
when it comes from memory, and the message always from lane bit 256 (DR25),
so its 1,512 bits fit in lanes 1 to 6.

The segment decoder ``bdl_segdec`` sits beside the context. It registers N
in the cycle the context takes the descriptor, because the descriptor
arrives late in that cycle, and in the next cycle loads one register per
chunk with the chunk's presence, a thermometer decode of N by compares, and
two registers with the number of bits in the last chunk. In the last cycle of the fetch it
forms every segment at once from fixed lane positions. A message bit at or
past N is forced to zero (DR24), and each present chunk j of segment i gives
the 4-bit field e_j + 4 in P_i. A missing chunk of a present segment gives
the field 4, which stands for a chunk of value zero, so every present segment
has all 63 fields and P_i - F = <M_i> with no carry between fields, where F
holds 4 in every field. The context writes P_i into lane i and moves r from
lane 0 into lane S in that cycle.

F is taken off through the high half of the scalar. In a PEDHASH the context
loads the high half of the key copy of select 1, which a PEDHASH never takes
from a key slot, with the constant H = -F / 2^256 mod l of the job curve, and
the key pick decoded with the descriptor gives that copy to bases 0 to S - 1.
Base S keeps the pick of select 0, so r has the high half of its key or zero.
The routine is COMMITN's. It reduces each base's scalar as MontMul(P, R^2 mod
l) + MontMul(h, R^3 mod l), which is P + H 2^256 = <M_i> mod l for a
segment, and then blinds it and runs the comb over the n bases. The operand
network has no source that only PEDHASH uses. The result is either encoded
or written as the canonical affine x after the same release checks, and the
compute count depends on the curve and n alone.

The message, the lanes, r and the chunk registers are job secrets and are
cleared with the context's other operands.
