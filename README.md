# Beysehir-PBCH

This repository holds three 5G NR receiver blocks for a multi-carrier
scanner, each usable alone: an eight-context PBCH decoder (`bpb_top`, release
1.0), a PDCCH blind-search decoder for DCI candidates (`bpd_top`, release 1.0)
and an SSB synchronizer with PSS/SSS detection and DMRS-based SSB index
estimation (`bss_top`, feature complete, not yet released). All three run on
one 61.44 MHz clock and target IHP SG13G2. The RTL is Verilog-2005 and the
testbenches class-based SystemVerilog.

## PBCH decoder

The PBCH decoder serves eight contexts. It runs CRC-aided
successive-cancellation list decoding (list size 1 to 8) of the PBCH polar
code (N = 512, K = 56, E = 864), soft-combines up to four 20 ms periods under
timing hypotheses, and recovers the MIB, the full SFN, the half-frame bit and
the SSB index.

This is release 1.0 (the VERSION register reads 0x0001_0000). Every feature of
the specification is in, one whole instance is laid out and timed at both
corners, and no data corruption or hang is known. The open points are listed
under known issues below.

```
              APB4                                          irq
               |                                             ^
          +----------+  snapshots, commands, counters   +---------+
          | bpb_regs |<-------------------------------->|         |
          +----------+                                  |         |
               ^ slot allocation                        |         |
   s_axis +------------+ replay  +---------+ channel    | bpb_seq |--> m_axis
   ------>| bpb_ingest |-------->| bpb_rrc |--------+   |         |   records
   LLRs   | job buffer |         |  store  |        |   |         |
          +------------+         +---------+        v   |         |
                                    ^ masks   +-----------+       |
                               +----------+   |  bpb_scd  |       |
                               | bpb_mask |-->| bpb_list  |-------+
                               +----------+   | bpb_post  | result
                                 descriptor   +-----------+
```

### Features

- LLRs in on AXI4-Stream (48-bit beats of eight 6-bit LLRs, tuser with context
  and period tag), one 128-bit result record per job out on AXI4-Stream, APB4
  configuration, level interrupt.
- Eight contexts, each with a shadow and an active configuration (cell ID,
  Lmax 4, 8 or 64, nu set, list size, combining depth, search mode, known
  payload bits). A commit is checked and applied at its write and bumps a
  4-bit generation carried by every job, stored period and record.
- CA-SCL decoding with 16 min-sum elements per path (128 in all), per-path
  level pointers with lazy copy, rate-0 node skipping, a 16-to-L sorter, and
  known payload bits frozen in the decoder or checked after it.
- Period store of four periods per context in SRAM, soft combining under the
  timing hypotheses (x, k) of the oldest period's SFN, one pass per nu when
  the SSB index LSBs are unknown, stop-at-first or exhaustive search.
- Every accepted job ends in exactly one record: DECODED, CRC_FAIL, EXHAUSTED,
  ABORTED or MALFORMED. Flush, abort and retargeting of one context leave the
  others decoding.

The ports, registers, record layout and every numeric rule are in
[doc/interface.rst](doc/interface.rst). The units and the signals between them
are in [doc/design.rst](doc/design.rst), the review of the plan in
[doc/design_review.rst](doc/design_review.rst), and the verification in
[doc/verification.rst](doc/verification.rst). Software sees the block through
[sw/bpb_regs.h](sw/bpb_regs.h).

### Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per single-hypothesis L = 8 job, back-to-back input, 10 % random record backpressure | at most 1,536 | 573 | `make test` (top-level test `throughput`) |
| Block error rate, L = 8, one period: Es/N0 at 10 % BLER against the floating-point CA-SCL reference (min-sum, 2,000 blocks per point, 0.25 dB grid) | within 0.25 dB | −8.78 dB against −8.86 dB, 0.08 dB | `make bler` |
| Four-period combining with unknown SFN, gain at 10 % BLER over one period | at least 4.5 dB | 5.84 dB (−14.71 dB against −8.86 dB) on the RTL, every one of the 2,000 blocks of the grid points on either side of each crossing, with records identical to the bit-exact model's | `make gain-rtl` |
| The same, whole curves on the bit-exact model | at least 4.5 dB | 5.84 dB | `make gain` |
| Abort deadline, CMD write to the last ABORTED record, six cases | at most 76 cycles | at most 4 cycles | `make test` (top-level test `abort_ports`) |
| Throughput loss of the other contexts, a retarget every 50 jobs, against the same traffic with flushes at the same points (and with no command) | at most 2 % | 0.000 % (−5.81 %) over 10,000 jobs with 199 retargets, no job lost | `make retarget-full` |
| The same over 300 jobs | at most 2 % | 0.000 % (−2.56 %), no job lost | `make test` (top-level test `retarget_loss`) |
| Synthesis, IHP SG13G2 slow corner, 61.44 MHz, with the SRAM macros | no negative slack | 362,396 cells, 56,644 registers, 6.52 mm², worst setup slack +2.65 ns | `make synth` |
| Layout of one whole instance, IHP SG13G2, 61.44 MHz: die and core area, utilization, cells | none given | die 12.10 mm² (3.48 × 3.48 mm), core 11.85 mm², utilization 63.8 %, 464,800 standard cells and 8 SRAM macros | `make pnr` |
| Layout, worst setup and hold slack at the slow (1.08 V, 125 °C) and fast (1.32 V, −40 °C) corners | no negative slack | slow corner setup +0.36 ns and hold +0.59 ns, fast corner setup +3.77 ns and hold +0.18 ns | `make pnr` |
| Layout, unrouted nets and router DRC violations | none | 0 of 448,353 signal nets unrouted, 0 violations | `make pnr` |
| RTL line and branch coverage, and the test plan's cover points | 90 %, and every bin hit or waived with a reason | 99.7 % of line points, 99.2 % of branch points, 82 of 82 bins hit (13 impossible cells of the error and length cross waived) | `make coverage` |
| Mutants killed | 30 of 30, at most two waived | 30 of 30, none waived | `make mutants` |
| Equivalence of the synthesized netlist and of the routed netlist with the RTL | equivalent | both equivalent, the routed one through the netlist the layout started from | `make eq-synth`, `make eq-pnr` |
| Synthesized netlist in the simulator: top-level test `lists` with 50 % record backpressure, and reset from unknown values | pass, and every control output known | pass (8 records checked), all six control outputs known | `make gate-sim`, `make gate-xcheck` |

The error-rate figures were measured once on a shared machine. The RTL gain
was run on the released RTL, and every one of its records equalled the
model's. The layout
figures are from one run of `make pnr` on the whole instance (not at reduced
sizes or unit by unit), timed with the parasitics extracted from the routed
design. The run took 32 minutes on four cores, 3 of them in synthesis.

### Known issues

These are open. Each has its reason, and `dv/known_issues.txt` lists any test
that fails today without failing CI (it is empty at present).

- The sequencer's formal properties are bounded, not proved. `make formal`
  checks them from reset at two contexts and at most two passes per job, to
  depths 15 to 32 that reach the events each property is about, and checks
  the order of two decoded records of one context only with one pass per job
  and no backpressure (`seq_order_short`). `make formal-cover`, which finds
  those events, is not part of CI. The simulation copy of the progress bound
  counts only the cycles in which the sequencer waits on no neighbour.
- The router's check is the only design-rule check of the layout, because the
  PDK's KLayout DRC and LVS have not been run on the merged GDS. Static IR
  drop is not analysed. The routed netlist is proved equal to the RTL but not
  simulated, and no simulation uses layout delays.
- The equivalence proofs treat the unknown default arms that the checker's
  reading of the RTL gives to multiplexers (331 of them) as free, so they say
  nothing about the netlist where such an arm would be taken. The RTL itself
  has no unknown literal.
- Hold repair adds about 54,000 delay cells (0.77 mm², 12 % of the standard
  cell area). At the fast corner a register that holds its value feeds itself
  back in about 0.2 ns, less than the 0.2 ns hold margin of the layout plus
  the 0.1 ns hold uncertainty, and the clock tree's skew of 1.6 ns adds to the
  paths between far registers. A smaller margin or a tree with less skew would
  save most of that area.
- The worst setup slack at the slow corner (+0.36 ns) is on the paths from
  rst_n to the outputs, which the outputs' gating in reset makes
  combinational. The inputs' minimum delay of 0 ns against a clock tree
  latency of up to 2.5 ns makes the layout put 3 to 4 ns (at the slow corner)
  of delay cells on rst_n and on the APB inputs for hold, and that delay eats
  into the 40 % of the period that the port delays leave to such a path.
- `make bler-quick` has not been shown to run under three minutes, so CI does
  not run it.
- No test drops a pass load by an early stop, where a stop-at-first job ends
  at an accepted pass while its next pass is still being loaded. The slot
  release bound of 76 cycles covers that drop by the same timing as a load
  dropped by an abort, which `abort_load` reaches, but it is derived, not run.
- All-zero LLRs decode as DECODED, because the all-zero word passes CRC-24C
  with a zero start. This follows the specification, but a blanked SSB then
  yields a plausible MIB.
- The sign masks reach bpb_rrc as three full 512-bit vectors (1,536 flip-flops
  in bpb_mask), although bpb_rrc reads eight bits of each per cycle.
- The retargeting loss over the requirements' 10,000 jobs is run only by
  `make retarget-full`, outside CI, and `make test` runs 300 jobs.
  Against a run without commands the loss comes out negative, because each
  retarget empties context 0's store and shortens its next searches, so the
  commit's own cost shows only against a run with flushes at the same points.
  Neither retargeting test checks that no other context stalls longer than
  one job.
- The specification does not say when a finished job's record enters the
  record queue. An abort just after a pass ends is therefore checked only for
  its deadline and for a single change from ABORTED to the normal record as the
  write moves later (`abort_ports`).
- A job whose unfrozen known bit is contradicted ends CRC_FAIL or EXHAUSTED,
  records without a metric, so `known_unfrozen` cannot tell a bit checked on
  the payload from one wrongly frozen by those records alone. Only its control
  job's DECODED record, compared bit for bit, would show a wrong freeze.

## PDCCH decoder

The PDCCH decoder takes the soft bits of one CORESET monitoring occasion at a
time, works out the candidates of its search-space sets by the hashing of
TS 38.213 section 10.1, and runs one CRC-aided SC list decode for every
(candidate, DCI size) pair on two decoder cores, checking the CRC against the
RNTIs that firmware listed. Every DCI found leaves as a detection record, and
every accepted occasion ends in exactly one occasion record. It shares no port
or register with the PBCH decoder, and instantiates the PBCH decoder's Gold
generator and 16-to-L sorter unchanged.

This is release 1.0 (the VERSION register reads 0x0001_0000) with one fix
since: an aborted occasion's slot is freed within the specification's bound
also when the aborted context's job waits behind another context's decode.
Every feature of its specification is in, one whole instance of the fixed
RTL is laid out and timed at both corners, its netlists are proved equal to
the RTL, and no data corruption or hang is known. The open points are listed
under known issues below.

```
              APB4                                               irq
               |                                                  ^
          +----------+   snapshots, abort, counters          +----------+
          | bpd_regs |<------------------------------------->|          |
          +----------+                                       |          |
               ^ slots                                       |          |
   s_axis +------------+ start +------------+ jobs +---------+          |
   ------>| bpd_ingest |------>| bpd_search |----->| bpd_seq |          |
   LLRs   | CCE buffers|       +------------+      +---------+          |
          +------------+                              | start          |
               | beats   +------------+               v                 |
               +-------->|  bpd_rrc   |--+    +------------+            |
                         +------------+  +--->| bpd_core 0 |--+         |
                         +------------+  +--->| bpd_core 1 |--+-------->| bpd_post |--> m_axis
                         | bpd_frozen |--+    +------------+            +----------+   records
                         +------------+
```

### Features

- Soft bits in on AXI4-Stream (72-bit beats of twelve 6-bit LLRs, tuser with
  context, slot number and occasion tag, one occasion of 9 · N_CCE beats),
  records out on a 64-bit AXI4-Stream (four-beat detection record, two-beat
  occasion record), APB4 configuration, level interrupt.
- Eight contexts, each one CORESET of one cell, with a shadow and an active
  configuration: n_ID, UE RNTI, N_CCE 1 to 135, CORESET index mod 3, list
  size 1 to 8, four DCI sizes of 12 to 140 bits, four RNTIs with enables and
  two search-space sets (common or UE-specific, M_L for AL 1 to 16, size and
  RNTI masks, scrambling with the UE RNTI). A commit is checked at its write
  and bumps a 4-bit generation carried by every occasion and record.
- Candidates by the TS 38.213 hashing, with Y by multiply-mod steps and the
  divisions by shift and subtract. Jobs run AL 16 first, a pair with K > E is
  skipped, and a pair that repeats an earlier job's CCE, AL, scrambling and
  size is merged into it, up to 64 jobs per occasion.
- The receive chain of TS 38.212 sections 7.3 and 5.3 to 5.4 for N = 128, 256
  and 512: descrambling, repetition combining, depuncturing, deshortening,
  sub-block deinterleaving, and per job the pre-frozen set, the information
  set and the input interleaver.
- Two CA-SCL cores with list size 1 to 8, 16 min-sum lanes per path, per-path
  level pointers with lazy copy, rate-0 node skipping, a CRC syndrome per path
  and the RNTI test. Channel buffer and frozen set are ping-pong, so a core
  starts its next decode as soon as one ends.
- Retire in job order, duplicate suppression, at most 16 detections per
  occasion with the overflow counted, and one COMPLETE, ABORTED or MALFORMED
  occasion record for every accepted occasion. An abort ends one context's
  occasions while the others keep decoding.

The ports, registers, records and every numeric rule are in
[doc/bpd_interface.rst](doc/bpd_interface.rst), the units in
[doc/bpd_design.rst](doc/bpd_design.rst) and the verification in
[doc/bpd_verification.rst](doc/bpd_verification.rst). Software sees the block
through [sw/bpd_regs.h](sw/bpd_regs.h).

### Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per decode of one core, A = 140 (K = 164), N = 512, L = 8 | at most 1,600 | 1,254 at AL 4, 1,282 at AL 8 and AL 16 | `make test` (unit test `bpd_core`) |
| Cycles per blind decode, back-to-back occasions of 36 decodes at A = 140, N = 512, L = 8, 10 % random record backpressure | at most 853 (72 per ms) | 634.8 over 180 decodes | `make test` (top-level test `throughput`) |
| Occasion record after the last beat, one such occasion every 30,720 cycles | at most 30,720 cycles | 23,442 cycles at worst | `make test` (top-level test `latency`) |
| Last ABORTED record after the CMD write, `m_axis_tready` high | at most 96 cycles | 23 cycles at worst (`abort_queue`: a full record queue in front, both cores busy) | `make test` (top-level tests `abort`, `abort_queue` and the others that abort) |
| Throughput loss of the other contexts, one context retargeted every 50 occasions, 150 occasions per run | at most 2 % | 0.00 % (140,790 cycles with and without), no occasion lost | `make test` (top-level test `retarget`) |
| The same over 1,000 occasions per run | at most 2 % | 0.00 % (936,394 cycles without and 936,395 with), no occasion lost | `make bpd-retarget-full` |
| Throughput loss of the other contexts with an abort every 50 occasions | at most 2 % | none (−0.53 %, the aborted context's freed decodes speed the others up) | `make test` (top-level test `abort_loss`) |
| Delay of the other contexts' records by aborts and retargets, against the same traffic without them | at most one blind decode | 0 cycles, against 1,389 cycles of one blind decode at the ports | `make test` (top-level tests `abort_stall`, `retarget_stall`) |
| Missed detection, L = 8, A = 40, QPSK over AWGN, Es/N0 at 10 % against a floating-point CA-SCL model, 2,000 blocks per point, 0.25 dB grid, soft bits at an rms of 6 steps | within 0.25 dB | AL 1 (shortened): 2.14 dB against 2.12 dB, +0.02 dB. AL 4 (punctured): −5.27 dB against −5.29 dB, +0.02 dB. AL 16 (repeated): −11.17 dB against −11.27 dB, +0.11 dB. Run on the RTL, every result equal to the bit-exact model | `make bpd-md` |
| False detection, noise-only occasions, four RNTIs, L = 8 | at most 1 in 100,000 blind decodes | 0 in 100,004, run on the RTL | `make bpd-fd` |
| Synthesis of `bpd_top`, IHP SG13G2 slow corner, 61.44 MHz, with the SRAM macros | no negative slack | 851,257 cells, 131,518 registers, 14.24 mm², worst setup slack +0.66 ns (`pwrite` through the read decode into `prdata`), +0.80 ns by the layout estimate | `make synth-bpd` |
| Layout of one whole instance, IHP SG13G2, 61.44 MHz: die and core area, utilization, cells | none given | die 26.27 mm² (5.13 × 5.13 mm), core 25.90 mm², utilization 59.1 %, 971,758 standard cells and 6 SRAM macros | `make pnr-bpd` |
| Layout, worst setup and hold slack at the slow (1.08 V, 125 °C) and fast (1.32 V, −40 °C) corners | no negative slack | slow corner setup +0.43 ns (`rst_n` into a word of a context's active configuration) and hold +0.17 ns, fast corner setup +3.89 ns and hold +0.02 ns | `make pnr-bpd` |
| Layout, unrouted nets, router DRC and antenna violations | none | 0 of 944,337 signal nets unrouted, 0 DRC violations, 0 antenna violations | `make pnr-bpd` |
| Hold repair in the routed netlist | none given | 31,876 cells (29,321 delay cells and 2,555 buffers, counted by the instance names that hold repair gives), against about 54,000 delay cells in the PBCH layout | `make pnr-bpd` |
| RTL line and branch coverage of the `bpd_` files, and the test plan's cover points | 90 %, and every bin hit or waived with a reason | 100 % of 454 line points (6 excluded) and of 582 branch points (1 excluded), 150 of 150 bins hit (24 impossible cross cells waived) | `make coverage` |
| Formal proofs of bpd_post, bpd_ingest with bpd_seq, and the control of bpd_core | pass, a bounded proof with its depth | 8 of 8 tasks pass: 5 proved by induction, 1 bounded to depth 14, 2 covers that reach the events of the proofs | `make formal` |
| Mutants | every one killed, at most two waived | 26 killed, 3 proved equivalent by eqy, 1 waived | `make mutants` |
| Equivalence of the synthesized netlist and of the routed netlist with the RTL | equivalent | both equivalent, the routed one through the netlist the layout started from | `make eq-synth-bpd`, `make eq-pnr-bpd` |
| Synthesized netlist in the simulator: eight occasions with detections at 50 % record backpressure, and reset from unknown values | pass, and every control output known | pass (17 records checked, 9 of them detections), all six control outputs known | `make gate-sim-bpd`, `make gate-xcheck-bpd` |

The missed-detection, false-detection and long retargeting figures were
measured again on the released RTL, after its constant register bits were
removed, and came out the same.

The layout figures are from one run of `make pnr-bpd` on the whole instance
(not at reduced sizes or unit by unit), timed with the parasitics extracted
from the routed design, on the RTL with the mend that frees an aborted
occasion's slot within its bound. The flow took 18.5 minutes on five cores
after about a minute of synthesis, with a peak of 8.4 GB, while other jobs
shared the machine. After that run bpd_seq changed only in how its count of
core drops is written (the same logic), and the equivalence proofs compare
the synthesized and routed netlists with the RTL as committed. Two earlier
runs of the same flow, on the release RTL and before its constant register
bits were removed, passed too (slow corner setup +0.42 ns and +0.17 ns, fast
corner hold +0.02 ns and +0.05 ns). The equivalence proof of the routed
netlist took 77 seconds for the routed against the synthesized netlist and
13 minutes for the synthesized netlist against the RTL.

### Known issues

- The missed-detection figure holds for soft bits normalized to an rms of 6
  steps, as an automatic gain control upstream would keep them. With the
  transmit chain's fixed amplitude of 16 steps (`bpd_rate.py md --rms 0`), AL
  1 is still within 0.01 dB, but AL 4 misses by 1.40 dB and AL 16 does not
  reach 10 % inside the grid, because the 6-bit input clips at low Es/N0. The
  interface specification states the level that the figures assume.
- After an abort, the occasion slot and the CCE buffer stay owned while the
  front end finishes a buffer read that it had started, up to 320 cycles
  after the CMD write (289 cycles measured for an AL 16 job, test
  `abort_slot`, and 286 at worst in `abort_release`, which aborts while
  another context's jobs decode on either core). A first version of
  `abort_slot` expected the slot free as soon as the ABORTED record had
  left, and failed. The design holds the slot so
  that no new occasion can reuse it while a job of the old one is still in
  the front end, so the specification was changed to state the bound.
- The router's check is the only design-rule check of the layout, because the
  PDK's KLayout DRC and LVS have not been run on the merged GDS. Static IR
  drop is not analysed. The routed netlist is proved equal to the RTL but not
  simulated, and no simulation uses layout delays.
- The formal proof of bpd_post takes every issued job as answered by a
  result, so it does not cover a core that drops a cancelled job, which the
  bpd_post unit test and the top-level abort tests do. The top-level
  testbench keeps a job that a core drops in its list of the jobs in the
  cores until the next reset, so its count of the cores busy at an abort can
  include a core that has dropped its job.
- Hold repair adds 31,876 cells. The inputs have a minimum delay of 0 ns
  against the clock insertion delay, and the worst setup path at the slow
  corner (+0.43 ns) starts at `rst_n`. In the layout of
  the release, whose clock insertion delay was about 2.3 ns at the fast
  corner, a third of these cells sat on the paths from `rst_n` and the other
  inputs, and sampled delay cells on register paths kept 0.4 to 0.9 ns more
  hold slack than needed, for a reason not found. The present layout was
  not analysed that far. The clock tree's buffer distance of
  200 µm made a deeper tree than without it (69 levels against 21, 4.9 ns of
  insertion delay against 2.9 ns, when only the tree step was rerun), and the
  whole layout has not been run without it.
- The margin of synthesis is small at the slow corner (+0.66 ns, +0.80 ns by
  the layout estimate), against +2.65 ns for the PBCH decoder. The layout
  closes with +0.43 ns. Eleven register bits stay constant, each with its
  reason in the design description.
- The equivalence proofs treat the three unknown values that the checker's
  reading of the RTL finds (a constant, an index, and the head-entry read of
  bpd_post) as free, so they say nothing about the netlist where such a value
  would be taken. The RTL has no unknown literal.
- The gate-level test is narrow: eight noiseless occasions on two contexts,
  with no abort, malformed input or noise. Every control output of `bpd_top`
  is gated by `rst_n`, so the outputs are known in reset by construction, and
  only the ID read after reset in `make gate-xcheck-bpd` says more.
- `bpd_post_records` is bounded to depth 14, which reaches a malformed
  record, a second job and an ABORTED record with a retired job, but not an
  occasion record behind a detection of its own occasion (step 14) or a
  duplicate (step 15). Those orders are checked in simulation only. The
  proofs run at small sizes (a four-beat record queue, two jobs an occasion,
  two contexts, N_CCE 1 or 2), and the bpd_core proof cuts the datapath to
  free values, so it covers ordering and cancelling but not a decode that
  finishes normally.
- Verilator's line coverage counts blocks, not lines, and no expression or
  toggle coverage is measured.
- On two cores CI takes 76.8 minutes for the three blocks (64 % of the 120
  minutes it may take), measured once while another CI run used the other
  six cores of the machine. Coverage of the released blocks sets that time.
  Nothing was cut from CI to shorten it.
- CI runs the retargeting test with 150 occasions per run, and `make
  bpd-retarget-full` (outside CI) with 1,000.
- The team simulator runs the PDCCH unit tests with their bound checkers,
  including the copies of the formal properties, and the top-level test
  `smoke`. The other top-level tests run in Verilator only.
- The cycle at which an ABORTED record takes its counts depends on timing, so
  the testbench accepts the counts of any point of the search and any prefix
  of the retired jobs, as the specification allows.
- Of the 30 mutants, M52 is waived: it changes a branch of `bpd_list` that is
  taken only for a payload position at or above K, which bpd_frozen never
  writes, and a proof at the level of the module cannot assume that. M35, M55
  and M60 survive their tests and are proved equivalent by eqy on every run.

## SSB synchronizer

The SSB synchronizer finds the SS/PBCH blocks of the cells on one carrier. It
correlates the sample stream against the three PSS sequences at every sample,
turns every PSS peak above the threshold into a candidate, and for each
candidate reads the four SSB symbols back from a sample ring, removes the
coarse frequency offset, transforms them, detects N_ID^(1) from the SSS and
the SSB index bits from the PBCH DMRS. Every accepted candidate ends in
exactly one two-beat record with the cell ID, SSB index bits, timing,
frequency offset and power figures, which firmware uses to set up the PBCH
decoder. It shares no port or register with the other blocks, and
instantiates the PBCH decoder's Gold generator unchanged.

Every feature of its specification is in and tested at `bss_top`. It is not
released yet: the VERSION register reads 0x0000_0100, and coverage, formal
proofs and a layout come with its closure.

```
              APB4                                                irq
               |                                                   ^
          +----------+  configuration, generation, flush, counters |
          | bss_regs |<--------------------------------------------+
          +----------+
   s_axis +------------+ filtered +---------+ lags +----------+
   ------>| bss_ingest |--------->| bss_pss |----->| bss_peak |
   I/Q    | ring 4,096 |          +---------+      | cand. q. |<--> bss_cordic
          +------------+                           +----------+
             |  ^ ring reads                candidates |
             v  |                                      v
          +---------+ bins  +----------+  halves  +---------+  records
          | bss_fft |------>| bss_grid |<-------->| bss_seq |---------> m_axis
          +---------+       +----------+          +---------+
                               |   ^ reads          |  start, result
                               v   |                v
                            +-------------+-------------+
                            |   bss_sss   |  bss_dmrs   |
                            +-------------+-------------+
```

### Features

- Samples in on AXI4-Stream (16-bit I and Q, tuser as a segment tag, one
  sample every two cycles sustained), records out on a 128-bit AXI4-Stream
  (two beats a record), APB4 configuration, level interrupt.
- SCS 15, 30 and 120 kHz (cases A to D) at 256 samples per symbol, Lmax 4, 8
  and 64, frequency offsets within ±0.5 SCS.
- An 11-tap half-band filter and a correlator that forms a lag at every
  sample (both phases), with three times two 64-tap half correlations of
  3-bit taps and the window energy. A strict test against the energy with an
  energy floor, one peak search per sequence with a half-window W of 2 to
  63, and the coarse offset from the angle between the halves by a shared
  pipelined CORDIC.
- A 16-entry candidate queue that accepts a candidate whole or drops and
  counts it. Each candidate carries a snapshot of the configuration and a
  4-bit generation. A commit discards open searches, as a segment change
  does.
- Per job: reads of the four symbols from the ring, with the FFT window
  advanced 0 to 17 samples into the cyclic prefix and rotated so no phase
  ramp is left, an NCO whose phase runs across the prefixes, a 256-point
  pipelined FFT with fixed scaling that drains on its own, and the 240 SSB
  bins into one of two grid halves while the back end works on the other.
- SSS detection over the 336 hypotheses of the candidate's N_ID^(2) with a
  smoothed PSS channel estimate, a strict normalized test, the fine offset
  and the SSS and coherent powers. DMRS detection of i_bar with eight Gold
  generators, coherent groups of four, a strict normalized test and a margin
  over the second best.
- Endings DETECTED, NO_SSS, NO_DMRS, OVERRUN, TRUNCATED and FLUSHED, records
  in candidate order, segment changes that truncate only the candidates that
  cross them, a flush bounded from the CMD write, and counters that match
  every accepted and dropped candidate to one record or one drop.

The ports, registers, records and every numeric rule are in
[doc/bss_interface.rst](doc/bss_interface.rst), the units in
[doc/bss_design.rst](doc/bss_design.rst) and the verification in
[doc/bss_verification.rst](doc/bss_verification.rst). Software sees the
block through [sw/bss_regs.h](sw/bss_regs.h).

### Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Job engine, candidates back to back with their samples in the ring, 10 % random record backpressure | at most 1,536 cycles a candidate | 1,315 on average, 1,316 at worst | `make test` (top-level test `throughput`) |
| Candidate load, case B (30 kHz, Lmax 8, eight cells at each of the eight SSB positions, one sample per 8 cycles) and case D (120 kHz, Lmax 64, two cells at each of the 64 positions, one sample per 2 cycles), 10 % record backpressure | every candidate gets its record, none dropped, overrun or truncated, every record equal to the model | case B: 68 candidates for 64 cells, 68 records, none dropped, overrun or truncated. Case D: 128 candidates, 128 records (all DETECTED), none dropped, overrun or truncated. Every record equal to the model | `make test` (top-level tests `load_b`, `load_d`) |
| Sensitivity: one cell, AWGN, offset uniform within ±0.45 SCS, timing over odd and even samples, random N_ID and i_bar, Lmax 8, reset thresholds, 1,000 SSBs per point, 0.5 dB grid | 90 % correct detection at −4 dB SNR per SSB subcarrier or lower, the RTL within 0.5 dB of the floating-point model | 90 % at −4.17 dB on the RTL, −4.21 dB on the floating-point model (+0.05 dB), every RTL record equal to the bit-exact model | `make bss-sens` |
| Wrong N_ID or i_bar among DETECTED records, every point of that sweep (−9 to −2 dB) | at most 1 % | 0.31 % at worst (1 of 320 at −6.0 dB), none at every other point | `make bss-sens` |
| False detection, noise only, reset thresholds | at most one DETECTED record in 15,360,000 samples | 0 DETECTED and 0 candidates in 15,360,000 samples | `make bss-fd` |
| All-zero and LSB-only input | no candidate, and no DETECTED record | 0 candidates in 1,000,000 all-zero samples, 0 DETECTED in 1,000,000 LSB-only samples | `make bss-fd` |
| Measurement at 0 dB, 1,000 SSBs | offset within 1 % of the SCS rms, PSS start within ±1 sample in 95 % of DETECTED records | 0.71 % of the SCS rms, 100 % within ±1 sample | `make bss-meas` |
| Retuning: tag changed every 5 ms at 30 kHz (38,400 samples) over 200 segments, 10 dB | every SSB wholly in a segment after the refill DETECTED, every candidate crossing a change TRUNCATED, none lost | 7.68 million samples, 2,009 records (1,800 DETECTED, 199 TRUNCATED, 10 NO_SSS), none dropped or lost, every record equal to the model | `make bss-retune-full` (eight segments in `make test`, test `retune`) |
| Flush with a full candidate queue and the back end running, `m_axis_tready` high | last FLUSHED record within 128 cycles of the CMD write | 38 cycles, 44 with four records already in the record queue | `make test` (top-level tests `flush_full`, `flush_twice`) |
| Record of a single candidate with no later one | without waiting for another candidate | 1,191 cycles after the job's last sample | `make test` (top-level test `latency`) |
| Synthesis of `bss_top`, IHP SG13G2 slow corner, 61.44 MHz, with the SRAM macros | no negative slack | 356,954 cells, 45,962 registers, 6.05 mm², worst setup slack +0.28 ns (the squares of the DMRS group sums), +2.01 ns by the layout estimate | `make synth-bss` |
| Mutants of the SSB units (31 rows drawn across the eight units, one more drawn in place of a row that did not build) | every one killed, at most two waived | 27 killed, 4 proved equivalent by eqy, none waived | `make mutants` |

### Known issues

- Case E (240 kHz SCS) is out of scope: it needs a sample every cycle, twice
  the correlator, and its SSBs come closer together than one job.
- A multipath echo more than W samples after its main path shows as a
  second candidate of the same cell and ends in its own record, and two cells
  of one N_ID^(2) whose peaks lie within W samples show as one.
- The case B load test runs with T_PSS 600 and T_SSS 800 instead of the reset
  values, so that all eight co-timed cells of equal power, which leave each
  other at about −8.5 dB SINR, give candidates. Most of those records end
  NO_DMRS, as the model predicts. It is a scheduling target, and detection
  against the truth is judged by the sensitivity run only.
- The sensitivity margin is small: 92.7 % correct at −4.0 dB on the RTL
  (90 % at −4.17 dB). The reset value of T_DMRS (25500) and the DMRS margin
  over the second best were set with the floating-point model so that the
  wrong-detection share stays under 1 % down to −9 dB.
- A testbench binary built while the RTL was being retimed stopped producing
  records at −8 to −9 dB (the testbench's watchdog fired). A build of the
  committed RTL passes those same files, and all figures above come from it.
- Coverage, formal proofs, the team simulator's runs, the layout, the
  equivalence checks and the gate-level tests of the SSB synchronizer are not
  done yet; they come with its closure. The top-level testbench names its
  cover points in `dv/bss_tb/cover_points.txt` but has no covergroups yet.
- The margin of synthesis is small at the slow corner (+0.28 ns on the
  squares of the DMRS group sums, +2.01 ns by the layout estimate).
- The flush interrupt FLUSH_DONE is checked to be set after the last FLUSHED
  record, not in an exact cycle, and the DROP bit only by a read after the
  traffic drains.

## Building and testing

The continuous-integration entry is `.ci/run`, which installs what it uses and
runs

```
make ci
```

That runs, side by side, for the two released blocks lint, elaboration, the
formal proofs, the Python self test, the unit tests and a top-level smoke
test in the team simulator, coverage (whose runs are the unit and top-level
tests, each also counted as a test) and the mutants, and for the SSB
synchronizer lint, elaboration, the Python self test, its unit and top-level
tests, a short sensitivity run on the RTL and its mutants. Coverage, formal
proofs and the team simulator's runs of the SSB synchronizer come with its
closure. It ends with a line `N passed, M failed`. There and in `make test`,
a test or check that writes no result, for example because its testbench does
not build, counts as failed.
Other targets:

| Target | What it does |
|---|---|
| `make lint`, `make lint-bpd`, `make lint-bss` | Verilator `-Wall` and slang on the shipped build of each block |
| `make test` | unit and top-level tests of the three blocks |
| `make test-bpd`, `make test-bss` | unit and top-level tests of the PDCCH decoder or the SSB synchronizer |
| `make elab`, `make elab-bpd`, `make elab-bss` | the synthesis tool's lint for latches, loops, undriven and multiply driven nets |
| `make synth`, `make synth-bpd`, `make synth-bss` | full-size synthesis for IHP SG13G2 at the slow corner with the SRAM macros |
| `make bss-sens`, `make bss-fd`, `make bss-meas` | the SSB sensitivity, false-detection and measurement targets on the RTL (outside CI; `make bss-sens-quick` is the short version) |
| `make bss-retune-full` | the SSB retuning run over 200 segments (outside CI) |
| `make bler`, `make gain`, `make gain-rtl` | the PBCH error-rate targets (outside CI) |
| `make bpd-md`, `make bpd-fd` | the PDCCH missed and false detection targets (outside CI) |
| `make retarget-full`, `make bpd-retarget-full` | the long retargeting runs (outside CI) |
| `make coverage` | line and branch coverage of the RTL of both blocks and their test plans' cover points, reported per block (`make coverage-pbch`, `make coverage-bpd` for one) |
| `make formal` | the SymbiYosys proofs of both blocks |
| `make mutants` | the one-line RTL mutants of the mutant table, all three blocks |
| `make pnr` | synthesis, place and route of one whole PBCH instance, and the layout check (release check, outside CI) |
| `make gate` | equivalence of the PBCH synthesized and routed netlists, a top-level test on the synthesized netlist, and its reset from unknown values (release check, outside CI) |
| `make pnr-bpd`, `make gate-bpd` | the same two release checks for one whole PDCCH instance (`make eq-synth-bpd`, `eq-pnr-bpd`, `gate-sim-bpd` and `gate-xcheck-bpd` for one part) |

The tools and their versions, and which tool runs each step, are in
[tools/README.rst](tools/README.rst). The scripts need py3gpp 0.6.0 and NumPy
from PyPI. Tests that fail today without failing CI are listed in
`dv/known_issues.txt` (it is empty at present). `make mutants` always
writes its results under `build/mutants`, so with any other `BUILD` it
records a failure after a good run.

`.ci/run` from a clean clone with an empty HOME ended `273 passed, 0 failed`
in 18.2 minutes on the eight cores of the build machine, for the three blocks
together, while equivalence proofs of the PDCCH layout ran beside it.
Coverage of the two released blocks set that time, with the 91 mutants of
all three blocks done after 17.0 minutes and the formal proofs after 13.7.
Pinned to two cores of the same machine, with little else running after its
first 12 minutes, the same tree ended `273 passed, 0 failed` in 53.8 minutes,
with the mutants done after 43.5 minutes and the formal proofs after 38.4, so
coverage set the end there too. An earlier tree took 76.8 minutes on two
cores while a second CI run used the other six, against 98.3 minutes for the
two released blocks alone before the mutant builds moved to -O0 through a
compiler cache.
