PDCCH decoder interface specification
=====================================

The PDCCH decoder (``bpd_top``) decodes the downlink control information that
a cell sends on PDCCH. An upstream demapper streams the soft bits of one
CORESET monitoring occasion, CCE by CCE, tagged with a context, a slot number
and an occasion tag. The block stores the occasion, works out the candidates
of its search-space sets, and runs one CRC-aided successive-cancellation list
decode for every (candidate, DCI size) pair, checking the CRC against the
RNTIs that firmware listed. Every DCI found leaves as a detection record, and
every accepted occasion ends in exactly one occasion record. The block is
independent of the PBCH decoder and shares no port or register with it.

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
s_axis_tvalid       in     1      Soft-bit stream valid
s_axis_tready       out    1      Soft-bit stream ready
s_axis_tdata        in     72     Twelve 6-bit LLRs, LLR k in bits 6k+5:6k
s_axis_tuser        in     15     Tag in 14:11, slot number in 10:3, context in 2:0
s_axis_tlast        in     1      Last beat of an occasion
m_axis_tvalid       out    1      Record beat valid
m_axis_tready       in     1      Record beat ready
m_axis_tdata        out    64     Record beat
m_axis_tlast        out    1      Last beat of a record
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

Soft-bit input
--------------

An occasion is the N\ :sub:`CCE` CCEs of one context's CORESET, in CCE order,
each CCE 108 soft bits in nine beats. Beats are numbered from 0, and LLR k of
beat b is soft bit 12b + k of the occasion, so CCE c holds soft bits 108c to
108c + 107. A positive LLR favours bit value 0. ``s_axis_tlast`` belongs on
beat 9·N\ :sub:`CCE` − 1, where N\ :sub:`CCE` is taken from the context's
active configuration at the first beat.

The decoder's error-rate figures assume soft bits that the upstream keeps at
an rms of about 6 steps (as an automatic gain control does), so that the 6-bit
range clips rarely at the Es/N0 of interest.

The tag is a 4-bit occasion count of the upstream and is only carried into
the records. The slot number n\ :sub:`s` (0 to 159) selects the UE-specific
hashing of the occasion.

An occasion is accepted with its first beat. The block then owns one of four
occasion slots and one of two CCE buffers for it. The slot stays owned until
the occasion record has left ``m_axis`` and the occasion has passed its
``tlast``, and the buffer until no read of it can remain. After an abort both
can stay owned a little longer, because a job of the occasion that the front
end has already started still reads the buffer to its end. They are then
free at most 320 cycles after the CMD write (285 cycles for the read of an
AL 16 candidate and the steps around it). When no slot or no
buffer is free, ``s_axis_tready`` is held low before a first beat. Inside an
occasion it stays high, so an occasion that has started always streams at the
rate the upstream offers.

An occasion is malformed when any of these holds. The record reports the
lowest reason code that holds.

====  ===========  ==============================================================
Code  Reason       Condition
====  ===========  ==============================================================
1     DISABLED     the context is not enabled at the first beat
2     SLOTNUM      the slot number of the first beat is above 159
3     TUSER        ``s_axis_tuser`` of a later beat differs from the first beat
4     EARLY        ``tlast`` on a beat before beat 9·N\ :sub:`CCE` − 1
5     LATE         no ``tlast`` on beat 9·N\ :sub:`CCE` − 1
====  ===========  ==============================================================

A malformed occasion keeps consuming beats up to and including its ``tlast``.
It then ends with one MALFORMED occasion record in its place in retire order,
and runs no decode. Its context, tag and slot number in the record are those
of the first beat. With DISABLED, only ``tlast`` ends the occasion, and no
length is checked.

Registers
---------

All registers are 32 bits wide. Accesses complete with no wait states, so
``pready`` is high in every access phase. Reads and writes take effect in the
access phase. Writes honour ``pstrb`` per byte. An access to an address that
is not in the tables below completes with ``pslverr`` high, returns zero and
changes nothing. A write to a read-only register also completes with
``pslverr`` high and changes nothing. Reads of write-only registers return
zero without error. Bits that a table does not list read as zero and ignore
writes.

Global registers
~~~~~~~~~~~~~~~~

=======  ============  ======  =================================================
Offset   Name          Access  Contents
=======  ============  ======  =================================================
0x000    ID            RO      0x4250_4443
0x004    VERSION       RO      0x0001_0000
0x008    IRQ_STATUS    RW1C    interrupt status, bits below
0x00C    IRQ_ENABLE    RW      interrupt enable, same bits
0x010    COMMIT_ERR    RW1C    bit c is set by a refused commit of context c
0x014    CNT_CTRL      WO      bit 0 clears every counter
0x018    BUSY          RO      bits 3:0 occasion slots owned, bit 8 and 9 core 0
                               and core 1 decoding or loaded
0x020    CNT_OCC       RO      occasions accepted
0x024    CNT_COMPLETE  RO      COMPLETE occasion records sent
0x028    CNT_ABORTED   RO      ABORTED occasion records sent
0x02C    CNT_MALFORM   RO      MALFORMED occasion records sent
0x030    CNT_DECODES   RO      sum of the decoded field of occasion records sent
0x034    CNT_DETECT    RO      detection records sent
0x038    CNT_SKIPPED   RO      sum of the skipped field of occasion records sent
0x03C    CNT_MERGED    RO      sum of the merged field of occasion records sent
0x040    CNT_DUPLIC    RO      sum of the duplicates field of occasion records sent
0x044    CNT_OVERFLOW  RO      sum of the overflow field of occasion records sent
=======  ============  ======  =================================================

The counters are 32 bits and wrap. CNT_OCC counts in the cycle a first beat is
accepted. Every other counter counts in the cycle after the last beat of its
record is accepted at ``m_axis``, and the interrupt status bits of a record are
set in that cycle too. So CNT_OCC equals CNT_COMPLETE + CNT_ABORTED +
CNT_MALFORM plus the occasions whose record has not left, modulo 2\
:sup:`32`, and every skipped, merged, duplicate and overflow outcome is counted
exactly once, when its occasion record leaves. A clear in the cycle of an
increment leaves the counter at the increment (1 for a count, the field for a
sum).

============  ============  ==================================================
IRQ bit       Name          Set when
============  ============  ==================================================
0             RECORD        an occasion record has left ``m_axis``
1             COMMIT_ERR    a commit was refused
2             MALFORMED     a MALFORMED occasion record has left ``m_axis``
3             ABORT_DONE    the last ABORTED record of an abort has left, or
                            an abort ended no occasion
4             OVERFLOW      an occasion record with overflow above 0 has left
============  ============  ==================================================

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. A write of
1 clears a status bit, and a set in the same cycle wins.

Context registers
~~~~~~~~~~~~~~~~~

Context c (0 to 7) sits at 0x100 + 0x80·c. Offsets 0x00 to 0x24 are the
shadow copy, which firmware writes. Offsets 0x40 to 0x64 read the active copy
of the same register at 0x40 more (read only).

======  ========  ======  ========================================================
Offset  Name      Access  Fields
======  ========  ======  ========================================================
0x00    CFG       RW      0 enable, 2:1 CORESET index mod 3 (0 to 2), 7:4 list
                          size L (1 to 8), 15:8 N\ :sub:`CCE` (1 to 135)
0x04    IDS       RW      15:0 n\ :sub:`ID`, 31:16 UE RNTI
0x08    SIZES     RW      DCI size A\ :sub:`i` in bits 8i+7:8i, 0 for unused
0x0C    RNTI01    RW      15:0 RNTI 0, 31:16 RNTI 1
0x10    RNTI23    RW      15:0 RNTI 2, 31:16 RNTI 3
0x14    RNTI_EN   RW      3:0 enable of RNTI i in bit i
0x18    SET0      RW      0 enable, 1 UE-specific (0 common), 2 scramble with the
                          UE RNTI, 7:4 size mask, 11:8 RNTI mask
0x1C    SET0_M    RW      M\ :sub:`L` (0 to 8) of AL 1, 2, 4, 8, 16 in bits 3:0,
                          7:4, 11:8, 15:12, 19:16
0x20    SET1      RW      as SET0, for set 1
0x24    SET1_M    RW      as SET0_M, for set 1
0x28    CMD       WO      0 COMMIT, 1 ABORT
0x2C    STATUS    RO      3:0 generation, 4 last commit refused, 10:8 reason of
                          the last refusal, 12 an occasion of the context is
                          owned
0x40    ACTIVE    RO      0x40 to 0x64 read the active CFG to SET1_M
======  ========  ======  ========================================================

Every register resets to 0, except the list size of CFG, which resets to 8,
and N\ :sub:`CCE`, which resets to 1. A context therefore resets disabled,
and an occasion of it ends MALFORMED (DISABLED).

Commit
~~~~~~

A COMMIT write checks the shadow copy and, when it passes, copies it to the
active copy and adds one to the 4-bit generation (wrapping from 15 to 0), both
in the cycle of the write. A first beat in the same cycle takes the old
configuration and generation. Every occasion runs on the snapshot of the
active copy and generation taken at its first beat, so a commit reaches the
context from its next occasion on, and an occasion that is streaming keeps its
configuration. A refused commit changes nothing but STATUS, COMMIT_ERR and
IRQ_STATUS, and sets STATUS bit 4 and the reason. A commit that passes clears
STATUS bit 4 and the reason.

The check refuses, with the lowest reason code that holds:

====  ========  ==============================================================
Code  Name      Condition
====  ========  ==============================================================
1     RANGE     a list size outside 1 to 8, N\ :sub:`CCE` outside 1 to 135, a
                CORESET index of 3, or an M\ :sub:`L` above 8 in an enabled set
2     SIZE      a DCI size other than 0 outside 12 to 140
3     AL        an enabled set with M\ :sub:`L` > 0 for an AL above N\
                :sub:`CCE`
4     RNTI      an enabled set whose RNTI mask names no enabled RNTI
5     UE_RNTI   an enabled UE-specific set while the UE RNTI is 0
6     JOBS      more than 64 jobs per occasion
====  ========  ==============================================================

The job count of the check is the number of pairs that are not skipped,
before merging: the sum over enabled sets, ALs and sizes with A\ :sub:`i` ≠
0, size mask bit i set and K ≤ E of M\ :sub:`L`. It bounds the jobs of every
occasion of the configuration, whatever its slot number.

Abort
~~~~~

An ABORT write ends every occasion of the context that is accepted and has no
occasion record yet. Each gets an ABORTED occasion record, and its queued and
running jobs are cancelled. Detection records already queued for it stay, and
no later detection record of it is sent. A decode of a cancelled job stops
within 32 cycles of the write, on either core. An occasion still streaming in
has its remaining beats consumed unchecked, so it never also ends MALFORMED.

The ABORTED records of one abort leave in occasion order, and may pass
records of occasions of other contexts that are not yet in the record queue.
With ``m_axis_tready`` high, the last of them has left within 96 cycles of the
CMD write (32 cycles for the current decoder step to end and 64 more). Other
contexts keep running. An abort that finds no occasion of the context sets
ABORT_DONE within 8 cycles of the write.

An ABORTED record carries the counts so far: the skipped and merged pairs that
the search had found, and the decoded jobs, detections, duplicates and
overflow of the jobs already retired.

Decoding
--------

Every well-formed occasion is expanded into jobs, one blind decode each. A job
decodes one candidate of aggregation level AL at first CCE f under one DCI
size A, with K = A + 24 and E = 108·AL.

Candidates
~~~~~~~~~~

The candidates of a set come from the hashing function of TS 38.213 section
10.1 with n\ :sub:`CI` = 0. For AL L with M\ :sub:`L` > 0, candidate m (0 to
M\ :sub:`L` − 1) starts at CCE

   f = L · ((Y + ⌊m·N\ :sub:`CCE` / (L·M\ :sub:`L`)⌋) mod ⌊N\ :sub:`CCE` / L⌋)

and covers CCEs f to f + L − 1. Y is 0 for a common set. For a UE-specific set
Y = Y(n\ :sub:`s`) with Y(−1) = UE RNTI and Y(n) = (A\ :sub:`p` · Y(n − 1))
mod 65537, where A\ :sub:`p` is 39827, 39829 or 39839 for a CORESET index
mod 3 of 0, 1 or 2.

Job order, skip and merge
~~~~~~~~~~~~~~~~~~~~~~~~~

The pairs of an occasion are taken in this order: AL 16, 8, 4, 2, then 1;
within an AL set 0, then set 1; within a set candidate m upward; within a
candidate size index i upward. A pair exists for every enabled set, every AL
with M\ :sub:`L` > 0, every m, and every size index with its bit set in the
set's size mask and A\ :sub:`i` ≠ 0.

* A pair with K > E is skipped. It is not decoded and is counted as skipped.
* A pair whose first CCE, AL, c\ :sub:`init` and A equal those of an earlier
  job of the occasion is merged. It is not decoded, its RNTI mask is ORed into
  that job's mask, and it is counted as merged.
* Every other pair becomes the next job. Its set, m and size index are those
  of the pair.

The RNTI mask of a pair is its set's RNTI mask AND RNTI_EN. An occasion can
have no job at all.

Receive chain
~~~~~~~~~~~~~

The chain inverts TS 38.212 sections 7.3.2 to 7.3.4 and 5.3.1 to 5.4.1 with
n\ :sub:`max` = 9, I\ :sub:`IL` = 1, n\ :sub:`PC` = 0 and I\ :sub:`BIL` = 0,
and TS 38.211 section 7.3.2.3.

1. Clamp. A soft bit of −32 becomes −31.
2. Candidate. s\ :sub:`i` for i = 0 to E − 1 is soft bit 108f + i of the
   occasion.
3. Descramble. s\ :sub:`i` is negated when c(i) = 1, where c is the Gold
   sequence of TS 38.211 section 5.2.1 with c\ :sub:`init` = (n\ :sub:`RNTI` ·
   2\ :sup:`16` + n\ :sub:`ID`) mod 2\ :sup:`31`, restarting at i = 0 for
   every job. n\ :sub:`RNTI` is the UE RNTI when the set scrambles with it,
   and 0 otherwise.
4. Code length. N = 128 for AL 1, 256 for AL 2 and 512 for AL 4, 8 and 16.
   This is the rule of TS 38.212 section 5.3.1.2 for these E and K.
5. Mode. Repetition when E ≥ N. Otherwise puncturing when 16K ≤ 7E, and
   shortening when 16K > 7E. So AL 1 shortens from A = 24 on, AL 2 from A = 71
   on, and AL 4 always punctures.
6. Rate recovery to y\ :sub:`0` to y\ :sub:`N−1`:

   * repetition: y\ :sub:`n` is the sum of s\ :sub:`k` over k < E with k mod N
     = n, saturated to −127 to 127 (it never reaches the limit);
   * puncturing: y\ :sub:`n` = 0 for n < N − E, and s\ :sub:`n−(N−E)`
     otherwise;
   * shortening: y\ :sub:`n` = s\ :sub:`n` for n < E, and +127 otherwise.

7. Sub-block deinterleaving. The channel LLR of codeword bit J(n) is y\
   :sub:`n`, where J(n) = P(⌊32n/N⌋)·N/32 + (n mod N/32) with the pattern P of
   TS 38.212 Table 5.4.1.1-1. Channel LLRs are 8-bit values.

Frozen set
~~~~~~~~~~

The pre-frozen set Q\ :sub:`F,tmp` of TS 38.212 section 5.4.1.1 is, with U =
N − E:

* puncturing: J(n) for n < U, together with the positions 0 to
  ⌈3N/4 − E/2⌉ − 1 (for PDCCH E ≥ 3N/4 always holds when E < N);
* shortening: J(n) for E ≤ n < N;
* repetition: empty.

The information set holds the K most reliable positions below N of the
reliability sequence of TS 38.212 Table 5.3.1.2-1 that are not in Q\
:sub:`F,tmp`. Every other position is frozen at 0. Information bit k (0 to K −
1) is the k-th information position in ascending order, and it carries c′\
:sub:`k` = c\ :sub:`Π(k)`, where Π is the input interleaver of TS 38.212
section 5.3.1.1 for K (I\ :sub:`IL` = 1, from the 164-entry pattern). c\
:sub:`0` to c\ :sub:`A−1` is the payload a and c\ :sub:`A` to c\ :sub:`K−1` its
RNTI-masked CRC.

Successive-cancellation list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The codeword is x = u·G\ :sub:`N` with G the (log2 N)-fold Kronecker power of
[[1, 0], [1, 1]]. The decoder walks the code tree depth first. A node at level
d covers 2\ :sup:`d` leaves and holds 2\ :sup:`d` LLRs α, and the root (level
log2 N) holds the channel LLRs. For a node of size 2n, with β\ :sub:`L` the
partial sums of its left child:

* left child: α\ :sub:`L`\ [i] = f(α[i], α[i+n]),
* right child: α\ :sub:`R`\ [i] = g(α[i], α[i+n], β\ :sub:`L`\ [i]),
* partial sums of the node: β = [β\ :sub:`L` ⊕ β\ :sub:`R`, β\ :sub:`R`].

All internal LLRs are 8-bit values from −127 to 127.

* f(a, b) has magnitude min(\|a\|, \|b\|) and is negative when exactly one of a
  and b is negative.
* g(a, b, 0) = sat(b + a) and g(a, b, 1) = sat(b − a), where sat limits to
  −127 to 127.

Every maximal subtree of 2 or more leaves whose leaves are all frozen is a
rate-0 node. It is not descended. Each path's metric becomes min(4095, metric
+ Σ max(0, −α[i])) with the sum over the node's own 2\ :sup:`d` LLRs taken
without a limit, and the node's partial sums are zero. Note that this differs
from visiting the leaves one by one once the internal LLRs saturate (two
inputs of −100 and −90 add 190, not 127).

At a leaf with LLR λ the hard decision h is 1 when λ < 0 and 0 otherwise (λ =
0 gives 0). Path metrics are 12-bit unsigned values starting at 0 and
saturating at 4095. They never wrap.

* A frozen leaf outside a rate-0 node forces the bit to 0. Every path's metric
  becomes min(4095, metric + \|λ\|) when h = 1.
* At an information leaf with list size 1 the single path takes h and keeps
  its metric.
* At an information leaf with list size L > 1, every active path p (0 to P −
  1) offers candidate 2p with bit h and its metric unchanged, and candidate 2p
  + 1 with bit 1 − h and metric min(4095, metric + \|λ\|). The Q = min(2P, L)
  candidates with the smallest metrics survive, a tie going to the lower
  candidate index. Survivor r (0 to Q − 1) is the r-th in ascending order of
  (metric, candidate index), and it becomes path r. It inherits its parent's
  LLRs, partial sums, decided bits and syndrome and appends its bit. P becomes
  Q.

Decoding starts with one path (P = 1, path 0, metric 0). L is the list size
of the occasion's snapshot.

CRC and RNTI test
~~~~~~~~~~~~~~~~~

Each path keeps a 24-bit syndrome. It starts at R\ :sub:`K`, the remainder of
x\ :sup:`K` + x\ :sup:`K+1` + … + x\ :sup:`K+23` modulo the CRC-24C
polynomial g(x) of TS 38.212 section 5.1 (the 24 leading ones), and for every
information bit k decided 1 it is XORed with the remainder of x\ :sup:`K−1−Π(k)`
modulo g(x). Bit i of a remainder is its coefficient of x\ :sup:`i`. For a
codeword sent under RNTI r the final syndrome is r in bits 15:0 and 0 in bits
23:16.

After the last leaf the paths are ranked by metric, a tie going to the lower
path index. The first path in rank order whose syndrome has bits 23:16 zero
and bits 15:0 equal to RNTI i for some i in the job's RNTI mask is the
detection, with the lowest such i. Its metric and its payload c\ :sub:`0` to
c\ :sub:`A−1` go into the detection record. When no path passes, the job has
no detection.

Retire, duplicates and overflow
-------------------------------

Jobs retire in job order, and occasions in acceptance order. A detection whose
A, RNTI value and payload equal those of a detection record already reported
for the same occasion is not reported and counts as a duplicate. Up to 16
detections of an occasion are reported. A later detection that is not a
duplicate of a reported one counts as overflow and is not remembered, so a
copy of it counts as overflow too.

After the last job of an occasion has retired, its COMPLETE occasion record is
sent. An occasion with no job gets its COMPLETE record in its place in retire
order, and a MALFORMED occasion its MALFORMED record.

Records
-------

Records leave on ``m_axis`` as 64-bit beats with ``m_axis_tlast`` on the last
beat of each. Beat j of a record holds record bits 64j + 63 to 64j. Records are
never interleaved beat by beat, and ``m_axis_tdata`` is zero while
``m_axis_tvalid`` is low. All bits that are not listed are 0.

Beat 0 of both kinds starts with the same header:

=======  ==========  =====================================================
Bits     Field       Value
=======  ==========  =====================================================
3:0      type        1 detection, 2 occasion
6:4      context     from the occasion's first beat
10:7     generation  of the occasion's configuration snapshot
14:11    tag         from the occasion's first beat
22:15    slot        slot number n\ :sub:`s` from the occasion's first beat
=======  ==========  =====================================================

Detection record (four beats):

=========  ==========  ===================================================
Bits       Field       Value
=========  ==========  ===================================================
25:23      AL          log2 of the aggregation level (0 to 4)
33:26      CCE         first CCE f of the job
34         set         set of the job
37:35      m           candidate index of the job
39:38      size        size index of the job
41:40      RNTI index  lowest i whose RNTI the syndrome matched
49:42      A           DCI size
61:50      metric      metric of the detected path
64 + i     payload     a\ :sub:`i` for i < A (a\ :sub:`0` is the first bit of
                       the DCI)
255:240    RNTI        value of RNTI i
=========  ==========  ===================================================

Occasion record (two beats):

=========  ===========  ===================================================
Bits       Field        Value
=========  ===========  ===================================================
24:23      status       1 COMPLETE, 2 ABORTED, 3 MALFORMED
27:25      reason       malformed reason code, 0 unless MALFORMED
70:64      decoded      jobs decoded and retired
79:71      skipped      pairs skipped
88:80      merged       pairs merged
93:89      detections   detection records sent for the occasion
100:94     duplicates   detections counted as duplicates
107:101    overflow     detections counted as overflow
=========  ===========  ===================================================

A MALFORMED record has every count 0.

Records of one context leave in occasion order, and an occasion's detection
records leave in job order ahead of its occasion record. Records of different
contexts follow the retire order, except that ABORTED records may pass.

Flow control
------------

Backpressure runs from ``m_axis`` to the record queue (16 beats), the retire
stage, the cores, the front end, the CCE buffers and ``s_axis_tready``, and
nothing is dropped on the way. A CCE buffer is released when no read of it can
remain: when the last job of its occasion has been read from it, when the
occasion's expansion ends with no job, when a malformed occasion reaches
``tlast``, or when an aborted occasion has passed ``tlast`` and the front end
has finished any read of the buffer that it had started.

Requests that meet
------------------

======================================================  ==========================================
Case                                                    Outcome
======================================================  ==========================================
COMMIT in the cycle of the context's first beat         the occasion keeps the old configuration
                                                        and generation
COMMIT in the cycle of the context's last beat          nothing changes for that occasion
Shadow write in the cycle of a first beat               no effect on the occasion
ABORT in the cycle of a first beat of the context       the occasion is ended ABORTED
ABORT in the cycle of the context's last beat           the occasion is ended ABORTED
ABORT while the occasion's last job retires             COMPLETE with that job, or ABORTED
                                                        (order free)
ABORT of a malformed occasion past its ``tlast``        MALFORMED or ABORTED (order free)
ABORT after the occasion record is in the record queue  the record is sent unchanged
COMMIT and ABORT in one CMD write                       abort, then commit
CNT_CTRL clear in the cycle of a counter increment      the counter holds the increment
IRQ_STATUS clear in the cycle the bit is set again      the bit stays set
A first beat when no occasion slot or buffer is free    ``s_axis_tready`` is low, the beat waits
======================================================  ==========================================

Reset
-----

``rst_n`` resets every control register, the configuration to the reset
values above, the generations to 0, the occasion slots, the CCE buffer
states, the cores, the record queue and the counters. RAM contents are not
reset and are never read before being written. While ``rst_n`` is low,
``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq`` are low, so no
port accepts a transfer. In the first cycle after ``rst_n`` rises, the block
accepts a beat and an APB access. A reset in the middle of traffic ends every
occasion without a record, and the upstream restarts the stream with a first
beat.

Performance
-----------

==============================================  ==========================================
Item                                            Figure
==============================================  ==========================================
Blind decodes, back-to-back occasions of 36     at least 72 per ms (853 cycles per
decodes at A = 140, N = 512, L = 8, 10 %        decode on average)
random record backpressure
Latency, one such occasion every 30,720 cycles  occasion record within 30,720 cycles of
                                                the occasion's last beat
One core, N = 512, K = 164, L = 8               at most 1,600 cycles per decode
Abort                                           last ABORTED record within 96 cycles of
                                                the CMD write
Other contexts during aborts and retargets      at most 2 % throughput loss, no context
                                                stalled longer than one blind decode
==============================================  ==========================================
