Design review
=============

The plan was reviewed before any RTL was written, by working concrete cases
through it. Each row below is a case that broke the plan, the fix that went
into the specification, and the test or run that covers it. A row whose test
is not yet written says so in the last column.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A context holds tags 40 to 42, firmware flushes, and the job that
       should clear the store is aborted or malformed before its first load.
       The next job of the same generation then combines the flushed
       periods. Sixteen commits with no job between them bring the generation
       back to its old value with the same result.
     - high
     - Emptying the store is an event. Every applied commit and every flush
       clears the store at once when the context is idle, or marks the next
       accepted job, which clears it at its turn in the load order, loaded or
       not. The generation check stays as a second guard.
     - top-level tests ``commit16`` and ``flush_marked``
   * - R2
     - Pass 3 decodes while pass 4, or another context's first pass, loads.
       If the decoder read the known bits and scrambling words from bpb_mask's
       live outputs, pass 3 would freeze wrong values.
     - high
     - One pass descriptor per channel-buffer half, written when its load
       starts. bpb_scd, bpb_list and bpb_post read only the descriptor of
       their own half.
     - top-level test ``known_b2b``
   * - R3
     - An abort at beat 2 of a streaming job would give its record only at
       ``tlast``, more than 105 cycles later or never if ``tvalid`` pauses.
     - high
     - The streaming job's ABORTED record is queued at once. bpb_ingest drains
       the rest of the job without checks and without a second ending.
     - top-level test ``abort_beat`` (worst deadline 4 cycles over 48 commands)
   * - R4
     - With an 8-bit tag, a context silent for 257 periods matches stored slots
       514 to 518 frames old and combines them with wrong masks.
     - high
     - The tag is the period count modulo 512, so equal tags are whole SFN
       cycles apart. tuser is 12 bits.
     - case file ``gap513.txt`` (top-level test ``cfg_gap513``)
   * - R5
     - Soft bits 0 and 512 of −32 with scrambling bits 1 become +32 each and
       their sum +64 wraps in a 7-bit store.
     - high
     - bpb_ingest clamps −32 to −31 first, so the store range is −62 to 62.
     - top-level test ``fullscale``
   * - R6
     - A commit deferred to the end of a streaming job copies whatever the
       shadow holds then, merging two commits or letting an invalid write
       escape the check.
     - medium
     - A commit is checked and applied at its write. The job keeps its
       first-beat snapshot.
     - top-level test ``commit_beat``
   * - R7
     - A size-2 rate-0 node with inputs −100 and −90 costs 127 leaf by leaf
       but 190 by the node rule, so a model and RTL written from different
       rules disagree.
     - medium
     - The specification defines the node rule with saturating accumulation,
       and the model follows it.
     - unit test of bpb_scd, model self test, top-level ``fullscale`` and
       ``allzero``
   * - R8
     - With one known MIB bit and unknown SFN, guessing SFN bits 2 and 1 made
       a one-pass job take four passes, and eight nu made 32.
     - medium
     - A known bit at a scrambled position is frozen only when v is fixed.
       Otherwise bpb_post checks it after descrambling, so known bits never
       add passes.
     - top-level test ``known_b2b`` (no extra passes) and the known-bit reject
       cases of the unit test of bpb_post. No top-level test makes a decoded
       payload contradict an unfrozen known bit yet.
   * - R9
     - The job-buffer banks were planned as 48-bit two-port macros, which the
       PDK does not have.
     - medium
     - Each bank is a 256 × 32 and a 256 × 16 two-port macro, and every macro
       read is registered.
     - RAM wrapper test, make synth
   * - R10
     - Numbering beats from 0 and calling a job short below 108 beats made
       every job malformed.
     - low
     - Beats are numbered 0 to 107 and ``tlast`` belongs on beat 107.
     - top-level test ``length``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Known SFN bits fixed at a commit go stale the next period. With D = 4
       and a known SFN of 100, the job one tag later has SFN 102, the true
       hypothesis is pruned and a clean block ends CRC_FAIL.
     - high
     - A known SFN describes the first job after the commit and is advanced
       by two per tag for later jobs, bits whose carry is unknown becoming
       unknown (interface specification, Known bits and the SFN).
     - top-level test ``combine`` and case file ``combine.txt`` (known SFN bits
       with depth 2 to 4)
   * - S2
     - A job for a context never committed has an empty nu set, so no pass,
       no ending, and a slot that never frees, until all slots are held.
     - high
     - Every context resets to a valid configuration (cell 0, Lmax 8, nu 0,
       L = 8, D = 1), so such a job decodes and ends in a record.
     - top-level test ``unconfigured``
   * - S3
     - After a flush, the marked job is malformed and ends only after a later
       good job of the context has combined the flushed periods.
     - high
     - The marked job clears the store when it reaches its turn in the load
       order, before any later job of the context loads, whether it loads or
       not. An abort that ends a marked job clears at once.
     - top-level test ``flush_marked``
   * - S4
     - An abort after 30 of 64 words of a store write leaves a slot that mixes
       two periods, and whether a later job uses it depends on cycles a model
       cannot see.
     - medium
     - The slot's valid bit falls before the first word and rises after the
       last. An abort invalidates slot (tag mod 4) of every job it ends.
     - top-level test ``abort_beat``

PDCCH decoder plan review
-------------------------

The plan of the PDCCH decoder was reviewed in the same way before its RTL was
written. The rows below are the cases that broke it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Latency was stated for back-to-back occasions. The second CCE buffer
       lets occasion k + 1 in while about 30,000 cycles of occasion k remain,
       so its record leaves some 60,000 cycles after its last beat. At 1,706
       cycles per decode even an occasion that meets an idle block misses,
       and sending job 2 to core 0's spare half while core 1 stood idle made
       it worse.
     - high
     - Latency is stated for one occasion of 36 decodes every 30,720 cycles,
       which bounds a core to 1,600 cycles per N = 512, K = 164, L = 8
       decode. The front end serves an idle core before a busy core's spare
       half.
     - top-level test ``latency``, unit test ``bpd_core`` (fails above 1,600
       cycles), core choice in unit test ``bpd_seq``
   * - P2
     - The core estimate of about 1,300 cycles at K = 164 was said to leave
       out read-after-write and sort cycles, for 1,964 or more.
     - high, partly rejected
     - The PBCH core has no read-after-write stall and answers a fork in two
       cycles, and the same count on the TS 38.212 frozen sets gives about
       1,300 cycles. The core must be made faster if it misses 1,600, never
       the target lower.
     - unit test ``bpd_core`` (cycles at A = 140 for AL 4, 8 and 16) and
       top-level test ``throughput``
   * - P3
     - An occasion with no job, a malformed occasion or an aborted one never
       has a last job read, so it holds its CCE buffer, and two of them stop
       the input for every context. An occasion aborted while streaming got
       ABORTED at once and MALFORMED at its early tlast.
     - high
     - A buffer is released when no read of it can remain. A jobless
       occasion gets its COMPLETE record in retire order. The remaining beats
       of an aborted streaming occasion are consumed unchecked, and its slot
       is freed after both its tlast and its record.
     - top-level tests ``jobless``, ``malformed`` and ``abort_stream``,
       unit test ``bpd_seq``
   * - P4
     - Two sets over the same CCEs with the same scrambling and size ran 21
       jobs where TS 38.213 counts 14 candidates, and N_CCE = 1 with M_1 = 8
       decoded CCE 0 eight times.
     - medium
     - bpd_search merges a pair equal in first CCE, AL, c_init and size to an
       earlier job, ORs its RNTI mask into that job, and counts the merge.
     - top-level test ``sets``, unit test ``bpd_search``
   * - P5
     - Jobs ran set by set, so an AL 16 DCI of set 1 was found first by set
       0's AL 8 candidate. After 16 reported detections, a 17th and its AL 8
       copy were overflow by one reading and a duplicate by another.
     - medium
     - Jobs run AL 16 first across both sets, then set, m and size. A
       duplicate matches a reported detection only, and an overflow
       detection is not remembered, so its copy is overflow too.
     - top-level test ``dup``, unit test ``bpd_post``

SSB synchronizer plan review
----------------------------

The plan of the SSB synchronizer was reviewed in the same way before its RTL
was written, and some figures were checked with a small floating-point model
of the TS 38.211 sequences.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With the FFT window advanced a samples into the cyclic prefix, bin k
       turns by 2π(k − 120)a/256, 0.1a rad between neighbouring DMRS REs.
       Groups of four lose 4.8 dB of coherent power at a = 9 and 23.6 dB at
       a = 17, and the wrong-i_bar rate at −4 dB rises from 0.1 % to 76 % at
       a = 9. The PSS estimate cannot remove the ramp, because 80 of the 144
       DMRS REs lie outside the PSS subcarriers.
     - high
     - Each window is fed to the FFT rotated, so that the estimated symbol
       start is FFT input 0 and the advanced samples go last.
     - unit test ``bss_fft`` (every advance 0 to 17), top-level tests
       ``cases_advance0``, ``cases_advance17`` and ``directed`` (advances 0, 9
       and 17), ``make bss-sens`` at the reset advance of 9
   * - S2
     - Eight co-timed cells of equal power leave each other at −8.5 dB SINR
       on every SSS and PBCH RE, so "every candidate DETECTED" at eight cells
       per case B position could not pass.
     - high
     - The load target is a scheduling target: every candidate gets its
       record, none is dropped, overrun or truncated, and every record equals
       the bit-exact model. Detection against the truth is judged by the
       sensitivity target only.
     - top-level tests ``load_b`` and ``load_d`` with 10 % record
       backpressure
   * - S3
     - All-zero input passed M ≥ T · E as 0 ≥ 0 at every lag and flooded the
       candidate queue, and an all-zero grid could tie at N_ID1 = 0 and
       i_bar = 0 and end DETECTED.
     - high
     - The PSS test is strict and needs the window energy at or above a
       floor, and the SSS and DMRS tests are strict with normalizers that are
       never zero.
     - top-level tests ``cases_zero``, ``cases_lsb``, ``extreme_zero`` and
       ``extreme_lsb``, ``make bss-fd``, unit tests ``bss_peak`` (energy
       floor), ``bss_sss`` and ``bss_dmrs`` (all-zero grids)
   * - S4
     - A commit during an open peak search produced a candidate with the new
       generation from a peak found under the old configuration, and a
       change of W moved the report.
     - medium
     - A change of configuration between two lags discards every open
       search uncounted, as a segment change does, so each search runs under
       one configuration from its first lag to its candidate.
     - unit test ``bss_peak`` (generation change in an open search),
       top-level tests ``cfg_search`` (each PSS field), ``cfg_enqueue`` (a
       commit swept over the candidate's entry cycle) and ``recommit``
   * - S5
     - A correlator on the 128-point grid sees a PSS that starts on an odd
       sample half a lag off its taps, and loses 3.4 dB.
     - medium
     - The correlator forms a lag at every sample of the 256-point grid.
     - unit test ``bss_pss`` (odd and even starts), top-level test
       ``cases_ids`` (odd and even timing), ``make bss-sens`` (timing over odd
       and even samples)
   * - S6
     - A one-port 1024 × 32 macro was said not to exist in the PDK.
     - low, rejected
     - RM_IHPSG13_1P_1024x32_c2_bm_bist is in the PDK, so each grid half
       keeps one.
     - ``make elab-bss`` and ``make synth-bss`` with the macro
   * - S7
     - If the FFT's tail drains only when the next job's input arrives, a
       single cell or the last job of a burst has no record until another
       candidate comes.
     - low
     - The FFT pipeline drains on its own.
     - unit test ``bss_fft`` (last job with no later job), top-level tests
       ``latency``, ``tail`` and ``cases_single``
