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

The units are listed below.

==================  =========  ================================================
Unit                Instances  Role
==================  =========  ================================================
``bdl_csr``         1          AXI4-Lite registers, interrupts, key writes
``bdl_keyslot``     1          eight write-only 512-bit key slots
``bdl_bus``         1          two rings and the AXI4 manager
``bdl_ctx``         2          job controller, operand and result buffers
``bdl_engine``      2          microcode side of one context
``bdl_pseq``        2          sequencer: program counter, loops, calls
``bdl_frf``         2          16 x 256-bit bank, entry buffer, operand network
``bdl_alu``         2          modular ALU, flags and digits
``bdl_scalar``      2          scalar registers, comb indices, window digits
``bdl_tbuild``      2          table-builder addresses and flags
``bdl_memop``       2          table-RAM access and entry-buffer loads
``bdl_slot_sched``  1          frame counter, slot pattern, scoreboards
``bdl_mont_mul``    2          interleaved Montgomery multiplier
``bdl_comb``        1          table RAM, parity, port phases, slot states
``bdl_fault``       1          fault aggregation and alarm
``bdl_ucode_rom``   1          microcode ROM with one read port per context
==================  =========  ================================================

RAMs and the reset synchronizer sit behind the wrappers ``bdl_sram_sp`` and
``bdl_rst_sync``. Every constant lives in the configuration struct
``bdl_cfg_t`` of ``bdl_pkg``.

2. Arithmetic
=============

2.1 Multipliers
---------------

A multiplier computes a b 2^-256 mod M for one of four moduli chosen per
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
cleared in one cycle.

3. Microcode
============

A microcode word holds a multiply field, an ALU or memory field and a control
field. A context issues at most one word per cycle, in program order. The
scoreboard in ``bdl_slot_sched`` holds a word until its sources are written
(18 cycles after a multiply, 2 after an ALU op) and, for a multiply, until the
context's slot of the current phase is free. Control flow has counted loops,
calls, a repeat count and no branch on data. Flags steer selects and
negations only. The routines and their cycle counts are described in
``doc/microcode.rst``.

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
starts, fetches the operands, takes one entropy word for the starting Z of the
projective accumulator, and starts the routine at the next frame boundary.
When the routine ends it releases the slot claims and hands the status and
result to the ring. On completion or abort the context clears its bank, flags,
scalar registers, entry buffers, operand buffer and key copies, and reads one
fixed table row so that the RAM's address latches hold no secret index.

The comb splits a scalar of 260 bits into five rows of 52 bits and four blocks
of 13 bits. Table t of a base P holds entry e as the sum over the set bits i
of e of 2^(52i + 13t) P. For column j from 12 down to 0 the accumulator is
doubled (except at j = 12) and gets one mixed addition per table. A base
therefore costs 12 doublings and 52 additions.
