Verification
============

The block is checked against one transaction-level model,
``dv/model/bpb_model_pkg.sv``, written from the interface specification
without reading the RTL. It keeps the contexts' configuration and generation,
the period store and its clear events, and decodes every job bit for bit as
the specification says, so it predicts every record. Where model and RTL
disagreed during development, the specification decided which was fixed.

Stimulus comes from the transmit chain of py3gpp (``dv/scripts/pbch_tx.py``
sets the SSB index MSBs and the k_SSB MSB itself, because py3gpp's BCH encoder
leaves them at zero). NumPy adds AWGN on fixed seeds. The generated case files
are committed in ``dv/tests/cases/`` with their generators,
``dv/scripts/gen_cases.py`` and ``dv/scripts/gen_combine.py``. The random
top-level tests also draw payloads through the model's own encoder, whose
output the model self test compares with the py3gpp case files.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` runs one test named by ``+test=`` on a seed given by
``+seed=``. The LLR driver inserts random ``tvalid`` gaps and the record sink
random ``m_axis_tready`` backpressure (10 % by default). The scoreboard is a
ledger: every accepted job is registered with its expected ending and record,
every record is matched to exactly one registered job in its context's order,
and at the end every ending is matched to its counter over APB and nothing is
outstanding. A covergroup crosses the injected error (none, short, long,
tuser change, abort) with the job length, and each test prints the cross.
A cycle watchdog ends a test that hangs.

Four top-level tests in ``dv/tb/bpb_gap_pkg.sv`` check what the control-path
tests left out. ``known_unfrozen`` makes a known payload bit at a scrambled
position disagree with the payload sent, while SFN bit 1 (and on most rounds
bit 2) stays unknown, so the bit is checked on the decoded payload and not
frozen. The job must end CRC_FAIL after one pass, or EXHAUSTED after a nu
search, and the same beats sent again under a commit where the bit agrees must
decode to the payload sent. The test also compares CNT_CRC_FAIL, CNT_EXHAUST
and CNT_DECODED with the number of jobs of each kind.

``abort_ports`` measures the abort deadline at the ports, from the access cycle
of the CMD write to the last ABORTED record, with ``m_axis_tready`` high, and
fails above the specification's 76 cycles. The probe signals ``load_start``
and ``dec_busy`` only place the write. Where a pass of the aborted context is
decoding, ``dec_busy`` must also be low within 12 cycles of the write. The
specification does not say when a finished job's record enters the record
queue, so for aborts swept over the cycles after a pass ends the test only
checks that the outcome changes once, from ABORTED to the normal record, and
that a normal record leaves at most one cycle after the write (it may have
entered the queue in the access cycle). The earliest write it can place is 3
cycles after ``dec_busy`` is seen low.

``abort_load`` aims ABORT writes at pass loads, because a dropped load keeps
the aborted job's slot after its record has left. Every write is made in a run
of its own from reset, at a fixed offset from the aborted job's first beat, and
the offsets are swept one cycle at a time over a pass period and around the
first and last passes, for several pass lengths and under 30 % record
backpressure. After the write, BUSY is read back to back, and one idle cycle
is put in where needed so that a read is set up exactly 77 cycles after the
later of the job's record and ``tlast`` handshakes. The slot is owned in its
release cycle and free from the next, so that read must show it free, and no
read set up later may show it owned. The release figure is the cycle range
the reads leave open. In the shapes where no other slot waits for release,
the slot is released 73 to 74 cycles after the record.

The shape "slot 3 behind three releases" reaches the specification's bound of
76 cycles. Context 1 searches all eight nu exhaustively, and its job is
accepted behind three jobs of context 6, so it takes slot 3. Once those have
left, three more jobs of context 6 take slots 0 to 2 and wait behind its
passes. The first write aborts context 1 and a second write, 72 cycles later,
aborts context 6, so the three waiting jobs' records leave 75 to 77 cycles
after the first write. Their slots then become ready for release in the same
cycles as context 1's slot at the end of its dropped load, and the
lowest-numbered-first order holds slot 3 three cycles longer. The first write
is swept over a pass period. Because reads two cycles apart cannot show both
sides of the bound, the points with the highest figure are run again with a
read set up 76 cycles after the record, and the test fails unless one of them
still shows the slot owned there. The second write is then moved from 68 to
76 cycles after the first. The sequencer's bound checker reports 76 cycles as
the longest release wait of the run, which takes about two minutes. No shape
drops a load by an early stop, where a stop-at-first job ends at an accepted
pass while its next pass is still being loaded, so that case is not tested.

``retarget_loss`` sends the same seeded jobs three times with a reset between:
with no command for context 0, with a retarget of context 0 (a commit of a new
cell ID) every 50 jobs, and with a flush of context 0 at the same points.
Context 0 combines four periods with unknown SFN, so every retarget empties a
populated store. Contexts 1 and 2 run one hypothesis a job, 3 and 4 search nu,
and 5 to 7 combine. The loss is the drop in the other contexts' completed jobs
per cycle, and every job must end DECODED. Against the run with no command the
loss is negative, because an emptied store shortens context 0's next searches
and leaves more of the decoder to the others. The flush run empties the store
at the same points, so the comparison with it shows what the commit itself
costs. Both must stay within the requirements' 2 %. ``make test`` runs 300
jobs, and ``make retarget-full`` runs the 10,000 jobs of the requirements.

=====================================================  ========  ===============  ============================
Figure (seed 1)                                        Target    Measured         Make target
=====================================================  ========  ===============  ============================
Abort, another context decoding, context's jobs        76        4 cycles         ``make test`` (abort_ports)
waiting
Abort, job streaming in                                76        3 cycles         ``make test`` (abort_ports)
Abort, pass being loaded                               76        3 cycles         ``make test`` (abort_ports)
Abort, pass being decoded (``dec_busy`` low after)     76 (12)   3 cycles (6)     ``make test`` (abort_ports)
Abort, pass just ended and being checked               76        2 to 3 cycles    ``make test`` (abort_ports)
Abort, records in the record queue                     76        4 cycles         ``make test`` (abort_ports)
Slot release after record and ``tlast``, ABORT on a    76        73 to 74 cycles  ``make test`` (abort_load)
pass load, no other slot waiting
Slot release after record and ``tlast``, job in slot   76        76 cycles        ``make test`` (abort_load)
3 behind three releases
Retargeting loss, 300 jobs, against no command         2 %       −2.56 %          ``make test`` (retarget_loss)
Retargeting loss, 300 jobs, against flushes            2 %       0.000 %          ``make test`` (retarget_loss)
Retargeting loss, 10,000 jobs, against no command      2 %       −5.81 %          ``make retarget-full``
Retargeting loss, 10,000 jobs, against flushes         2 %       0.000 %          ``make retarget-full``
=====================================================  ========  ===============  ============================

In the run above, aborts 3 and 4 cycles after ``dec_busy`` fell ended the job
ABORTED, and from 5 cycles on the record was sent unchanged, leaving at most
one cycle after the write. Seeds 2 to 4 gave the same abort figures. A run of
2,000 jobs on seed 1 (``+test=retarget_loss +jobs=2000``, 39 retargets) gave
−4.42 % against no command and 0.000 % against flushes, with every job
DECODED. ``make retarget-full`` (10,000 jobs, 199 retargets, 50 CPU minutes)
ended with all 30,000 jobs of its three runs DECODED with the payload sent.

The bound checkers in ``dv/checkers/`` carry the handshake, FIFO and invariant
assertions of every unit, among them one record per accepted job, no record
with a generation other than its job's, and the sorter keeping the L smallest
metrics. They run in every unit and top-level test.

Every Verilator run of a test, in ``make test``, ``make coverage`` and
``make mutants``, starts all registers from a random state drawn from its seed
(``+verilator+rand+reset+2`` with a Verilator seed one more than ``+seed=``,
because Verilator takes seed 0 from the clock). The testbenches assert reset
from time zero, and the bound checkers hold off until a first reset has been
applied.

Unit testbenches
----------------

Every unit has a self-checking testbench in ``dv/tests/<unit>/`` against a
reference of its own written from the specification. The two hardest units
have the fullest ones. ``tb_scd`` carries a complete SC list decoder that keeps
a full copy of every path and compares every leaf LLR, every rate-0 sum and the
final bits and metrics. ``tb_list`` checks every answer and the final ranking
against the list rules over thousands of leaves with forced ties and
saturated metrics.

Mutants
-------

``dv/mutants/table.tsv`` lists 30 deliberate test bugs: one-line faults on RTL
lines drawn once with ``shuf`` across the units, 15 in control logic and 15
in data paths, each with its fault from a fixed list of operators. ``make
mutants`` applies each to a copy of the tree and runs the unit test named in
its row. A build error or a wall-clock time-out counts as no kill, and the
testbench's cycle watchdog counts as one. In the first run 27 were killed and
three survived. Each survivor got a new check rather than a waiver: a read held
through a one-cycle reset (M19), record data held at zero while no record is
offered (M10, now in the specification), and leaf fields held between leaves
(M01). All 30 are now killed.

Coverage
--------

We measure line and branch coverage with Verilator, because the simulator
counts neither. ``make coverage`` builds every unit testbench and the
top-level testbench with line and user coverage, runs the unit tests and the
top-level tests of the Makefile's lists on seed 1, and merges the coverage of
the passing runs. For lines and branches only points in ``rtl/`` count. A
point is covered when any instance of its module hit it in any passing run.
The target fails when lines or branches fall under 90 %, when a cover point
bin of the test plan is neither hit nor waived, when a build or a run fails,
or when a coverage or waiver file can't be read.

``dv/coverage_waivers.txt`` names each excluded point and its reason. A waiver
that matches no point, or a waived point that is hit, fails the target. Six
RTL points are waived, all case defaults that can't be reached by construction
(for example codes 5 to 7 of ``half_state_reg`` in ``bpb_seq``).

Cover points
~~~~~~~~~~~~

The test plan's cover points are covergroups of the top-level scoreboard in
``dv/tb/bpb_tb_pkg.sv``. Verilator writes the hit count of every bin into the
coverage data of each run, so the merge adds them up across runs like the code
points. The report prints every cover point bin by bin, with its hits and the
runs that hit it, and keeps the same list in ``cover_points.txt`` of the
coverage folder. ``dv/coverage.mk`` names the cover points, and one that is
missing from the data fails the target. A ``cover property`` of a bound
checker would be reported and checked in the same way, as a bin under
``cover_property``.

Most bins are sampled when a record leaves. The decoder's cover points (list
size, depth, periods, Lmax and nu, search) take only jobs whose record the
decoder produced (DECODED, CRC_FAIL or EXHAUSTED), and the search mode only
jobs with more than one pass to run. The error cross is sampled once both the
record and the job's ``tlast`` have passed, with the length in beats as the
ports saw it, and an ABORTED record counts as the kind abort whatever else was
injected.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Cover point
     - Bins
     - Tests that hit the bins
   * - Record ending
     - DECODED, CRC_FAIL, EXHAUSTED, ABORTED, MALFORMED
     - every test for DECODED, ``cases_threshold`` and the ``cfg_`` tests for
       CRC_FAIL, ``lists`` and ``cfg_lmax64`` for EXHAUSTED, ``abort_beat`` and
       ``errors`` for ABORTED, ``length`` and ``errors`` for MALFORMED
   * - List size
     - 1 to 8
     - ``lists`` and ``known_unfrozen``, ``allzero`` and ``fullscale`` for list
       size 1
   * - Combining depth
     - 1 to 4, as configured
     - ``combine``, ``cfg_combine``, ``cfg_gap513`` and ``cfg_hypothesis_crc``
       for depths 2 to 4
   * - Periods combined
     - 1 to 4 (the span S plus one)
     - ``combine`` and the ``cfg_`` tests
   * - Lmax and nu
     - Lmax 4, 8 and 64 crossed with nu known (one nu) or searched (more
       than one), so Lmax 64 with unknown nu is a cell of its own
     - ``lists``, ``cfg_lmax64`` and ``known_unfrozen`` for searched nu
   * - Search
     - stop at first, exhaustive
     - ``combine``, ``lists`` and the ``cfg_`` tests
   * - Error and length
     - none, short ``tlast``, long ``tlast``, tuser change and abort, crossed
       with 1 beat, 2 to 106, 107, 108, 109, and 110 beats or more
     - ``errors`` (every possible cell), ``length``, ``cases_length``,
       ``abort_beat``, ``flush_marked``
   * - Corner cases
     - commit on a job's first beat, commit on its last beat (beat 107), SFN
       wrap inside the combining window, wrong hypothesis passing CRC, all-zero
       LLRs, full-scale LLRs
     - ``commit_beat``, ``cfg_combine`` and ``cfg_lmax64`` (SFN wrap),
       ``cfg_hypothesis_crc`` and ``combine``, ``allzero``, ``fullscale``
   * - Abort position
     - on the job's first beat, while it streams, on the oldest job of its
       context, on a job queued behind another of its context, on a context
       with no job, and on a job that still ends in its normal record
     - ``abort_beat`` (every bin), ``abort_ports``, ``errors``
   * - Backpressure
     - a record held by ``m_axis_tready``, ``s_axis_tready`` low with every
       slot owned
     - most tests
   * - Reset in traffic
     - reset with a job streaming, with jobs in flight, with the decoder busy,
       with a record waiting, then a beat and an APB access in the first
       cycle after reset
     - ``reset``, ``reset_mid``

Some bins need a word on how they are seen. The SFN wrap is a DECODED job that
combined S periods and reports an SFN below 2S, so the oldest period lies
before the wrap to 0. A wrong hypothesis passing CRC is seen on the last pass
of a combined job, whose best CRC-passing path agrees with the known bits but
fails the hypothesis check. This shows on EXHAUSTED jobs and on exhaustive
searches whose last hypothesis is wrong. A full-scale job has every LLR at
31, −31 or −32. A reset's bins are taken in its first cycle, and a record
counts as waiting when it was held in the cycle before.

Of the 30 cells of the error cross, 13 can't occur and are ``ignore_bins``: a
job with no error is 108 beats long, a short one at most 107, a long one at
least 109, and a tuser change needs a second beat. Verilator ignores the
``binsof`` selects that name them and counts the cells anyway, so they are
waived by name in the waiver file, and a hit on one fails the target. The
top-level test ``errors`` sends a directed job for every possible cell that its
random jobs missed, among them a one-beat job waiting behind a job of its
context when the abort comes.

In the last full run (``make coverage`` on seed 1, 40 passing runs, 1,159 s
with three make jobs) the target passed. It hit 680 of 682 line points
(99.7 %), 496 of 500 branch points (99.2 %) and every one of the 82 counted
cover point bins. The two line and two branch points never hit belong to the
function ``ones`` of ``bpb_mask``, which only sizes local parameters and so
never runs in simulation. The two branch arms never taken are in the
sequencer: the older channel-buffer half is never picked while full, and the
load side never waits for a replay in its start state, because the previous
load always finishes after its replay. Some bins are hit by a single test
only: the commits on a first and a last beat (``commit_beat``), an abort on a
first beat (``abort_beat``), a reset while a job streams (``reset_mid``), and
the one-beat cells and most tuser-change cells of the error cross
(``errors``).

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``formal/*.sby`` at small sizes.
Each task runs alone on one core under its own limit (``FORMAL_TIMEOUT``,
1,800 s), at most ``FORMAL_JOBS`` at once (the number of cores by default),
the longest first. The target prints one line per task with its verdict and
its wall and CPU seconds, then a total line. Only a task that ended in PASS
counts, so a failed, undecided or timed-out task fails the target.

Six tasks are proved for every reachable state by k-induction. Where the
induction needs it, the wrapper also asserts the unit's state against its
reference.

==================  ============  ================================================
Task                Unit          Property
==================  ============  ================================================
``recq``            bpb_seq_recq  records leave in push order, none lost or
                                  repeated, ``full`` at four records, the m_axis
                                  rules, and the fields are the head slot's
``regs_slots``      bpb_regs      a first beat takes a free slot, an owned slot
                                  holds one job, and its descriptor holds and
                                  carries the job's context, tag, generation and
                                  clear mark
``regs_counters``   bpb_regs      every counter counts its events since the last
                                  clear, and accepted minus endings is the jobs
                                  in flight since the clear (low 8 bits)
``regs_clears``     bpb_regs      a retarget or flush empties the store at once
                                  only when the context has no job in flight,
                                  and otherwise marks its next job
``ingest``          bpb_ingest    one ``job_start`` and one ``job_end`` per job,
                                  malformed exactly when short, long or with a
                                  tuser change unless an abort drains it, and
                                  beats past 107 are not written
``list_invariant``  bpb_list      every state between leaves has 1 to L paths,
                                  L from 1 to 8, and no fork in its stage
==================  ============  ================================================

The other list tasks are bounded but complete. ``list_sort`` checks the rank
network at depth 1, which covers every input of a combinational block: ranks
follow (metric, index) order, so the lower index wins a tie.
``list_candidates``, ``list_ranks``, ``list_metric`` and ``list_bits`` start
from any state that ``list_invariant`` admits, with the network replaced by
its contract, and check one whole leaf (offer, fork stage, answer) at depth 4.
The LLRs and rate-0 sums of inactive paths are left free. They used to be
assumed zero, as the design description has bpb_scd drive them, but the list's
unit testbench drives noise there, which the copy in simulation flagged, and
the proofs also pass without the assumption.

The sequencer tasks are bounded from reset. bpb_seq runs with two contexts,
one tag bit and at most two passes per job, and its neighbours are free
responders that answer in one or two cycles. A bounded run says nothing about
events that can't happen within its depth, so each depth is set to reach the
events its property is about. ``make formal-cover`` runs the cover tasks of
``formal/cover/seq.sby`` in the same setting and finds the earliest cycle of
each event. It stays out of CI because every step before the last event costs
as much as a proof step.

=========================================================  =====
Event (``make formal-cover``)                              Cycle
=========================================================  =====
a record leaves while a younger job of its context waits   4
an abort cuts a running pass, and the job ends ABORTED     15
an abort that ends no job is answered during a decode      16
the first decoded record leaves                            18
a decoded record is held by backpressure                   19
second decoded record of one context (``cover_short``)     29
=========================================================  =====

``cover_short`` runs with one pass per job and m_axis_tready high, as
``seq_order_short`` does.

A task of depth N checks cycles 0 to N − 1.

=====================  =====  ==========================================================
Task                   Depth  Property, and why the depth
=====================  =====  ==========================================================
``seq_records``        19     one record per accepted job, pushed once into a queue with
                              room, and the slot released only after its record and its
                              tlast; reaches the first decoded record (18)
``seq_stream``         22     m_axis holds under backpressure, and a record has tlast, a
                              legal status and its job's context and tag, and
                              ``dec_start`` only meets an idle decoder; reaches a decoded
                              record held by backpressure (19)
``seq_order``          15     records of one context leave in acceptance order; reaches
                              records of one context behind a malformed or aborted job
                              (4), while its solver time grows about 1.6 times a step,
                              so the decoded case is left to ``seq_order_short``
``seq_order_short``    30     the same with one pass per job and m_axis_tready high;
                              reaches the second decoded record of one context (29)
``seq_abort``          18     an abort ends every job of its context that it reaches
                              with ABORTED; reaches an abort that cuts a running pass
                              (15)
``seq_abort_done``     18     an abort that ends no job gives ``rec_abort_done`` two
                              cycles after the write; reaches such an abort during a
                              decode (16)
``seq_progress``       32     a job alone in the block, with no abort and m_axis_tready
                              high, leaves its record within 26 cycles of its tlast;
                              covers the whole window of every job whose tlast falls in
                              the first 6 cycles
=====================  =====  ==========================================================

Earlier full runs ended with ``seq_order_short`` and ``seq_abort_done``
undecided, while each passed alone. We found the cause in the target, not in
the properties. It used to start one run of the tool per ``.sby`` file, all at once, with
one time limit per file. The tool runs the tasks of a file side by side and,
under ``make -j``, takes its slots from make's job server, so the seven
sequencer tasks queued behind each other and the wait counted against the
limit of the file. When the limit ran out the whole run was killed, and the
tasks still waiting left no status. The old target under ``make -j2`` with a
150 s limit reproduced it: one sequencer task passed and the rest ended
undecided. The target now runs every task alone with its own limit and hides
the job server from the tool. The depths were also checked against the
events above, which moved ``seq_order_short`` from 22 to 30, ``seq_abort_done``
from 12 to 18 and ``seq_records`` from 18 to 19, because at the old depths
they did not reach their events.

In the last run (``make formal FORMAL_JOBS=3``) all 18 tasks passed in
1,043 s of wall time and 958 s of CPU time in all, on a machine shared with
other jobs, where each task got about a third of a core. The sequencer tasks
take 880 s of the CPU time, ``seq_abort`` alone 280 s, so on two cores the
target needs at least 8 minutes. The cycles in the event table come from
``make formal-cover FORMAL_JOBS=2``, which passed in 403 s of wall time and
429 s of CPU time.

Every property is also written as concurrent SVA in
``dv/checkers/*_formal_chk.sv``, bound into bpb_seq, bpb_seq_recq, bpb_regs,
bpb_regs_ctx, bpb_ingest and bpb_list. The checkers are in the file lists of
the regs, ingest, list and seq unit tests and of the top-level testbench, so
they run in Verilator and in the simulator with assertions on, and a failed
one fails its test. The state invariants of the inductive proofs are copied
too, and the responder rules of the proofs become assumptions that check the
real neighbours. Checks start at the first reset and pause while ``rst_n`` is
low, because the state before the first reset is random. Two copies differ in
form. The rank check samples the network at the clock edge once its metrics
are known. The progress check counts only the cycles in which bpb_seq waits
on no neighbour, because the real mask, load, decoder and checks take far
longer than the proof's responders, and it applies to jobs alone in the block
with at most two passes.

With the checkers bound, the regs, ingest, list and seq unit tests and the
top-level tests smoke, abort_beat, reset_mid, meet, retarget (400 jobs),
commit_beat, errors, flush_marked, reset, lists, throughput, commit16,
length and allzero passed in Verilator on seed 1 from a random initial state.
``make test-sim`` passed every unit test and the top-level smoke test in the
simulator, and abort_beat, reset_mid, meet and retarget passed there too. The
other top-level tests were not run in the simulator with these checkers.

Gate-level and equivalence checks
---------------------------------

The equivalence checker proves the synthesized netlist equal to the RTL, as
one whole design, with the SRAM macros compared at their pins and the inner
stages of the same synthesis run as hints (``make eq-synth``). No split into
units was needed. A direct proof of the routed netlist against the RTL had no
answer after 25 minutes, so ``make eq-pnr`` goes in two steps. It proves the
routed netlist equal to the synthesized netlist that the layout started from,
with fill and decap cells dropped and the clock tree, hold and repair buffers
kept, and then proves that netlist equal to the RTL as ``make eq-synth`` does.
The proofs let synthesis merge and remove registers. Where the checker's
reading of the RTL leaves a multiplexer arm unknown (the RTL itself has no x),
the netlist may do anything there, so the proofs say nothing about such arms.

The simulator runs the synthesized netlist fully four-state, with the macro
models of ``dv/models/`` and the PDK's standard cell models without their
timing. ``dv/gate/tb_gate.sv`` reuses the testbench packages and interfaces.
The netlist is flat, so the probe signals are tied off, no checker is bound,
and only tests that never wait on a probe can run. ``smoke`` ends in a single
record, so ``make gate-sim`` runs ``lists`` with 8 jobs and 50 % record
backpressure against the model and the ledger scoreboard, and also fails with
fewer than 8 records or with no record held by backpressure.
``dv/gate/tb_gate_xcheck.sv`` (``make gate-xcheck``) starts the netlist from
unknown values, holds reset for 5 cycles with idle inputs and fails if
``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
``pslverr`` or ``irq`` is unknown in reset, in the 16 idle cycles after it or
during an ID read that follows. ``make gate`` runs a new synthesis and all
four checks.

=========================================  ======================  ======================================  =========  ======================
Check (seed 1)                             Netlist                 Result                                  Wall time  Make target
=========================================  ======================  ======================================  =========  ======================
Equivalence with the RTL                   synthesized, 362,396    equivalent                              18 min     ``make eq-synth``
                                           cells
Equivalence with the synthesized netlist   routed, 464,784 cells   equivalent                              28 s       ``make eq-pnr``
Equivalence with the RTL                   synthesized, layout     equivalent                              6 min      ``make eq-pnr``
                                           input
``lists``, 8 jobs, 50 % backpressure       synthesized             passed, 8 records (5 DECODED, 3         16 s       ``make gate-sim``
                                                                   CRC_FAIL), 7 cycles with a record held
Reset from unknown values                  synthesized             every control output known              4 s        ``make gate-xcheck``
=========================================  ======================  ======================================  =========  ======================

The layout started from a netlist identical to the one of ``make synth``, so
the second step of ``make eq-pnr`` repeats the proof of ``make eq-synth``. It
took 6 minutes against 18, on a less loaded machine. The wall times above are
of single runs on two threads of a shared machine.

The gate-level simulation is fast enough for more. ``smoke`` took 8 s, and
by hand ``lists`` also passed on seeds 2 and 3 and ``throughput`` with 32
jobs passed at 576 cycles per job, in 36 s. These runs are not part of a make
target.

Not run: the routed netlist is not simulated, and no simulation with delays
from the layout was made. Tests that wait on a probe, and the bound checkers,
can't run on the flat netlist. The gate-level testbenches count toward no RTL
coverage, so they run in the simulator only and not in Verilator.

Continuous integration
----------------------

``make ci`` runs seven checks side by side: lint, elaboration, formal, the
Python self test, the unit tests and top-level smoke test in the simulator,
coverage and the mutants. The unit and top-level tests run once, from the
coverage build with assertions on and from a random start, and every run
counts as a test and adds to coverage, so no testbench is built and run twice.
Each check takes its parallelism from ``nproc``, which follows the CPU
affinity of the run, so a run pinned to two cores behaves as on a two-core
machine.

================================================  =========  ========  =====================
Run of ``.ci/run`` (clean clone, empty HOME)      Wall time  CPU time  Result
================================================  =========  ========  =====================
all eight cores, two background jobs at low       11.4 min   80 min    86 passed, 0 failed
priority
pinned to six cores (``taskset -c 2-7``)          14.8 min   76 min    86 passed, 0 failed
pinned to two cores (``taskset -c 0,1``)          40.9 min   76 min    86 passed, 0 failed
================================================  =========  ========  =====================

The wall times include the package installs. The two-core run and the
six-core run shared the machine, each on its own cores, and ran on trees
with the same code as the eight-core run, before its documentation changes. On two cores the
coverage runs and the mutants take most of the time, and formal needs about
12 minutes of CPU time.
