PDCCH decoder verification
==========================

The PDCCH decoder is checked against one transaction-level model written from
the interface specification alone, without reading the RTL.
Where the model and the RTL disagreed, the specification decided which was
fixed. Expected values come from the model, the Python transmit chain or the
testbench's own reading of the specification, never from the design. Every
unit and top-level test runs in Verilator from a random initial state
(``+verilator+rand+reset+2``) with the concurrent assertions of the bound
checkers on.

Transmit chain and decode model
-------------------------------

``dv/scripts/pdcch_tx.py`` builds DCI candidates the way a gNB does: the
CRC-24C over 24 ones and the payload with the RNTI on its last 16 bits, the
input interleaver, N selection, the frozen set with pre-freezing, polar
encoding, sub-block interleaving, bit selection with repetition, puncturing
or shortening, and the scrambling of TS 38.211 section 7.3.2.3. It uses
py3gpp's reliability sequence, input interleaver, CRC and Gold sequence.
py3gpp's polar encoder and rate matcher cover only N = 512 and repetition, so
the encoder for any N, the N selection, the pre-frozen sets and the puncturing
and shortening are written from the TS 38.212 text. ``test_pdcch_tx.py``
checks the chain (``make test-bpd-py``), and ``gen_bpd_cases.py`` writes the
frozen sets of every (A, AL) pair and a set of encoded candidates to
``dv/tests/cases/``.

``dv/model/bpd_model_dec_pkg.sv`` is the bit-exact model of one job: code
parameters, frozen set, descrambling and rate recovery, the SCL decoder with
every saturation and tie-break of the specification, the CRC syndrome and the
RNTI test. It computes its own CRC remainders and Gold sequence, and it also
holds an encoder in SystemVerilog. Its self test (``bpd_model``) decodes the
Python candidates, compares the encoder with the Python chain, checks the
constant tables of the RTL against its own computation, and runs 40 round
trips.

Unit tests
----------

================  ==============================================================
Test              Checks
================  ==============================================================
bpd_model         the decode model against the transmit chain
bpd_frozen        the frozen descriptor of every A from 12 to 140 at every AL
                  (589 pairs with K ≤ E) against the transmit chain's frozen
                  sets, in order and shuffled with resets in mid-job
bpd_core          the decoder core against the model: random N, K, E, L, RNTI
                  masks and noise, all-zero and full-scale LLRs, an RNTI not in
                  the mask, a wrong path that passes only under another RNTI,
                  saturated metrics, both halves back to back, cancels in
                  mid-decode and of a loaded half, a loaded half cancelled
                  behind a decode that goes on (either half), cancels while a
                  result is held, random result backpressure. It fails above
                  1,600 cycles per decode at A = 140 and L = 8
bpd_ingest        framing, every malformed reason alone and combined, N_CCE 1,
                  16 and 135, aborts, withheld slots, reset, buffer read-back
bpd_rrc           the channel words of every mode and AL against a reference of
                  the receive chain, with the Gold sequence from its definition
bpd_search        random configurations against a reference of the hashing, job
                  order, skip and merge, with cancels and queued starts
bpd_regs          every register, pstrb, pslverr, each commit refusal and their
                  priority, generation wrap, slots, counters, interrupt races,
                  reset, against a cycle model of the registers
bpd_seq           ordering, core choice, buffer and slot release in every case,
                  aborts at every stage, cancelled jobs dropped by a core, a
                  slot released within six cycles of its last event, with
                  behavioural neighbours
bpd_post          records bit for bit, duplicates, more than 16 detections,
                  jobless and malformed occasions, aborts, an aborted result
                  waiting behind another occasion's head (in the buffer and
                  at a full buffer), long backpressure
================  ==============================================================

The unit testbenches compute their expected values from the soft-bit input
rules and the receive chain, with the Gold sequence generated from its
definition in TS 38.211 section 5.2.1. tb_bpd_ingest runs every reason alone
and combined at N\ :sub:`CCE` 1, 16 and 135, aborts at the first, a middle
and the last beat, between beats and of another context, withheld slots,
both buffers owned, reset in mid-occasion with a beat in the first cycle
after it, and random occasions with ``tvalid`` gaps. It reads every
well-formed occasion back in random beat order. tb_bpd_rrc runs every mode
and AL, the mode boundaries A = 23/24 at AL 1 and 70/71 at AL 2, random
c\ :sub:`init`, full-scale and zero LLRs, and a reset in mid-job. Its buffer
model returns random data in every cycle but the one two cycles after a read.

The team simulator runs every unit test and the top-level test ``smoke``
again (``make test-bpd-sim``).

Top-level testbench
-------------------

We verify ``bpd_top`` at its ports against a transaction-level model written
from the interface specification alone. The testbench (``dv/bpd_tb``) drives
the soft-bit stream and APB4, takes the records with random backpressure, and
feeds every port sample of every clock edge to a ledger scoreboard. The
expected values come from the model, never from the design.

Occasion model
~~~~~~~~~~~~~~

The model (``dv/model/bpd_model_pkg.sv``) holds the eight contexts with their
shadow and active copies, the commit check with its six reasons, the 4-bit
generations, STATUS, COMMIT_ERR and the register map with its error rules. It
is driven by what the ports show, so a commit, shadow write or abort in the
cycle of a beat takes effect in the order the specification gives (the beat
first, then the register write). Each accepted occasion gets a snapshot of the
active copy and generation at its first beat.

At ``tlast`` the model applies the malformed rules (lowest reason first), then
expands the occasion: Y by the hashing of TS 38.213 section 10.1, the first
CCEs, the pair order (AL 16 down to 1, set, m, size), skip for K > E and merge
on equal first CCE, AL, c\ :sub:`init` and A with the RNTI masks ORed. Every
job is decoded by the one-job model (``bpd_decode_job``) on the occasion's
clamped soft bits, and the results retire in job order through the duplicate
and overflow rules. The model packs the detection and occasion records bit for
bit with the ``BPD_*`` field positions. It also keeps, for every prefix of the
pair order and of the job order, the counts that an ABORTED record may carry.

Ledger
~~~~~~

Every accepted occasion is registered at its first beat. A record is matched
to the oldest open occasion of its context, so a record out of occasion order
or of another generation shows up as a header mismatch. Detection records must
equal the expected ones in job order and arrive ahead of the occasion record,
and every reported RNTI must be in its job's mask.

An occasion that is not aborted must end in exactly its expected record. An
aborted occasion may end in its full expected record (it was already in the
record queue) or in an ABORTED record whose counts match one point of the
search and one prefix of the retired jobs, with exactly the detection records
already received. No non-ABORTED record may pass an earlier occasion that is
still open and not aborted.

Whenever the traffic has drained, and at the end, we read every counter over
APB and compare it with the sums of the fields of the records actually
received, so every skipped, merged, duplicate, overflow, malformed and aborted
outcome is matched to exactly one increment. IRQ_STATUS, COMMIT_ERR, BUSY and
the eight STATUS registers are read at the same points. A register read while
traffic runs is checked too: a counter exactly, up to a read in the cycle of
its increment, the interrupt bits within two cycles of a change, and BUSY and
the owned bit of STATUS within three. The ``irq`` line is checked in every
cycle once IRQ_STATUS and IRQ_ENABLE have been still for three cycles. A record
counts, and sets its interrupt bits, in the cycle after its last beat, as the
specification says.

Port checks run in the interfaces as concurrent assertions: ``s_axis_tready``
high inside an occasion, ``m_axis`` beats held under backpressure,
``m_axis_tdata`` zero while ``m_axis_tvalid`` is low, ``pready`` high in every
access phase, and every output low in reset. A cycle budget and a stall
watchdog end a test that hangs.

Occasions are built in the testbench. A DCI is encoded with ``bpd_encode_dci``
under a chosen RNTI and placed at the CCEs of a chosen job, the other CCEs are
zero or Gaussian noise, and soft bits are clamped to 6 bits. Seeds are fixed
by ``+seed``.

Tests
~~~~~

Every test is selected with ``+test=<name>``. ``+bp=<percent>`` sets the
share of cycles with ``m_axis_tready`` low and ``+gap=<percent>`` the share
of stream cycles with ``s_axis_tvalid`` low.

============  ==================================================================
Test          Covers
============  ==================================================================
smoke         one context, one DCI at AL 4
random        four random configurations, 48 occasions over them, recommits
              in flight, 10 % record backpressure and 10 % stream gaps
modes         repetition, puncturing and shortening, each with a DCI, with and
              without noise
boundary      A = 23 and 24 at AL 1, K = 94 and 95 at AL 2
sizes         A = 12 and 140, pairs with K > E skipped
ncce          N\ :sub:`CCE` of 1, 16 and 135, slot 159
coreset       each CORESET index mod 3 with a UE-specific set at slots 0, 77
              and 159
sets          both set types, overlapping common sets (merges), N\ :sub:`CCE`
              = 1 with M\ :sub:`1` = 8 in both sets (23 merges)
jobless       occasions with no job, and with only skipped pairs, back to back
              with decoding ones and no stream gaps
rnti          DCIs under an RNTI not listed, listed but not enabled, enabled
              but outside the set's mask, and a good one
dup           the AL 16 DCI with its AL 8 copy in the other set, and 18
              distinct DCIs with copies (16 reported, overflow and duplicates)
extremes      all-zero, all +31, all −32 and alternating full-scale soft bits,
              and DCIs at full scale
malformed     every reason against lengths of 1, 10, 18 and 25 beats, back to
              back, as a reason-by-length cross, then a good occasion
commit        a commit on the first, a middle and the last beat, a shadow write
              before ``tlast``, sixteen commits in a row, every refusal reason,
              and a sweep of the register map
abort         aborts on the first, a middle and the last beat with stream gaps,
              an abort before an early ``tlast``, aborts of a context whose jobs
              decode on one core while another context decodes on the other,
              an abort that finds nothing, and abort
              with commit in one write; each followed by an occasion that
              decodes, with the 96-cycle deadline checked at the ports
reset         reset alone with a register sweep, reset in mid-traffic, and a
              beat, an APB access and ``m_axis_tready`` in the first cycle
              after reset
backpressure  ``m_axis_tready`` held low for 30,000 and 8,000 cycles at a time
              while occasions queue up
throughput    back-to-back occasions of 36 decodes (A = 140, N = 512, L = 8),
              10 % backpressure, fails above 853 cycles per decode
latency       one such occasion every 30,720 cycles, each record within
              30,720 cycles of the last beat
retarget      the same traffic over four contexts without and with a commit of
              context 0 every 50 occasions, at most 2 % longer for the others
              (``+long`` runs 1,000 occasions instead of 150)
============  ==================================================================

The second set of tests closes what the first left to the end of a test:

==============  ================================================================
Test            Covers
==============  ================================================================
live            a poller reading counters, IRQ_STATUS, BUSY and STATUS while
                random traffic runs, with random W1C, enable and clear writes
races           a W1C of RECORD and MALFORMED and a CNT_CTRL clear in the cycle
                a record counts, and a clear on a first beat
abort_stream    aborts of streaming occasions with stream gaps, an early or a
                late ``tlast`` and a changed tuser, each followed by an occasion
                that decodes, abort with commit in one write (passing and
                refused), and aborts that find nothing (ABORT_DONE within 8
                cycles)
abort_queue     aborts with a full record queue in front while the other core
                decodes another context's N = 512 job, deadline at the ports
abort_stall     records of the other contexts with aborts of one context,
                against the same traffic without them, at most one blind decode
                later
retarget_stall  the same with retargets of one context
abort_loss      throughput of the other contexts with an abort every 50
                occasions, at most 2 % loss
commit_refuse   every refusal reason at its boundaries and their priority,
                COMMIT_ERR, STATUS, the interrupt and the unchanged active copy
generation      twenty commits with the wrap from 15 to 0 carried in records
bp_patterns     six record backpressure patterns, records never interleaved and
                ``m_axis_tdata`` zero while ``m_axis_tvalid`` is low
slots           four slots owned under long backpressure, ``s_axis_tready`` low
                before a first beat and never inside an occasion
reset_mid       reset in the middle of a record, a streaming occasion and
                decodes, then a beat, an APB access and ``m_axis_tready`` in the
                first cycle after reset, from random initial state
==============  ================================================================

The 96-cycle abort deadline is checked in every test wherever
``m_axis_tready`` stays high from the CMD write to the last ABORTED record.

A third set aims at the cover points below:

==============  ================================================================
Test            Covers
==============  ================================================================
malformed_ncce  every reason against one beat, 9·N\ :sub:`CCE` − 1, 9·N\
                :sub:`CCE` and 9·N\ :sub:`CCE` + 1 beats at N\ :sub:`CCE` 1, 7,
                16, 60 and 135, each N\ :sub:`CCE` closed by an occasion that
                decodes
phases          an abort in every phase: streaming, expanding (slot 159),
                waiting behind another context's decodes, decoding on both
                cores and on one, and retiring and queue full, both before the
                occasion's record is queued (it ends ABORTED) and after (its
                COMPLETE or MALFORMED record is sent unchanged), with
                ``m_axis_tready`` held low; then every context decodes
reset_phase     a reset with no occasion and one in each phase, with the
                contexts configured again after each
list_rnti       list sizes 1 to 8, a DCI under each RNTI index, both set types
                with and without the UE RNTI in the scrambling, every CORESET
                index mod 3, slots 0 and 159
abort_slot      aborts while a job of the occasion is in the front end (AL 8,
                AL 4 and AL 16), with BUSY read until the slot is free, which
                must be within 320 cycles of the CMD write (289 at worst). The slot stays owned while the front
                end finishes its buffer read, so a first version of this test,
                which expected the slot free as soon as the ABORTED record had
                left, failed. The specification now states that bound
abort_release   aborts while jobs of the context wait in a core's spare half
                behind a decode of another context. Two occasions of 64 CCEs
                stream back to back from a reset, with 8 to 11 jobs ahead and
                4 behind, or 4 ahead and 8 behind, and the ABORT write is swept
                over the decodes ahead (every 25 cycles from 3,400 to 5,200
                after the last beat for the 8-job case). STATUS bit 12 and the
                BUSY slot bit are read on every other cycle and must clear
                within the specification's 320 cycles. The sweeps must meet a
                waiting job in both halves of both cores, and on both cores at
                once
==============  ================================================================

``phases`` and ``reset_phase`` check that each abort or reset met the phase
it aims at, and ``malformed_ncce`` that each occasion ended with the reason it
aims at, so a change of timing in the design shows up as a failure rather than
as a missed bin.

Cover points
~~~~~~~~~~~~

The covergroups sit in the scoreboard and are sampled from what the ledger
has checked. ``dv/bpd_tb/cover_points.txt`` lists every cover point, and
``dv/bpd_tb/cover_waivers.txt`` gives the reason for each bin that cannot be
hit. Verilator collects them with ``--coverage-user``. It ignores ``binsof``
and ``ignore_bins``, so the crosses are plain and every impossible cell stays
a bin with a waiver.

============  =========================================  =========================================
Covergroup    Sampled on                                 Points
============  =========================================  =========================================
cg_malformed  every malformed occasion at its ``tlast``  reason, N\ :sub:`CCE` (1, 2 to 15, 16,
                                                         17 to 134, 135), length against 9·N\
                                                         :sub:`CCE` beats (one beat, short,
                                                         exact, long), reason × N\ :sub:`CCE`,
                                                         reason × length
cg_outcome    every occasion record of an occasion that  status, phase, status × phase
              an abort or a framing error met
cg_ratematch  every job of a COMPLETE occasion           mode, AL, N, mode × AL, mode × N
cg_set        every job of a COMPLETE occasion           set type, UE RNTI in the scrambling,
                                                         type × scrambling
cg_decode     every COMPLETE occasion with a job         list size 1 to 8
cg_hash       every COMPLETE occasion with a job of a    CORESET index mod 3, slot (0, 1 to 158,
              UE-specific set                            159)
cg_detection  every detection record                     RNTI index 0 to 3
cg_search     every occasion record with a non-zero      skip, merge, duplicate, overflow
              count
cg_commit     every COMMIT write                         accepted and each refusal reason
cg_abort      every abort that finds an occasion         cores with a job of the context loaded
                                                         or running (0, 1, 2)
cg_reset      every reset, once per open occasion        phase, or idle when no occasion is open
============  =========================================  =========================================

The ports show only whether an occasion streams. For the other phases the
testbench connects ``bpd_probe_if`` to unit ports of the design description:
``occ_start`` with its slot and buffer at bpd_ingest, ``exp_done`` with its
buffer at bpd_search, ``fe_start``, ``fe_jd`` and ``ld_done`` at bpd_seq, the
cores' ``res_valid``, ``res_ready`` and ``res_jd_flat`` at bpd_post, and
``full`` of the record queue in bpd_post. The scoreboard ties an occasion to
its slot and buffer at its first beat and classifies it in the cycle of an
abort write or a reset:

==========  ===================================================================
Phase       Condition
==========  ===================================================================
streaming   from the first beat to the ``tlast`` beat, both included
expanding   past ``tlast`` and well formed, with no ``exp_done`` for its buffer
waiting     expanded, jobs left, and none of them in the front end or a core
decoding    a job of it between ``fe_start`` and its result handshake at
            bpd_post
retiring    every job handed to bpd_post (or malformed, or aborted while
            streaming), and the occasion record not yet sent
queue full  as retiring, while the record queue is full
==========  ===================================================================

A malformed occasion that no abort meets counts in the streaming phase, where
its framing error is found. The probe only classifies. Its one check is that
``occ_start`` comes with every first beat, because the slot and buffer of an
occasion are taken from it.

Of the 168 bins, 24 are waived. Six are cells of reason × length (a tuser
change needs a second beat, an early occasion is always short and a late one
always long), seven are cells of status × phase (an abort before the record is
queued always ends the occasion ABORTED, and a malformed occasion is never
expanded or decoded), and eleven are cells of mode × AL and mode × N that the
code length and mode rules exclude.

Error rates
-----------

``make bpd-md`` measures missed detection on the RTL. The blocks come from the
transmit chain with QPSK over AWGN on fixed seeds, and their soft bits are
scaled to an rms of 6 steps and quantized to 6 bits. ``tb_bpd_rate`` runs each
block through ``bpd_top`` as one job and checks every result against the
bit-exact model, and ``bpd_scl_float.py`` decodes the unquantized LLRs with a
floating-point min-sum CA-SCL decoder of the same list size and RNTI test. The
10 % crossings are interpolated between the grid points that bracket them.
``make bpd-fd`` runs noise-only occasions of 16 CCEs with 23 jobs each and four
RNTIs on the RTL. The figures are in the README.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of both blocks, each task on one
core, and fails on any task that does not end in PASS. The decoder has eight
tasks in three files. Each property is also a concurrent assertion in a bound
checker (``dv/checkers/bpd_*_formal_chk.sv``), bound in the unit tests and in
the top-level testbench, so the same rules run in Verilator and in the
simulator on every test.

======================  =====================  ==========  =====================================
Task                    Units                  Mode        Properties
======================  =====================  ==========  =====================================
bpd_post_recq           bpd_post_recq          prove, 2    beats leave in push order, none lost
                                                           or repeated; full exactly at its
                                                           size; m_axis held under
                                                           backpressure; tdata zero when idle
bpd_post_records        bpd_post with its      bounded,    results of both cores retire in job
                        queue                  depth 14    order, each once and never after an
                                                           abort reached them; records never
                                                           interleaved; detection records
                                                           before their occasion record;
                                                           exactly one occasion record per
                                                           occasion, with status and counts of
                                                           its outcome
bpd_post_abort          bpd_post with its      prove, 3    with m_axis_tready high, the records
                        queue                              of an abort leave within Q + 23
                                                           cycles of the write (Q the queue
                                                           size in beats)
bpd_post_occasion       bpd_post with its      prove, 2    with m_axis_tready high and no
                        queue                              abort, a well-formed occasion's
                                                           record leaves within Q + 46 cycles
                                                           of its last result
bpd_buffers_prove       bpd_ingest, bpd_seq    prove, 8    a CCE buffer is owned by one
                                                           occasion at a time, written only by
                                                           the occasion streaming into it, read
                                                           only after its tlast by a job of
                                                           its owner, and released exactly
                                                           once, in the cycle after no read can
                                                           remain; a slot is freed only after
                                                           its tlast, its record, its buffer
                                                           and its last job
bpd_buffers_cover       bpd_ingest, bpd_seq    cover, 20   release after jobs, with no job,
                                                           malformed, aborted streaming and
                                                           aborted with a job out
bpd_core_prove          bpd_core control       prove, 8    results leave in load order, each
                                                           job answered or dropped once, a
                                                           drop only of a cancelled job of its
                                                           slot; a cancelled job answered or
                                                           dropped within 33 cycles of its
                                                           cancel; a cancelled decode idle
                                                           within 32 cycles of the CMD write
bpd_core_cover          bpd_core control       cover, 20   a decoded result, a cancelled
                                                           result, a stopped decode, a drop
                                                           ahead of a running decode, a run
                                                           dropped while the result is held
======================  =====================  ==========  =====================================

The proofs run at small sizes, set by overrides of the include file's widths
in the formal wrappers only. bpd_post runs with an 8-bit payload, four
remembered detections, two jobs per occasion and a record queue of four
beats. At the real queue of 16 beats the abort bound (39 cycles) was proved
once outside CI in 446 s. bpd_buffers runs two contexts with N\ :sub:`CCE` 1
or 2 and three jobs per occasion, with the macros cut out. bpd_core keeps the
halves, the cancel logic, the result register, the tree-walk control and the
list's path count, fork and selection stages, and cuts the channel buffer,
the LLR memories, the processing elements, the partial sums and the sorter
to free outputs. No control decision reads a cut signal, so the proof covers
ordering and cancelling for any datapath values, but it says nothing about a
decode that finishes normally, which the unit and top-level tests check
against the model.

The neighbours of each unit are free within the rules of the design
description: one ``exp_done`` per expansion, one ``fz_done`` and
``rr_done`` per ``fe_start``, cores that answer in issue order and hold a
result until it is taken, a slot pushed again only after its ``rec_sent``.
The bpd_post proof takes every issued job as answered by a result, so it does
not cover a core that drops a cancelled job instead, which the unit test of
bpd_post and the top-level abort tests do.
The simulation copies check these as assumptions at the unit ports in every
test.

``bpd_post_records`` is bounded, not proved. Its cover run
(``formal/cover/bpd_post.sby``, in ``make formal-cover`` outside CI) reaches a
MALFORMED record at step 6, a second job taken at 7 and an ABORTED record
with a retired job at 10, but an occasion record behind a detection of its
own occasion first appears at step 14 and a duplicate at 15, so those two
orders are checked only in simulation. Depth 15 took over five minutes a
task. The two cover tasks of bpd_buffers and bpd_core show that the events of
their proofs are reached, so those proofs are not vacuous.

Mutants
-------

Thirty one-line mutants of the PDCCH units, drawn with the PBCH block's draw
script (half in control logic), are deliberate test bugs in
``dv/mutants/table.tsv``. ``make mutants`` applies each to a copy of the RTL
and runs the unit test of its unit. A survivor that is equivalent to the
original is proved so again by eqy on every run, and a waived row carries its
reason in the table.

Coverage
--------

We measure line and branch coverage of the decoder with Verilator, with the
same rules and report script as for the PBCH block. ``make coverage`` builds
every unit testbench of the decoder and the top-level testbench with line and
user coverage, runs the unit tests and the top-level tests of the Makefile's
lists on seed 1, and merges the passing runs of each block on their own.
``make coverage-bpd`` measures the decoder alone. Only points in the
``bpd_`` files of ``rtl/`` count toward the decoder's figures. The two PBCH
units that the decoder reuses unchanged (``bpb_gold`` and ``bpb_list_sort``)
are counted with the PBCH block, from the PBCH tests alone, so the PBCH
figures are the same as before.

The target fails when lines or branches of the decoder fall under 90 %, when
a build or a run fails, when a cover point of ``dv/bpd_tb/cover_points.txt``
is missing from the data, or when a bin of any covergroup or cover property is
neither hit nor waived. Bin waivers are kept in ``dv/bpd_tb/cover_waivers.txt``
and RTL exclusions in ``dv/bpd_coverage_waivers.txt``. A missing file, a
waiver that matches no point and a waived point that is hit fail the target
too. The report is written to ``build/coverage/bpd``, with the annotated
sources, the missed points and every bin with the runs that hit it.

The figures below come from the coverage check of a full CI run on seed 1,
which merged the 46 passing runs of the decoder, with the exclusions of the
table after it:

==========  ========  ======  ========  =======
Points      Counted   Hit     Coverage  Waived
==========  ========  ======  ========  =======
Lines       454       454     100.0 %   6
Branches    582       582     100.0 %   1
Cover bins  150       150     100.0 %   24
==========  ========  ======  ========  =======

Without the exclusions, 454 of 460 line points were hit (98.7 %). One
branch was missed before this work, the stop of the beat count of
``bpd_ingest`` at its top. The ingest unit test now sends a late occasion of
2,700 beats, longer than twice the longest occasion, and checks that it ends
LATE and that the next occasion is framed as usual. A count that wrapped
would end it EARLY.

================  =====================================  ==========================
File              Point                                  Reason
================  =====================================  ==========================
``bpd_search``    default arm of the engine state case   ``state_reg`` is only ever
                                                         written with the six
                                                         ``ST_`` codes, so codes 6
                                                         and 7 never occur
``bpd_regs_ctx``  the six lines of ``fields_width``      a constant function that
                                                         sizes the field registers
                                                         at elaboration, so no run
                                                         executes it
================  =====================================  ==========================

The 24 waived bins are cells of three crosses that cannot occur, each with its
reason in ``dv/bpd_tb/cover_waivers.txt``: six cells of the malformed reason
crossed with the occasion length (a tuser change needs a second beat, an
early ``tlast`` never gives an exact or long occasion, a late one is always
long), seven cells of the outcome crossed with the phase (no COMPLETE record
before the record is queued, no MALFORMED occasion expands or decodes), and
eleven cells of the rate-matching mode crossed with AL and N (for E = 108 ·
AL, AL 8 and 16 always repeat at N = 512, AL 4 always punctures, and AL 1 and
2 never repeat, by the rules of TS 38.212 section 5.4.1).

CI
--

CI runs the PDCCH decoder's lint, elaboration, Python self test, formal
proofs, simulator runs and mutants beside the PBCH block's checks. Its unit
and top-level tests run once, inside the coverage check, from the coverage
build with assertions on, so every run counts both as a test and toward
coverage. Each run leaves its own PASS or FAIL line, and each block's report
one more (``coverage_bpd``). The tests of both blocks share one pool of make
jobs, with the longest runs listed first. ``make test-bpd`` still builds and
runs the tests without coverage. Layout, equivalence and the gate-level runs
stay outside CI (``make pnr-bpd``, ``make gate-bpd``). The run times of the
whole CI are in the README.
