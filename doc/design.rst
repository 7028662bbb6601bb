Beysehir-PBCH design
====================

The block is split into eight units around two memories. bpb_ingest writes
each job's raw soft bits into a job buffer. For every pass, bpb_seq asks
bpb_mask for a pass descriptor, bpb_ingest replays the job through the
descrambler, and bpb_rrc folds the repetition, combines stored periods and
fills one half of the decoder's channel buffer. bpb_scd and bpb_list decode
from the other half, and bpb_post checks and unpacks the result, which bpb_seq
turns into a record.

::

              APB                                           irq
               |                                             ^
          +----------+  snapshots, commands, counters   +---------+
          | bpb_regs |<-------------------------------->|         |
          +----------+                                  |         |
               ^ slot alloc                             |         |
   s_axis +------------+ replay  +---------+ channel    | bpb_seq |--> m_axis
   ------>| bpb_ingest |-------->| bpb_rrc |--------+   |         |
          | job buffer |         |  store  |        |   |         |
          +------------+         +---------+        v   |         |
                                    ^ masks   +-----------+       |
                               +----------+   |  bpb_scd  |       |
                               | bpb_mask |-->| bpb_list  |-------+
                               +----------+   | bpb_post  | result
                                 descriptor   +-----------+

bpb_top contains only instances and wiring. Shared widths and field positions
are in ``rtl/bpb_defs.vh``.

Job flow
--------

A job is accepted with its first beat. bpb_ingest asks bpb_regs for a slot,
and bpb_regs copies the context's active configuration into that slot's job
descriptor. bpb_ingest writes beats 0 to 63 into bank A and beats 64 to 107
into bank B of the job buffer, at word {slot, beat mod 64}. Each bank is a
256-word two-port RAM built from a 32-bit and a 16-bit macro. At ``tlast``
the job is ready for bpb_seq, or marked malformed.

bpb_seq keeps the job queue in acceptance order and runs the oldest ready job.
Loads run strictly in pass order and a job's first load starts only after the
previous job's last load, so the first load of a job with tag t, which
overwrites store slot t mod 4, never races an older job still reading it.
Loading pass n + 1 overlaps decoding pass n.

Unit interfaces
---------------

Every signal below is synchronous to ``clk``. A pulse is high for one cycle.
``*_flat`` vectors pack one field per slot, context or path, index 0 in the
least significant bits.

bpb_regs
~~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
APB4 slave                     see interface.rst
irq                       out  1                    IRQ_STATUS and IRQ_ENABLE non-zero, from the
                                                    cycle after the event, low in reset
slot_free                 out  1                    a slot is free for the next first beat
alloc_slot                out  SLOT_W               the lowest free slot, which the next first
                                                    beat gets
job_start                 in   1                    pulse, first beat accepted
job_start_ctx             in   CTX_W
job_start_tag             in   TAG_W
slot_desc_flat            out  4 × JD_W             job descriptor of each slot, valid from the
                                                    cycle after job_start while the slot is owned
slot_owned                out  4                    slot is owned by a job
slot_release              in   1                    pulse, the slot's record has left, its
                                                    ``tlast`` has passed and no load of its
                                                    job runs
slot_release_idx          in   SLOT_W
abort_cmd                 out  1                    pulse in the access cycle of a CMD write with
                                                    ABORT
abort_ctx                 out  CTX_W
store_clear               out  NUM_CTX              pulse per context in the access cycle of an
                                                    applied COMMIT or a FLUSH, when the context
                                                    owns no slot and has no job_start then
rec_fire                  in   1                    pulse, a record handshake completed
rec_status                in   STATUS_W
rec_abort_done            in   1                    pulse, the last ABORTED record of a
                                                    command left, or two cycles after
                                                    abort_cmd when the command ended no job
ctx_busy                  out  NUM_CTX              context has a job in flight
========================  ===  ===================  ==========================================

bpb_regs also keeps the known-SFN reference tag of each context and writes the
advanced known mask and values into the snapshot.

bpb_ingest
~~~~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
s_axis_*                       see interface.rst
slot_free, alloc_slot     in                        from bpb_regs
job_start, _ctx, _tag     out                       to bpb_regs and bpb_seq
job_start_slot            out  SLOT_W               equal to alloc_slot in that cycle
job_end                   out  1                    pulse at the job's ``tlast``
job_end_slot              out  SLOT_W
job_end_malformed         out  1
abort_cmd, abort_ctx      in                        a streaming job of that context drains
replay_start              in   1                    pulse from bpb_seq
replay_slot               in   SLOT_W
replay_nu                 in   NU_W
replay_cell               in   CELL_W
replay_busy               out  1                    high from the cycle after replay_start
                                                    through the cycle of rp_last
rp_valid                  out  1                    one word of the replay
rp_word                   out  WORD_W               w, 0 to 63
rp_data_a                 out  48                   descrambled soft bits 8w to 8w + 7
rp_data_b                 out  48                   descrambled soft bits 512 + 8w to 512 + 8w + 7
                                                    when w < 44, zero otherwise
rp_last                   out  1                    with word 63
========================  ===  ===================  ==========================================

Soft bits on ``rp_data_*`` are 6-bit values from −31 to 31, LLR k in bits
6k+5:6k. A replay takes 64 consecutive cycles once started and never stalls.

bpb_rrc
~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
load_start                in   1                    pulse from bpb_seq, before the replay
load_half                 in   1                    channel-buffer half to fill
load_ctx                  in   CTX_W
load_tag                  in   TAG_W
load_gen                  in   GEN_W
load_store_wr             in   1                    write the period into slot tag mod 4
comb_use                  in   3                    bit m − 1 combines the slot of tag t − m
comb_mask_flat            in   3 × 512              mask of offset m, codeword order, stable from
                                                    load_start until load_done
rp_*                      in                        from bpb_ingest
cb_wr_en                  out  1                    channel-buffer write
cb_wr_half                out  1
cb_wr_addr                out  WORD_W               codeword word a, LLRs 8a to 8a + 7
cb_wr_data                out  64                   eight 8-bit channel LLRs
load_done                 out  1                    pulse after the last channel word and the
                                                    last store word are written
store_state_flat          out  8 × 4 × 14           entry 4c + s for context c and slot s: bit 0
                                                    valid, 9:1 tag, 13:10 generation
clear_req                 in   NUM_CTX              clear the context's valid bits now
inval_req                 in   1                    pulse, clear valid of the listed slots
inval_ctx                 in   CTX_W
inval_slots               in   4
========================  ===  ===================  ==========================================

load_start comes at least one cycle before the first ``rp_valid``. The written
slot turns valid in the cycle of ``load_done``. An ``inval_req`` naming the
slot from the ``load_start`` cycle on, or a ``clear_req`` of the context after
that cycle, leaves the slot invalid. A ``clear_req`` in the ``load_start``
cycle is the marked job emptying the store before its own load, so the write
stands.

Tag bits 1:0 of entry 4c + s always read s, also while the entry is invalid,
because slot s only ever holds tags t with t mod 4 = s. The entry registers
keep valid, tag bits 8:2 and generation.

The period store is four 512 × 64 single-port banks (one per slot index).
Word {ctx, a} of bank s holds LLRs 8a to 8a + 7 of the context's slot s, seven
bits each.

bpb_mask
~~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
job_req                   in   1                    pulse from bpb_seq at a job's turn
job_desc                  in   JD_W                 the job's descriptor, stable while it runs
job_ack                   out  1                    pulse, hypotheses counted
job_num_hyp               out  PASS_CNT_W           1 to 32
pass_req                  in   1                    pulse, prepare pass pass_index
pass_index                in   HYP_W
pass_half                 in   1                    half whose descriptor to write
pass_ready                out  1                    pulse, descriptor written and masks stable
pass_nu                   out  NU_W
pass_store_wr             out  1                    job has one nu (store write on pass 0)
comb_use                  out  3
comb_mask_flat            out  3 × 512              stable from pass_ready until the next
                                                    pass_req
pd_wr_en                  out  1
pd_wr_half                out  1
pd_wr_data                out  PD_W                 pass descriptor
store_state_flat          in                        from bpb_rrc
========================  ===  ===================  ==========================================

bpb_mask reads ``store_state_flat`` in the cycle of ``job_req``, so bpb_seq
issues ``job_req`` only after ``load_done`` of the previous job's last load. A
``job_req`` that arrives while a pass is being prepared drops that pass, and
no ``pd_wr_en`` or ``pass_ready`` follows. ``pass_store_wr`` is high on every
``pass_ready`` of a one-nu job, and bpb_seq applies it on pass 0 only. A job
that carries the clear mark combines nothing (S = 0), because its store is
emptied before its first load.

bpb_scd
~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
cb_wr_*                   in                        from bpb_rrc
pd_wr_*                   in                        from bpb_mask
pd_half0, pd_half1        out  PD_W                 stored descriptors
dec_start                 in   1                    pulse from bpb_seq
dec_half                  in   1
dec_abort                 in   1                    pulse, stop at the next step
dec_busy                  out  1                    high from dec_start until pass_end or the
                                                    abort has taken effect
pass_begin                out  1                    pulse to bpb_list
pass_begin_half           out  1
leaf_valid                out  1                    pulse, a leaf decision is needed
leaf_info                 out  1                    1 information leaf, 0 frozen leaf
leaf_info_idx             out  K_W                  k of an information leaf
leaf_llr_flat             out  8 × INT_W            λ of each physical path
leaf_done                 in   1                    pulse from bpb_list
dec_bits                  in   8                    bit of each new path
fork_parent_flat          in   8 × PATH_W           parent of each new path
path_active               in   8
r0_valid                  out  1                    pulse, rate-0 node sums
r0_sum_flat               out  8 × PM_W             saturated sum of max(0, −α) per path
pass_end                  out  1                    pulse after the last leaf's decision
========================  ===  ===================  ==========================================

bpb_scd issues no new leaf or rate-0 event before the cycle of ``leaf_done``
of the previous leaf, so bpb_list sees events in tree order. A frozen leaf is answered like an
information leaf, with the identity as ``fork_parent_flat``.

``dec_busy`` rises in the cycle after ``dec_start`` and stays high through the
``pass_end`` cycle, so ``dec_start`` is taken only while ``dec_busy`` is low.
``leaf_done`` comes one or more cycles after ``leaf_valid``, and ``dec_bits``,
``fork_parent_flat`` and ``path_active`` are read in the ``leaf_done`` cycle
only. ``leaf_info``, ``leaf_info_idx`` and ``leaf_llr_flat`` hold from
``leaf_valid`` until the next leaf. Inactive paths show zero λ and zero rate-0
sums. ``r0_valid`` and ``leaf_valid`` never share a cycle. After ``dec_abort``
no further ``leaf_valid``, ``r0_valid`` or ``pass_end`` is raised, except that
a pass whose last ``leaf_done`` comes in the abort cycle ends normally. A leaf
already offered is still answered, and ``dec_busy`` falls within 4 cycles of
the abort, or of the answer to a leaf that was already open.

The datapath has three stages. The issue stage reads the operands through the
path's level pointer and the chunk multiplexer (or the channel buffer for the
root) into registers. The execute stage computes f or g with saturation and
writes the path's own LLR memory. The sum stage adds max(0, −α) over sixteen
lanes in a balanced tree into a saturating 12-bit accumulator for rate-0
nodes. An operation that reads the level its predecessor has just written
takes those lanes from the result register, so the walk never stalls on a
read-after-write hazard. A pass takes 288 operation cycles plus two cycles per
leaf and the list's answer time.

bpb_list
~~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
pass_begin, _half         in                        from bpb_scd
pd_half0, pd_half1        in                        list size and frozen known bits
leaf_*, r0_*, pass_end    in                        from bpb_scd
leaf_done, dec_bits,      out                       to bpb_scd
fork_parent_flat,
path_active
rank_valid                out  1                    ranked survivors ready, held until rank_ack
rank_half                 out  1
rank_count                out  LSIZE_W              number of survivors, 1 to 8
rank_bits_flat            out  8 × 56               information bits c′ of rank r, bit k = c′k
rank_metric_flat          out  8 × PM_W
rank_ack                  in   1                    pulse from bpb_post
========================  ===  ===================  ==========================================

bpb_list answers a frozen or known leaf in the cycle after ``leaf_valid`` and
a forking information leaf two cycles after it (one at L = 1). The fork ranks
the sixteen candidates with 120 comparators and bit counts, and an 8-to-1
selection per path moves metric, parent and decided bits into place. After a
fork, a path past the last survivor has its own index in ``fork_parent_flat``
and bit 0 in ``dec_bits``. After a forced leaf every path carries the forced
bit. Ranks from ``rank_count`` upward read as zero. ``rank_valid`` rises in the
cycle after ``pass_end``, and ``pass_end`` may come in the cycle of
``rank_ack`` but never earlier while ``rank_valid`` is high.

bpb_post
~~~~~~~~

========================  ===  ===================  ==========================================
Signal                    Dir  Width                Meaning
========================  ===  ===================  ==========================================
rank_*                    in                        from bpb_list
pd_half0, pd_half1        in                        scrambling words, known bits, hypothesis
res_valid                 out  1                    pulse, pass result
res_half                  out  1
res_accept                out  1
res_metric                out  PM_W
res_fields                out  RES_W                record bits 127:56 of the candidate
========================  ===  ===================  ==========================================

For a pass that is not accepted, ``res_metric`` and ``res_fields`` are zero.

bpb_seq
~~~~~~~

Beyond the signals named in the other tables, bpb_seq takes ``store_clear``
from bpb_regs and drives ``clear_req`` as the OR of it and its own clears. It
also reads ``dec_busy``, ``pass_end`` and ``replay_busy``. A ``dec_abort`` in the
cycle of the last leaf's decision does not stop ``pass_end``, and every
``pass_end`` is followed by ``res_valid`` for its half. ``dec_abort`` also stops
a speculative pass of a stop-at-first job once an earlier pass is accepted, so
bpb_list can see a new ``pass_begin`` without a ``pass_end``. bpb_seq registers
``abort_cmd`` and acts on it one cycle later. A job whose first beat came in the
write cycle is live by then, so the set of jobs it ends is unchanged.
``load_start`` comes exactly one cycle before ``replay_start``. bpb_seq
registers the job descriptor at the job's turn and drives it on ``job_desc``
until the next turn, so a slot can be freed while bpb_mask still plans a job
that has ended. An abort ends every job of the context whose record is not yet
in the record queue and that no earlier abort has ended.

bpb_seq drives the job and pass flow (``job_req``, ``pass_req``,
``load_start``, ``replay_start``, ``dec_start``, ``dec_abort``), consumes
``job_start``, ``job_end``, ``load_done`` and ``res_valid``, sends records on
``m_axis`` through a four-entry record queue, and reports ``rec_fire``,
``slot_release``, ``clear_req`` and ``inval_req``. A channel-buffer half goes
free, loading, full, decoding, checking and free again, and its descriptor is
never rewritten before bpb_post has reported the pass.

Pass descriptor
---------------

=================  ============================================================
Field              Meaning
=================  ============================================================
ctx, tag, gen      from the job descriptor
nu, hyp            pass nu and hypothesis index
span, hyp_x,       S, x and k of the timing hypothesis (0 when S = 0)
hyp_k
cell, lmax, lsize  from the job descriptor
frz_known,         per information bit k, frozen by a known value, and that code
frz_value          value
kmask, kval        the job's known payload bits after the SFN advance
scr                four 32-bit first-scrambling words, word v in bits 32v+31:32v
                   of the field and bit i of it s\ :sub:`i` for that v (0 at the
                   unscrambled positions)
=================  ============================================================

The fields lie in this order from bit 0 up. The bits of frz_known and
frz_value at the 24 CRC positions and the scr bits at positions that are
never scrambled are always zero. We keep them so that bpb_list can index the
known bits by k and bpb_post can take whole scrambling words.

Area by unit
------------

The decoder takes three quarters of the area. Its eight per-path LLR memories
(bpb_scd_llr_mem) are flip-flops, and by synthesis's own rough count they and
their read multiplexers give about half of the decoder's gates. The SRAM
macros sit in bpb_rrc (the period store) and bpb_ingest (the job buffer).

The figures come from one synthesis of bpb_top at the slow corner with the
eight units kept as modules (``make synth SYNTH_KEEP="bpb_regs bpb_ingest
bpb_rrc bpb_mask bpb_scd bpb_list bpb_post bpb_seq"``), which reports area by
module. Logic is not optimized across the kept borders, so the total is 0.6 %
above that of the flat netlist that layout uses (6.52 mm²).

==========  =========  ==========  =========  =================
Unit        Cells      Registers   Area mm²   of which macros
==========  =========  ==========  =========  =================
bpb_scd     311,070    49,265      4.829
bpb_rrc     7,324      929         0.706      0.600
bpb_ingest  3,202      447         0.357      0.308
bpb_list    16,961     1,247       0.210
bpb_regs    12,111     2,274       0.198
bpb_mask    9,938      1,920       0.169
bpb_seq     4,329      783         0.070
bpb_post    1,624      103         0.021
bpb_top     24         0           0.000
Total       366,583    56,968      6.560      0.908
==========  =========  ==========  =========  =================
