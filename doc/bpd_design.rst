PDCCH decoder design description
================================

The PDCCH decoder takes one CORESET occasion at a time from the soft-bit
stream into one of two CCE buffers, expands it into blind-decode jobs, and
runs the jobs on two CA-SCL decoder cores. A front end prepares each job (its
frozen set and its channel LLRs) in the spare half of the core that will start
it first, so a core goes from one decode to the next without a gap. Results
retire in job order into detection and occasion records. Everything runs on
one clock, and the include file ``rtl/bpd_defs.vh`` holds every shared width,
field and code named below.

::

               APB4                                              irq
                |                                                 ^
          +----------+   occasion snapshots, abort, counters  +----------+
          | bpd_regs |<-------------------------------------->|          |
          +----------+                                        |          |
                ^ slot allocation                             |          |
    s_axis +------------+  start  +------------+  jobs  +---------+      |
    ------>| bpd_ingest |-------->| bpd_search |------->| bpd_seq |      |
           | CCE buffers|         +------------+        +---------+      |
           +------------+                                |  start       |
                | beats        +------------+            v               |
                +------------->|  bpd_rrc   |--+   +------------+        |
                               +------------+  +-->| bpd_core 0 |--+     |
                               +------------+  +-->| bpd_core 1 |--+---->| bpd_post --> m_axis
                               | bpd_frozen |--+   +------------+        |
                               +------------+                           +----------+

Units
-----

==========  ==================================================================
Unit        Work
==========  ==================================================================
bpd_regs    APB4 slave, eight contexts with shadow and active copies, commit
            check, generations, abort command, four occasion slots with their
            configuration snapshots, counters, interrupt
bpd_ingest  s_axis framing and checks, the two CCE buffers (ping-pong, one
            port each), buffer read port for bpd_rrc
bpd_search  Y by multiply-mod steps, candidate first CCEs, the job table of an
            occasion with skip and merge, job descriptors
bpd_seq     occasion and job sequencing, core choice, front-end start, buffer
            and slot release, abort and cancel
bpd_frozen  per job the pre-frozen set, the information set, rate-0 node flags
            and payload positions, written into a core's spare half
bpd_rrc     per job the candidate's CCEs, descrambling, rate recovery and
            sub-block deinterleaving into a core's spare channel buffer
bpd_core    one bpd_scd and one bpd_list, with ping-pong channel buffer and
            frozen descriptor
bpd_post    retire in job order, duplicates and overflow, records, record
            queue, m_axis
bpd_top     instances and wiring only
==========  ==================================================================

Signals between units
---------------------

All pulses are one cycle wide. "slot" is an occasion slot (0 to 3), "buffer"
a CCE buffer (0 or 1). The flat buses hold entry i in bits W·i + W − 1 to W·i.

bpd_regs
~~~~~~~~

==================  ===  ========  ============================================
Signal              Dir  Width     Meaning
==================  ===  ========  ============================================
act_enable          out  8         enable of each context's active copy
act_ncce_flat       out  8 × 8     N_CCE of each context's active copy
occ_slot_avail      out  1         an occasion slot is free
occ_free_slot       out  2         lowest free slot
occ_accept          in   1         a first beat is accepted into occ_free_slot
occ_accept_ctx      in   3         its context
occ_accept_slotnum  in   8         its slot number
occ_accept_tag      in   4         its tag
os_flat             out  4 × OS_W  snapshot of each slot (``BPD_OS_*``)
os_owned            out  4         slot owned
occ_release         in   4         slot freed (from bpd_seq)
abort_valid         out  1         ABORT written
abort_ctx           out  3         its context
ev_occ_rec          in   1         an occasion record's last beat left
ev_occ_status       in   2         its status
ev_occ_counts       in   44        its beat 1 bits 107:64 (decoded to overflow)
ev_det_rec          in   1         a detection record's last beat left
ev_abort_done       in   1         an abort's last ABORTED record left, or it
                                   found nothing
core_busy           in   2         for the BUSY register
==================  ===  ========  ============================================

A first beat in the cycle of a COMMIT write takes the snapshot of the active
copy as it was before the write.

bpd_ingest
~~~~~~~~~~

===============  ===  =====  =================================================
Signal           Dir  Width  Meaning
===============  ===  =====  =================================================
occ_start        out  1      first beat accepted (with occ_accept to bpd_regs)
occ_start_slot   out  2      its slot
occ_start_buf    out  1      its buffer
occ_end          out  1      the occasion's tlast was consumed
occ_end_slot     out  2      its slot
occ_end_reason   out  3      malformed reason, 0 when well formed
occ_end_aborted  out  1      the occasion was aborted while streaming
buf_release      in   2      buffer freed (from bpd_seq)
rd_en            in   1      buffer read (from bpd_rrc)
rd_buf           in   1      buffer read
rd_addr          in   11     beat number read
rd_data          out  72     clamped beat, two cycles after rd_en
===============  ===  =====  =================================================

Buffer b is written only while its occasion streams and read only after its
``tlast``, so one-port macros serve (``bpd_ram_1p``, a 2,048 × 72 wrapper of
one 2048 × 64 and two 1024 × 8 SRAM macros).

bpd_search
~~~~~~~~~~

=================  ===  ======  ==============================================
Signal             Dir  Width   Meaning
=================  ===  ======  ==============================================
occ_start          in   1       from bpd_ingest, with slot and buffer
os_flat            in   4 × OS  snapshots
exp_done           out  1       expansion of a buffer's occasion ended
exp_done_buf       out  1       its buffer
exp_jobs           out  7       job count
exp_skipped        out  9       skipped pairs
exp_merged         out  9       merged pairs
live_skipped_flat  out  2 × 9   skipped so far, per buffer
live_merged_flat   out  2 × 9   merged so far, per buffer
exp_cancel         in   2       stop a buffer's expansion, no exp_done follows
job_rd_buf         in   1       job table read
job_rd_idx         in   6       job index
job_rd_jd          out  JD_W    job descriptor, in the same cycle
=================  ===  ======  ==============================================

The job table holds a short entry per job (first CCE, AL, set, m, size index,
RNTI mask), one table per buffer, and the descriptor is formed from the entry
and the occasion's snapshot at the read. A merge ORs into an entry, so bpd_seq
issues no job of an occasion before its exp_done.

bpd_seq
~~~~~~~

===================  ===  =====  ===============================================
Signal               Dir  Width  Meaning
===================  ===  =====  ===============================================
fe_start             out  1      front end starts a job
fe_core              out  1      core that gets it (held until ld_done)
fe_jd                out  JD_W   its descriptor (held until ld_done)
fz_done              in   1      bpd_frozen has written the frozen descriptor
rr_done              in   1      bpd_rrc has written the channel buffer
ld_done              out  2      per core, the spare half is loaded (with fe_jd)
core_ld_ready        in   2      per core, the spare half may be loaded
core_idle            in   2      per core, nothing decoding or loaded
cancel_valid         out  1      cancel jobs in the cores
cancel_occ           out  4      of these slots
core_drop            in   2      per core, a cancelled job left without a result
core_drop_slot_flat  in   2 × 2  its slot, core c in entry c
post_occ_push        out  1      an occasion was accepted (acceptance order)
post_occ_slot        out  2      its slot
post_info_valid      out  1      an occasion's outcome is known
post_info_slot       out  2      its slot
post_info_jobs       out  7      its job count
post_info_skipped    out  9      skipped
post_info_merged     out  9      merged
post_info_reason     out  3      malformed reason, 0 when well formed
live_skipped_flat    out  4 × 9  per slot, skipped so far (for ABORTED records)
live_merged_flat     out  4 × 9  per slot, merged so far
job_done             in   1      bpd_post took a result (retired or dropped)
job_done_slot        in   2      its slot
rec_sent             in   1      an occasion record's last beat left
rec_sent_slot        in   2      its slot
===================  ===  =====  ===============================================

bpd_seq issues the jobs of occasions in acceptance order and the jobs of one
occasion in job order, one front-end job at a time. The core is an idle core
before a busy core whose spare half is free, core 0 on a tie. A slot is
released once its record has left, its ``tlast`` has passed and no job of it
remains in the front end, the cores or bpd_post.

bpd_frozen and bpd_rrc
~~~~~~~~~~~~~~~~~~~~~~

Both start on fe_start with fe_jd and work side by side. bpd_frozen writes the
whole frozen descriptor in one cycle (``fd_wr_en``, ``fd_wr_data``, FD_W bits)
and pulses fz_done, within about 128 cycles. bpd_rrc reads the candidate's
beats from bpd_ingest, descrambles with a ``bpb_gold`` instance (eight chips a
cycle), recovers the rate, and writes the channel buffer in words of eight
LLRs (``cb_wr_en``, ``cb_wr_addr``, ``cb_wr_data``), word w holding codeword
bits 8w to 8w + 7 with bit 8w + i in bits 8i + 7 to 8i. Each of the N/8 words
is written once. It then pulses rr_done. bpd_top routes both write ports to
core fe_core.

bpd_core
~~~~~~~~

============  ===  =====  ==============================================
Signal        Dir  Width  Meaning
============  ===  =====  ==============================================
cb_wr_en      in   1      channel buffer word write into the spare half
cb_wr_addr    in   6      word
cb_wr_data    in   64     eight channel LLRs
fd_wr_en      in   1      frozen descriptor write into the spare half
fd_wr_data    in   FD_W   frozen descriptor
ld_done       in   1      the spare half is complete
ld_jd         in   JD_W   its job descriptor
ld_ready      out  1      the spare half is free
idle          out  1      no job decoding or loaded
cancel_valid  in   1      end every loaded or running job of these slots
cancel_occ    in   4      slots
drop_valid    out  1      a cancelled job left without a result
drop_slot     out  2      its slot
res_valid     out  1      result valid
res_ready     in   1      result taken
res_jd        out  JD_W   descriptor of the job
res_data      out  RES_W  result (``BPD_RES_*``)
============  ===  =====  ==============================================

A core decodes its halves in load order and starts a loaded half as soon as
the decode before it ends, so its results come in load order. A result without
a detection has every field zero. The core holds a result until res_ready,
and its next decode may run meanwhile but cannot end. A cancelled running job
ends with a result that has the CANCELLED bit set and every other field zero.
A cancelled job that has not started, or one that stops while the consumer
holds the result register, leaves without a result and pulses drop_valid
instead. A cancelled job is answered or dropped within 33 cycles of
cancel_valid, whatever the consumer and the other half do.

bpd_post
~~~~~~~~

bpd_post takes res_* of both cores, keeps a small result buffer per core so
that a core whose job finishes ahead of the older job on the other core can
go on, retires in job order, and sends the records through a 16-beat record
queue. A result of an aborted occasion is dropped wherever it waits in the
buffers, and one held at a full buffer is taken in to be dropped. bpd_post
keeps the occasion list in acceptance order from post_occ_push and
post_info_*, emits ABORTED records on abort_valid for every listed occasion of
the context that has no record yet, and reports job_done, rec_sent and the
ev_* events.

Further signals
~~~~~~~~~~~~~~~

These signals complete the tables above.

================================  ====  ========  ============================================
Signal                            Dir   Width     Meaning
================================  ====  ========  ============================================
bpd_seq exp_live_skipped_flat     in    2 × 9     bpd_search's live_skipped_flat
bpd_seq exp_live_merged_flat      in    2 × 9     bpd_search's live_merged_flat
bpd_seq os_flat, os_owned         in    4 × OS,   snapshots (context of each slot) and
                                        4         ownership from bpd_regs
bpd_seq abort_valid, abort_ctx    in    1, 3      from bpd_regs
bpd_seq buf_release               out   2         to bpd_ingest
bpd_seq occ_release               out   4         to bpd_regs
bpd_seq exp_cancel                out   2         to bpd_search
bpd_post res_valid, res_ready     in,   2, 2      core c in bit c
                                  out
bpd_post res_jd_flat              in    2 × JD    core c in entry c
bpd_post res_data_flat            in    2 × RES   core c in entry c
bpd_post os_flat                  in    4 × OS    header fields of the records
bpd_post abort_valid, abort_ctx   in    1, 3      from bpd_regs
================================  ====  ========  ============================================

Decoder core
------------

A core (``bpd_core``) holds one tree walker with its datapath (``bpd_scd``)
and one path list (``bpd_list``). The front end loads a job into the spare
half of the core's channel buffer and frozen descriptor, and the core decodes
its halves in load order. A half is free, loaded or running. ``ld_ready`` is
high while the spare half is free, and the spare half moves to the other half
only when it has been taken and the other one is free, so the front end writes
one half from its first word to ``ld_done``. A loaded half starts in the cycle
after the decode before it has handed its result to the result register, so a
busy core goes from one decode to the next with no gap for loading.

Tree walk
~~~~~~~~~

The walk holds the operation being issued as two numbers: the level it reads
and the first leaf of the child it computes. While one operation issues, the
next one is formed from the frozen descriptor of the running half. When the
child is neither a leaf nor a rate-0 node, the next operation is an f into
that child. When it is a leaf or a rate-0 node, the walk adds the child's
width to its first leaf. The trailing zeros of that sum give the level of the
next node to compute, which is the right sibling of the lowest ancestor that
is a left child, so the next operation is a g one level above it. The sum
reaching N ends the decode. For example, after the leaf at position 11 the
sum is 12, which has two trailing zeros, so the walk computes the node of four
leaves that starts at leaf 12 with a g at level 3. The root reads the channel
buffer for N = 128, 256 and 512 alike. Only the level of the root and the
address of the upper half of the codeword differ.

Every path has 16 min-sum lanes. An operation of 2\ :sup:`d` outputs takes
max(1, 2\ :sup:`d`/16) cycles, one chunk of 16 outputs per cycle. A chunk is
issued (operands read and registered), executed (f or g computed and written
to the path's own LLR memory and to a result register) and, for a rate-0 node,
summed. An f always follows the operation that produced its input, so a node
of one chunk is taken from the result register, and the upper chunk of a node
of two chunks too. No operation waits for a write.

Pointers and partial sums
~~~~~~~~~~~~~~~~~~~~~~~~~

Each path keeps one pointer per tree level 1 to 8, naming the physical path
whose LLR memory holds its copy of that level. An operation writes every
path's own memory and points every path at itself for the level it writes. At
a fork, each new path copies its parent's pointers and partial sums in one
cycle, and no LLR moves. A level is only rewritten when the walk computes a
new node there, and then every path rewrites it, so a pointer never names a
stale copy.

The partial sums of a path hold the left-child sums of levels 0 to 8 (511
bits). When a leaf or a rate-0 node finishes, its sums are folded up through
the stored left siblings and land at the level of the next node of the walk,
where the next g reads them. A rate-0 node folds zeros.

Rate-0 nodes
~~~~~~~~~~~~

The walk meets a node before its descendants, so the first node it finds with
its rate-0 flag set is the maximal one, whether the descriptor flags every
all-frozen node or only the maximal ones. The operation that computes a rate-0
node is not followed by an f. Its sum stage adds max(0, −α) over the node's
LLRs, chunk by chunk, into a 12-bit saturating sum per path, and the list adds
that sum to each path's metric. When the last node of the code is rate-0 (a
shortened tail), the walk waits for the sum to reach the metrics before it
ends the decode.

Path list
~~~~~~~~~

The list keeps per path a 12-bit saturating metric, the 140 payload bits and
a 24-bit CRC syndrome. A frozen leaf, or any leaf at L = 1, is answered in the
cycle after the leaf. At an information leaf with L > 1, the list registers
the 16 candidate metrics, ranks them in the next cycle with the shared rank
network (``bpb_list_sort``, ties to the lower candidate index) and moves the
survivors into place, so the leaf is answered two cycles after it arrives.

The list counts the information leaves it has answered. From that count it
looks up the payload position Π(k) of the next information bit in the
descriptor, and from the position the CRC column of x\ :sup:`K−1−Π(k)` and a
one-hot payload bit (empty when Π(k) ≥ A), one register stage each. The next
information leaf cannot arrive sooner than three cycles after an answer, so
the lookup is always ready. A path that decides 1 ORs the one-hot bit into its
payload and XORs the column into its syndrome, and a new path takes its
parent's payload and syndrome with its own bit applied. Every syndrome starts
at the remainder of the 24 leading ones for the job's K.

At the end of the decode the rank network orders the paths by (metric, path
index). One cycle later each path has its RNTI test registered (syndrome bits
23:16 zero and bits 15:0 equal to an RNTI of the job's mask, lowest RNTI
index first), and the next cycle picks the passing path that no passing path
ranks ahead of. The list holds that result until the core takes it. A result
without a detection has its metric, RNTI index and payload at zero.

Timing
~~~~~~

A frozen leaf costs four cycles from its issue to the next issue and an
information leaf five at L > 1. With the operation cycles this gives, from
``ld_done`` of an idle core to ``res_valid``, at A = 140 (K = 164, N = 512,
L = 8):

=========================  ======
Case                       Cycles
=========================  ======
AL 4 (puncturing)          1,254
AL 8 (repetition)          1,282
AL 16 (repetition)         1,282
=========================  ======

The unit test ``bpd_core`` measures these figures in ``make test`` and fails
above the specification's 1,600 cycles. The next decode starts one cycle after
the result register is loaded.

Cancel
~~~~~~

``cancel_valid`` with the job's occasion slot in ``cancel_occ`` cancels a
loaded or running job. A running walk stops issuing at once and ends when its
pipeline is empty and the leaf in flight has its answer, a few cycles later,
with a result that has only the CANCELLED bit set. A cancelled loaded half is
never started. We drop it in the cycle after the cancel, without a result,
even while the other half decodes, and pulse ``drop_valid`` with its slot, so
that bpd_seq can count it. A cancelled run whose walk has stopped while the
consumer holds the result register is dropped in the same way. Results
therefore stay in load order, and no cancelled job waits for another decode
or for the consumer. One drop leaves a core per cycle, a loaded half before a
run and the newer of two loaded halves first.

For example, when a context is aborted while the core decodes a job of
another context and holds the aborted context's first job in its other half,
that job is dropped in the cycle after ``cancel_valid`` and the decode goes
on, so the aborted occasion's slot does not wait for it.


Input and front end
-------------------

bpd_ingest
~~~~~~~~~~

bpd_ingest takes the soft-bit stream into one of the two CCE buffers and
frames it into occasions. We raise ``s_axis_tready`` before a first beat only
while bpd_regs offers a slot (``occ_slot_avail``) and one buffer is free, and
keep it high for the rest of the occasion, so the upstream never waits inside
an occasion. A first beat takes the lowest free buffer. ``occ_accept`` and
``occ_start`` are raised in the cycle of the first beat, so bpd_regs takes its
snapshot at the same edge, and the slot is the ``occ_free_slot`` of that
cycle.

Every beat is clamped (−32 becomes −31) and registered, and is written one
cycle later at its beat number into the occasion's buffer. ``occ_end`` with
its slot, reason and abort flag is raised in the cycle after the ``tlast``
beat, which is the cycle of the last write. A reader may therefore start on
the buffer in the cycle after ``occ_end``. ``rd_data`` is valid two cycles
after ``rd_en`` and then holds until the next read returns.

=====================  ==============================================
Event                  Cycle
=====================  ==============================================
first beat taken       t (``occ_accept``, ``occ_start``)
beat b taken           t\ :sub:`b`, written in t\ :sub:`b` + 1
``tlast`` beat taken   t\ :sub:`L`
``occ_end``            t\ :sub:`L` + 1, with the last write
first read             t\ :sub:`L` + 2 or later
read data              two cycles after ``rd_en``
=====================  ==============================================

The checks collect a flag per reason while the occasion streams and report
the lowest code at ``tlast``. DISABLED and SLOTNUM are taken from the first
beat, with the context's enable and N\ :sub:`CCE` read from bpd_regs in that
cycle. TUSER compares every later beat with the first. EARLY and LATE compare
the beat number with 9·N\ :sub:`CCE` − 1. The beat count stops at 2,047, so a
long malformed occasion never wraps back into an EARLY verdict. Beats past
9·N\ :sub:`CCE` − 1 are not written.

An abort of the streaming occasion's context, from the cycle of its first
beat to the cycle of its ``tlast`` beat, marks the occasion aborted. Its
remaining beats are taken but neither checked nor written, and ``occ_end``
reports ``occ_end_aborted`` with reason 0, even where a malformed flag was set
before the abort. An abort that finds no streaming occasion is left to bpd_seq
and bpd_post.

A buffer is owned from its first beat to ``buf_release`` and is written only
between its first beat and its ``occ_end``. bpd_seq must read it only after
``occ_end`` and release it only after its last read, which the bound checker
asserts. Reset clears the framing and both buffer states and ends the
streaming occasion without an ``occ_end``.

Each buffer is a ``bpd_ram_1p``, a 2,048 × 72 wrapper of one 2048 × 64 macro
(bits 63:0) and two 1024 × 8 macros (bits 71:64) that the top address bit
selects. Like the PBCH wrapper, it registers the macro output and never
enables a macro in reset.

bpd_rrc
~~~~~~~

bpd_rrc turns a candidate into the N channel LLRs of its job. On
``fe_start`` it latches the buffer, first CCE f, AL, E, code length and mode
of ``fe_jd`` and loads its ``bpb_gold`` with the job's c\ :sub:`init` at
c(0). The job then runs through four steps.

1. Read. Beats 9f to 9(f + AL) − 1 are read two in every three cycles. A pair
   of beats holds 24 soft bits, which we pass on as three groups of eight:
   beat 2p lanes 0 to 7, beat 2p lanes 8 to 11 with beat 2p + 1 lanes 0 to 3,
   and beat 2p + 1 lanes 4 to 11. So ⌈E/8⌉ groups leave in as many cycles,
   216 at AL 16. At AL 1 the last pair has a single beat, and the beat after
   the candidate is not read.
2. Descramble. Group g is negated lane by lane with chips c(8g) to
   c(8g + 7), and the generator steps once per group.
3. Rate recovery. Each group is written as two quads of four LLRs into a
   flip-flop position buffer of 512 LLRs indexed by n. Soft bit i goes to
   n = i under shortening, n = i + N − E under puncturing, and n = i mod N
   under repetition, where passes after the first add to the stored value and
   saturate to ±127. N − E is 20, 40 or 80, a multiple of four, so the quads
   stay aligned.
4. Read-out. Word w of the channel buffer takes two quads through the inverse
   of the sub-block pattern P, one per cycle for N/8 cycles. A quad below
   N − E under puncturing reads as 0, and a quad at or above E under
   shortening reads as +127, so these positions are never written.

For example, an AL 1 job at A = 24 (K = 48) shortens: 108 soft bits fill
quads 0 to 26, quads 27 to 31 read as +127, and word 3 of the output holds
codeword bits 24 to 31, that is the source quads P⁻¹(6) = 6 and P⁻¹(7) = 7.

``rr_done`` is raised one cycle after the last channel word. Measured from
the ``fe_start`` cycle to the ``rr_done`` cycle:

====  =====  =======
AL    N      Cycles
====  =====  =======
1     128    35
2     256    64
4     512    123
8     512    177
16    512    285
====  =====  =======

The position buffer is 4,096 flip-flops. Its two 128-to-1 quad multiplexers
for the read-out and two for the repetition sum are the bulk of the logic. We
keep the read-out apart from the write phase because a repetition pass can
still change any position until the last group is in.

Frozen descriptor
-----------------

bpd_frozen turns the code fields of a job descriptor (N, K, E and the
rate-matching mode) into the frozen descriptor that the core reads during the
decode. It runs two walks side by side and writes the whole descriptor in one
cycle at the end.

==========  ===  =====  ===================================================
Signal      Dir  Width  Meaning
==========  ===  =====  ===================================================
fe_start    in   1      pulse, start a job, taken only while fz_busy is low
fe_jd       in   JD_W   the job's descriptor, held until fz_done
fz_busy     out  1      from the cycle after fe_start to fz_done
fd_wr_en    out  1      pulse, fd_wr_data holds the descriptor
fd_wr_data  out  FD_W   frozen descriptor (``BPD_FD_*``)
fz_done     out  1      pulse, in the cycle after fd_wr_en
==========  ===  =====  ===================================================

The first walk goes through the reliability sequence of the job's N, most
reliable position first, eight entries a cycle. For each entry we look up the
position and its sub-block index J⁻¹ (from ``BPD_SUBBLOCK_INV``) and decide
whether the rate matching has pre-frozen it. Puncturing pre-freezes a position
whose J⁻¹ is below N − E or which is itself below 3N/4 − ⌊E/2⌋, and
shortening one whose J⁻¹ is E or more. A second pipeline stage takes the
eligible entries in order while fewer than K are taken. Pre-frozen entries are
passed over and do not count, so the walk always ends with exactly K
information positions. The taken flags are stored by rank, one group of eight
per cycle, and are put into position order by fixed wiring for each N. The
rate-0 flags then follow from the information flags by an AND tree.

The second walk goes through the 164-entry input interleaver pattern, four
entries a cycle. It keeps the entries of 164 − K and above, subtracts 164 − K,
and packs the kept values into the next free POS slots. For K = 36, for
example, the first kept entries are 129, 132, 134 and 138, so Π(0) to Π(3)
are 1, 4, 6 and 10. The payload positions depend on K only, not on the
information set.

Both walks take a fixed number of cycles per N, and the run ends in the first
cycle in which neither walk is active. fz_done comes 44 cycles after fe_start
for N = 128 and 256 (the interleaver walk is the longer one) and 67 cycles
after it for N = 512.

A few descriptor bits are not named by the interface. INFO is zero at and
above N. A rate-0 flag is set for every node whose leaves are all frozen, so
it is also set for a node that lies wholly at or above N, and the core never
looks at those. POS slots from K up are zero. We clear
them at fe_start so that the descriptor is the same for the same job whatever
ran before.

We implement only the 3N/4 branch of the puncturing rule, because E is at
least 3N/4 for every PDCCH job with E < N. The checker asserts it on every
fe_start.


Search
------

bpd_search turns an occasion into the job table of its CCE buffer. It works
on one occasion at a time and reads everything from the slot's snapshot, so it
keeps no copy of the configuration. The snapshot is written at the occ_start
edge, and we read it from the second cycle after occ_start on.

An expansion has three phases. First we compute Y of the UE-specific hashing,
n\ :sub:`s` + 1 steps of Y · A\ :sub:`p` mod 65537 from the UE RNTI. A step
is a 17 × 16 multiplication and a fold of the 32-bit product, which uses
2\ :sup:`16` ≡ −1 modulo 65537 (the low half minus the high half, plus 65537
when the difference is negative). Both together miss the 16.3 ns cycle by
about 0.9 ns in synthesis, so the product is registered and the fold runs in
the next cycle. To keep one step a cycle, every two cycles we multiply by
the square of A\ :sub:`p` mod 65537 (63455, 26156 or 36392 for a CORESET
index mod 3 of 0, 1 or 2), and an odd step count ends with one step by A\
:sub:`p`. Slot
159 thus needs 80 double steps in 160 cycles. Second, we reduce Y by
floor(N\ :sub:`CCE` / L) for all five ALs at once, with five bit-serial
remainders that take 17 cycles. Both phases are skipped when no enabled set is
UE-specific. Third, the pairs of the occasion run through a four-stage
pipeline at one a cycle.

The pair walk visits ten groups, AL 16 set 0 first and AL 1 set 1 last, and a
priority encoder jumps straight to the next group with pairs, so a disabled
set, an M\ :sub:`L` of 0 or an empty size mask costs no cycle. Within a group
we step m upward and, within a candidate, the size indices whose mask bit is
set and whose A\ :sub:`i` is not 0. The walk keeps m·N\ :sub:`CCE` as a
running sum, so no multiplier is needed there.

==========  ================================================================
Stage       Work
==========  ================================================================
1           x = m·N\ :sub:`CCE` shifted right by log2 L, quotient bits 7 to
            4 of x / M\ :sub:`L` by shift and subtract
2           quotient bits 3 to 0
3           first CCE from Y mod D plus the quotient, less D where the sum
            reaches D (D = floor(N\ :sub:`CCE` / L)), shifted left by
            log2 L, the skip test K > E and the size indices with the
            same A
4           compare with the earlier jobs, then skip, merge or append
==========  ================================================================

The quotient needs only eight bits, because m·N\ :sub:`CCE` / (L·M\ :sub:`L`)
is below N\ :sub:`CCE` / L. Since Y mod D and the quotient are both below D
(the quotient can equal D, but then Y mod D is at most D − 1), one conditional
subtract finishes the modulo. For example, with N\ :sub:`CCE` = 7, L = 4 and
M\ :sub:`4` = 8, candidate 7 has the quotient floor(49 / 32) = 1 = D.

Stage 4 compares the pair with all 64 entries of the buffer's table in one
cycle. An entry matches when it is filled and has the same first CCE and AL,
its size index holds the same A, and its set is the pair's set or the two sets
have the same scrambling key. The key is the low 15 bits of n\ :sub:`RNTI`,
because c\ :sub:`init` keeps only those, so a UE RNTI of 0x8000 makes a
scrambled and an unscrambled set merge. At most one entry can match, because a
second equal pair would already have merged. A merge ORs the pair's RNTI mask
(the set mask AND RNTI_EN) into that entry. Because the compare and the write
sit in one stage, a pair sees the entry of the pair just before it, which
matters for N\ :sub:`CCE` = 1 with M\ :sub:`1` = 8, where every candidate
starts at CCE 0.

An entry holds the first CCE, AL, set, m, size index and RNTI mask (21 bits),
and the two tables take 2 × 64 entries of flip-flops. A filled bit per entry is
reset, while the entries themselves are not. The descriptor is formed at the
read from the entry and the snapshot of the buffer's slot: A from the size
index, K = A + 24, E = 108·AL, N, the mode, c\ :sub:`init` from the set's
scrambling flag and n\ :sub:`ID`, the list size, the RNTIs and the context.
BPD_JD_LAST is set on the entry below the job count. The read is
combinational, so bpd_seq should register job_rd_jd.

Queue and cancel
~~~~~~~~~~~~~~~~

Each buffer has a waiting flag, and the engine takes a waiting buffer when it
is idle, the older one first when both wait. A start for the other buffer
therefore queues behind the running expansion. exp_cancel clears a waiting
flag or stops the running expansion and flushes the pipeline. A cancel in the
cycle of exp_done still withdraws it, so exp_done is gated combinationally by
exp_cancel. An occ_start on a buffer whose expansion has not ended acts as a
cancel followed by a new start. The checker allows this only together with
exp_cancel.

The job, skipped and merged counts of a buffer are cleared by its occ_start
and then held after exp_done or a cancel, so bpd_seq can take the live counts
for an ABORTED record at any time before the buffer starts again. exp_jobs,
exp_skipped and exp_merged are valid in the exp_done cycle.

Timing
~~~~~~

An expansion takes n\ :sub:`s` + 1 cycles for Y (rounded up to even), 17
for the remainders and one per pair, plus 7 cycles of start and pipeline. In the unit test the
largest occasion (n\ :sub:`s` = 159, 128 pairs, 64 of them skipped) takes 312
cycles from occ_start to exp_done.


Registers
---------

bpd_regs is the APB4 slave of the decoder and the keeper of everything that
firmware configures or reads back. It holds the eight contexts, the four
occasion slots with their configuration snapshots, the counters and the
interrupt. Each context lives in its own ``bpd_regs_ctx``, which holds the
shadow and active copies, the commit check, the generation and the commit
status. The top level decodes the address, owns the slots and keeps the
counters and IRQ_STATUS.

APB access
~~~~~~~~~~

We answer every access in its access phase with no wait state, so ``pready``
is simply ``rst_n``. Writes act at the end of the access phase, and read data
is a combinational mux of the current state selected by ``paddr``, so a read
returns the state of its access phase. ``prdata`` is zero outside a read
access phase and on an error. The path from ``paddr`` to ``prdata`` and
``pslverr`` is combinational, which is what lets a counter read in the access
phase include the increment of the setup cycle. The address decode sorts each
word into one of four kinds:

=====  ==============================================  =========================
Kind   Registers                                       Write
=====  ==============================================  =========================
RO     ID, VERSION, BUSY, counters, STATUS, ACTIVE     ``pslverr``, no change
RW     IRQ_STATUS, IRQ_ENABLE, COMMIT_ERR, shadow      per byte of ``pstrb``
WO     CNT_CTRL, CMD                                   acts when ``pstrb[0]`` set
none   every other word, including 0x01C               ``pslverr``, reads 0
=====  ==============================================  =========================

The W1C registers and the WO registers keep all their bits in byte 0, so a
write without ``pstrb[0]`` does nothing to them. The shadow registers keep
only their listed bits, and the unlisted bits read as zero.

Contexts and the commit check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A context stores only the fields of its ten shadow words and ten active
words, 209 bits a copy: 15 of CFG, 4 of RNTI_EN, 11 of each SET word, 20 of
each SET_M word and the whole IDS, SIZES and RNTI words. The unlisted bits
have no register; a read gives them as zero and a write drops them. A
passing COMMIT copies all ten words and adds one to the 4-bit generation in
the cycle of the CMD write. The snapshot that a first beat takes is formed
from the active registers, so a first beat in the cycle of a COMMIT sees the
old copy and generation without any extra logic.

The check that a COMMIT uses is a register, ``check_reg``, loaded every cycle
with the lowest failing reason of the shadow copy. The job count inside it is
formed per set and AL as M\ :sub:`L` times the number of sizes that are
non-zero, in the set's size mask and have A + 24 ≤ 108·AL, and the ten
products go through a three-level adder tree. This costs one cycle of
latency, which APB hides. The shadow copy only changes in the access phase
of a write, and APB always puts a setup cycle between two access phases. So a
shadow write ends at cycle T at the latest, ``check_reg`` takes its result at
the end of T + 1, and the earliest COMMIT is in T + 2. The reset
configuration passes the check, so ``check_reg`` resets to NONE and is right
for a COMMIT in the first cycle after reset. The checker asserts that no two
access phases come back to back.

A refused commit sets STATUS bit 4 and the reason, its bit in COMMIT_ERR and
IRQ bit 1, and changes nothing else. COMMIT_ERR is write-one-to-clear, and as
for IRQ_STATUS a set in the cycle of a clear wins.

Abort
~~~~~

``abort_valid`` and ``abort_ctx`` are driven combinationally in the access
phase of a CMD write with bit 1 set, so the pulse covers every occasion
accepted up to and including that cycle. A COMMIT in the same write only
reaches occasions that start later. This gives the order "abort, then
commit" without any sequencing, and it means a first beat in the cycle of the
write is both aborted and on the old configuration. A refused COMMIT in the
same write still aborts.

Occasion slots
~~~~~~~~~~~~~~

``occ_slot_avail`` is high when any slot is free, and ``occ_free_slot`` names
the lowest free one. On ``occ_accept`` that slot becomes owned and stores the
snapshot of the context's active copy together with the context, tag and slot
number of the first beat (``BPD_OS_*``). ``occ_release`` frees slots by mask,
and a release and an accept in the same cycle both take effect, the accept
going to the lowest slot that was free before the release. The snapshot
registers have no reset because they are only read while the slot is owned.
STATUS bit 12 of a context is set while any owned slot holds that context,
and BUSY shows the owned slots in bits 3:0 and ``core_busy`` in bits 9:8.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

The ten counters are 32 bits and wrap. Each cycle a counter adds its
increment, which is 1 for a count and the record field for a sum:

============  ==========================================================
Counter       Increment
============  ==========================================================
CNT_OCC       ``occ_accept``
CNT_COMPLETE  ``ev_occ_rec`` with status COMPLETE
CNT_ABORTED   ``ev_occ_rec`` with status ABORTED
CNT_MALFORM   ``ev_occ_rec`` with status MALFORMED
CNT_DECODES   decoded field of ``ev_occ_counts`` on ``ev_occ_rec``
CNT_DETECT    ``ev_det_rec``
CNT_SKIPPED   skipped field on ``ev_occ_rec``
CNT_MERGED    merged field on ``ev_occ_rec``
CNT_DUPLIC    duplicates field on ``ev_occ_rec``
CNT_OVERFLOW  overflow field on ``ev_occ_rec``
============  ==========================================================

A CNT_CTRL clear loads the increment of its cycle instead of zero, so an
event that meets the clear is counted once. ``ev_occ_counts`` carries record
bits 107:64 (decoded to overflow), and we place it back at those bits so that
the fields are picked with the record's own ``BPD_OCC_*`` positions.

IRQ_STATUS is set by ``ev_occ_rec`` (RECORD), a refused commit (COMMIT_ERR),
a MALFORMED record, ``ev_abort_done`` and a record with a non-zero overflow
field. ``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE, formed from the two
registers and gated with ``rst_n``.

Reset
~~~~~

While ``rst_n`` is low, ``pready``, ``irq`` and ``occ_slot_avail`` are low and
no access completes. An access whose access phase is held through the reset
completes in the first cycle after it, on the reset state, and a first beat
can be accepted in that cycle too.


Sequencer
---------

bpd_seq keeps one small record per occasion slot: whether the slot is live,
whether its ``tlast`` has passed, whether its expansion has ended, whether it
is malformed or aborted, which CCE buffer it holds, its job count, the jobs
issued so far and the jobs still out in the front end, the cores or bpd_post.
A 4 × 4 age matrix, written at each ``occ_start``, gives the acceptance order,
so we can take the oldest slot of any subset in one cycle without a FIFO that
would have to drop aborted entries from its middle.

The slot that feeds the front end is the oldest live slot that still has jobs
to issue. It issues only once its expansion has ended, its ``tlast`` has
passed and its outcome has gone to bpd_post, so a merge can no longer change a
table entry and bpd_post knows the job count before the first result. The job
table is read combinationally (``job_rd_buf``, ``job_rd_idx``) and the
descriptor is registered into ``fe_jd`` with ``fe_start``. We write the slot
and the job number into the descriptor ourselves, because bpd_post retires on
them. One job is in the front end at a time, and ``ld_done`` goes to
``fe_core`` in the cycle after both ``fz_done`` and ``rr_done`` have been seen.

The core is chosen when the job starts: an idle core with ``core_ld_ready``
first, then a busy core with ``core_ld_ready``, core 0 on a tie. A core's
``core_ld_ready`` and ``core_idle`` may come from flops, so we start no job in
the two cycles after an ``ld_done``. This costs two cycles per job of several
hundred.

A slot reports its outcome (``post_info_*``) once, when it has passed
``tlast`` and is either malformed or expanded. A malformed occasion reports
its reason and zero counts. An aborted occasion reports nothing, because
bpd_post builds its ABORTED record from the live counts. The live skipped and
merged counts of a slot follow the search's counts of its buffer until the
expansion ends (then they hold the final counts) or the occasion is aborted
(then they freeze).

========================  ===================================================
Release                   Condition
========================  ===================================================
Buffer, jobs              past ``tlast``, expanded, every job issued, and the
                          front end has seen ``rr_done`` of the last one
Buffer, no job            past ``tlast`` and expanded with a job count of 0
Buffer, malformed         past ``tlast`` (the expansion is cancelled at
                          ``tlast`` if it has not ended)
Buffer, aborted           past ``tlast`` and no front-end job of the slot
                          still reading
Slot                      record sent, past ``tlast``, buffer released, and
                          no job of the slot outstanding
========================  ===================================================

Both releases are registered pulses, one cycle after their condition holds.

An abort is taken one cycle after ``abort_valid``, so that an occasion whose
first beat came with the CMD write already owns its slot and snapshot. It
hits every live slot of the context whose record has not been sent. For each
hit we stop issuing, send ``exp_cancel`` for a buffer whose expansion has not
ended, and send ``cancel_valid`` with the slots in ``cancel_occ`` one cycle
later. A job in the front end of an aborted slot runs to ``fz_done`` and
``rr_done`` (so its buffer read ends cleanly), is not loaded, and is counted
done by bpd_seq itself. A job already in a core comes back through bpd_post,
which reports it with ``job_done``, or the core drops it and reports it with
``core_drop``. Every job issued thus ends exactly once, as a result, a
front-end drop or a core drop, and the slot counts down to zero.

Retire and records
------------------

Each core's results go into a two-entry buffer of their own, so a core whose
job ends ahead of the older job on the other core can hand over its result
and go on. An entry keeps the result, descriptor bits 33:0 and the RNTI value
that the result's RNTI index selects. We mask the payload to A bits as the
result is written, so no shifter sits in front of the duplicate compare.
Results that are CANCELLED or belong to an aborted occasion are dropped at any
time, one per cycle in which no result is taken, each with ``job_done``: a
buffer head first, then an entry behind a head that waits, then one taken in
at a full buffer. A core's result at the input of a full buffer is held, but
when it is one to drop we raise ``res_ready`` for it one cycle later and keep
its slot in a one-entry drop register per core. The decision is registered,
so ``res_ready`` still comes from flops. This keeps the result of an aborted
occasion from waiting behind a result whose predecessor still decodes on the
other core, which would keep its slot owned for up to a whole decode.

The occasion list is a set of listed slots with its own age matrix. A slot is
listed from ``post_occ_push`` until its occasion record is loaded. The oldest
listed slot is the head. When its outcome is known it either loads a
MALFORMED record, loads a COMPLETE record (when every job has retired, which
is at once for a jobless occasion), or takes the buffer head that carries its
next job number.

Retiring runs in two stages, because the head choice and the duplicate
compare together do not fit in one clock period:

=======  ============================================  =======================
Stage    Work                                          Writes
=======  ============================================  =======================
Take     picks the head slot from the age matrix,      ``retire_valid_reg``,
         matches its next job number against both      ``retire_slot_reg``,
         buffer heads and pops the result              ``retire_entry_reg``,
                                                       decoded count
Retire   compares a detection with the reported ones,  ``memory_reg``,
         counts it and loads its detection record      detection, duplicate
                                                       and overflow counts,
                                                       ``ser_data_reg``
=======  ============================================  =======================

A taken result counts as decoded at once, so the head knows its next job
number in the following cycle. The retire stage runs whenever the record
serializer is free, and a take can refill the retire register in the cycle it
empties. Results without a detection therefore pass at one per cycle, and
detections at one per detection record (five cycles).

A detection is compared with the occasion's reported detections (A, RNTI value
and masked payload) in one cycle against 16 registers. A match counts as a
duplicate. A new detection is reported and remembered while fewer than 16 have
been reported, and is counted as overflow after that. Only the retiring
occasion needs the memory, so there is one for the whole unit, and its valid
entries are those below the occasion's detection count.

Occasion records of every status load only while the retire register is
empty, so the detection record and counts of a taken job are in place ahead
of its occasion record. A detection record takes its header from
``retire_slot_reg`` and not from the head, because an abort can move the head
on while a taken result of the aborted occasion still waits.

A record is built whole in one cycle and passed to the record queue one beat a
cycle. The shift register that passes it on leaves out the reserved bits
239:204 of the detection record and shifts zeros into their place, so the
beats are those of the whole record. The queue (``bpd_post_recq``) holds 16
beats with tlast and a few side bits (occasion record, slot, status, last of
an abort), and the events ``rec_sent``, ``ev_occ_rec``, ``ev_det_rec`` and
``ev_abort_done`` are decoded from the beat that leaves and registered, so
they come one cycle after it and ``m_axis_tready`` reaches no counter adder in
bpd_regs. ``ev_occ_counts`` is bits 43:0 of that beat.

An abort is taken one cycle after ``abort_valid`` and marks every listed slot
of the context, including one pushed in that cycle, as aborted and pending.
An occasion whose record loads in that cycle keeps its record. While an
ABORTED record is pending, nothing is taken. A result taken before the abort
still retires first, with its detection record, and counts in the ABORTED
record like any job retired earlier. Pending ABORTED records are loaded
oldest first and ahead of anything from the retire side, so they pass every
record that is not yet in the queue. An ABORTED record carries the decoded,
detection, duplicate and overflow counts retired so far and the live skipped
and merged counts from bpd_seq. The record that leaves a context with no
pending ABORTED record carries the abort's last flag, and an abort that finds
nothing pulses ``ev_abort_done`` three cycles after the write.

With ``m_axis_tready`` high, the worst case is a full queue (16 beats), a
detection record being loaded and a taken detection behind it (4 beats and
one load cycle each), and four ABORTED records (2 beats and one load cycle
each), about 40 cycles. The unit test measures 30 cycles for two aborts of
two contexts over a full queue, within the specification's 96.

Two bounds of bpd_post are proved by induction (``make formal``) on a measure
of the cycles left, with Q the queue size in beats. With ``m_axis_tready``
high from the CMD write and no further abort, the last record of an abort
leaves within Q + 23 cycles of the write, 39 cycles for the 16-beat queue.
bpd_seq adds nothing to that path, because the ABORTED records take its live
counts at once and never wait for cancelled results. With ``m_axis_tready``
high and no abort, a well-formed occasion's record leaves within Q + 46
cycles, 62 cycles, of the first cycle in which every result of it and of
every older occasion is in bpd_post. Ahead of it can stand the queue, the
serializer and the retire register, three cycles for the record of each of
the four slots, and six cycles (take, load, four beats) for each of at most
four buffered results. Both bounds are safe, and neither was shown to be
tight.

Synthesis
---------

``make synth-bpd`` synthesizes the whole ``bpd_top`` for IHP SG13G2 at the
slow corner (1.08 V, 125 °C) and 61.44 MHz with the SRAM macros of the CCE
buffers. The flat run gives 851,257 cells, 131,518 registers and 14.24 mm²,
with a worst setup slack of +0.66 ns (``pwrite`` through the read decode of
bpd_regs into ``prdata``) and +0.80 ns by the layout estimate (the registered
APB address into ``prdata``). Three paths were pipelined on the way there. The record events of bpd_post are registered, so
``m_axis_tready`` no longer reaches the counter adders of bpd_regs in the same
cycle (−2.92 ns before). bpd_post takes a result into a retire register
before the duplicate compare (−1.94 ns with the units kept apart). bpd_regs
registers the APB address in the setup phase, and bpd_rrc works out the
buffer quads of a group one stage ahead of its read-modify-write.

The area by unit comes from a run with the eight units kept as modules of
their own, made before the constant register bits below were taken out of the
text (synthesis removed them then too), which gives 855,331 cells, 14.42 mm²
and a worst slack of +0.45 ns (the APB read path, which the flat run optimizes
across the unit boundary):

=============  =========  ==========  ====================================
Unit           Cells      Area (mm²)  Mostly
=============  =========  ==========  ====================================
bpd_core (×2)  366,353    5.65 each   LLR memories (8 paths × 511 LLRs),
                                      channel buffers, frozen descriptors
bpd_ingest     1,628      1.21        the six SRAM macros of the buffers
bpd_rrc        30,629     0.48        the 512-LLR position buffer
bpd_post       26,165     0.46        detection memory, record queue
bpd_regs       27,934     0.44        contexts, snapshots, counters
bpd_search     20,989     0.32        two job tables
bpd_frozen     13,111     0.19        payload positions, taken flags
bpd_seq        2,063      0.04
=============  =========  ==========  ====================================

Constant registers
~~~~~~~~~~~~~~~~~~

Registers hold only bits that can change. The context copies keep the fields
of their words, the serializer of bpd_post leaves out the reserved gap of the
detection record, and the limits and counts of bpd_frozen, bpd_rrc and
bpd_ingest are as wide as their ranges. Eleven bits are still constant in the
register record of synthesis, for these reasons:

=================  ==============  =====  ===================================
Register           Bits            Value  Reason
=================  ==============  =====  ===================================
u_post.older_reg   0, 5, 10, 15    0      diagonal of the age matrix, as a
                                          slot is never older than itself;
                                          the square matrix keeps the index
                                          4i + k, and synthesis removes them
u_seq.older_reg    0, 5, 10, 15    0      the same
u_search.mult_reg  9               1      bit 9 is one in all six
                                          multipliers (A\ :sub:`p` and
                                          A\ :sub:`p`\ :sup:`2` mod 65,537
                                          for the three CORESET values); the
                                          register stays a plain multiplier
u_seq.fe_jd_reg    43:42           0      E bits 1:0 of the job descriptor,
                                          which the register holds whole as
                                          ``BPD_JD_*`` lays it out for
                                          ``fe_jd``; E, 108 times the
                                          aggregation level, is a multiple of
                                          four
=================  ==============  =====  ===================================

Synthesis merges 53 further bits with a twin. Two kinds are copies by
design: the slot in ``fe_slot_reg`` of bpd_seq, which is also the OCC field
of ``fe_jd_reg``, and the registered ABORT command that bpd_seq and bpd_post
each keep. The lane mask of the tree-walk control repeats a bit per level,
and the rest follow from N, E, K = A + 24 and the hash constants.

Before this change synthesis held 1,839 register bits at a constant, 222 in
each of the eight context instances and 63 elsewhere. Its summary note gave
284, because it counts the bits of a module once however often the module is
placed.
