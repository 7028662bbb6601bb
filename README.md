# Beysehir-PBCH

Beysehir-PBCH is an eight-context 5G NR PBCH decoder IP. It runs CRC-aided
successive-cancellation list decoding (list size 1 to 8) of the PBCH polar
code (N = 512, K = 56, E = 864), soft-combines up to four 20 ms periods under
timing hypotheses, and recovers the MIB, the full SFN, the half-frame bit and
the SSB index. It runs on one 61.44 MHz clock and targets IHP SG13G2. The RTL
is Verilog-2005 and the testbench class-based SystemVerilog.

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

## Features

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

## Building and testing

The continuous-integration entry is `.ci/run`, which installs what it uses and
runs

```
make ci
```

That runs lint, elaboration, the Python self test, every unit and top-level
test, the same unit tests and a top-level smoke test in the team simulator, and
the mutants of the units whose tests pass, and ends with a line
`N passed, M failed`. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make test` | unit and top-level tests |
| `make elab` | the synthesis tool's lint for latches, loops, undriven and multiply driven nets |
| `make synth` | full-size synthesis for IHP SG13G2 at the slow corner with the SRAM macros |
| `make bler`, `make gain` | the error-rate targets (outside CI) |
| `make coverage` | line and branch coverage of the RTL |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the one-line RTL mutants of the mutant table |

The tools and their versions, and which tool runs each step, are in
[tools/README.rst](tools/README.rst). The scripts need py3gpp 0.6.0 and NumPy
from PyPI.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per single-hypothesis L = 8 job, back-to-back input, 10 % random record backpressure | at most 1,536 | 573 | `make test` (top-level test `throughput`) |
| Block error rate, L = 8, one period: Es/N0 at 10 % BLER against the floating-point CA-SCL reference (min-sum, 2,000 blocks per point, 0.25 dB grid) | within 0.25 dB | −8.78 dB against −8.86 dB, 0.08 dB | `make bler` |
| Four-period combining with unknown SFN, gain at 10 % BLER over one period | at least 4.5 dB | 5.84 dB (−14.71 dB against −8.86 dB), on the bit-exact model with 100 blocks per point also run on the RTL with identical records | `make gain` |
| Synthesis, IHP SG13G2 slow corner, 61.44 MHz, with the SRAM macros | no negative slack | 363,586 cells, 56,668 registers, 6.53 mm², worst setup slack +2.43 ns (0.006 ns by the tool's layout estimate) | `make synth` |
| RTL line and branch coverage | 90 % | 100 % of line points, 99.4 % of branch points | `make coverage` |
| Mutants killed | 30 of 30, at most two waived | 30 of 30, none waived | `make mutants` |

The error-rate figures were measured once on a shared machine. The synthesis
figures are from synthesis alone, since no layout has been run.

## Known issues

These are open. Each has its reason, and `dv/known_issues.txt` lists any test
that fails today without failing CI (it is empty at present).

- `make formal` is not yet part of CI. The last full run gave 16 of 18 tasks
  proved or bounded, and two sequencer tasks (`seq_order_short`,
  `seq_abort_done`) ended undecided. After their depths were changed, every
  task passed, but only in separate runs, and one clean run over the final files
  has not been made. The concurrent SVA copies of the properties in
  `dv/checkers/*_formal_chk.sv` are not yet in the test file lists, so CI does
  not run them.
- Layout has not been run. `make pnr` (synthesis, place and route of one
  instance at the slow and fast corners, equivalence of the routed netlist,
  and the gate-level test from an unknown start) is not written yet, so the
  block is not ready for release.
- The SRAM macros need 0.7 to 1.06 ns of hold at the slow corner. A trial
  timing of a stand-in netlist showed hold violations of up to −1.06 ns into
  the macro pins, which the layout must repair.
- Synthesis meets 61.44 MHz with only 0.006 ns to spare by the tool's own
  layout estimate, on the partial-sum update path of bpb_scd (the schedule
  operation register to the β registers of all eight paths). Registering the
  list's answer before the update would add one cycle per leaf (about 74 cycles
  a pass) and is the planned fix if layout fails there.
- The combining gain was measured on the bit-exact model, with 100 blocks per
  point also run on the RTL and giving identical records, because the full run
  on the RTL would take about two hours on eight cores.
- `make bler-quick` has not been shown to run under three minutes, so CI does
  not run it.
- All-zero LLRs decode as DECODED, because the all-zero word passes CRC-24C
  with a zero start. This follows the specification, but a blanked SSB then
  yields a plausible MIB.
- The sign masks reach bpb_rrc as three full 512-bit vectors (1,536 flip-flops
  in bpb_mask), although bpb_rrc reads eight bits of each per cycle.
- The retargeting test shows no loss, but its traffic is decoder-bound and a
  commit stalls nothing, so it never comes near the 2 % margin. The abort
  deadline is measured from the decoder's `dec_busy`, which is loose when
  another context's pass is running.
- No top-level test yet makes a decoded payload contradict an unfrozen known
  bit. The unit test of bpb_post covers the rejection.
