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

The bound checkers in ``dv/checkers/`` carry the handshake, FIFO and invariant
assertions of every unit, among them one record per accepted job, no record
with a generation other than its job's, and the sorter keeping the L smallest
metrics. They run in every unit and top-level test.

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
the passing runs. Only points in ``rtl/`` count. A point is covered when any
instance of its module hit it in any passing run. The target fails when lines
or branches fall under 90 %, when a build or a run fails, or when a coverage
or waiver file can't be read.

``dv/coverage_waivers.txt`` names each excluded point and its reason. A waiver
that matches no point, or a waived point that is hit, fails the target. Six
RTL points are waived, all case defaults that can't be reached by construction
(for example codes 5 to 7 of ``half_state_reg`` in ``bpb_seq``).

In the last full run (``make coverage``) every RTL file reached all its line
points, 670 of 670 in total, and 483 of 486 branch points (99.4 %). The three branch arms never taken are in the sequencer: the older
channel-buffer half is never picked while full, the load side never sees its
marked job end in the cycle after its turn, and it never waits for a replay
in its start state, because the previous load always finishes after its
replay.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks in ``formal/`` at small sizes and
prints each as proved, bounded to a depth, failed or undecided. An undecided
or timed-out task fails the target. In the last run the record queue (nothing
lost or duplicated, push order kept), the slot ownership, counters and store
clears of bpb_regs, the framing of bpb_ingest and the invariant of the list
sorter were proved. The sorter's candidate, rank, metric and bit properties
were bounded to depth 4, and the sequencer's record, stream, order, abort and
progress properties to depths 12 to 32. In the last full run two sequencer
tasks, ``seq_order_short`` and ``seq_abort_done``, ended undecided. After
their depths were changed, every task passed, but only in separate runs, and
one clean run over the final files has not been made. The target is not
yet part of CI, and the concurrent copies of the properties in
``dv/checkers/*_formal_chk.sv`` are not yet bound into any simulation.

What was not run
----------------

Gate-level simulation, equivalence checking and place and route have not been
run yet. The synthesized netlist has only been timed by synthesis.
