.. ===========================================================================
.. interface.rst : ports, registers, descriptors and job rules
.. ===========================================================================

##############################
Badile-ECP interface datasheet
##############################

1. Function
===========

Badile-ECP computes Pedersen commitments and twisted-Edwards scalar products
on the Jubjub and Ed25519 curves, and the same products and commitments on
Pallas, a short-Weierstrass curve, in every mode (section 6.10). The host
places 64-byte descriptors in one ring per context in system memory and writes
a producer index. Each of the two contexts fetches its descriptors in ring
order, reads the operands, runs the job on a fixed schedule and writes a
32-byte result and an 8-byte status word back to memory. Both contexts share
two Montgomery multipliers through a fixed slot pattern, so the compute time
of a job depends only on its mode, its curve and its base count.

Every secret scalar is blinded by a random multiple of the group order, and
every table that a secret digit indexes is stored under a random mask, so the
table-RAM addresses of a job are not a fixed function of its key. This
hardening is always on and has no switch (section 11).

Eight table slots in on-chip SRAM hold comb tables of fixed bases. A BUILD job
fills a slot from a compressed point, and commitment jobs name the slots of
their bases. Eight write-only key slots hold secret scalars that a job can use
in place of a scalar from memory.

A BATCH job computes a multi-scalar product over up to 64 variable bases with
shared doublings and checks whether the cofactor times the sum is the
identity, which is the batch equation of Ed25519 and RedJubjub signatures
(section 6.7).

A HASH job computes the personalized BLAKE2b-512 digest of a message in
memory, optionally preceded by the first bytes of a key slot, and either
reduces it modulo l into a scalar in memory or writes it whole into a key
slot (section 6.8). Each context has its own hash unit.

A PEDHASH job computes the windowed Pedersen hash of Sapling over generators
held in table slots, optionally with a commitment term, and writes the
encoding or the affine x-coordinate of the point (section 6.9). It serves
Sapling's note commitment and Merkle-tree hash on Jubjub and computes the
same construction on Ed25519.

2. Ports
========

The top level is ``bdl_ecp_top``. Its parameters are listed below.

=================  ================  ==========================================
Parameter          Default           Meaning
=================  ================  ==========================================
``Cfg``            BDL_CFG_DEFAULT   configuration struct ``bdl_cfg_t``: table
                                     slots and curve constants
``axil_req_t``     bdl_axil_req_t    AXI4-Lite request struct
``axil_rsp_t``     bdl_axil_rsp_t    AXI4-Lite response struct
``axi_req_t``      bdl_axi_req_t     AXI4 request struct
``axi_rsp_t``      bdl_axi_rsp_t     AXI4 response struct
=================  ================  ==========================================

The ports are listed below. All are synchronous to ``clk_i``.

=====================  =====  ==============================================
Port                   Dir    Description
=====================  =====  ==============================================
``clk_i``              in     clock, 80 MHz target
``rst_ni``             in     active-low asynchronous reset
``axil_req_i``         in     AXI4-Lite subordinate request, 32-bit data
``axil_rsp_o``         out    AXI4-Lite subordinate response
``axi_req_o``          out    AXI4 manager request, 64-bit data and address
``axi_rsp_i``          in     AXI4 manager response
``entropy_valid_i``    in     entropy word valid
``entropy_i[31:0]``    in     entropy word
``entropy_ready_o``    out    entropy word taken when valid and ready
``irq_done_o``         out    done interrupt, level
``irq_error_o``        out    error interrupt, level
``alarm_o``            out    fault alarm, sticky until cleared
=====================  =====  ==============================================

3. Reset
========

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer. The whole block is one reset domain. ``rst_ni`` is the reset of
both bus interfaces too. It is asserted together with the reset of the AXI4
subordinate and of the AXI4-Lite manager, or while no transfer is outstanding
on either port. While the synchronized reset is asserted, no port accepts or
offers a transfer. The handshake signals that are low in reset are listed
below.

=====================  =====================================================
Port                   Signals low in reset
=====================  =====================================================
``axil_rsp_o``         AWREADY, WREADY, ARREADY, BVALID, RVALID
``axi_req_o``          AWVALID, WVALID, ARVALID, RREADY, BREADY
``entropy_ready_o``    the port itself
=====================  =====================================================

RREADY and BREADY stay low for one more cycle after the synchronized reset
ends and are high from then on. A beat offered while they are low is not
taken. Reset returns every register to the value in section 4, makes every
table slot EMPTY, clears every key slot and its valid bit, and clears the
alarm. Table RAM contents are not cleared, and the RAM takes no access in
reset. A register access or a doorbell in the first cycle after the
synchronized reset ends is served normally.

4. Registers
============

4.1 Access rules
----------------

The register port is 32 bits wide with a 4 KiB window. Address bits 31:12 and
1:0 are ignored. One write and one read are handled independently. AW and W
can arrive in either order or together. Bytes with WSTRB low are not written,
except in the key window and CTRL, where a write with WSTRB other than 4'hF
has no effect and gets SLVERR. An access to an unmapped address gets SLVERR,
and a read of it returns 0. A write to a read-only register is ignored with
OKAY. A read in the same cycle as a write to the same register returns the
value before the write.

4.2 Global registers
--------------------

The global registers are listed below.

=======  ==========  ======  =================================================
Offset   Name        Access  Fields
=======  ==========  ======  =================================================
0x000    ID          RO      0x4244_4C45
0x004    VERSION     RO      0x0001_0501, release 1.5.1 ([31:16] major,
                             [15:8] minor, [7:0] patch)
0x008    CONFIG      RO      [3:0] table slots, [7:4] contexts (2),
                             [15:8] key slots (8)
0x010    IRQ_STATUS  W1C     [0] done ctx0, [1] done ctx1, [2] error ctx0,
                             [3] error ctx1, [4] alarm
0x014    IRQ_ENABLE  RW      [4:0], reset 0
0x018    ALARM       R/W1    read [0] alarm, [12:4] causes (section 7.3);
                             write 1 to [0] clears the alarm
0x01C    SLOT_STATE  RO      slot k in [4k+3:4k]: [1:0] state (0 EMPTY,
                             1 BUILDING, 2 READY), [2] bit 0 of the curve,
                             [3] context that builds the slot, or that
                             built a READY slot, 0 when EMPTY
0x020    KEY_VALID   RO      [7:0] valid bit of each key slot
0x024    KEY_CLEAR   WO      write 1 to bit k to clear key slot k, reads 0
0x028    SLOT_CURVE  RO      slot k in [2k+1:2k]: curve of a BUILDING or
                             READY slot (section 5.2), 0 when EMPTY
=======  ==========  ======  =================================================

An IRQ_STATUS bit is set by its event and cleared by writing 1. When an event
and a clear of the same bit meet in one cycle, the bit stays set.

4.3 Context registers
---------------------

Context k (0 or 1) has the registers below at 0x100 + 0x40 * k.

=======  =========  ======  ==================================================
Offset   Name       Access  Fields
=======  =========  ======  ==================================================
+0x00    RING_LO    RW      ring base [31:0], bits [5:0] read as 0
+0x04    RING_HI    RW      ring base [63:32]
+0x08    RING_SIZE  RW      [3:0] log2 of the entry count, 0 to 12 (larger
                            values read back as 12)
+0x0C    PROD       RW      [15:0] producer index
+0x10    CONS       RW      [15:0] consumer index
+0x14    CTRL       RW/W1   [0] RUN, write 1 to [1] to abort (reads 0)
+0x18    STATUS     RO      [0] busy, [1] halted, [15:8] error code of the
                            last halt, [31:16] ring index of the error
+0x1C    CYCLES     RO      compute cycles of the last status word whose
                            write got OKAY
=======  =========  ======  ==================================================

All context registers reset to 0.

RING_LO, RING_HI, RING_SIZE and CONS take a write only while RUN is 0 and the
context is not busy. A write at any other time is ignored and gets OKAY. The
register port performs one write at a time, in the order the writes were
issued, and applies this rule in the cycle it performs the write, which is
the cycle before its BVALID is asserted. The rule then reads the same RUN and
busy values that a read of CTRL and STATUS in that cycle would return.

STATUS[0] (busy) is 1 while the ring works on a descriptor, from the cycle
its fetch starts until the ring is done with it, and while a read or write of
the context is outstanding on the AXI4 manager port, read data still to be
dropped after an abort included. When a status write gets its response, CONS
advances and busy falls in the same cycle, the second after the B handshake,
unless another transfer of the context is outstanding. A ring with RUN at 0
starts no fetch, so once busy reads 0 with RUN at 0, it stays 0 until RUN is
written 1. A host that has written RUN 0 and then read busy as 0 can
therefore write these registers, and every such write is taken. The one
exception is a fault: a ring that enters an illegal state (section 7.3) reads
busy in that cycle and the next, so a write performed in either cycle is
ignored.

A CONS write that is taken sets the consumer index to the written value, with
WSTRB applied to bytes 0 and 1. Bits [31:16] are ignored. The write changes
nothing else. It raises no interrupt, and a halted ring keeps its halt bit,
error code and error index until RUN is written from 0 to 1. A read of CONS
whose address is accepted in the cycle the write's BVALID is asserted, or
later, returns the written value.

4.4 Key window
--------------

Key slot k is written at 0x800 + 0x40 * k + 4 * w, for word w = 0 to 15 of the
512-bit little-endian key. The window is write-only and reads return 0. The
rules of key writes are given in section 9.

5. Descriptor ring
==================

5.1 Ring protocol
-----------------

A ring holds 2^RING_SIZE descriptors of 64 bytes at the ring base. The
producer and consumer indices are 16-bit counters, and index i names entry
i mod 2^RING_SIZE. The ring is empty when PROD equals CONS. The host writes
descriptors, then advances PROD. It must keep PROD - CONS at or below the
entry count.

A context fetches the descriptor at CONS when RUN is 1, the ring is not
halted, the alarm is clear, PROD differs from CONS, and the context has no job
and no read or write outstanding. Fetches start at a frame boundary (cycle
mod 4 = 0 after reset). Descriptors of one context are processed strictly in
ring order, one job at a time. The two contexts are independent.

A job ends with a status word written to its status address. CONS advances by
one after the status write gets an OKAY response, and the done event is raised
then.

A driver that sets up a ring again writes RUN 0, waits until STATUS[0] reads
0, then writes RING_LO, RING_HI, RING_SIZE, CONS and PROD in any order and
writes RUN 1 (section 4.3). The first fetch after that reads the entry at the
written CONS, and CONS counts on from the written value, through the 16-bit
wrap from 0xFFFF to 0x0000. The rule on PROD - CONS holds for written values
as well and is taken modulo 2^16. The ring does not check it. With a larger
difference the ring fetches until CONS reaches PROD, and reads each entry
again every time the index comes round the ring.

5.2 Descriptor format
---------------------

The descriptor is little-endian. Its fields are listed below.

========  ======  ===========================================================
Bytes     Field   Meaning
========  ======  ===========================================================
0         mode    job mode (section 6)
1         curve   0 Ed25519, 1 Jubjub, 2 Pallas
2         bases   base count, 2 for COMMIT2, 1 to 8 for COMMITN and
                  PEDHASH, 1 to 64 for BATCH, zero for HASH, ignored
                  otherwise
3         build   slot written by BUILD, zero for HASH and PEDHASH,
                  ignored otherwise
4-5       tag     copied into the status word
6-7       zero
8-15      slots   byte k is the slot of base k, zero for HASH
16, 18    key     key select 0 and 1: bit 7 enable, bits 2:0 key slot,
                  bits 6:3 zero
17, 19    scalar  scalar index replaced by key select 0 and 1. In HASH,
                  byte 17 is the prefix length (0 for 32 bytes, 1 for 64
                  bytes) and byte 19 is zero. Both are zero in PEDHASH.
20-21     length  HASH: message length L in bytes. PEDHASH: message length
                  N in bits. Otherwise zero
22        commit  PEDHASH: 1 for a commitment (term r*R), 0 for a hash.
                  Otherwise zero
23        output  PEDHASH: 0 for the encoding, 1 for the affine
                  x-coordinate. Otherwise zero
24-31     opnd    operand address, the message address in HASH
32-39     result  result address
40-47     status  status address
48-63     person  HASH: personalization, bytes 0 to 15; otherwise zero
========  ======  ===========================================================

A key select with bit 7 clear is unused, and its bits 2:0, and outside HASH
and PEDHASH its scalar byte, are ignored. The exception is byte 18 of
PEDHASH, which is zero (section 5.3).

5.3 Descriptor checks
---------------------

A descriptor that fails any check below ends with status BAD_DESC. The engine
writes that status word, advances CONS and fetches nothing else for it.

* The mode is 0 to 8 and the curve is 0 to 2.
* COMMIT2 has base count 2, COMMITN has base count 1 to 8 and BATCH has base
  count 1 to 64.
* PEDHASH has N from 1 to 1,512, commit byte 0 or 1, output byte 0 or 1,
  and base count n = S + c, where S = ceil(N / 189) and c is the commit
  byte, so n is at most 8.
* Every slot of a used base, and the build slot of BUILD, is below the
  number of table slots (CONFIG[3:0]).
* Key selects are enabled only in COMMIT2, COMMITN, VARMUL, HASH and
  PEDHASH. In the
  first three, the scalar index of an enabled select is below the mode's
  scalar count (2, the base count, 1), and the two selects do not name the
  same scalar. REDUCE, BUILD, VALIDATE and BATCH take no key select, so a
  key slot can never be written out.
* In HASH, key select 0 is the prefix and key select 1 the destination
  (section 6.8). A prefix needs a destination, so a key slot never leaves
  the block even as a digest. Byte 17 is 0 or 1, and 0 when the prefix is
  not enabled. Bytes 2, 3, 8 to 15 and 19 are zero.
* In PEDHASH, key select 0 may be enabled only in a commitment, where the
  key replaces r, and key select 1 is not enabled. Bytes 3, 17, 18, 19 and
  48 to 63 are zero.
* The operand address is 8-byte aligned, in HASH also when L is 0. The
  result address of a mode with a result, HASH without a destination among
  them, is 32-byte aligned, so the 32-byte result never crosses a 4 KiB
  boundary. HASH with a destination writes no result and ignores the result
  address.
* Every zero field is zero.

A descriptor whose status address is not 8-byte aligned gets no status word,
because none can be written there. The ring halts instead, whatever the other
checks give, and the context never sees the descriptor. STATUS then holds
BAD_DESC (0x03) in its error code and the ring index of the descriptor, and
the error event is raised. No operand is read, no result and no status word
is written, and CONS does not advance. Writing RUN 0 and then 1 fetches the
same descriptor again, so before the restart the host must correct the entry,
set the ring up again, or skip the entry. To skip it, the host writes CONS to
the error index plus one while RUN is 0 and the context is not busy (section
4.3). A skipped entry gets no status word and raises no done event.

6. Jobs
=======

6.1 Modes
---------

The job modes are listed below. Scalars are little-endian 256-bit integers, and
every scalar is reduced modulo the group order l before use. On Pallas the
group order is written q, and every l of this section reads as q. A key-slot scalar
is the 512-bit little-endian key reduced modulo l. The secret scalars are then
blinded (section 11.3).

====  ========  ======================  =============  =========================
Mode  Name      Operands (bytes)        Slots used     Result
====  ========  ======================  =============  =========================
0     COMMIT2   v (0-31), r (32-63)     bases 0 and 1  encoding of v*G + r*H
1     COMMITN   scalar k at 32k, k <    bases 0 to     encoding of the sum of
                base count              count-1        scalar k times base k
2     VARMUL    point P (0-31),         none           encoding of k*P
                k (32-63)
3     BUILD     point P (0-31)          build slot     none
4     REDUCE    x (0-63)                none           x mod l (32 bytes)
5     VALIDATE  point P (0-31)          none           none
6     BATCH     n records of 64 bytes   none           encoding of the sum of
                (section 6.7)                          c_i mod l times P_i
7     HASH      message of L bytes      none           digest mod l (32 bytes),
                (section 6.8)                          or the digest into the
                                                       destination key slot
8     PEDHASH   r (0-31), message of N  bases 0 to     encoding or affine x of
                bits from byte 32       count-1        the Pedersen hash or
                (section 6.9)                          commitment
====  ========  ======================  =============  =========================

G and H are the points from which the named slots were built. A COMMIT2,
COMMITN or PEDHASH base may name the same slot twice.

6.2 Encodings
-------------

A point is encoded as the 32 bytes of y, little-endian, with the sign of x
(the least significant bit of x) in bit 255. Decoding rejects the point when
y is at or above p, when x^2 = (y^2 - 1) / (d y^2 + 1) has no square root,
when x = 0 and the sign bit is set, when 8P is the identity (small order), or
when lP is not the identity (outside the prime-order subgroup). A rejected
point ends VARMUL, BUILD and VALIDATE with status INVALID, no result and no
alarm, with the compute count of a valid point.

The first four checks are decided before the point multiplication starts, and
a point that fails one of them is replaced at once by the standard generator
for the rest of the schedule. The subgroup test of VARMUL is decided only
after the final inversion (section 11.6). A point that fails that test alone
has a torsion component, such as the generator plus a point of order 8, and
still lies on the curve. VARMUL therefore computes k'P on it (section 11.3),
forms the affine result and runs the release checks, and these checks pass.
The job then ends with INVALID and no alarm, no result beat is written, and
the compute count is that of a valid point. The result buffer of the context
holds the encoding of k'P until the job ends and is cleared before the status
word is offered on the bus.

6.3 Comb tables
---------------

BUILD of slot s from P writes four tables of 32 entries. Entry e of table t,
with index bits e_0 to e_4, is the point

::

   Q_t(e) = sum over i = 0..4 of (2 e_i - 1) 2^(4Ci + Ct) P  +  2^(20C + Ct) P

where C is the comb column count of the curve (section 11.3). No entry is the
identity. Entry e of table t is stored at position e XOR m_t, where m_t is the
mask of the table (section 11.5), and the entry at position pos of table t of
slot s starts at row 384 s + 3 (32 t + pos). Each entry is stored in
affine-Niels form in Montgomery form (R = 2^256) as three 260-bit rows, y + x,
y - x and 2dxy in that order. A row holds 256 data bits and 4 even parity
bits, one per 64-bit word. A slot becomes READY, and takes the masks of its
BUILD, only when the job ends with OK.

6.4 Status codes
----------------

The status codes are listed below.

=====  ==========  ==========================================================
Code   Name        Meaning
=====  ==========  ==========================================================
0x01   OK          job done, result written where the mode has one
0x02   INVALID     a point was rejected (section 6.2), no result
0x03   BAD_DESC    descriptor check failed (section 5.3), nothing fetched
0x04   SLOT        a named slot is not READY for the job's curve
0x05   BUSY        BUILD on a slot claimed or being built by the other
                   context, or HASH to a key slot that the other context
                   has reserved
0x06   KEY         a named key slot is not valid, or a HASH reservation was
                   cancelled (section 6.8)
0x07   BUS_ERR     SLVERR or DECERR on an operand read or the result write
0x08   FAULT       parity error of a table-RAM word or a table mask,
                   failed result check or illegal state
0x09   ABORTED     the host aborted the job
0x0A   MISMATCH    BATCH done, 8S is not the identity, result written
=====  ==========  ==========================================================

KEY is checked before the slots and the HASH reservation, and none of these
checks reads operands or computes. Statuses BAD_DESC, KEY, SLOT and BUSY
report a compute-cycle count of 0, except KEY for a cancelled HASH
reservation, which ends a job that ran its whole schedule and reports its
count. BUS_ERR reports 0 after an operand read error and the job's count
after a result write error.

6.5 Status word
---------------

The 8-byte status word is written little-endian as one beat.

=======  =======  =========================================================
Bits     Field    Meaning
=======  =======  =========================================================
7:0      code     status code
15:8     index    BATCH with INVALID: index of the first rejected base,
                  otherwise 0
31:16    tag      descriptor tag
63:32    cycles   compute cycles of the job
=======  =======  =========================================================

6.6 Results and write order
---------------------------

A result is written as one 32-byte burst of four 8-byte beats at the result
address. The status word is written after the result's write response. If
that response is not OKAY, the status is BUS_ERR, unless the job was aborted
before its commit point, which ends it with ABORTED. Slots claimed by the job
are released, and a built slot is READY, before the status write is offered
on the bus.

6.7 Batch verification
----------------------

A BATCH descriptor names n = 1 to 64 records at its operand address, each of
64 bytes. Bytes 0 to 31 of record i hold the encoding of a point P_i (section
6.2) and bytes 32 to 63 a scalar c_i, a little-endian 256-bit integer of any
value. The job computes S, the sum over i of (c_i mod l) P_i, and writes the
encoding of S as its result. The status is OK when 8S is the identity and
MISMATCH when it is not. MISMATCH is neither an error nor a fault, and the
result is written in both cases. For a base in the prime-order subgroup
(c_i mod l) P_i equals c_i P_i, and the verdict on 8S is the same whether or
not a base has a torsion component.

Each base is decoded by the first four checks of section 6.2. A base with y
at or above p, with no square root for x, with x = 0 and the sign bit set, or
with 8P_i the identity is rejected. BATCH does not test lP_i. A rejected base
is replaced by the standard generator for the rest of the schedule, the job
runs to its end and ends with INVALID, without result and without alarm. The
index byte of the status word then holds the lowest index of a rejected base.

BATCH takes the starting-Z word only (section 11.2). Its points and scalars
are public, as they are in signature verification, so its scalars are not
blinded and its table rows follow the digits of the scalars unmasked. It
reads no key slot and claims no table slot. The compute count depends only
on the curve and on n rounded up to a multiple of four, because the engine
computes on groups of four bases and fills the missing records of the last
group itself with the generator and scalar 0. The counts are listed in the
results datasheet, section 1.2.

On Pallas the group has prime order q and cofactor 1, so the status is OK
when S itself is the identity, whose result is 32 zero bytes, and MISMATCH
when it is not. A base is decoded by the rules of section 6.10 and is
rejected when x is at or above p or x^3 + 5 is not a square, which covers
x = 0 and the identity's encoding. There is no test of 8P_i. A rejected
base is replaced by the generator and ends the job with INVALID and the
lowest rejected index, as on the other curves.

The records and the tables of a batch lie in a batch area of 1,664 table-RAM
rows after the scratch rows of both contexts, starting at row 384 N + 256 with
N the number of table slots. Record i takes the 26 rows from 26 i on: the
encoding of P_i in row 0, c_i in row 1 (c_i mod l once the compute phase has
reduced it) and the entries e P_i for e = 1 to 8 in rows 2 + 3 (e - 1) to
4 + 3 (e - 1), in affine-Niels form in the order of section 6.3 once the
tables are normalized. On Pallas the three rows of an entry hold the affine
x, y and x again, as its comb entries do. Each row carries parity like every table-RAM row, and
a parity error in a row of the area is a fault of the reading context (section
7.3). The area holds public values only and is not cleared.

The area has one owner at a time. A BATCH job requests it after its
descriptor is accepted and before any record is read. While the other context
holds the area the job waits, and its span grows but not its compute count.
When both contexts wait for a free area, it goes to the context that did not
receive it last, so the batches of one context cannot keep the other waiting
for more than one batch. The owner releases the area when its job ends,
whatever the status, and on abort, once its context has cleared its last
access to the table RAM, so no job reads or writes the area without holding
it. An abort during the wait ends the job with ABORTED within the bound of
section 7.2.

Records are read in bursts of at most 8 beats that never cross a 64-byte
boundary. The context writes each 32-byte half of a record to its row in its
own table-RAM cycles while the reads go on. The compute phase starts when
every record and the Z word are in. SLVERR or DECERR on a record read ends
the job with BUS_ERR before any compute. Each context keeps at most two reads
outstanding on the AXI4 manager port, for every kind of read, so that a
64-record intake delays a read of the other context by at most about 16 beats.

6.8 Hash to scalar
------------------

A HASH job computes the BLAKE2b-512 digest of a message M. M is the prefix,
when key select 0 is enabled, followed by the L bytes at the message address
(L = 0 to 65,535). The prefix is the first 32 or 64 bytes (byte 17) of the
512-bit little-endian key in the named slot, copied when the job starts. The
digest is BLAKE2b as published by its authors, with the parameter block
below. Its compression function, message schedule and padding are those of
RFC 7693, which alone would set the personalization to zero.

===============  =========================================================
Parameter        Value
===============  =========================================================
digest length    64
key length       0
fanout, depth    1, 1
leaf length,     0
node offset,
node depth,
inner length
salt             zero
personalization  descriptor bytes 48 to 63, in parameter bytes 48 to 63
===============  =========================================================

The digest is read as a 512-bit little-endian integer D. Without a
destination, the job writes D mod l of the job's curve as a 32-byte
canonical scalar, as REDUCE does for a 64-byte value. With key select 1
enabled, the 64 bytes of the digest become the key of the destination slot,
byte 0 of the digest in byte 0 of the key, and no result is written. A job
that names the slot later reduces it modulo l as it reduces every key.

The message is read in bursts of at most 8 beats that never cross a 64-byte
boundary, with at most two reads outstanding per context (section 6.7), and
only into free space of the hash unit's buffers. Bytes of the last beat past
the message end are ignored. A message of L = 0 is not read. HASH takes the
Z word only (section 11.2), and the job ends only once it is in. SLVERR or
DECERR on a message read ends the job with BUS_ERR, and no result or key is
written.

The destination is reserved in the cycle the job starts. In that cycle the
slot, its valid bit and its record of words written are cleared, so words
written before the start no longer count toward a complete write. A
key-window word written in the start cycle is written on the cleared slot. A HASH of
the other context that names a reserved destination ends at once with BUSY.
The reservation is cancelled by any of the events below, from the start
cycle to the completion cycle, both included:

* a key-window write of any word of the destination,
* a KEY_CLEAR write that names the destination or the prefix slot,
* the alarm.

The host event itself takes effect as it would without a job (section 9),
so a complete host write during the job leaves the host's key valid in the
slot. A job whose reservation was cancelled runs its schedule to the end,
writes no key and ends with KEY. The completion cycle is the cycle in which
the context, its schedule finished, hands the digest to the key slots,
before its status write is requested. The completion cycle comes only once the
Z word is in. If the reservation is intact in that cycle, the digest is
written into the slot, the valid bit is set, the record of words written is
cleared and the reservation ends, all in that cycle, and the status is OK. An
abort, a fault or a bus error ends the reservation and writes nothing, so the
slot stays cleared. An abort taken after the completion cycle and before the
commit point (section 7.2) clears the slot and its valid bit again, unless a
key-window word, KEY_CLEAR, the alarm or a reservation of the other context
has met the slot since the digest was written. Prefix and destination may be
the same slot, because the prefix is copied in the start cycle before the
clear. A key select of another job that names a reserved slot finds it not
valid, unless the host has written a complete key into it since the start, and
ends that job with KEY.

The compute count of HASH counts the cycles in which the hash unit works on
a block, 50 per block, and then, without a destination, the cycles of the
REDUCE routine. A message of T bytes, prefix included, takes max(1,
ceil(T / 128)) blocks. A block whose bytes have not all arrived waits before
its first cycle, and the wait counts toward the span only. The count is a
constant per curve, output kind and block count, listed in the results
datasheet, section 1.3.

6.9 Windowed Pedersen hash
--------------------------

A PEDHASH job computes the Pedersen hash of a bit string M of N bits (N = 1
to 1,512), or its windowed Pedersen commitment with randomness r, as the
Zcash protocol specification defines them for Sapling. M is padded with zero
bits to a multiple of 3 and split into chunks of three bits (s0, s1, s2),
s0 being the first. The chunks are grouped into segments of 63 chunks, the
last of which may be shorter, so the job has S = ceil(N / 189) segments.
Chunk j of a segment has the value e_j = (1 - 2 s2)(1 + s0 + 2 s1), and
segment i has the scalar <M_i> = sum of e_j 16^j. Base i, for i below S,
holds the generator G_i of segment i, and in a commitment base S holds R.
The result point is

    sum over i < S of <M_i> G_i, plus r R in a commitment.

A chunk that starts at or past bit N is missing and contributes nothing. It
is not a chunk of three zero bits, whose value is +1.

The operands are laid out as below. Operand beat k is the 8 bytes at the
operand address plus 8k.

=============  ===============================================================
Bytes          Content
=============  ===============================================================
0-31           r, a little-endian 256-bit integer, read only in a commitment
               without key select 0 (beats 0 to 3)
32 onward      M in ceil(N / 8) bytes, bit k of M in bit (k mod 8) of byte
               32 + floor(k / 8), read in every job (beats 4 to
               3 + ceil(N / 64))
=============  ===============================================================

Bits at or past N in the last message byte, and the rest of the last beat,
are ignored: the engine forces every message bit at or past N to zero before
it forms chunks, so the padding bits of the last chunk are zero whatever
memory holds. With key select 0, r is the 512-bit key of the named slot
reduced modulo l, as every key scalar is. Each segment scalar and r are
reduced modulo l and blinded (section 11.3) as COMMITN scalars, in base
order.

The message is read in bursts of at most 8 beats that never cross a 64-byte
boundary, with at most two reads outstanding per context (section 6.7).
SLVERR or DECERR on an operand read ends the job with BUS_ERR.

The result is 32 bytes, selected by the output byte: the encoding of the
point (section 6.2), or its affine x-coordinate as a canonical
little-endian integer below p with bit 255 zero, which is the value
Sapling's Extract_J returns. Either is written only after the release
checks of every result (section 7.3). The slots, their claims, the rebuild
locks and the statuses SLOT and KEY are those of COMMITN with n bases, and
so are the meetings of its requests (section 13). A PEDHASH never ends
INVALID, because its slots hold points that BUILD validated.

Sapling's note commitment hashes 582 bits with S = 4 and c = 1 over the
slots of its four generators and R, and its Merkle-tree hash hashes 516 bits
with S = 3 and c = 0. Both use the x-coordinate output. The host places the
personalization bits at the front of M.

The compute count is a constant per curve and base count, so per curve, S
and c, and is listed in the results datasheet, section 1.4. With an idle
other context, a memory that never stalls and an entropy source that always
offers a word, the span is a constant per context, status, curve, S, c,
source of r, number of operand beats read and offset of the operand address
within its 64-byte line.

6.10 Pallas
-----------

Curve 2 is Pallas, the short-Weierstrass curve y^2 = x^3 + 5 over F_p of the
Pasta cycle, which Zcash's Orchard protocol uses. Its constants are those of
the published Pasta definition, listed below.

=========  ====================================================================
Constant   Value
=========  ====================================================================
p          2^254 + 45560315531419706090280762371685220353
q          2^254 + 45560315531506369815346746415080538113, the group order
cofactor   1
generator  (-1, 2), that is (p - 1, 2)
=========  ====================================================================

A Pallas point is encoded as in the Zcash protocol specification: x in bits
0 to 254 as a little-endian integer, with the parity of y (y mod 2) in bit
255, and the identity as 32 zero bytes. Decoding rejects the encoding when x
is at or above p and when x^3 + 5 is not a square. Since 5 is not a square
mod p, no point has x = 0, so the identity's encoding and the encoding with
x = 0 and bit 255 set are rejected by the second check. Every other point
has order q, so there is no subgroup test. A rejected point ends VALIDATE,
BUILD and VARMUL with INVALID, no alarm and the compute count of a valid
point. BUILD then leaves its slot EMPTY, and VARMUL writes no result.

Pallas runs every mode, COMMIT2, COMMITN, VARMUL, BUILD, REDUCE, VALIDATE,
HASH, PEDHASH and BATCH, with the rules of the other curves and q in place of
l. The rules that differ are these:

* The sum of a commitment may be the identity (for example v = r = 0), and
  it is then written as 32 zero bytes with status OK. So is the VARMUL
  product k P for k mod q = 0. The u output of PEDHASH is the affine x,
  which is 0 for the identity.
* BUILD accepts every point that decodes. The slot becomes READY for curve
  2, and a job of another curve that names it ends with SLOT, as a Pallas
  job does that names a slot of another curve.
* Every secret scalar is blinded with rho of 160 bits, so each takes five
  entropy words (section 11.2), and the comb has 18 columns (section 11.3).
* Before a result is released, the projective result (X : Y : Z) must
  satisfy Y^2 Z = X^3 + 5 Z^3 and Y != 0. Then, if Z != 0, the affine
  result must lie on the curve, and if Z = 0, X and the affine x and y must
  be 0. Every entry that BUILD writes must lie on the curve. A failed check
  is a fault (section 7.3).
* The verdict of BATCH is taken on S, not on 8S, and every normalized
  entry of its tables must lie on the curve, a failed entry being a fault
  (section 7.3).

The compute count of each mode is a constant per base count, listed in the
results datasheet, section 1.5, and REDUCE and HASH take the counts of the
other curves.

7. Errors, abort and alarm
==========================

7.1 Bus errors
--------------

SLVERR or DECERR on an operand read ends the job with BUS_ERR. SLVERR or
DECERR on a descriptor read or a status write halts the ring. STATUS then
holds BUS_ERR and the ring index, the error event is raised, and CONS does not
advance. A descriptor with a misaligned status address halts the ring in the
same way, with BAD_DESC in STATUS and nothing written (section 5.3). A halted
ring restarts when RUN is written 0 and then 1, and fetches the entry at CONS
again. The restart runs the job again on the key slots as they are then, so
the host skips a HASH whose prefix is its destination, as below, rather than
let it run again. A host that gives up on that entry writes CONS to the error
index in STATUS[31:16] plus one between the two CTRL writes, once STATUS[0]
reads 0 (section 4.3). The restart clears the halt bit, the error code and
the error index, and the ring goes on from the written CONS.

7.2 Abort
---------

Writing 1 to CTRL[1] aborts the context. An abort arrives two cycles after
the register port performs the CTRL write. The commit point of a job is the
cycle its status write is first offered on the bus.

* An abort that arrives before the job starts (four cycles after the
  descriptor is accepted) drops the descriptor: no status word is written,
  CONS does not advance, and the restart fetches it again.
* Before the commit point, the job ends with status ABORTED and no result.
  A result burst whose address was accepted completes with WSTRB low on
  every beat offered after the abort. A beat already offered on the W
  channel when the abort arrives is written as offered, because a valid
  AXI beat must not change. The context is zeroized and idle within 64
  cycles of the abort (section 12).
* After the commit point, the status write completes unchanged, CONS
  advances once and no second status word is written.
* With no job, outstanding reads are drained and their data dropped.

In every case the ring halts until RUN is written 0 and then 1. An abort never
affects the other context.

In HASH the hash unit stops at once, the outstanding message reads are
drained, and its buffers, chaining value, working vector, byte counter,
prefix copy and digest are zeroized with the context, as they are at every
job end.

In PEDHASH the message, r, the segment scalars and the registers of the
segment decoder are job secrets, because a note's value and address are
private. They are zeroized with the context, within the same 64 cycles.

7.3 Faults and alarm
--------------------

A parity error in the table RAM or in a table mask, a failed release check
on a result, or an illegal state encoding is a fault. ``alarm_o`` rises and
ALARM records the cause. While the alarm is set, every key slot is held
cleared, and neither ring fetches a new descriptor, but jobs already running
finish. Writing 1 to ALARM[0] clears the alarm. An invalid point, a bad
descriptor, a slot or key status and a bus error are not faults.

A parity error in a word read from the rows of a table slot, by any job
including the BUILD of that slot, also makes the slot EMPTY. A parity error
in a scratch row or in a row of the batch area leaves the slots as they are. A job that holds a slot made
EMPTY in this way, or by a mask fault, keeps its claim and its own mask copy
until it ends, so a BUILD of the slot by the other context ends with BUSY
until then. After the alarm is cleared, a job that names such a slot ends
with SLOT and raises no alarm, until the slot is built again.

The state codes of the contexts, the rings, the AXI4 manager's write-burst
control and the register write channel have even weight, so a single flipped
bit there always gives an illegal code. The ALARM cause bits and what follows
each fault are listed below.

=====  ==============  ======================================================
Bit    Cause           Outcome
=====  ==============  ======================================================
4      context 0       parity error, failed result check or illegal state of
                       context 0, of its hash unit or of its key-slot
                       reservation: the job ends with FAULT and no result
                       or key
5      context 1       the same for context 1
6      table RAM       illegal state of a table slot: the slot becomes EMPTY,
                       and a job that holds it keeps its claim and ends
                       normally on the unchanged table, so a BUILD of the
                       slot ends with BUSY until that job ends. An illegal
                       state of the batch-area owner frees the area, and a
                       BATCH job that held it ends with FAULT (cause 4 or 5)
7      other           a descriptor reached a context with a mode or base
                       count that the ring refuses: the job ends at its start
                       with FAULT, and nothing is claimed, read or written
                       but the status word
8      ring 0          illegal state of ring 0, see below
9      ring 1          illegal state of ring 1, see below
10     AXI4 manager    illegal state of the write-burst control, see below
11     register port   illegal state of the register write channel, see
                       below
12     table mask      parity error in a job's copy of a slot's masks or of
                       the VARMUL mask (section 11.5): the job ends with
                       FAULT and no result, and the slot of every base with
                       a bad copy becomes EMPTY (no slot for the VARMUL
                       mask)
=====  ==============  ======================================================

A ring in an illegal state halts. STATUS holds FAULT (0x08) and the ring index
CONS, and the error event is raised. A job that the context holds is aborted,
its end is taken from the context and dropped, and no result and no status
word is written for it. Beats still owed to the bus go out with WSTRB low,
except a beat already offered, which is written as offered (as for an abort,
section 7.2). CONS does not advance, so after the alarm is cleared and RUN is
written 0 and then 1, the same descriptor is fetched and its job runs again. A
status beat that was already offered is therefore written a second time by
that run. A host that writes CONS past the entry while RUN is 0 (section 7.1)
skips the job instead. The ring reads busy in the cycle it enters the illegal
state and the next, even with RUN at 0, so a write to RING_LO, RING_HI,
RING_SIZE or CONS performed in those two cycles is ignored (section 4.3).

The AXI4 manager in an illegal write-burst state completes the burst in
progress with WSTRB low on every remaining beat, because the subordinate may
already hold its address. The write response of that burst reaches the ring as
SLVERR, so a result write ends the job with BUS_ERR and a status write halts
the ring with BUS_ERR. Reads are not affected.

The register port in an illegal write-channel state drops the write it holds,
if any. Nothing is written and no response is given for that write, so a host
with a write outstanding must reset the block and its register-port
interconnect (section 3). Reads are not affected.

8. Interrupts
=============

The done event of context k sets IRQ_STATUS[k] when a status word is
acknowledged. The error event sets IRQ_STATUS[2 + k] when the ring halts on a
bus error, a misaligned status address or an illegal state, or when a status
word with code FAULT is written. The alarm sets
IRQ_STATUS[4]. ``irq_done_o`` is the OR of IRQ_STATUS[1:0] and
IRQ_ENABLE[1:0], and ``irq_error_o`` the OR of IRQ_STATUS[4:2] and
IRQ_ENABLE[4:2], bit by bit.

9. Key slots
============

Each key slot has a valid bit. Every write to a slot clears its valid bit,
and a write of word 0 starts a new key. A write of word 15 sets the valid bit
when all 16 words have been written since word 0. A write that completes a
key clears the record of words written, so a rewrite of words 1 to 15 without
word 0 leaves the slot invalid. KEY_CLEAR, the alarm and reset clear the slot
and its valid bit. A job copies its key slots and checks their valid bits in
the cycle it starts. A word-0 write in that same cycle is seen after the copy,
so the copy takes the old key and the old valid bit. A HASH job reserves its
destination slot and writes its digest there (section 6.8). KEY_VALID reads 0
for a reserved slot until the digest is written, unless the host writes a
complete key into it during the job, which cancels the reservation.

10. Table slots
===============

Each slot is EMPTY, BUILDING by one context, or READY for one curve. A job
claims all its slots in the cycle it starts. A job that names a slot that is
not READY for its curve ends at once with SLOT. BUILD on a slot that the other
context has claimed, or is building, ends at once with BUSY. When both
contexts start in the same cycle, context 0 claims first. A slot leaves
BUILDING as READY on OK and as EMPTY otherwise. A READY slot becomes EMPTY
after a parity error in its masks or its table words (section 7.3).

11. Side-channel hardening
==========================

11.1 Principle
--------------

Release 1.1 keeps the table-RAM addresses and the window digits of a job from
being a fixed function of its secret scalars. Every secret scalar is blinded by
a fresh random multiple of the group order, the comb uses signed digits so that
no table holds the identity, and every table that a secret digit indexes is
stored at positions permuted by a random mask. The hardening is always on, and
no register, descriptor field or parameter turns it off. Its randomness comes
from the entropy port, which every job reads while its operands are fetched.

11.2 Entropy words
------------------

A job takes its entropy words during its operand fetch, in the order below.
Its compute phase starts only when all of them are in (section 12).

==================  ==========================================================
Words               Use
==================  ==========================================================
0                   z of the starting accumulator (0, z, z, 0), with bit 0
                    set to 1
next B/32 for each  rho of the scalar, least significant word first (word q
blinded scalar      gives bits 32q + 31 to 32q), with B = BLIND_W. The
                    scalars come in descriptor order, v then r for COMMIT2,
                    scalar 0 to n - 1 for COMMITN, the S segment scalars
                    and then r for PEDHASH, and k for VARMUL.
last, BUILD         mask word, bits [5t+4:5t] give m_t of table t = 0 to 3,
                    bits 31:20 unused
last, VARMUL        mask word, bits 2:0 give the k-table mask m, bits 31:3
                    unused
==================  ==========================================================

The word count of each mode is listed below, with n the base count of COMMITN
and PEDHASH.
Ed25519 COMMITN with 8 bases takes 33 words, and Pallas COMMITN with 8 bases
41.

========  ========  ========  ========
Mode      Ed25519   Jubjub    Pallas
========  ========  ========  ========
BATCH     1         1         1
COMMIT2   9         5         11
HASH      1         1         1
COMMITN   1 + 4n    1 + 2n    1 + 5n
PEDHASH   1 + 4n    1 + 2n    1 + 5n
VARMUL    6         4         7
BUILD     2         2         2
REDUCE    1         1         1
VALIDATE  1         1         1
========  ========  ========  ========

A scalar taken from a key slot is blinded with the entropy words of the
scalar it replaces, so a key select changes neither the count nor the order.
The words are job secrets and are zeroized with the context (section 7.2).

11.3 Scalar blinding
--------------------

After its reduction modulo l, every scalar k that drives a secret point
multiplication is replaced by k' = k + rho l. These are v and r of COMMIT2,
every scalar of COMMITN and PEDHASH and k of VARMUL. rho is BLIND_W bits wide and formed
from the scalar's entropy words with bit 0 replaced by the complement of bit
0 of k. l is odd, so k' is always odd, which both recodings need. REDUCE,
BUILD and VALIDATE are not blinded, and neither is the lP check, whose scalar
is public. Ed25519 needs the wider rho because its l is 2^252 plus a term
below 2^125, and rho times that term must reach bit 252 to change every bit
of k. Pallas's q is 2^254 plus a term below 2^126, and its rho of 160 bits
makes rho times that term wrap about 2^32 times around 2^254, so the top
bits of k' no longer follow those of k.

k' is formed in the compute phase in a fixed number of cycles. rho, k' and
every intermediate are job secrets and are zeroized with the context (section
7.2). The widths of each curve, and the comb and window geometry that follows
from them, are listed below.

=====================================  ========  ========  ========
Quantity                               Ed25519   Jubjub    Pallas
=====================================  ========  ========  ========
BLIND_W, bits of rho                   128       64        160
bits of l (q on Pallas)                253       252       255
k' is below                            2^381     2^316     2^415
comb columns C                         16        14        18
comb bits n = 24C                      384       336       432
VARMUL k windows W                     96        80        104
VARMUL k-window bits 4W                384       320       416
l windows                              64        64        none
=====================================  ========  ========  ========

11.4 Signed comb
----------------

COMMIT2 and COMMITN recode each blinded scalar s = k', which is odd and below
2^n, as b = (s + 2^n - 1) / 2. Bit p of b is bit p + 1 of s for p below n - 1,
and bit n - 1 of b is 1. The digit of bit p is sigma_p = 2 b_p - 1, which is
+1 or -1, and s is the sum of sigma_p 2^p. The n bits form six rows of 4C
bits, each split into four blocks of C bits, and table t holds the six teeth
of block t. No digit is zero, so no lookup needs the identity.

The lookup of table t at column j takes the six bits b_i = b[4Ci + Ct + j],
i = 0 to 5. If b_5 is 1, the index is e = {b_4, ..., b_0} and the entry is
added as stored. If b_5 is 0, the index is e = ~{b_4, ..., b_0} and the entry
is negated, by swapping y + x and y - x and negating 2dxy. The entry is read
at position e XOR m_t of the table, three rows in the order of section 6.3.
The scalar unit computes the position and the negate flag, and the unmasked
index never leaves it.

The accumulator starts at the randomized identity. For each column from
j = C - 1 down to 0, it is doubled (before every column but the first) and
then takes one mixed addition per table. A base therefore costs C - 1
doublings and 4C mixed additions. COMMIT2 keeps one accumulator per base and
joins the two with one full addition. COMMITN shares one accumulator among
its bases.

The lookups of a job follow the loops below, from outer to inner, and this
order fixes the sequence of table rows that the job reads.

========  ======================  ======================  ======================
Mode      Outer loop              Middle loop             Inner loop
========  ======================  ======================  ======================
COMMIT2   column j = C - 1        table t = 0 to 3        base 1 (H, scalar r),
          down to 0                                       then base 0 (G, v)
COMMITN   column j = C - 1        base b = n - 1 down     table t = 0 to 3
          down to 0               to 0
========  ======================  ======================  ======================

11.5 Masked table addressing
----------------------------

Each of the four tables of a slot has a 5-bit mask m_t, and entry e of table
t is stored at position e XOR m_t. The masks of a slot and one even parity
bit per mask are slot state, held in registers of the table unit beside the
slot state and never in the table RAM. They are taken from bits 19:0 of the
mask word of the BUILD that wrote the slot, stored when the slot becomes
READY, and cleared by reset and by every event that makes the slot EMPTY.
Software draws fresh masks for a slot by building it again.

A job copies the masks of the slots of its bases in the cycle it claims them
(zero masks with zero parity for bases it does not use). The scalar unit
checks the parity of every copy in every cycle while the claim is held, and
a mismatch is a mask fault (section 7.3). A job whose start fails (a slot,
key or busy status, a refused shape or an abort) ends with its own status
and no mask fault, even when the mask of a named slot has bad parity. The copies are job secrets and are zeroized with
the context.

BUILD forms the 24 bases B_m = 2^(Cm) P, m = 0 to 23, with one doubling
chain, and tooth i of table t uses B_(4i+t). Each table is then written by a
Gray-code walk with g(i) = i XOR (i >> 1). The walk of table t starts at
entry m_t, formed from B_(20+t) and the bases of teeth 0 to 4 through selects
on the bits of m_t. At step i = 0 to 31 it holds entry g(i) XOR m_t and
writes it to position g(i). Each later step adds or subtracts twice the base
of the tooth in which g(i - 1) and g(i) differ, with the sign of the unmasked
walk inverted where that bit of m_t is 1. Normalization then runs over the
positions in order. The rows that a BUILD reads and writes, and their order,
are therefore the same for every mask word.

11.6 VARMUL
-----------

VARMUL recodes k' into W signed odd digits. With b formed as in section 11.4
for n = 4W, nibble j of b, nib = b[4j+3:4j], gives the digit
d_j = 2 nib - 15, an odd value from -15 to 15, and k' is the sum of d_j 16^j.
The k chain runs windows j = W - 1 down to 0, each with four doublings and
one full addition of a k-table entry.

The k table holds the eight entries (2e + 1) P, e = 0 to 7, in cached form
(Y + X, Y - X, 2Z, 2dT), entry e at position e XOR m with the 3-bit mask m of
the job. Position pos takes scratch rows 4 pos to 4 pos + 3 of the context. A
digit with nib[3] = 1 uses e = nib[2:0] as stored, and a digit with
nib[3] = 0 uses e = ~nib[2:0] negated. Each window reads its four rows once,
in window order. The table is written by a Gray walk over 2P, 4P and 8P that
starts at entry m and writes position g(i) at step i, so its row sequence is
the same for every mask. The VARMUL mask copy carries one parity bit, checked
like the slot masks.

On the Edwards curves the l chain, which checks that lP is the identity,
keeps the table of 0P to 8P at scratch rows 80 to 115, read at the public
digits of l. The decompressed x and y stay in scratch rows 116 to 119.
Scratch row r of context c is table-RAM row 384 S + 128 c + r, with S the
number of table slots (CONFIG[3:0]).

The 64 l windows run in two parts. The first part is spread over the k chain
in groups, where the l windows take multiplier slots that the k chain leaves
free. The remaining l windows run after the last k window, interleaved with
the inversion of the Z coordinate of k'P. The number of l windows under the
inversion is a constant of each curve, chosen by the microcode generator and
listed with the group layout in Badile-ECP microcode, section 5.4. The
subgroup verdict is therefore known only at the end of the inversion, and
the result write waits for it. The outcome for a point that fails only the
subgroup test is given in section 6.2.

BUILD and VALIDATE run the l chain without a k chain. They share the table
routine of VARMUL, so they also write the k table, with mask 0, and nothing
reads it.

On Pallas W is 104, and the entries are projective (X, Y, Z) with Z again in
the fourth row. A negated entry has -Y. The walk starts from 8P less the sum
of P, 2P and 4P, each negated where the matching bit of m is set, which gives
entry m with a negation as the only select. 2P, 4P and 8P are kept in scratch
rows 80 to 91. Pallas has no l chain, so its windows run alone, and the
inversion and the encoding follow the last window.

11.7 Protection and limits
--------------------------

Blinding gives every job fresh digits, so averaging many runs with one key
finds no fixed relation between a table-RAM address and a key bit, with one
exception on Ed25519. Its l is 2^252 plus a term of about 2^124.4, so rho
times that term wraps only about 1.3 times around 2^252, and the top bits of
k' still follow the key. Bit 251 of k' is set in about 38 % of jobs for
k = 1 and 62 % for k = 2^251. Bit 252 also depends on bit 0 of rho, which
is the complement of bit 0 of k, so it is set in about 23 % of jobs for
k = 1 and 77 % for k = 2. Averaged over many jobs with one key, the comb
addresses that carry these bits reveal about the top two bits of the key and
its parity. A 160-bit rho would remove the bias but put VARMUL above its
cycle target, so Ed25519 keeps 128 bits. Jubjub shows no such bias. The masks
hide the index of a single lookup, whose position is uniform over its table
whatever the index. The rows written by BUILD and by the k-table walk do not
depend on the masks and reveal nothing about them.

Within one run the masks cancel between lookups of one table, because the
XOR of two positions of a table is the XOR of the two entry indices. An
observer who records every table-RAM address of one run therefore has only
2^20 mask candidates per slot to try, or 2^3 for the VARMUL k table, and each
candidate gives the digits. The masks give no single-trace protection against
such an observer. The l chain reads its table at public positions and reveals
nothing about k.

12. Timing
==========

A descriptor is accepted in the cycle its last read beat is taken. The
compute phase of context k starts in the first cycle with frame phase k
(cycle mod 4 after reset) after the operands and all entropy words of the job
(section 11.2) are in the context, and ends when the checked result is in the
result buffer. Its length, reported in the status word, is a constant for
each mode, curve and base count, whatever the context, the scalars, the
points, the entropy words, the phase in which the operands arrived or the
other context's load. Waiting for entropy lengthens the span from descriptor
accepted to status written and never the compute count. A span ends with the
handshake of the status write's response. With an idle other context, a memory
that never stalls and an entropy source that always offers a word, the span is
also a constant in each context for each status. The spans of the two contexts
can differ by a few cycles, because each context starts its compute phase in
its own frame phase.

The targets are listed below. They hold with the hardening, which is always
on, and the COMMIT2 span holds with the other context busy.

=====================================================  ===================
Quantity                                               Target (cycles)
=====================================================  ===================
COMMIT2, descriptor accepted to status written         at most 11,000 on
                                                       Ed25519 and Jubjub,
                                                       15,000 on Pallas
VARMUL, compressed point to compressed result          at most 36,000 on
                                                       Ed25519 and Jubjub,
                                                       46,000 on Pallas
abort to context zeroized and idle                     at most 64
HASH of one block to a scalar, compute count           at most 150
HASH of one block with prefix to a key slot, compute   at most 60
count
HASH of 65,535 bytes to a scalar, compute count        at most 27,000
HASH span, other context idle, no stalls, read         at most the compute
latency up to 32 cycles, write responses without       count plus 100
delay
PEDHASH compute count with base count n                at most the COMMITN
                                                       count for n plus 300
PEDHASH note commitment on Jubjub (582 bits, S = 4,    at most 20,500
c = 1), compute count
PEDHASH Merkle-tree hash on Jubjub (516 bits, S = 3,   at most 15,000
c = 0), compute count
PEDHASH span, no stalls, read and write latencies up   at most the compute
to 32 cycles                                           count plus 250
=====================================================  ===================

The abort bound runs from the abort to STATUS[0] reading 0, with a
subordinate that answers without wait states, and the subordinate's waits add
to it. It holds during blinding and during the masked walk of a BUILD, whose
slot is then left EMPTY, and in every phase of BATCH, including its wait for
the batch area and the record intake, and in every phase of HASH and PEDHASH.
The COMMIT2 target also holds while the other context reads the 64 records of
a BATCH, streams the 65,535-byte message of a HASH or runs PEDHASH jobs.

The compute phase of HASH starts with the first block of the hash unit, which
waits for its bytes but not for the Z word, and the REDUCE routine of a HASH
without a destination starts in the first cycle with frame phase k after the
digest and the Z word are in.

13. Concurrent requests
=======================

The outcome wherever requests meet on one address or resource is listed below.

=================================  ========================================
Requests                           Outcome
=================================  ========================================
key write and a job's key copy     the copy sees the slot as before the
in one cycle                       write (section 9)
both contexts claim slots in one   context 0 is served first, context 1
cycle                              sees the result
PROD write and a descriptor fetch  the fetch uses the PROD value of the
                                   cycle it starts; a later PROD write is
                                   seen by the next fetch
abort and the job's status write   decided by the commit point (7.2)
register write and read of one     the read returns the old value
register in one cycle
IRQ event and W1C of the same bit  the bit stays set
alarm clear and a new fault in     the alarm stays set
one cycle
AXI4 reads or writes of both       arbitrated round-robin on AR and on AW,
contexts                           at most four reads outstanding in
                                   total; order between contexts is free;
                                   a waiting request is granted before the
                                   other context gets a second grant on
                                   its channel, but the wait in cycles
                                   follows the subordinate (reads
                                   outstanding, a burst held on W) and has
                                   no bound
abort and a misaligned status      the abort wins, the ring halts with no
address in one cycle               error code and the descriptor is
                                   fetched again after a restart
CONS write and a CTRL write that   the writes are performed in the order
sets RUN                           issued, so a CONS write issued before
                                   the RUN write is judged with the old
                                   RUN and one issued after it is
                                   ignored, and the first fetch reads the
                                   entry at the CONS taken before
CONS write while the context is    ignored with OKAY, and CONS goes on
busy (fetch, job, result or        counting status words
status write, reads to drop)
CONS write and a descriptor fetch  ignored while RUN is 1, and a fetch
that has not started               that has not started when RUN is
                                   written 0 never starts, so a CONS
                                   write taken after that sets the entry
                                   of the next fetch
CONS write and the response of a   a CONS write performed in the cycle of
status write                       the B handshake on the AXI4 manager
                                   port or in the cycle after it is
                                   ignored, and from the second cycle
                                   after it CONS holds the advanced value
                                   and busy reads 0 (with nothing else
                                   outstanding), so a later write
                                   replaces that value
CONS write and the alarm           the alarm blocks fetches but not
                                   register writes, so the write is taken
                                   on a stopped idle ring
CONS write and reset               reset sets CONS to 0 whatever was
                                   written before, a write still without
                                   its response is dropped, and a write
                                   in the first cycle after reset is
                                   taken
both contexts wait for an entropy  context 0 takes the word, context 1
word in one cycle                  waits
both contexts request the batch    the context that did not receive the
area in one cycle, or both wait    area last gets it, the other waits
while it is held                   until it is released
BATCH intake and reads of the      each context has at most two reads
other context                      outstanding, so the other context's
                                   read waits behind at most two bursts
                                   of 8 beats of the intake
HASH start and a key-window word   the reservation is cancelled, the job
of the destination, KEY_CLEAR of   runs to its end and ends with KEY, the
the destination or prefix, or the  prefix copy takes the old key, and a
alarm in one cycle                 word is written on the cleared slot
HASH completion and a key-window   the reservation is cancelled, nothing
word of the destination,           is written and the job ends with KEY
KEY_CLEAR of the destination or
prefix, or the alarm in one cycle
both contexts start a HASH to one  context 0 reserves it, context 1 ends
destination in one cycle           with BUSY, or reserves it if context 0
                                   ends at its start
a job starts with a key select of  the copy sees the slot as before the
a slot that the other context      start, with its old key and valid bit
reserves in the same cycle
a job starts with a key select of  the copy sees the slot before the
a slot in the completion cycle of  write, not valid, and the job ends
the other context's HASH to it     with KEY
HASH message stream and reads of   as for a BATCH intake, so a 64 KiB
the other context                  message delays a read of the other
                                   context by at most two bursts
=================================  ========================================

14. Test access
===============

The RTL offers the hooks below to a testbench whose instance of the top level
is ``dut``. Only ``flip_bit`` is a testbench task, present in the simulation
model of the RAM wrapper and absent from synthesis. The others are signals of
the design.

=======================================  =====================================
Hook                                     Use
=======================================  =====================================
``dut.u_comb.u_ram.req_i``, ``we_i``,    table-RAM request, write enable and
``addr_i``                               row of every cycle
``dut.u_comb.owner``                     context of that request, 0 in even
                                         and 1 in odd frame phases
``dut.u_comb.u_ram.flip_bit(row, bit)``  inverts one stored bit, data or
                                         parity, of the RAM model
``dut.u_comb.mask_q[slot]``              masks and parity bits of a slot, type
                                         ``table_mask_t``, mask of table t in
                                         bits [5t+4:5t], parity in bits 23:20
``var_mask_q``, ``var_parity_q``         VARMUL mask copy and its parity bit,
                                         in ``dut.u_ctx0.u_engine.u_scalar``
                                         for context 0 and
                                         ``dut.u_ctx1.u_engine.u_scalar``
                                         for context 1
``dut.u_ctx0.u_engine.result_q``,        result buffer of context 0 and 1
``dut.u_ctx1.u_engine.result_q``         (256 bits), read only
``dut.u_hash0``, ``dut.u_hash1``         hash unit of context 0 and 1
``h_q``, ``v_q``, ``msg_q``,             secrets of a hash unit: chaining
``buffer_q``, ``t_q``                    value and digest, working vector,
                                         message words of the next cycle,
                                         block buffers with the prefix copy,
                                         byte counter; all zero within 64
                                         cycles of every job end and abort
``state_q`` of a hash unit               control state (4 bits, below)
``dut.u_keyslot.res_q[k]``               HASH reservation record of context
                                         k (12 bits, below)
``dut.u_keyslot.res_write_i[k]``         high in the completion cycle of a
                                         HASH of context k into a key slot
``dut.u_keyslot.key_q[slot]``,           key and valid bit of a key slot,
``dut.u_keyslot.valid_q[slot]``          read only
=======================================  =====================================

A reservation record holds its state in bits 11:8, the destination slot in
bits 7:5, the prefix enable in bit 4, the prefix slot in bits 3:1 and the
even parity of bits 7:1 in bit 0. The states are listed below. A record in
state 0000 holds zeros in bits 7:0. Any other value is illegal. A test that
forces one sees the alarm rise with the cause of the context (ALARM bit 4
or 5), a running job of that context end with FAULT, and the record return
to zero.

=====  ===============================================================
State  Meaning
=====  ===============================================================
0000   no reservation
0011   reserved, intact
0101   reserved, cancelled
0110   digest written, until the commit point or a late abort
=====  ===============================================================

The control state of a hash unit has the even-weight codes below. A test
that forces an odd-weight code sees the unit halt and raise its fault, the
alarm rise with the cause of its context, and a running HASH of that
context end with FAULT.

=====  ===============================================================
State  Meaning
=====  ===============================================================
0000   idle
0011   waiting for the bytes of the next block
0101   set-up of a block
0110   round cycles
1001   feed-forward
1010   digest ready
1100   halted after an illegal state, until cleared
=====  ===============================================================

The rows decode by sections 6.3, 6.7 and 11.6. A bit flipped in ``mask_q`` is seen
by the next job that claims the slot, because a running job checks its own
copy. A bit flipped in ``var_mask_q`` or ``var_parity_q`` is seen by the
running VARMUL of that context.
