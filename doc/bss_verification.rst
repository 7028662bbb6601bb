SSB synchronizer verification
=============================

The SSB synchronizer is checked against one transaction-level model written
from the interface specification alone, without reading the RTL. Where the
model and the RTL disagreed, the specification decided which was fixed.
Expected values come from the model, the Python transmit chain or a unit
testbench's own reading of the specification, never from the design. Every
unit and top-level test runs in Verilator from a random initial state
(``+verilator+rand+reset+2``) with the concurrent assertions of the bound
checkers on.

Transmit chain and floating-point model
---------------------------------------

``dv/scripts/ssb_tx.py`` builds SSBs from py3gpp's PSS, SSS and PBCH DMRS
sequences and the PBCH chain (the BCH coding of the PBCH decoder's transmit
chain, then py3gpp's scrambling and QPSK), maps them on the 240 × 4 grid of
TS 38.211 section 7.4.3.1, and puts them on the 256-point grid with its own
IFFT and an 18-sample cyclic prefix. Any number of cells can be mixed, each
with its timing, power, frequency offset, N_ID, i_bar and an optional
two-tap channel, with segment tags and seeded AWGN, then scaled and rounded
to 16-bit I/Q. The SNR is the signal power per SSB RE over the noise power
per FFT bin. ``test_ssb_tx.py`` checks the chain against py3gpp's indices and
sequences (``make test-bss-py``), and ``gen_bss_cases.py`` writes the
directed case files ``dv/tests/cases/bss_*.txt``, each with the floating-point
model's expected records as comments.

``dv/scripts/ssb_float.py`` runs the algorithm of the specification in
floating point (unquantized filter and taps, exact NCO and FFT, the same
tests and thresholds). It gives the reference curve of the sensitivity target
and set the reset values of the thresholds. ``bss_sens.py`` runs the float
model and, given a testbench binary, the RTL on the same streams.

Unit tests
----------

Each unit has its own class-based testbench in ``dv/tests/bss_<unit>/`` with
an independent implementation of the specification's arithmetic, and binds
the unit's checker from ``dv/checkers/``.

=============  ==============================================================
Unit test      What it drives and checks
=============  ==============================================================
bss_ingest     random rates including bursts above the sample-rate contract
               (tready against the FIFO model, rate errors counted), random
               segment changes, resets in mid-stream, every filter output bit
               for bit, random ring reads against a ring model (with reads
               racing writes and of the word about to be overwritten), lone
               even samples after a pause, sample time across the 2\ :sup:`32`
               index wrap
bss_pss        every field of every lag against the direct sums, PSS at odd
               and even starts for all three sequences (built from the taps
               and from a filtered PSS waveform), full-scale and all-zero
               input, restarts close together, inputs at one sample every two
               cycles and at random slower rates
bss_peak       planted peaks, ties, larger peaks at b + W and b + W + 1, W of
               2 and 63, masks, disabled searches, restarts and generation
               changes in open searches, three reports on one lag, a full
               queue with drops, segment marks at c − w of 1077 and 1078,
               with the real CORDIC and an independent CORDIC model
bss_regs       every register and reset value, byte strobes, error responses,
               each refused commit code, generation wrap, command
               combinations, counters against events with a clear in the
               cycle of an increment, W1C in the cycle of a set, TIME_LO
               latch, accesses in reset and in the first cycle after it
bss_fft        every ring read and grid write for random, tone and extreme
               inputs, every advance 0 to 17 with odd and even window starts,
               offsets near ±0.45 SCS, overrun at the 4,079/4,080 boundary,
               truncation before, inside and after the window, flush at each
               phase, samples arriving at one per 2, 8 and 16 cycles, jobs
               back to back and a last job with no later job, job data
               changed while its job runs, a job offered in the first cycle
               after a reset
bss_sss        SSBs over flat and two-tap channels at six noise levels, noise
               only, all-zero and full-scale grids, ties, the boundary of the
               "+1" of the normalizer, CORDIC latencies of 2 to 760 cycles
               with stalls, aborts in mid-job
bss_dmrs       N_ID 0 and 1007, every v with every i_bar, the same grid kinds,
               the boundary of the "+1" of D, aborts
bss_seq        behavioural queue, FFT, SSS and DMRS with random latencies and
               results, every record predicted bit for bit, segment marks on
               the candidate being taken, held and offered, 30 flushes with
               everything full (every third with a second flush), resets in
               mid-traffic, random backpressure
=============  ==============================================================

Top-level testbench
-------------------

The testbench in ``dv/bss_tb`` drives the sample stream (given cycles per
sample, with tuser) and APB4, takes the records with random backpressure, and
prints each record as a ``REC`` line. The model in
``dv/model/bss_model_pkg.sv`` takes the accepted sample stream with the
generation in force at each sample and predicts every candidate and every
record bit for bit, from the half-band filter to the record layout, with
64-bit arithmetic wherever a product needs it.

The ledger registers every accepted candidate with its expected record, in
candidate number order. Records must arrive in that order and equal the
expected ones. Where the ending depends on cycle timing (OVERRUN, FLUSHED and
drops) the ledger applies the rules of the specification instead: an OVERRUN
is accepted only when the sample time has run at least 4,080 past the window
start, a FLUSHED record only for a candidate present at the flush, and every
dropped candidate must match exactly one CNT_DROP increment. At the end of
every test all eleven counters, STATUS, TIME_LO and the interrupt registers
are read and compared with the ledger, and ``irq`` with IRQ_STATUS AND
IRQ_ENABLE.

Tests
~~~~~

Every test is selected with ``+test=<name>`` and runs in CI (``make test``).

=============  ==============================================================
Test           What it does
=============  ==============================================================
model          the model alone on clean SSBs (N_ID 0 and 1007, i_bar 0 and 7,
               Lmax 4, 8 and 64, advances 0, 9 and 17, ±0.45 SCS)
smoke          one SSB at high SNR
regs           ID, VERSION, reset values, error responses, commit refusals
cases_*        the twelve directed case files of the transmit chain: N_ID 0,
               1, 2 and 1007 (every N_ID2 and v, i_bar 0 and 7, ±0.45 SCS, odd
               and even timing), Lmax 4 with n_hf 1 and 0, Lmax 64, advances 0
               and 17, two cells W and W + 1 apart, an echo past W and a
               two-tap channel, a single SSB, a segment change, full-scale,
               all-zero and LSB-only input
directed       every directed item again, built in the testbench
random         bursts with random configurations, segment cuts and 20 %
               backpressure
throughput     candidates back to back with their samples in the ring, 10 %
               backpressure, cycles per candidate measured
latency        one SSB with nothing after it, the record's latency measured
tail           one SSB whose stream stops 0 to 600 samples after its job's
               last sample
commit,        commits while streaming, and commits of the same or another
recommit       configuration inside an open search
flush          flushes with candidates queued
commands       a flush with nothing to end, COMMIT with FLUSH, TIME_LO/HI
rate           one sample every cycle, rate errors counted, nothing lost
drop           records held back until the candidate queue overflows
load_b         case B burst, eight cells per position at one sample per 8
               cycles, 10 % backpressure
load_d         case D burst, two cells per position at one sample per 2
               cycles, all 64 positions, 10 % backpressure
=============  ==============================================================

The control and error paths have tests of their own:

=================  ==========================================================
Test               What it does
=================  ==========================================================
seg_ssb            a segment change inside an SSB: its candidate ends
                   TRUNCATED, an SSB after the change ends DETECTED
seg_window         a change 4 samples before to 259 after a PSS start, inside
                   the correlator window: no record from a cut window, the
                   SSBs of the new segment DETECTED once it has refilled
seg_close          two changes 1 to 300 samples apart, also back to the old tag
seg_read           a change at job samples 0, 1, 1077, 1078, 1079 and at random
                   points at one sample per 8 cycles: TRUNCATED exactly when
                   the change is at or before the job's last sample
retune             eight segments of 4,000 samples at 10 dB (``+long``: 200
                   segments of 38,400 samples at one sample per 8 cycles)
flush_full         a flush with 16 candidates queued and a job running, the
                   exact rule of the specification, the bound, FLUSH_DONE and
                   STATUS
flush_twice        four records in the record queue and a second flush 2 to 40
                   cycles later
flush_wait         a flush while the only job waits for samples
flush_edge         the flush write swept across the cycle a candidate enters
                   the queue
overload           backpressure held until candidates drop and queued jobs end
                   OVERRUN, then traffic resumes and later SSBs end DETECTED
rate_burst         bursts at one sample a cycle, no accepted sample lost
cfg_fields         a commit on every field, the generation wrapping past 15
cfg_refused        every refused code and combinations, nothing changes
cfg_search         a commit inside an open search for enable, mask, T_pss and W
cfg_enqueue        a commit swept from −4 to +39 cycles around a candidate's
                   report, over the cycle it enters the queue
cfg_disable        a disable with candidates queued
extreme_zero,      30,000 samples of all-zero, LSB-only and full-scale input
extreme_lsb,
extreme_fullscale
clear              counter clears during traffic
irq                every interrupt bit set, masked and cleared, ``irq`` checked
                   every cycle
reset_phases       reset while samples stream, a job reads, the back end works
                   and a record waits, then a sample and an APB access in the
                   first cycle after it
reset_early        a PSS 5 to 16 samples after reset with a = 17, so the window
                   reaches before sample 0
flush_grid         the flush write swept one cycle at a time from 280 to 1,250
                   cycles after the job's last window sample, over the SSS and
                   DMRS stages to past the record, each from reset and followed
                   by a second SSB that must end DETECTED. The grid checker,
                   bound in the top-level testbench, fails any read of a half
                   that has been given back
reset_apb          reads and writes held by the master through resets of 1, 2,
                   5 and 16 cycles, also with the setup phase in reset, on CFG,
                   T_SSS, VERSION, STATUS, IRQ_ENABLE, CNT_SAMPLES,
                   CNT_DETECTED and CNT_CAND: ``pready`` low in every reset
                   cycle, and the access complete in the first cycle after it
                   on the reset state
=================  ==========================================================

Every APB read of every test is checked against the ledger to the cycle, with
the record counters and their interrupt bits set in the cycle after the last
beat. ``irq`` is checked every cycle against IRQ_STATUS AND IRQ_ENABLE, within
two cycles of a change (with no slack in ``irq``). The DROP and FLUSH_DONE
bits are checked by reads after the traffic has drained, because the ledger
cannot tell their exact set cycle from the ports. The STATUS queue level may
be up to two below the candidates waiting, since the specification counts
only the candidate queue.

Targets on the RTL
------------------

``dv/bss_sens.mk`` builds the top-level testbench and runs the target streams
through it and through the floating-point model, split over parallel
processes, with every record compared with the bit-exact model on the way.
The streams are cut only between SSB slots, and noise streams overlap by the
correlator's span, so no SSB or lag is lost at a cut. ``make bss-sens-quick``
runs in CI on the test build with 100 SSBs at −4 and 0 dB and 500,000 noise
samples. Its figures are only indicative, and it fails when a run cannot run
or a record differs from the model. The full runs and their figures are in
the README.

One finding came from these runs. A testbench binary built while several
units were being retimed stopped producing records for one candidate at −8
to −9 dB, and the watchdog fired. A build of the committed RTL passes the
same files, and that build made every figure. The intermediate RTL was not
kept, so the cause was not found.

Mutants
-------

Thirty one-line faults were drawn once with shuf across the eight SSB units
(``dv/mutants/mutants.py draw``, half in control logic, operators from the
fixed list) and committed before any run. One of them (M64, a replication
count that became zero) does not build and left the table, and two more rows
were drawn and committed before their run, so the table holds 31 SSB rows.
Each is applied to a copy of ``rtl/`` and run against its unit test. 27 are
killed. The first run left six survivors. Two (M71 and M83) changed the
normalizer of the SSS test and the carry of the DMRS bound, which only
matter when a job's decision sits at the threshold, so the SSS and DMRS unit
tests gained threshold-edge jobs: a noisy grid is run at the exact threshold
T* where the strict test flips, and at T* − 1 and T* + 1. The other four
(M77, M79, M80, M86) only widen an extension that the assignment truncates
again, or move a saturation to the value it saturates to, and eqy proves
them equivalent on every run. The proof reads the unchanged submodules on
both sides, treats the SRAM macros as black boxes, and starts every flop at
zero on both sides. An earlier version that left the flops free proved a
mutant that simulation kills, so that change made the proofs stricter. None
is waived.

What was run
------------

Every unit test and every top-level test passes on seed 1 in CI, and the
new control-path tests passed on seeds 1 to 3. The unit tests of bss_peak,
bss_seq, bss_fft, bss_sss, bss_dmrs and bss_ingest were also run on further
seeds by their authors' sweeps (up to 400 seeds for bss_fft). ``make
bss-sens``, ``make bss-fd``, ``make bss-meas`` and ``make bss-retune-full``
were run once each on the RTL with seed 1.

Not run yet: line and branch coverage and the cover points (the list is in
``dv/bss_tb/cover_points.txt``, with no covergroups behind it), formal
proofs, the team simulator's runs of the SSB tests, and any gate-level or
layout check.
