SSB synchronizer design description
===================================

The SSB synchronizer runs two paths on one clock. The PSS path sees every
sample once, in real time: a half-band filter, a correlator that forms a lag
at every sample for all three PSS sequences, and a peak picker that turns
threshold crossings into candidates. The job path works on one candidate at a
time, out of real time: it reads the candidate's four symbols back from the
sample ring, corrects the coarse offset, transforms them into one half of the
grid buffer, and then detects the SSS and the DMRS on that half while the FFT
fills the other half with the next job. The include file ``rtl/bss_defs.vh``
holds every shared width, field and code named below, and
``rtl/bss_tables.vh`` the constant tables, which ``rtl/gen/gen_bss_tables.py``
writes.

::

                 APB4                                                   irq
                  |                                                      ^
            +----------+  configuration, generation, flush, counters +------+
            | bss_regs |<-------------------------------------------->|      |
            +----------+                                             |      |
    s_axis  +------------+ filtered +---------+ lags +----------+     |      |
    ------->| bss_ingest |--------->| bss_pss |----->| bss_peak |     |      |
            | sample ring|          +---------+      | cand. q. |     |      |
            +------------+                           +----------+     |      |
               ^  | ring reads                  candidates |  ^       |      |
               |  v                                        v  |cordic |      |
            +---------+  grid writes  +----------+  +---------+ |      |      |
            | bss_fft |-------------->| bss_grid |  | bss_seq |----------> m_axis
            +---------+               | 2 halves |  +---------+ |      |
                 ^ jobs               +----------+   |  |       |      |
                 +-----------------------------------+  |  +------------+
                                        |  ^            +->| bss_sss    |
                                        |  +---------------| bss_dmrs   |
                                        +----------------->| bss_cordic |
                                           grid reads      +------------+

Units
-----

==========  ==================================================================
Unit        Work
==========  ==================================================================
bss_regs    APB4 slave, shadow and active configuration, commit check,
            generation, commands, sample time latch, counters, interrupt
bss_ingest  input FIFO, rate errors, sample index and time, segments, the
            sample ring and its port arbitration, the half-band filter
bss_pss     correlator delay line, three times two half correlations and the
            window energy per lag
bss_peak    detection test, three peak searches, coarse offset through the
            CORDIC, candidate creation and the 16-entry candidate queue with
            its truncation marks
bss_cordic  vectoring CORDIC with normalization, pipelined, two clients
bss_seq     candidate issue, grid half ownership, back-end sequencing, flush,
            record assembly, record queue and ``m_axis``
bss_fft     ring reads of a job, overrun and truncation checks, NCO, 256-point
            pipelined FFT, bin selection into the grid
bss_grid    the two grid halves (one 1024 x 32 macro each) and their ownership
            multiplexers
bss_sss     PSS channel estimate, SSS correlation over 336 hypotheses, SSS
            test, fine offset, SSS and coherent power
bss_dmrs    eight Gold generators, DMRS correlation in groups of four, best
            and second best, DMRS test
bss_compress  metric compression to 16 bits, combinational
bss_top     instances and wiring only
==========  ==================================================================

Signals between units
---------------------

Every unit has ``clk`` and ``rst_n``. Buses named with a ``BSS_`` width are
packed as ``rtl/bss_defs.vh`` lays them out. A pulse is high for one cycle.
Per-sequence buses carry sequence u in bits W·u + W − 1 : W·u, and a complex
value carries its real part in the low half.

bss_ingest
~~~~~~~~~~

==============  ====  =====  =================================================
Signal          Dir   Width  Meaning
==============  ====  =====  =================================================
s_axis_*        in    \      sample stream of the top
cfg_gen         in    4      active generation, stamped on each sample
hb_valid        out   1      filtered sample, at most one every two cycles
hb_data         out   20     y(n), imaginary part in 19:10
hb_index        out   32     n
hb_restart      out   1      n is the first sample of a segment
hb_gen          out   4      generation stamped on sample n
hb_tag          out   4      segment tag of sample n
ring_rd_req     in    1      read request of ``bss_fft``
ring_rd_addr    in    11     word address, sample s sits in word (s mod 4096)
                             >> 1, lane s mod 2 (lane 0 in bits 31:0)
ring_rd_gnt     out   1      request taken in this cycle
ring_rd_valid   out   1      data of a granted read, two cycles after the grant
ring_rd_data    out   64     two samples
ring_count      out   32     samples 0 to ring_count − 1 are in the ring
sample_count    out   32     samples accepted, low 32 bits of the sample time
seg_change      out   1      pulse: a segment starts at seg_start
seg_start       out   32     index of the first sample of the newest segment
sample_time     out   48     samples accepted since reset
ev_sample       out   1      pulse per accepted sample
ev_rate_err     out   1      stalled cycle, tvalid high and tready low
ev_segment      out   1      pulse when the first sample of a segment is
                             accepted (not for the first after reset)
==============  ====  =====  =================================================

The ring takes a write when both samples of a word have left the FIFO, or
the even sample alone when its partner has not come 8 cycles after it left
the FIFO (the whole word is written, and the odd lane is written again with
its sample later). After reset the
words that hold samples −12 to −1 are written with zeros before any read is
granted, so the window of the earliest candidate reads zeros there. Writes
have priority over reads on the macro port. ``seg_change`` pulses no later
than the ring write that holds sample ``seg_start``, so no job can have read
that sample when it sees the pulse.

bss_pss
~~~~~~~

==============  ====  =====  =================================================
Signal          Dir   Width  Meaning
==============  ====  =====  =================================================
hb_*            in    \      from ``bss_ingest``
corr_valid      out   1      one lag
corr_index      out   32     n
corr_tested     out   1      n is at least 264 samples into its segment
corr_restart    out   1      n is the first sample of a segment
corr_gen        out   4      generation of sample n
corr_tag        out   4      segment tag of sample n
corr_c1         out   114    C1 of u = 0 to 2, 38 bits each (19 per part)
corr_c2         out   114    C2, same layout
corr_energy     out   27     E(n)
==============  ====  =====  =================================================

bss_peak
~~~~~~~~

==============  ====  =========  =============================================
Signal          Dir   Width      Meaning
==============  ====  =========  =============================================
corr_*          in    \          from ``bss_pss``
cfg_active      in    CFG_W      active configuration
cfg_gen         in    4          active generation
cordic_valid    out   1          CORDIC request, client A, always taken
cordic_x        out   40         P.re
cordic_y        out   40         P.im
cordic_done     in    1          result of the oldest client A request
cordic_angle    in    16         angle
seg_change      in    1          from ``bss_ingest``, marks queued candidates
seg_start       in    32
cand_valid      out   1          head of the candidate queue
cand_ready      in    1          head taken
cand_data       out   CAND_W     candidate descriptor
cand_level      out   5          candidates queued
ev_cand         out   1          pulse: a candidate entered the queue
ev_drop         out   1          pulse: a candidate was dropped
==============  ====  =========  =============================================

When a lag's generation stamp differs from the previous lag's,
``bss_peak`` loads the active configuration and generation with that lag and
keeps them for the following lags of the same stamp. The truncation mark of a
queued candidate is set in the cycle of ``seg_change`` when seg_start − w ≤
1077, and a candidate of an earlier lag than the newest segment start is
checked the same way when it enters the queue.

bss_cordic
~~~~~~~~~~

==============  ====  =====  =================================================
Signal          Dir   Width  Meaning
==============  ====  =====  =================================================
a_valid         in    1      client A request (``bss_peak``), always taken
a_x, a_y        in    40     vector
a_done          out   1      client A result
b_valid         in    1      client B request (``bss_sss``)
b_ready         out   1      client B taken, low while a_valid is high
b_x, b_y        in    40     vector
b_done          out   1      client B result
angle           out   16     angle of the request that is done
==============  ====  =====  =================================================

The latency from request to done is fixed (``BSS_CORDIC_LAT`` in the unit)
and requests can come every cycle.

bss_seq
~~~~~~~

==============  ====  =========  =============================================
Signal          Dir   Width      Meaning
==============  ====  =========  =============================================
cand_valid      in    1          from ``bss_peak``
cand_ready      out   1
cand_data       in    CAND_W
cand_level      in    5
seg_change      in    1          marks a candidate held in ``bss_seq``
seg_start       in    32
flush_req       in    1          pulse from ``bss_regs``
job_valid       out   1          job for ``bss_fft``
job_ready       in    1
job_data        out   JOB_W      job descriptor
fft_flush       out   1          pulse: end the running FFT job FLUSHED
fft_done        in    1          pulse: the running FFT job ended
fft_status      in    2          its ending (``BSS_FFT_*``)
grid_owner0     out   2          owner of half 0 (``BSS_OWNER_*``)
grid_owner1     out   2          owner of half 1
sss_start       out   1          pulse, with the four below
sss_half        out   1
sss_nid2        out   2
sss_t_sss       out   16
sss_abort       out   1          pulse: stop, no done follows
sss_done        in    1          pulse with the result
sss_result      in    SSS_RES_W
dmrs_start      out   1          pulse, with the three below
dmrs_half       out   1
dmrs_nid        out   10
dmrs_t_dmrs     out   16
dmrs_abort      out   1          pulse: stop, no done follows
dmrs_done       in    1
dmrs_result     in    DMRS_RES_W
m_axis_*        out   \          record stream of the top
ev_record       out   1          pulse in the cycle after a record's last beat
ev_status       out   3          its status
ev_flush_done   out   1          pulse: a flush has ended
flushing        out   1          a flush is in progress
busy            out   1          a job is running
==============  ====  =========  =============================================

bss_fft
~~~~~~~

==============  ====  =======  ===============================================
Signal          Dir   Width    Meaning
==============  ====  =======  ===============================================
job_valid       in    1        from ``bss_seq``
job_ready       out   1        high when idle
job_data        in    JOB_W
flush           in    1        pulse: end the running job FLUSHED
done            out   1        pulse: the job ended, all its bins written
status          out   2        ``BSS_FFT_*``
ring_rd_*       \     \        read port of ``bss_ingest``
ring_count      in    32
sample_count    in    32
seg_change      in    1
seg_start       in    32
grid_wr_en      out   1        bin write
grid_wr_half    out   1
grid_wr_addr    out   10       256 l + k
grid_wr_data    out   32       Y_l(k), imaginary part in 31:16
==============  ====  =======  ===============================================

A job that ends OVERRUN, TRUNCATED or FLUSHED may leave its half partly
written. ``done`` comes only when no write of the job is still in flight.

bss_grid
~~~~~~~~

==============  ====  =====  =================================================
Signal          Dir   Width  Meaning
==============  ====  =====  =================================================
grid_owner0/1   in    2      from ``bss_seq``
fft_wr_*        in    \      from ``bss_fft``, taken by the half it names if
                             that half's owner is the FFT
sss_rd_en       in    1      read, by the half it names if owned by the SSS
sss_rd_half     in    1
sss_rd_addr     in    10
sss_rd_data     out   32     two cycles after sss_rd_en
dmrs_rd_*       \     \      as sss_rd_*, for the owner DMRS
==============  ====  =====  =================================================

bss_sss and bss_dmrs
~~~~~~~~~~~~~~~~~~~~

==============  ====  =========  =============================================
Signal          Dir   Width      Meaning
==============  ====  =========  =============================================
start           in    1          pulse with half, N_ID2 (or N_ID) and the
                                 threshold
abort           in    1          pulse: back to idle within 4 cycles, no done
done            out   1          pulse with result
result          out   RES_W      ``BSS_SSS_*`` or ``BSS_DMRS_*``
rd_en           out   1          grid read
rd_half         out   1
rd_addr         out   10
rd_data         in    32         two cycles after rd_en
cordic_*        \     \          ``bss_sss`` only, client B of ``bss_cordic``
==============  ====  =========  =============================================

bss_regs
~~~~~~~~

==============  ====  =========  =============================================
Signal          Dir   Width      Meaning
==============  ====  =========  =============================================
APB4, irq       \     \          of the top
cfg_active      out   CFG_W      active configuration
cfg_gen         out   4          active generation
flush_req       out   1          pulse in the cycle after a FLUSH write
sample_time     in    48         from ``bss_ingest``
ev_*            in    \          counter events of the units above
cand_level      in    5          for STATUS
flushing, busy  in    1          for STATUS
==============  ====  =========  =============================================

Unit descriptions
-----------------

Input and ring
~~~~~~~~~~~~~~

``bss_ingest`` stamps each accepted sample with its segment flag, tag and
generation as it enters the 4-entry FIFO. The FIFO drains whenever it holds a
sample, but never in two cycles in a row, which is the pace the correlator
needs. The 48-bit sample time is split into a 4-bit low part stepped by the
handshake and a high part that loads a successor computed a cycle ahead, so
the increment never sits on the tvalid path. The half-band filter pre-adds
the symmetric taps, multiplies by the constants and rounds in three stages.
The first sample of a segment clears its delay line. Sample pairs go to the
ring in the cycle after the odd sample leaves the FIFO, and ``ring_count``
follows one cycle later. A sample reaches ``hb_valid`` 5 cycles after its
acceptance (11 with the FIFO full), and the ring write 2 to 8 cycles after
the acceptance of the odd sample of its pair.

Correlator
~~~~~~~~~~

``bss_pss`` keeps the 255 filtered samples in a shift register and hides the
positions older than the segment start with a 9-bit age counter instead of
clearing them. Each of the six adder trees (three sequences, two halves)
computes the fixed sum of qr·a + qi·b over its 64 taps. In the first cycle of
a sample a and b are the real and imaginary parts, which gives the real part
of the half correlation, and in the second cycle they are the imaginary and
the inverted real parts, which gives the imaginary part. The taps never
change between the cycles, so there is no multiplexer per term, only the swap
of the inputs. A negative tap inverts its term instead of negating it, and a
per-tree constant at the root adds back the missing ones. The trees are
registered after four of their seven levels and at the root. The energy is a
running sum of the newest square less the square that leaves the window.
Outputs follow their sample by exactly 4 cycles. The unit holds about 6,300
flops, 5,100 of them in the delay line, and 622 tree adders.

Peak picker and CORDIC
~~~~~~~~~~~~~~~~~~~~~~

``bss_peak`` decides each lag's three searches two cycles after the lag.
Reports go to one slot per sequence and from there, through a 16-entry
wait buffer, to client A of the CORDIC, one a cycle. When the angle returns
17 cycles later the candidate is built and enters the 16-entry queue or is
dropped. A lag at cycle t gives its first candidate at t + 22 and the second
and third of the same lag at t + 23 and t + 24. The window compares take the
11 low bits of the index difference and check the high part against a value
registered a cycle earlier. Segment changes mark the
queued candidates, those waiting for the CORDIC and those in it.

``bss_cordic`` normalizes its 40-bit inputs, folds the left half plane and
runs the 14 micro-rotations one a stage, with a fixed latency of 17 cycles and
one request a cycle. Two rotations a stage did not meet the clock, because the
second one waits for the sign of the first.

Job front end
~~~~~~~~~~~~~

``bss_fft`` computes the next ring word one cycle ahead, keeps four words in
a buffer and unpacks one sample a cycle. The age of the next read against
the sample count, and its distance below the ring count, are kept one cycle
ahead from registered copies of both counts, so no 32-bit subtract sits on
the request path. It unpacks the samples in the rotated window order with its
offset from the window start. The NCO takes 5 cycles. Stages 0 to 5 of the
radix-2 delay-feedback FFT take three cycles each (butterfly, the four
twiddle products, their sums), and stages 6 and 7, whose twiddles are only 1
and −j, take two. To keep the first stage's line at 128 × 32 bits, that
stage stores the 16-bit inputs and then its rounded sums and sends the
differences on at once, so each symbol's second half-block leaves first and
the bin writer undoes the order. After the last symbol the unit feeds zeros
until every bin is written, so no later job is needed. A job takes about 1,310
cycles from acceptance to ``done`` with every sample in the ring and a ring
write every four cycles, so jobs follow each other about that far apart.

Back end
~~~~~~~~

``bss_sss`` interleaves the reads of symbols 0 and 2, forms the five-tap
estimate and Z, and writes Z into a 256 × 32 two-port macro. The correlation
runs as 112 accumulators over three passes, one for each value of
⌊N1/112⌋, and each pass drains two hypotheses a cycle into the running best.
The three passes end 265, 394 and 521 cycles after the start, the test is
decided at 584, and a passed test ends after the coherent pass at 723 cycles.
``bss_dmrs`` runs eight unchanged PBCH Gold generators, one per i_bar, reads
the 144 DMRS REs in sequence order, one a cycle, and ends 162 cycles after its
start. A job's back end therefore takes at most 885 cycles, inside the FFT
time of the next job. A flush gives the half back to the FFT at the same edge
that raises the unit's abort. Each unit therefore masks its read enable with
the abort, which keeps it from reading the half in that cycle.

Sequencer and registers
~~~~~~~~~~~~~~~~~~~~~~~

``bss_seq`` keeps one track per grid half, from a job's issue until its record
enters the record queue, so at most two jobs are in flight and records stay
in candidate order. A candidate that ends without a job waits in the hold
register until every older record is built. A stopped FFT job gets its record
at once and the FFT's later ``done`` is dropped, so the flush bound does not
depend on the FFT drain. A candidate becomes a job 2 cycles after it is taken,
an FFT ending reaches the SSS 2 cycles later, and the DMRS starts 1 cycle after
the SSS ends. The worst flush (four records queued and 19 to end) sent its
last FLUSHED record 45 cycles after the CMD write in the unit test.

``bss_regs`` answers every access without wait states and holds ``pready``
low in reset, where the access decode is gated off. A commit's active copy
and generation are visible from the cycle after the write. A counter clear is
registered and applied at the end of the cycle after the CMD write, so the
APB inputs never reach the 352 counter bits within one cycle. Each counter
then loads the sum of its events in the write cycle and the cycle after. APB
puts a setup phase between two access phases, so no read falls in that cycle
and every read returns the value that an immediate clear would give.

Budgets
-------

A job takes 1,024 FFT input cycles, two reads a word, so the ring port
carries one read every two cycles of a job and one write every four cycles
at the case D rate. The back end of a job (SSS then DMRS) must end before the
FFT of the next job, about 1,100 cycles. The record queue holds four records,
so a flush sends at most 4 + 19 records (16 queued candidates, the one
the sequencer holds, a job in the FFT and one in the back end), 46 beats,
well inside the 128-cycle bound.

Synthesis
---------

``make synth-bss`` synthesizes and times the whole ``bss_top`` with its SRAM
macros at the slow corner (1.08 V, 125 °C) and 61.44 MHz, with the
constraints of ``syn/bss_top.sdc``. Synthesis builds wide adders as ripple
chains unless a path needs more, so the long arithmetic is split into
stages: accumulators in halves with a registered carry, threshold products
in partial products summed a cycle later, window compares on 11 low bits
with the high part registered, the ring read distances kept a cycle ahead,
and one CORDIC rotation a stage. The last run gave:

=====================  ==================================================
Figure                 Value
=====================  ==================================================
Cells                  356,954
Registers              45,962
Area                   6.05 mm² (standard cells and the four SRAM macros)
Worst setup slack      +0.28 ns, ``u_dmrs.g_im_reg`` to
                       ``u_dmrs.sq_im_reg[7][38]``
Total negative slack   0 ns
=====================  ==================================================

The worst paths are the squares of the DMRS group sums and of the SSS
window sums that make up the coherent power, each a multiplier between two
registers. The layout estimate puts the worst path elsewhere, in an FFT
stage, with 2.01 ns to spare. Synthesis spends the time that its estimate
shows as spare on area, so a change in one unit can move the worst path to
another.

The FFT read unit selects the window base of its two 32-bit ring distances
with a register, which points at the job port while no job runs and at its
own copy once one does. The start pulse is decoded from the FFT state late
in the cycle, and it would otherwise drive the select of both subtractions.
The coarse offset in ``bss_peak`` splits each C1 part into a signed high
half and an unsigned low half of 9 bits. Each product register holds the two
products of one half, and the halves are joined in the sum a cycle later.
The APB inputs arrive at 30 % of the period and reach no counter of
``bss_regs``, because the counter clear is taken from a register.

Synthesis holds 160 register bits at a constant. They are kept on purpose:
the low bits of the CORDIC angle registers, fixed by the angle table whatever
the rotation signs; the twiddle registers of FFT stages 4 to 7, which share
the stage module and its table with the other stages; the top exponent bit of
the compressed metrics, which the record layout reserves and narrower
metrics never set; the reserved bits of beat 0 in the record queue, which
stores whole beats; and the reserved bits of the active CFG word, which
CFG_ACT reads back whole. Bits that were constant by design (a CORDIC angle
start that is only 0 or π, unused normalizer padding, threshold bounds wider
than needed, an always-even counter, a slot field equal to the slot index,
and the zero product bits of the half-band taps 512 and 2) were removed.

