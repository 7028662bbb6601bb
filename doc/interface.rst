Beysehir-PBCH interface specification
=====================================

Beysehir-PBCH decodes the NR physical broadcast channel for eight independent
contexts. An upstream demapper streams the 864 soft bits of one SS/PBCH block
as a job, tagged with a context and a period tag. Every accepted job ends in
exactly one 128-bit result record. Firmware configures the contexts over APB
and can retarget any of them while the others keep decoding.

This document fixes everything that can be seen at the ports and registers,
and every width, saturation, penalty and tie-break of the decoder, so that a
transaction-level model written from it predicts every record bit for bit.
Where two requests can meet on one address or resource, the outcome is given,
or the order is stated to be free.

There is one clock (``clk``, 61.44 MHz) and one synchronous, active-low reset
(``rst_n``).

Ports
-----

==================  =====  =====  ===================================================
Port                Dir    Width  Description
==================  =====  =====  ===================================================
clk                 in     1      Clock
rst_n               in     1      Synchronous reset, active low
s_axis_tvalid       in     1      LLR stream valid
s_axis_tready       out    1      LLR stream ready
s_axis_tdata        in     48     Eight 6-bit LLRs, LLR k in bits 6k+5:6k
s_axis_tuser        in     12     Period tag in bits 11:3, context in bits 2:0
s_axis_tlast        in     1      Last beat of a job
m_axis_tvalid       out    1      Record valid
m_axis_tready       in     1      Record ready
m_axis_tdata        out    128    Result record
m_axis_tlast        out    1      Always 1 when m_axis_tvalid is asserted
psel                in     1      APB4 select
penable             in     1      APB4 enable
pwrite              in     1      APB4 write
paddr               in     12     APB4 byte address (bits 1:0 ignored)
pwdata              in     32     APB4 write data
pstrb               in     4      APB4 write strobes
pprot               in     3      APB4 protection (ignored)
prdata              out    32     APB4 read data
pready              out    1      APB4 ready
pslverr             out    1      APB4 error
irq                 out    1      Interrupt, level, active high
==================  =====  =====  ===================================================

LLR input
---------

A job is the 864 soft bits e\ :sub:`0` to e\ :sub:`863` of one PBCH block in
108 beats. LLR k of beat b (bits 6k+5:6k of ``s_axis_tdata``) is soft bit
8b + k, a two's complement value from −32 to 31. A positive LLR favours bit
value 0. ``s_axis_tlast`` belongs on beat 107.

The period tag is the upstream's count of 20 ms periods modulo 512, so two
periods with equal tags of one context are a whole number of SFN cycles apart
and a tag difference of d means an SFN difference of 2d modulo 1024.

A job is accepted with its first beat. The block then owns one of four job
slots for it until the slot is freed after its record has left the record queue
(see Commit, flush and abort). When no slot is free, ``s_axis_tready`` is held
low before a first beat. It is never lowered inside a job, so a job that has
started always streams at the rate the upstream offers.

A job is malformed when any of these holds:

* ``s_axis_tlast`` comes on a beat before beat 107 (a short job),
* beat 107 has no ``s_axis_tlast`` (a long job), or
* ``s_axis_tuser`` on a later beat differs from the first beat's.

A malformed job keeps consuming beats up to and including its ``tlast``, and
beats after beat 107 are dropped. It then ends in one MALFORMED record in its
place in the context's order. Its context and tag are those of the first
beat. It runs no pass and writes no period.

Registers
---------

All registers are 32 bits wide. Accesses complete with no wait states, so
``pready`` is high whenever ``rst_n`` is high. Read data and the error response
are taken in the setup phase of a transfer, so a read returns the register as
it was in the cycle before the access phase. A transfer held through a reset
returns reset values. Writes honour ``pstrb`` per
byte. An access to an address that is not in the table below completes with
``pslverr`` high, reads as zero and changes nothing. A write to a read-only
register also completes with ``pslverr`` high and changes nothing. Reads of
write-only registers return zero without error. Bits that a register's table
does not list read as zero and ignore writes. IRQ_STATUS and IRQ_ENABLE use
bits 3:0, and COMMIT_ERR uses bits 7:0.

Global registers
~~~~~~~~~~~~~~~~

=======  ============  ======  =================================================
Offset   Name          Access  Contents
=======  ============  ======  =================================================
0x000    ID            RO      0x4250_4348
0x004    VERSION       RO      0x0001_0000
0x008    IRQ_STATUS    RW1C    Interrupt events, see below
0x00C    IRQ_ENABLE    RW      Enable of each IRQ_STATUS bit, reset 0
0x010    COMMIT_ERR    RW1C    Bit c set when a commit of context c was refused
0x014    CNT_CTRL      WO      Bit 0 clears all six counters
0x018    BUSY          RO      Bits 7:0 context c has a job in flight, bits 11:8
                               job slot s is owned
0x020    CNT_ACCEPTED  RO      Jobs accepted
0x024    CNT_DECODED   RO      DECODED records sent
0x028    CNT_CRC_FAIL  RO      CRC_FAIL records sent
0x02C    CNT_EXHAUST   RO      EXHAUSTED records sent
0x030    CNT_ABORTED   RO      ABORTED records sent
0x034    CNT_MALFORM   RO      MALFORMED records sent
=======  ============  ======  =================================================

The counters are 32 bits and wrap. CNT_ACCEPTED counts in the cycle a first
beat is accepted. The five ending counters count in the cycle the record's
``m_axis`` handshake completes. So at any time, CNT_ACCEPTED equals the sum of
the ending counters plus the jobs in flight, modulo 2\ :sup:`32`. After a
counter clear with jobs in flight, the equality holds up to the number of
jobs in flight at the clear.

==========  ===========  =====================================================
IRQ bit     Name         Set when
==========  ===========  =====================================================
0           RECORD       any record's ``m_axis`` handshake completes
1           COMMIT_ERR   a commit is refused
2           MALFORMED    a MALFORMED record's handshake completes
3           ABORT_DONE   the last ABORTED record of an abort command leaves,
                         or the command ended no job
==========  ===========  =====================================================

``irq`` is high while any IRQ_STATUS bit and its IRQ_ENABLE bit are both set.

Context registers
~~~~~~~~~~~~~~~~~

Context c (0 to 7) has its registers at 0x100 + 0x40 × c.

=======  ==========  ======  =====================================================
Offset   Name        Access  Contents
=======  ==========  ======  =====================================================
0x00     CFG         RW      Shadow configuration, fields below
0x04     NU          RW      Shadow nu set, bits 7:0
0x08     KMASK       RW      Shadow known-bit mask, bit j for payload bit ā\ :sub:`j`
0x0C     KVAL        RW      Shadow known-bit values, same order
0x10     CMD         WO      Bit 0 COMMIT, bit 1 FLUSH, bit 2 ABORT
0x14     STATUS      RO      Bits 3:0 generation, bit 8 commit refused (same as
                             COMMIT_ERR bit c), bit 9 clear pending
0x18     ACT_CFG     RO      Active configuration, CFG layout
0x1C     ACT_NU      RO      Active nu set
0x20     ACT_KMASK   RO      Active known-bit mask
0x24     ACT_KVAL    RO      Active known-bit values
=======  ==========  ======  =====================================================

========  ===========  ====================================================
CFG bits  Field        Values
========  ===========  ====================================================
9:0       cell_id      0 to 1007
13:12     lmax         0 for Lmax 4, 1 for Lmax 8, 2 for Lmax 64
19:16     list_size    1 to 8
22:20     depth        combining depth D, 1 to 4
24        search       0 stop at the first accepted pass, 1 exhaustive
========  ===========  ====================================================

The other CFG bits read as zero. The nu set holds one bit per nu (the SSB
index LSBs used by the PBCH scrambling, TS 38.211 section 7.3.3.1). One bit is
set when firmware knows nu from the DMRS, and more bits make one pass per nu.

After reset, the shadow and active copies of every context hold cell_id 0,
Lmax 8, list_size 8, depth 1, stop at first, nu set 0x01, and no known bits,
and the generation is 0. This is a valid configuration, so a job that arrives
before firmware has configured its context is decoded and ends in a record.

Commit, flush and abort
~~~~~~~~~~~~~~~~~~~~~~~

Writes to CFG, NU, KMASK and KVAL change the shadow copy only. A write of
CMD with COMMIT set checks the shadow. If it is valid, the shadow is copied to
the active copy and the 4-bit generation is incremented (modulo 16) in the
same cycle. A commit is refused, and the active copy and generation stay as
they were, when any of these holds:

* cell_id above 1007,
* lmax of 3,
* list_size 0 or above 8,
* depth 0 or above 4,
* an empty nu set, or a nu bit above 3 with Lmax 4,
* depth above 1 together with more than one nu.

A refused commit sets COMMIT_ERR bit c and IRQ_STATUS bit COMMIT_ERR.

Every job takes a snapshot of its context's active configuration and
generation in the cycle of its first beat. A commit therefore reaches a
context's jobs from the next first beat on. A first beat in the same cycle as
a CMD write is accepted ahead of the command. So that job keeps the old
configuration, counts as in flight for a flush, and is ended by an abort.

An applied commit and a FLUSH both empty the context's period store. This is
an event, not a comparison of generations. When the context has no job in
flight, the store is emptied at once. A clear-pending bit that is already set
stays set, and the next job still takes the mark. A job whose slot is released
in the cycle of the command still counts as in flight. Otherwise the context's
clear-pending bit is set, and the next job accepted for the context takes the mark and
clears the pending bit. The marked job empties the store when it reaches its
turn in the load order, before its own first load, whether it has a pass to
load or not (a malformed marked job clears it at its turn too).

ABORT ends every job of the context that is in flight in the cycle of the
write with an ABORTED record:

* jobs waiting for their turn,
* the job being decoded, which stops at its next decoder step (a job that
  completes its last pass in the same cycle may end in its normal record
  instead, and the order is free),
* a pass being loaded for the context, which is dropped,
* a job that is still streaming in. It gets its ABORTED record at once, and
  its remaining beats up to ``tlast`` are consumed with no length or tuser
  check. Its slot is freed when both its ``tlast`` and its record have passed.

A job that has finished but whose record has not yet entered the record
queue, such as a malformed job waiting behind an older job of its context, is
ended ABORTED like any other. An abort that ends no job sets ABORT_DONE in
the second cycle after the write's access cycle, so a read whose setup phase
is the cycle after that sees it, and ``irq`` rises in that cycle.

The ABORTED records of one command leave in acceptance order, behind the
context's records that were already queued. With ``m_axis_tready`` high, the
last of them leaves within 64 cycles of the end of the current decoder step.
A decoder step is one cycle of an f or g operation or of a rate-0 node, or one
leaf with its list decision. When a pass of the aborted context is being
decoded, its current step ends at most 12 cycles after the access cycle of the
CMD write, and the decoder is idle from then on. When no pass of the context
is being decoded, the current step is taken to end in the access cycle itself.
Measured from the access cycle, the last ABORTED record therefore leaves
within 76 cycles in every case, whatever the other contexts are doing.
Records of other contexts already in the record queue are not reordered.
An abort empties the context's period store when any job it ends carries the
clear mark, and it invalidates the store slot of every job it ends (see
below).

Every slot is freed once its record has left, its ``tlast`` has passed and any
dropped load that still reads its job buffer has finished. A pass load is
dropped when an abort ends its job, or when a stop-at-first job ends at an
accepted pass while its next pass is still being loaded. It is released in
the cycle after the record's handshake, in the second cycle after the handshake
of the ``tlast`` beat or in the second cycle after the last cycle of the
dropped load, whichever is latest, and it is free from the cycle after its
release. One slot is released per cycle, the lowest-numbered first, so a slot
can be held up to three cycles longer. A load cannot be stopped once it has
started and ends 74 cycles later, and the job's record can leave as early as
three cycles after the start, for example when the access cycle of the ABORT
write is the load's first cycle. A slot is therefore released at most 76 cycles
after the later of its record's handshake and the handshake of its ``tlast``
beat.

When one CMD write sets more than one bit, the abort acts first, then the
commit, then the flush.

Known bits and the SFN
~~~~~~~~~~~~~~~~~~~~~~

KMASK and KVAL give known values for the 32 payload bits ā\ :sub:`0` to
ā\ :sub:`31` in the order of TS 38.212 section 7.1.1 (see the payload table
below). Values where the mask bit is 0 are ignored.

The SFN changes from period to period, so a known SFN refers to one period.
The committed known SFN bits (ā\ :sub:`1` to ā\ :sub:`6` for SFN bits 9 to 4,
ā\ :sub:`24` to ā\ :sub:`27` for SFN bits 3 to 0) describe the period of the
first job accepted for the context after the last applied commit, whose tag we
call t0. A refused commit or a FLUSH keeps t0, and a first beat in the cycle
of the commit still uses the old t0.
For a job with tag t, let Δ = (t − t0) mod 512. Its known SFN is the
committed one plus 2Δ modulo 1024, and SFN bit i stays known only when it was
known and every bit from b to i − 1 was known as well, where b is the lowest
set bit of 2Δ. With Δ = 0 nothing changes. The other known payload bits apply
to every job unchanged. After reset, t0 is the tag of the first job accepted.

For example, a committed SFN of 100 with all ten bits known and Δ = 1 gives a
known SFN of 102. With SFN bit 1 unknown and Δ = 1, bits 1 to 9 become unknown
and only bit 0 stays known.

Decoding
--------

The receive chain inverts the transmit chain of TS 38.212 sections 7.1.1 to
7.1.5 and TS 38.211 section 7.3.3.1 for N = 512, K = 56, E = 864 and A = 32.
Every job runs one or more passes. A pass decodes one hypothesis (one nu, and
for combined jobs one timing hypothesis) and either is accepted or not.

Soft bits
~~~~~~~~~

1. Clamp. A soft bit of −32 becomes −31.
2. Descramble. Soft bit i (0 to 863) is negated when c(ν·864 + i) is 1, where
   c is the Gold sequence of TS 38.211 section 5.2.1 with c\ :sub:`init` equal
   to the cell ID and ν is the pass's nu.
3. Rate recovery. r\ :sub:`j` = s\ :sub:`j` + s\ :sub:`j+512` for j below 352,
   and r\ :sub:`j` = s\ :sub:`j` for 352 ≤ j < 512. The range is −62 to 62.
4. Sub-block deinterleaving (TS 38.212 section 5.4.1.1). r\ :sub:`n` is the
   LLR of codeword bit J(n) = 16·P(⌊n/16⌋) + (n mod 16).
5. Combining. The channel LLR of codeword bit j is the current period's value
   plus, for every stored period m that the pass combines, the stored value,
   negated where the pass's mask of period m has a 1 at j. The sum is
   saturated once to −127 to 127 (8 bits). A pass with nothing to combine
   uses the current value alone.

The stored period of the job, written on its first pass, is the 7-bit value
after step 4, before combining.

Polar code
~~~~~~~~~~

The codeword is x = u·G\ :sub:`512` with G the ninefold Kronecker power of
[[1, 0], [1, 1]]. The 56 information positions of u, from the reliability
sequence of TS 38.212 section 5.3.1.2, are, in ascending order (I\ :sub:`0` to
I\ :sub:`55`)::

   247 253 254 255 367 375 379 381 382 383 415 431 439 441 443 444 445
   446 447 463 469 470 471 473 474 475 476 477 478 479 483 485 486 487
   489 490 491 492 493 494 495 497 498 499 500 501 502 503 504 505 506
   507 508 509 510 511

and every other position is frozen at 0. u\ :sub:`I(k)` = c′\ :sub:`k`, where
c′\ :sub:`k` = c\ :sub:`Π(k)` is the input interleaver of TS 38.212 section
5.3.1.1. For K = 56, Π(0) to Π(55) are::

   0 2 3 5 7 10 11 12 14 15 18 19 21 24 26 30 31 32 1 4 6 8 13 16 20 22
   25 27 33 9 17 23 28 34 29 35 36 37 ... 55

(from k = 35 on, Π(k) = k). c\ :sub:`0` to c\ :sub:`31` are the scrambled
payload a′ XOR s, and c\ :sub:`32` to c\ :sub:`55` its CRC-24C (TS 38.212
section 5.1, register starting at zero).

Successive-cancellation list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder walks the code tree depth first. A node at level d covers 2\
:sup:`d` leaves and holds 2\ :sup:`d` LLRs α, and the root (level 9) holds the
channel LLRs. For a node of size 2n, with β\ :sub:`L` the partial sums of its
left child:

* left child: α\ :sub:`L`\ [i] = f(α[i], α[i+n]),
* right child: α\ :sub:`R`\ [i] = g(α[i], α[i+n], β\ :sub:`L`\ [i]),
* partial sums of the node: β = [β\ :sub:`L` ⊕ β\ :sub:`R`, β\ :sub:`R`].

All internal LLRs are 8-bit values from −127 to 127.

* f(a, b) has magnitude min(\|a\|, \|b\|) and is negative when exactly one of a
  and b is negative.
* g(a, b, 0) = sat(b + a) and g(a, b, 1) = sat(b − a), where sat limits to
  −127 to 127.

Every maximal subtree of size 2 or more whose leaves are all frozen is a
rate-0 node. It is not descended. Each path's metric grows by the sum of
max(0, −α[i]) over the node's own 2\ :sup:`d` LLRs, and its partial sums are
zero. Note that this differs from visiting the leaves one by one once the
internal LLRs saturate (two inputs of −100 and −90 add 190, not 127). For this
code there are 29 rate-0 nodes, 18 single frozen leaves and 56 information
leaves.

At a leaf with LLR λ the hard decision h is 1 when λ < 0 and 0 otherwise (λ
= 0 gives 0). Path metrics are 12-bit unsigned values starting at 0 and
saturating at 4095. They never wrap.

* A frozen leaf, and an information leaf whose bit is frozen by a known value
  (see below), forces the bit to its value v. Every path's metric grows by
  \|λ\| when v ≠ h. The number and numbering of paths do not change.
* At any other information leaf, every active path p (0 to P − 1) offers
  candidate 2p with bit h and its metric unchanged, and candidate 2p + 1 with
  bit 1 − h and metric min(4095, metric + \|λ\|). The Q = min(2P, L) candidates
  with the smallest metrics survive, a tie going to the lower candidate
  index. Survivor r (0 to Q − 1) is the r-th in ascending order of (metric,
  candidate index), and it becomes path r. It inherits its parent's LLRs,
  partial sums and decided bits and appends its bit. P becomes Q.

Decoding starts with one path (P = 1, path 0, metric 0). L is the job's
list_size. With L = 1 this is plain SC decoding.

After the last leaf the paths are ranked by metric, a tie going to the lower
path index. The CRC of each path is checked in rank order. c is recovered by
c\ :sub:`Π(k)` = c′\ :sub:`k` from the path's 56 decided information bits,
and the path passes when the CRC-24C of c\ :sub:`0` to c\ :sub:`31` equals
c\ :sub:`32` to c\ :sub:`55`. The first path that passes is the pass's
candidate and its metric is the pass metric. When none passes, the pass is
not accepted.

Payload
~~~~~~~

The payload a′ in interleaved order is recovered from c by the first
descrambling of TS 38.212 section 7.1.2. a′\ :sub:`i` = c\ :sub:`i` ⊕ s\
:sub:`i`, where s\ :sub:`i` is 0 at the positions G(7), G(8) and G(10), and
for Lmax 64 also at G(11), G(12) and G(13). The other positions take
consecutive bits c(j + v·M) of the Gold sequence with c\ :sub:`init` equal to
the cell ID, j counting from 0 over those positions in ascending i, M = 29
for Lmax 4 and 8 and M = 26 for Lmax 64, and v = 2·c\ :sub:`G(7)` + c\
:sub:`G(8)` (SFN bits 2 and 1, which are not scrambled). The payload is then
ā\ :sub:`i` = a′\ :sub:`G(J(i))` with the interleaving pattern G of TS 38.212
section 7.1.1, where J(i) counts 0 to 9 over the SFN bits ā1 to ā6 and ā24 to
ā27 in that order, J(28) = 10, J(29) to J(31) are 11 to 13, and J(i) counts 14
to 31 over the other bits in ascending i::

   G = 16 23 18 17 8 30 10 6 24 7 0 5 3 2 1 4 9 11 12 13 14 15 19 20 21 22
       25 26 27 28 29 31

=============  =========================================================
Payload bits   Content
=============  =========================================================
ā0             message type (BCCH-BCH choice)
ā1 to ā6       SFN bits 9 to 4 (bit 9 first)
ā7             subCarrierSpacingCommon
ā8 to ā11      ssb-SubcarrierOffset, MSB first
ā12            dmrs-TypeA-Position
ā13 to ā20     pdcch-ConfigSIB1, MSB first
ā21            cellBarred
ā22            intraFreqReselection
ā23            spare
ā24 to ā27     SFN bits 3 to 0
ā28            half-frame bit
ā29 to ā31     Lmax 64: SSB index bits 5, 4, 3. Otherwise k_SSB MSB, then
               two reserved bits
=============  =========================================================

A candidate is rejected, and the pass is not accepted, when its payload
differs from any known bit of the job (after the SFN advance above) or, for a
combined pass, when its SFN disagrees with the pass's timing hypothesis.

Known bits frozen in the decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A known payload bit ā\ :sub:`j` sits at c\ :sub:`i` with i = G(J(j)), which is
the information bit k with Π(k) = i. Its code value is ā\ :sub:`j` ⊕ s\
:sub:`i`. The bit is frozen with that value in the decoder when s\ :sub:`i` is
known for the pass, that is when s\ :sub:`i` is 0 by position, or when v is
known. v is known when the pass has a timing hypothesis (S above 0), or when
both SFN bits 2 and 1 of the job are known. Otherwise the bit is only checked
on the payload as described above. So known bits never add passes.

Period store and combining
--------------------------

Each context has four store slots of 512 seven-bit LLRs. A job with tag t
writes its period (the values after sub-block deinterleaving) into slot t mod
4 on its first pass, when its context's nu set has exactly one bit and the job
is not malformed. The slot's valid bit is cleared before the first value is
written and set, with the job's tag and generation, after the last. A job
that is aborted, or dropped before its write completes, leaves the slot
invalid.

A job with tag t and depth D combines the valid slots with tags t − 1 down to
t − (D − 1) modulo 512 that carry the job's generation. The span S is t minus
the oldest combined tag (0 to 3). Periods that are missing are not combined.
Emptying the store clears the four valid bits of the context. An abort clears
the valid bit of slot (tag mod 4) of every job it ends.

Timing hypotheses
~~~~~~~~~~~~~~~~~

With S = 0 a job has one pass per nu in its nu set, in ascending nu. With S
above 0 (one nu), a hypothesis (x, k) fixes x, SFN bits 3 to 1 of the oldest
combined period, and k, the number of SFN bits 9 to 4 that flip between the
oldest and the current period. k is 0 when x + S < 8, and 1 to 6 otherwise
(6 covers both 011111 and 111111 in bits 9 to 4). Passes run in ascending x,
then ascending k, so S = 1, 2 and 3 give 13, 18 and 23 hypotheses. The
hypothesis index in the record counts passes in this order from 0 over the
hypotheses left after pruning.

A hypothesis is pruned when it contradicts a known SFN bit of the current
period. The current SFN bits 3 to 1 are (x + S) mod 8. With k above 0 the
current SFN bits 4 to 2 + k are 0 and bit 3 + k is 1 (for k = 6 only bits 4
to 8 are fixed, at 0).

The mask of the stored period with tag t − m is the codeword of the payload
difference between that period and the current one. The difference has SFN
bits 3 to 1 of (x + S − m) mod 8 ⊕ (x + S) mod 8, and, when x + S ≥ 8 and x +
S − m < 8, ones in SFN bits 4 to 3 + k. It is interleaved by G, the
difference of the two periods' first-scrambling sequences s (each taken with
its own v) is added, the CRC-24C of the result is appended, and the result is
interleaved by Π, placed at the information positions and encoded by
G\ :sub:`512`. Stored values are in codeword order, so the mask applies
directly.

The hypothesis check of a combined pass computes the SFN of the oldest period
as the decoded SFN − 2S modulo 1024. Its bits 3 to 1 must equal x, and the
number of SFN bits 9 to 4 that differ between it and the decoded SFN must
equal k (counting at most 6).

Search
~~~~~~

With stop-at-first, a job ends at its first accepted pass. With exhaustive
search, every pass runs and the job reports the accepted pass with the lowest
metric, the earlier pass winning a tie, and the number of accepted passes.

Records
-------

Each record is one 128-bit beat with ``m_axis_tlast`` high. While
``m_axis_tvalid`` is low, ``m_axis_tdata`` is zero.

=========  ========================  ======================================================
Bits       Field                     Value
=========  ========================  ======================================================
2:0        status                    1 DECODED, 2 CRC_FAIL, 3 EXHAUSTED, 4 ABORTED,
                                     5 MALFORMED
6:4        context                   from the job's first beat
16:8       tag                       from the job's first beat
20:17      generation                of the job's configuration snapshot
23:21      nu                        nu of the reported pass
28:24      hypothesis                index of the reported pass in the job's order
37:32      passes run                passes the job completed
43:38      passes accepted           1 for stop-at-first, the count for exhaustive
55:44      metric                    pass metric of the reported pass
56         cellBarred                ā21
57         intraFreqReselection      ā22
58         spare                     ā23
73:64      SFN                       ā1 to ā6 and ā24 to ā27, bit 9 first
74         half-frame bit            ā28
80:75      SSB index                 Lmax 64: ā29, ā30, ā31, then nu. Lmax 8: nu.
                                     Lmax 4: nu bits 1:0
81         k_SSB MSB                 ā29 for Lmax 4 and 8, 0 for Lmax 64
82         subCarrierSpacingCommon   ā7
86:83      ssb-SubcarrierOffset      ā8 to ā11, ā8 in bit 86
87         dmrs-TypeA-Position       ā12
95:88      pdcch-ConfigSIB1          ā13 to ā20, ā13 in bit 95
127:96     payload                   ā\ :sub:`j` in bit 96 + j
=========  ========================  ======================================================

All bits not listed are 0. Only a DECODED record carries the fields from nu
onward. In every other record they are 0, except passes run, which is 1 for
CRC_FAIL, the number of passes for EXHAUSTED, and 0 for ABORTED and MALFORMED.

==========  ==========================================================
Ending      When
==========  ==========================================================
DECODED     a pass is accepted
CRC_FAIL    the job had one pass and it was not accepted
EXHAUSTED   the job had more than one pass and none was accepted
ABORTED     an abort of the context reached the job
MALFORMED   wrong length, or tuser changed within the job
==========  ==========================================================

Records of one context leave in acceptance order. Records of different
contexts leave in completion order, which is acceptance order except where an
abort lets a context's records overtake. When the record queue (four entries)
is full, the decoder waits, and ``s_axis_tready`` falls once all four slots
are owned.

Requests that meet
------------------

==================================================  =========================================
Case                                                Outcome
==================================================  =========================================
COMMIT in the cycle of the context's first beat     the job keeps the old configuration, and
                                                    the store clear goes to the next job
COMMIT in the cycle of the context's last beat      nothing changes for that job
FLUSH in the cycle of a first beat of the context   as for COMMIT
ABORT in the cycle of a first beat of the context   the job is ended ABORTED
ABORT while the job's last pass completes           DECODED, CRC_FAIL or EXHAUSTED as
                                                    predicted, or ABORTED (order free)
ABORT after the record is in the record queue       the record is sent unchanged
Two command bits in one CMD write                   abort, then commit, then flush
COMMIT or FLUSH in the cycle a record of the        the job still counts as in flight, so
context leaves or in the cycle after                the clear goes to the next job
CNT_CTRL clear in the cycle of a counter increment  the counter reads 1 afterwards
IRQ_STATUS clear in the cycle the bit is set again  the bit stays set
Shadow write in the cycle of a first beat           no effect on the job (it takes the
                                                    active copy)
A first beat when all four slots are owned          ``s_axis_tready`` is low, the beat waits
==================================================  =========================================

Reset
-----

``rst_n`` resets every control register, the configuration to the reset values
above, the generation to 0, the store valid bits, the job slots, the record
queue and the counters. RAM contents are not reset and are never read before
being written under a valid bit. While ``rst_n`` is low, ``s_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``irq`` are low, so no port accepts a
transfer. In the first cycle after ``rst_n`` rises, the block accepts a beat
and an APB access.

Performance
-----------

==============================================  ===========================
Item                                            Figure
==============================================  ===========================
Single-hypothesis L = 8 jobs, back-to-back      at most 1,536 cycles per
input, 10 % random record backpressure          job on average
Abort                                           last ABORTED record within
                                                64 cycles of the end of
                                                the current decoder step
Other contexts during retargets                 at most 2 % throughput loss
==============================================  ===========================
