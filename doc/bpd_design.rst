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

================  ===  ===========  ===============================================
Signal            Dir  Width        Meaning
================  ===  ===========  ===============================================
act_enable        out  8            enable of each context's active copy
act_ncce_flat     out  8 × 8        N_CCE of each context's active copy
occ_slot_avail    out  1            an occasion slot is free
occ_free_slot     out  2            lowest free slot
occ_accept        in   1            a first beat is accepted into occ_free_slot
occ_accept_ctx    in   3            its context
occ_accept_slotnum in  8            its slot number
occ_accept_tag    in   4            its tag
os_flat           out  4 × OS_W     snapshot of each slot (``BPD_OS_*``)
os_owned          out  4            slot owned
occ_release       in   4            slot freed (from bpd_seq)
abort_valid       out  1            ABORT written
abort_ctx         out  3            its context
ev_occ_rec        in   1            an occasion record's last beat left
ev_occ_status     in   2            its status
ev_occ_counts     in   44           its beat 1 bits 107:64 (decoded to overflow)
ev_det_rec        in   1            a detection record's last beat left
ev_abort_done     in   1            an abort's last ABORTED record left, or it
                                    found nothing
core_busy         in   2            for the BUSY register
================  ===  ===========  ===============================================

A first beat in the cycle of a COMMIT write takes the snapshot of the active
copy as it was before the write.

bpd_ingest
~~~~~~~~~~

================  ===  =====  =====================================================
Signal            Dir  Width  Meaning
================  ===  =====  =====================================================
occ_start         out  1      first beat accepted (with occ_accept to bpd_regs)
occ_start_slot    out  2      its slot
occ_start_buf     out  1      its buffer
occ_end           out  1      the occasion's tlast was consumed
occ_end_slot      out  2      its slot
occ_end_reason    out  3      malformed reason, 0 when well formed
occ_end_aborted   out  1      the occasion was aborted while streaming
buf_release       in   2      buffer freed (from bpd_seq)
rd_en             in   1      buffer read (from bpd_rrc)
rd_buf            in   1      buffer read
rd_addr           in   11     beat number read
rd_data           out  72     clamped beat, two cycles after rd_en
================  ===  =====  =====================================================

Buffer b is written only while its occasion streams and read only after its
``tlast``, so one-port macros serve (``bpd_ram_1p``, a 2,048 × 72 wrapper of
one 2048 × 64 and two 1024 × 8 SRAM macros).

bpd_search
~~~~~~~~~~

================  ===  =======  ===================================================
Signal            Dir  Width    Meaning
================  ===  =======  ===================================================
occ_start         in   1        from bpd_ingest, with slot and buffer
os_flat           in   4 × OS   snapshots
exp_done          out  1        expansion of a buffer's occasion ended
exp_done_buf      out  1        its buffer
exp_jobs          out  7        job count
exp_skipped       out  9        skipped pairs
exp_merged        out  9        merged pairs
live_skipped_flat out  2 × 9    skipped so far, per buffer
live_merged_flat  out  2 × 9    merged so far, per buffer
exp_cancel        in   2        stop a buffer's expansion, no exp_done follows
job_rd_buf        in   1        job table read
job_rd_idx        in   6        job index
job_rd_jd         out  JD_W     job descriptor, in the same cycle
================  ===  =======  ===================================================

The job table holds a short entry per job (first CCE, AL, set, m, size index,
RNTI mask), one table per buffer, and the descriptor is formed from the entry
and the occasion's snapshot at the read. A merge ORs into an entry, so bpd_seq
issues no job of an occasion before its exp_done.

bpd_seq
~~~~~~~

================  ===  =======  ===================================================
Signal            Dir  Width    Meaning
================  ===  =======  ===================================================
fe_start          out  1        front end starts a job
fe_core           out  1        core that gets it (held until ld_done)
fe_jd             out  JD_W     its descriptor (held until ld_done)
fz_done           in   1        bpd_frozen has written the frozen descriptor
rr_done           in   1        bpd_rrc has written the channel buffer
ld_done           out  2        per core, the spare half is loaded (with fe_jd)
core_ld_ready     in   2        per core, the spare half may be loaded
core_idle         in   2        per core, nothing decoding or loaded
cancel_valid      out  1        cancel jobs in the cores
cancel_occ        out  4        of these slots
post_occ_push     out  1        an occasion was accepted (acceptance order)
post_occ_slot     out  2        its slot
post_info_valid   out  1        an occasion's outcome is known
post_info_slot    out  2        its slot
post_info_jobs    out  7        its job count
post_info_skipped out  9        skipped
post_info_merged  out  9        merged
post_info_reason  out  3        malformed reason, 0 when well formed
live_skipped_flat out  4 × 9    per slot, skipped so far (for ABORTED records)
live_merged_flat  out  4 × 9    per slot, merged so far
job_done          in   1        bpd_post took a result (retired or dropped)
job_done_slot     in   2        its slot
rec_sent          in   1        an occasion record's last beat left
rec_sent_slot     in   2        its slot
================  ===  =======  ===================================================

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

================  ===  =======  ===================================================
Signal            Dir  Width    Meaning
================  ===  =======  ===================================================
cb_wr_en          in   1        channel buffer word write into the spare half
cb_wr_addr        in   6        word
cb_wr_data        in   64       eight channel LLRs
fd_wr_en          in   1        frozen descriptor write into the spare half
fd_wr_data        in   FD_W     frozen descriptor
ld_done           in   1        the spare half is complete
ld_jd             in   JD_W     its job descriptor
ld_ready          out  1        the spare half is free
idle              out  1        no job decoding or loaded
cancel_valid      in   1        end every loaded or running job of these slots
cancel_occ        in   4        slots
res_valid         out  1        result valid
res_ready         in   1        result taken
res_jd            out  JD_W     descriptor of the job
res_data          out  RES_W    result (``BPD_RES_*``)
================  ===  =======  ===================================================

A core decodes its halves in load order and starts a loaded half as soon as
the decode before it ends. A cancelled job ends with a result that has the
CANCELLED bit set and every other field zero. A running job ends so within 32
cycles of cancel_valid, and a loaded job behind a running one that goes on
within 32 cycles of that job's result. A result without a detection has every
field zero. The core holds a result
until res_ready, and its next decode may run meanwhile but cannot end.

bpd_post
~~~~~~~~

bpd_post takes res_* of both cores, keeps a small result buffer per core so
that a core whose job finishes ahead of the older job on the other core can
go on, retires in job order, and sends the records through a 16-beat record
queue. It keeps the occasion list in acceptance order from post_occ_push and
post_info_*, emits ABORTED records on abort_valid for every listed occasion of
the context that has no record yet, and reports job_done, rec_sent and the
ev_* events.
