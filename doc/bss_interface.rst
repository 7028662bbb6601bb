SSB synchronizer interface specification
========================================

The SSB synchronizer (``bss_top``) finds the SS/PBCH blocks of the cells on
one NR carrier. An upstream channel filter streams complex baseband samples
centred on one SSB raster point, at 256 samples per useful OFDM symbol. The
block correlates the stream against the three PSS sequences at every sample,
and every PSS peak above the threshold becomes a candidate. For each candidate
the block reads the four SSB symbols back from a sample ring, removes the
coarse frequency offset, transforms them, finds N\ :sub:`ID`\ :sup:`(1)` from
the SSS and the SSB index bits from the PBCH DMRS. Every accepted candidate
ends in exactly one two-beat record. The block is independent of the PBCH and
PDCCH decoders and shares no port or register with them.

This document fixes everything that can be seen at the ports and registers,
and every width, rounding, saturation and tie-break of the signal processing,
so that a transaction-level model written from it predicts every record bit
for bit. Where two requests can meet on one resource, the outcome is given, or
the order is stated to be free.

There is one clock (``clk``, 61.44 MHz) and one synchronous, active-low reset
(``rst_n``).

Ports
-----

==================  =====  =====  ===================================================
Port                Dir    Width  Description
==================  =====  =====  ===================================================
clk                 in     1      clock
rst_n               in     1      synchronous reset, active low
s_axis_tvalid       in     1      sample valid
s_axis_tready       out    1      sample accepted when high with tvalid
s_axis_tdata        in     32     I in 15:0, Q in 31:16, two's complement
s_axis_tuser        in     4      segment tag
m_axis_tvalid       out    1      record beat valid
m_axis_tready       in     1      record beat taken when high with tvalid
m_axis_tdata        out    128    record beat
m_axis_tlast        out    1      high on the second beat of a record
psel                in     1      APB4 select
penable             in     1      APB4 enable
pwrite              in     1      APB4 write
paddr               in     12     APB4 byte address, bits 1:0 ignored
pwdata              in     32     APB4 write data
pstrb               in     4      APB4 write strobes
pprot               in     3      APB4 protection, ignored
prdata              out    32     APB4 read data
pready              out    1      APB4 ready, low in reset
pslverr             out    1      APB4 error
irq                 out    1      interrupt, level, active high
==================  =====  =====  ===================================================

Reset
~~~~~

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and
``irq`` are low and ``prdata`` and ``pslverr`` are zero, so no port accepts a
transfer and no APB access completes. An APB access held through a reset
completes in the first cycle after ``rst_n`` rises, on the reset state. A read
then returns the reset value (0x0009_0872 for CFG), and a write takes effect
as any write in that cycle. Reset ends every candidate and job without a
record, empties the input FIFO, the candidate queue and the record queue,
returns every register to its reset value and the sample time to zero. The
first sample accepted after reset has sample index 0 and starts a segment.
Every port accepts a transfer in the first cycle after ``rst_n`` rises.

Sample input
------------

Samples lie on the SSB grid: 256 samples per useful symbol, so 3.84, 7.68 and
30.72 Msps at 15, 30 and 120 kHz SCS, or 16, 8 and 2 cycles per sample. SSB
subcarrier k (0 to 239) sits at FFT bin k − 120, so the SSB reference point is
at DC. Cases A to D are supported with Lmax 4, 8 and 64. Case E (240 kHz
SCS) would need a sample every cycle and is out of scope.

The block sustains one sample every two cycles without limit. Samples enter a
4-entry FIFO. ``s_axis_tready`` is low only in reset and while the FIFO is
full, which happens only when samples come faster than one every two cycles.
Every cycle out of reset with ``s_axis_tvalid`` high and ``s_axis_tready`` low
adds one to CNT_RATE_ERR and sets IRQ bit RATE_ERR. No accepted sample is ever
lost.

Each accepted sample gets the next sample index. The 48-bit sample time is
the count of samples accepted since reset, so a sample's index is the sample
time before it. Records carry the low 32 bits of sample indices, and every
index comparison in this document is on 32-bit indices modulo 2\ :sup:`32`.

A sample whose ``s_axis_tuser`` differs from the previous accepted sample's
starts a new segment. This is how firmware marks a retune. CNT_SEGMENTS
counts these changes (the first sample after reset starts a segment without
counting). Segments affect the PSS path and the jobs as described below.

The figures of the README hold for an input whose complex rms (signal plus
noise, √(E|I|² + E|Q|²)) lies between 2\ :sup:`8` and 2\ :sup:`12` LSB.
Outside that range the block works as specified but saturation or rounding
costs sensitivity.

PSS path
--------

Half-band filter
~~~~~~~~~~~~~~~~

Every accepted sample x(n) = I + jQ is filtered by the 11-tap half-band
filter h(0..10) = (2, 0, −45, 0, 299, 512, 299, 0, −45, 0, 2), the same for I
and Q::

    acc(n)  = sum over j = 0..10 of h(j) · x(n − j)
    y(n)    = sat10((acc(n) + 2^14) >> 15)

``>>`` is an arithmetic shift of two's complement values (a floor), and
``satB`` clamps to the B-bit signed range, here −512 to 511, per part. Samples
before the first sample of the current segment count as zero in the sum.
y(n) is the correlator input of sample n.

Correlator
~~~~~~~~~~

For each N\ :sub:`ID`\ :sup:`(2)` = u in 0 to 2 there are 128 complex taps
q\ :sub:`u`\ (k), each part in −3 to 3. They are the PSS useful part as the
half-band filter passes it, taken at every other sample of the 256-point grid
and quantized, with a tap energy of 764 to 767. Their loss against an
unquantized correlation with the filtered PSS is 0.11 to 0.13 dB, and the
filter costs about 0.4 dB against a correlation over all 256 unfiltered
samples (both in white noise).

The taps of one sequence form a 768-bit word. Bits 6k+2:6k hold the real part
and bits 6k+5:6k+3 the imaginary part of q\ :sub:`u`\ (k), both two's
complement. The words are given in hex with the most significant digit first,
so q\ :sub:`u`\ (127) comes first and q\ :sub:`u`\ (0) last::

    N_ID2 = 0  492491151e97c2e3 5728bffdebb47a2b 8a7739fe48342c29 29814e37ebc83761
               58396fc17c11c0c7 ddfae072e8048547 d78058ec720a5cd4 401c1bc13f6fa815
               6f787cef7e168e99 402f7826ff97648e 8ac4b28d3fbeb7f5 e4372b1171cb2c80

    N_ID2 = 1  1b12be419602c424 96370a32c02fee45 2fefa494f25d16b0 3f91c5e87e331b8c
               93e31c05073a37f6 81c8efaa42c46f87 38644264a2f81d83 5761304541123348
               81932072851c9fd0 ab1dd2cf965f3f2c 5e3c2412610f76c8 2442a29c0ee91187

    N_ID2 = 2  c4647bc90fa8c4ee 46c3ec0f5512cf7b e37920229f458dfe 14e7f8d95457552f
               c0eff176fbfc921c f2fa296c00795203 e35b80436e8aeff1 f248f39614f2c03f
               2d77c75588bfe14e 5e8c6fe82e09f4eb bfef1d7f40e40627 e4583b048bc46440

For example, the word of N\ :sub:`ID`\ :sup:`(2)` = 1 ends in hex 87, so
q\ :sub:`1`\ (0) = −1.

At every sample n, the lag n, the block forms the two half correlations and
the window energy of the 128 filtered samples two apart that end at n::

    C1_u(n) = sum over k = 0..63   of y(n − 254 + 2k) · conj(q_u(k))
    C2_u(n) = sum over k = 64..127 of y(n − 254 + 2k) · conj(q_u(k))
    E(n)    = sum over k = 0..127  of |y(n − 254 + 2k)|^2
    M_u(n)  = |C1_u(n)|^2 + |C2_u(n)|^2

All of these are exact integers (C1 and C2 fit 19 bits signed per part, M 39
bits, E 27 bits). Because a lag is formed at every sample, a PSS that starts
on an odd sample is matched as exactly as one that starts on an even sample.

Lag n is tested only when n lies at least 264 samples after the first sample
of its segment, so that all 265 samples that reach it belong to the segment.
For a PSS whose first useful sample is p, the largest metric is expected at
lag n = p + 259 (254 for the correlator span and 5 for the filter delay), and
the candidate reports p = n − 259 as its timing.

Detection test
~~~~~~~~~~~~~~

A lag n passes for u when all of these hold under the configuration that
applies to the lag (see Configuration):

* the block is enabled and bit u of the N\ :sub:`ID`\ :sup:`(2)` mask is set,
* E(n) ≥ 256,
* 16 · M\ :sub:`u`\ (n) > T\ :sub:`pss` · E(n), with T\ :sub:`pss` the 16-bit
  register value (4 fractional bits).

In noise alone M/E is about 2.99 · (X1 + X2) with X1, X2 exponential of mean
1, so T\ :sub:`pss` = 47.9 τ sets a test P(X1 + X2 > τ) = e\ :sup:`−τ` (1 +
τ) per lag and sequence. The reset value 960 is τ ≈ 20.

Peak search
~~~~~~~~~~~

Each sequence u has its own search, independent of the others. A search is
either closed or open with a best lag b, its metric M\ :sub:`u`\ (b), and the
lag values at b. Lag by lag, for each u:

1. If the lag restarts the searches (it is the first lag of a new segment,
   or its generation differs from the previous lag's), every open search is
   discarded without a candidate and without counting.
2. If the search is closed and the lag passes, it opens with b = n.
3. If the search is open and the lag passes with M\ :sub:`u`\ (n) > M\
   :sub:`u`\ (b) (strictly), b becomes n.
4. If the search is open and n = b + W, the search reports a candidate for b
   and closes. This happens after step 3, so a larger metric at b + W
   replaces b instead.

So a candidate is the largest passing metric, the earliest of equal ones, with
no larger passing metric within W lags after it, reported W lags after it.
Two cells of one sequence whose peaks lie within W lags show as one
candidate. A multipath echo more than W lags after its main path shows as a
second candidate of the same cell, and ends in its own record. An untested
lag (disabled, masked, or too close to a segment start) is neither a pass nor
a report, and a lag that does not pass still counts toward b + W.

Coarse frequency offset
~~~~~~~~~~~~~~~~~~~~~~~

The two halves of the PSS lie 128 samples apart, so an offset of f SCS turns
C2 against C1 by π f. The coarse offset is::

    P = C2_u(b) · conj(C1_u(b))
    coarse = cordic(P.re, P.im)

in units of 2\ :sup:`−15` SCS, so its range is −1 to 1 − 2\ :sup:`−15` SCS.

CORDIC
~~~~~~

``cordic(X, Y)`` gives the angle of X + jY as a 16-bit signed value with π =
2\ :sup:`15`. The inputs are signed integers of up to 40 bits.

1. If X = 0 and Y = 0, the angle is 0.
2. Normalization: s is the smallest s ≥ 0 for which both X >> s and Y >> s
   lie in −2\ :sup:`13` to 2\ :sup:`13` − 1. x = X >> s, y = Y >> s.
3. Half plane: if x < 0 then x = −x, y = −y, z = −2\ :sup:`15` (that is π in
   16-bit arithmetic), else z = 0.
4. For i = 0 to 13, with a\ :sub:`i` = ``BSS_ATANi`` = round(atan(2\
   :sup:`−i`) · 2\ :sup:`15` / π) = 8192, 4836, 2555, 1297, 651, 326, 163, 81,
   41, 20, 10, 5, 3, 1: if y ≥ 0 then (x, y, z) = (x + (y >> i), y − (x >> i),
   z + a\ :sub:`i`), else (x, y, z) = (x − (y >> i), y + (x >> i), z − a\
   :sub:`i`), with both right sides using the old x and y.
5. The angle is z modulo 2\ :sup:`16`, as a signed value.

x and y never leave 18 bits signed.

Candidates
~~~~~~~~~~

A report creates a candidate with the fields below, in the cycle the
candidate enters the candidate queue. When two or three sequences report at one
lag, their candidates enter the queue in increasing order of N\ :sub:`ID`\
:sup:`(2)`. The queue holds 16 candidates. When it
is full the candidate is dropped: CNT_DROP counts it and IRQ bit DROP is set,
and nothing else of it remains. Otherwise CNT_CAND counts it and it will end
in exactly one record.

===============  ================================================================
Field            Value
===============  ================================================================
N_ID2            u
timing           p = b − 259, the index of the first useful PSS sample
coarse           coarse frequency offset
PSS metric       M\ :sub:`u`\ (b), compressed
PSS energy       E(b), compressed
snapshot         Lmax, advance a, T\ :sub:`sss`, T\ :sub:`dmrs` and the generation
                 of the configuration that applied to lag b
segment tag      tuser of the segment of lag b
number           count of candidates accepted since reset, modulo 2\ :sup:`16`,
                 starting at 0
===============  ================================================================

The window start of a candidate is w = p − a. Its job reads samples w to w +
1077.

Compressed metrics
~~~~~~~~~~~~~~~~~~

Metrics leave the block as 16 bits: exponent e in 15:10 and mantissa m in
9:0, where e is the smallest e ≥ 0 with v >> e < 2\ :sup:`10` and m = v >>
e. The value is about m · 2\ :sup:`e`, and exactly v when v < 1024.

Jobs
----

Candidates are taken from the queue in order, one job each. A job runs on the
candidate's snapshot, whatever has been committed since.

Symbol windows
~~~~~~~~~~~~~~

Symbol l (0 to 3: PSS, PBCH, SSS with PBCH, PBCH) of the SSB starts its useful
part at u\ :sub:`l` = p + 274 l. The window of symbol l is advanced a samples
into the cyclic prefix, and fed to the FFT rotated so that the estimated
symbol start is FFT input 0::

    FFT input i of symbol l = sample  u_l − a + ((i + a) mod 256),  i = 0..255

The samples taken from the prefix therefore go last. Because the window is
rotated back, the advance leaves no phase ramp across the bins, and the DMRS
groups stay coherent at any advance.

Frequency correction
~~~~~~~~~~~~~~~~~~~~

Each sample s of a job, with s its index, is turned back by an NCO whose phase
runs on across the skipped prefixes::

    phi(s)  = (coarse · (s − w)) mod 2^23        (one turn = 2^23)
    idx     = ((phi(s) + 2^12) >> 13) mod 1024
    c       = round(16384 · cos(2 pi idx / 1024))
    d       = round(16384 · sin(2 pi idx / 1024))
    v.re    = sat16((x.re · c + x.im · d + 2^13) >> 14)
    v.im    = sat16((x.im · c − x.re · d + 2^13) >> 14)

round is to the nearest integer, halves away from zero. The quarter table
``bss_nco_sin`` gives d for idx 0 to 256, and symmetry gives the rest
exactly: sin(2π idx/1024) for idx in 257 to 511 is the table at 512 − idx, for
512 to 1023 the negative of the value at idx − 512, and cos at idx is sin at
(idx + 256) mod 1024.

FFT
~~~

Each symbol's 256 corrected samples v(i) go through a 256-point radix-2
decimation-in-frequency FFT of eight stages, computed exactly as follows. Let
z = v, with 18-bit signed parts. For stage t = 0 to 7, with span h = 128 >>
t, for every block start g = 0, 2h, 4h, ... and every j in 0 to h − 1, with a
= z(g + j) and b = z(g + j + h)::

    z(g + j)     = ((a + b) + 1) >> 1                  per part
    e            = a − b
    w            = W(j · 2^t)                            twiddle, Q14
    z(g + j + h).re = (e.re · w.re − e.im · w.im + 2^14) >> 15
    z(g + j + h).im = (e.re · w.im + e.im · w.re + 2^14) >> 15

W(m) = round(16384 · cos(2π m/256)) − j round(16384 · sin(2π m/256)), listed
as ``bss_twiddle`` (W(0) = 16384 exactly). After stage 7, bin K (K = 0 to 255)
is z(bitrev8(K)), equal to (1/256) Σ v(i) e\ :sup:`−j2πiK/256` up to
rounding. No stage can overflow 18 bits. SSB subcarrier k of symbol l is Y\
:sub:`l`\ (k) = sat16(bin (k − 120) mod 256), per part, for k = 0 to 239.

SSS detection
~~~~~~~~~~~~~

The PSS and SSS occupy subcarriers 56 to 182. For n = 0 to 126, with d\
:sub:`PSS` and d\ :sub:`SSS` the TS 38.211 section 7.4.2 sequences::

    h(n)    = Y0(56 + n) · d_PSS(n; N_ID2)                         raw estimate
    hs(n)   = sum over j = −2..2, 0 <= n + j <= 126, of h(n + j)    smoothed
    Z(n)    = sat16((Y2(56 + n) · conj(hs(n))) >> 7)                per part
    A(N1)   = sum over n of Z(n) · d_SSS(n; N1, N_ID2)
    S(N1)   = A(N1).re^2 + A(N1).im^2
    N       = sum over n of |Z(n)|^2

d\ :sub:`SSS`\ (n) = (1 − 2 x0((n + m0) mod 127)) (1 − 2 x1((n + m1) mod
127)) with m0 = 15 ⌊N1/112⌋ + 5 N\ :sub:`ID`\ :sup:`(2)` and m1 = N1 mod 112,
and the m-sequences ``BSS_SSS_X0`` and ``BSS_SSS_X1``. The best N1 is the one
of 0 to 335 with the largest S, the lowest N1 of equal ones. The SSS passes
when::

    2^16 · S(best) > T_sss · (127 · N + 1)

S/(127 N) is at most 1, so T\ :sub:`sss` is that ratio's threshold in units
of 2\ :sup:`−16`. The normalizer is never zero, so an all-zero grid fails.
Then N\ :sub:`ID`\ :sup:`(1)` = best and N\ :sub:`ID` = 3 N\ :sub:`ID`\
:sup:`(1)` + N\ :sub:`ID`\ :sup:`(2)`.

The phase of A(best) is the phase that the residual offset builds up over the
548 samples from the PSS to the SSS, so::

    theta = cordic(A(best).re, A(best).im)
    fine  = (theta · 15308 + 2^15) >> 16

in units of 2\ :sup:`−15` SCS, with a range of about ±0.234 SCS. The total
offset is coarse + fine. The two powers are::

    SSS power    = sum over n of |Y2(56 + n)|^2
    g(n)         = Y2(56 + n) · d_SSS(n; best, N_ID2)
    gs(n)        = sum over j = −2..2, 0 <= n + j <= 126, of g(n + j)
    coherent     = sum over n of |gs(n)|^2

With a channel flat over five subcarriers, signal S and noise N per RE,
SSS power is about 127 (S + N) and coherent about 127 (25 S + 5 N) less the
edges, from which firmware derives SS-RSRP and SINR. The coherent power is
computed only when the SSS passes.

DMRS detection
~~~~~~~~~~~~~~

The PBCH DMRS of TS 38.211 section 7.4.1.4 lies on subcarriers 4m' + v, v =
N\ :sub:`ID` mod 4: in symbol 1 for m' = 0 to 59, in symbol 2 for m' = 0 to
11 and 48 to 59, and in symbol 3 for m' = 0 to 59. The 144 REs are numbered
m = 0 to 143 in that order (symbol 1, symbol 2 low, symbol 2 high, symbol 3),
which is the order of the DMRS sequence r(m). For each i_bar = 0 to 7::

    c_init  = 2^11 (i_bar + 1)(floor(N_ID / 4) + 1) + 2^6 (i_bar + 1) + (N_ID mod 4)
    a(m)    = 1 − 2 c(2m),  b(m) = 1 − 2 c(2m + 1)      Gold sequence of 38.211 5.2.1
    u(m)    = Y(m) · (a(m) − j b(m))
    G(g)    = sum over m = 4g..4g+3 of u(m),  g = 0..35
    P(i_bar) = sum over g of |G(g)|^2
    D       = 8 · sum over m of |Y(m)|^2 + 1

The best i_bar has the largest P, the lowest i_bar of equal ones, and the
second best is the largest P of the other seven, the lowest of equal ones.
The DMRS passes when both of these hold::

    2^16 · P(best) > T_dmrs · D
    8 · P(second) < 7 · P(best)

P/D is at most 1. The second test refuses an i_bar that barely beats
another: at low SNR a wrong hypothesis wins now and then, and without it up
to 1.3 % of DETECTED records carried a wrong i_bar at −7 dB in the
floating-point model, against none with it (1,000 SSBs per point from −9 to
−3 dB, three seeds), for a loss of 0.5 % of detections at −4 dB. For Lmax 8 and 64, i_bar is the three LSBs of the SSB
index. For Lmax 4, i_SSB = i_bar mod 4 and n\ :sub:`hf` = ⌊i_bar / 4⌋.

Job endings
~~~~~~~~~~~

A job ends at the first of these events, and when two come in the same
cycle the higher one in this table wins:

=========  ===========  ==========================================================
Code       Status       Condition
=========  ===========  ==========================================================
6          FLUSHED      a flush found the candidate queued or its job running
5          TRUNCATED    a segment change came before the job's last sample
4          OVERRUN      a sample was read that can have been overwritten
2          NO_SSS       the SSS test failed
3          NO_DMRS      the SSS passed and the DMRS test failed
1          DETECTED     both passed
=========  ===========  ==========================================================

A job waits for samples that have not arrived. It reads sample s only when
the ring already holds s. The ring takes samples in pairs, and an even sample
whose partner has not arrived 8 cycles after it left the input FIFO is
written on its own, so a job whose last sample is the last one sent still
ends. A read of sample s, at a time when the sample count
(the sample time) is T, can have been overwritten when T − s ≥ 4080, and the
job then ends OVERRUN at once without reading further. With the ring of 4,096
samples this leaves a margin for the samples in flight. The load target keeps
the oldest read near 2,650 samples.

At a segment change whose first sample has index c, every candidate in the
queue and the running job whose last sample w + 1077 is at or after c (32-bit
difference c − w of at most 1077) is marked TRUNCATED. A marked job never
reads sample c or later. Candidates whose last sample came before the change
are not affected, since their samples are in the ring, and neither are
candidates whose lag lies at or after c.

A window can reach back before the first sample of its candidate's segment,
by up to 12 samples when a = 17 (the earliest tested lag has p = c + 5). Such
a job reads those samples as they are in the ring, from the previous segment,
and samples before index 0 read as zero.

A flush (CMD bit FLUSH) ends FLUSHED every candidate whose record has not
entered the record queue by the cycle after the CMD write: those in the
candidate queue, the one the sequencer holds, the running job, and a job that
has ended but waits for room in the record queue. The running job ends at its next step: the FFT stops
reading and the SSS and DMRS stop within a few cycles. Records already in the
record queue, and candidates that arrive after the write, are not affected.
With ``m_axis_tready`` held high, the last FLUSHED record of a flush leaves
within 128 cycles of the CMD write, whatever else is queued. IRQ bit
FLUSH_DONE is set when it has left, or within three cycles of the write when
the flush found nothing to end. A second flush before the first has ended extends it to the
candidates present at the second write, and FLUSH_DONE is set once, when the
last FLUSHED record of both has left.

Records
-------

A record is two 128-bit beats, beat 0 first, with ``m_axis_tlast`` on beat 1.
Records leave in candidate order, never interleaved. Backpressure on
``m_axis`` stalls the record queue (four records), then the jobs, then the
candidate queue, which drops when full. It never reaches the sample input.

Beat 0:

=========  ===========  ==========================================================
Bits       Field        Contents
=========  ===========  ==========================================================
2:0        status       code of the ending
3          n_hf         half-frame bit, DETECTED with Lmax 4 only
7:4        generation   generation of the snapshot
11:8       tag          segment tag of the candidate
13:12      lmax         Lmax of the snapshot (0: 4, 1: 8, 2: 64)
15:14      n_id2        N\ :sub:`ID`\ :sup:`(2)`
24:16      n_id1        N\ :sub:`ID`\ :sup:`(1)`
27:25      i_bar        i_bar
30:28      i_ssb        i_bar for Lmax 8 and 64, i_bar mod 4 for Lmax 4
41:32      n_id         N\ :sub:`ID`
63:48      number       candidate number
95:64      timing       p, low 32 bits of the index of the first useful PSS sample
111:96     coarse       coarse frequency offset, 2\ :sup:`−15` SCS
127:112    fine         fine frequency offset, 2\ :sup:`−15` SCS
=========  ===========  ==========================================================

Beat 1, every field compressed:

=========  ===============  ======================================================
Bits       Field            Contents
=========  ===============  ======================================================
15:0       pss_metric       M\ :sub:`u`\ (b)
31:16      pss_energy       E(b)
47:32      sss_metric       S(best)
63:48      sss_norm         N
79:64      sss_power        SSS power
95:80      sss_coherent     coherent power
111:96     dmrs_best        P(best i_bar)
127:112    dmrs_second      P(second i_bar)
=========  ===============  ======================================================

Fields a status leaves undecided are zero. Every record carries status,
generation, tag, lmax, n_id2, number, timing, coarse, pss_metric and
pss_energy. NO_SSS adds sss_metric, sss_norm and sss_power. NO_DMRS carries
all of those and adds n_id1, n_id, fine, sss_coherent, dmrs_best and
dmrs_second. DETECTED carries all of NO_DMRS's fields and adds i_bar, i_ssb
and, for Lmax 4, n_hf. OVERRUN, TRUNCATED and FLUSHED carry the
candidate fields only. Bits not listed are zero.

Registers
---------

All registers are 32 bits wide. Accesses complete with no wait states, so
``pready`` is high in every cycle in which ``rst_n`` is high. Reads and writes
take effect in the access phase. Writes honour ``pstrb`` per byte. An access
to an address not in the table completes with ``pslverr`` high, returns zero
and changes nothing. A write to a read-only register also completes with
``pslverr`` high and changes nothing. Reads of write-only registers return
zero without error. Bits that a table does not list read as zero and ignore
writes.

=======  ============  ======  =================================================
Offset   Name          Access  Contents
=======  ============  ======  =================================================
0x000    ID            RO      0x4253_5343
0x004    VERSION       RO      0x0000_0100
0x008    IRQ_STATUS    RW1C    interrupt status, bits below
0x00C    IRQ_ENABLE    RW      interrupt enable, same bits
0x010    CMD           WO      0 COMMIT, 1 FLUSH, 2 CLEAR (every counter)
0x014    STATUS        RO      3:0 generation, 4 last commit refused, 6:5 reason
                               of the last refusal, 8 flush in progress, 9 a job
                               is running, 20:16 candidates in the
                               candidate queue (not counting the one the
                               sequencer holds or runs)
0x018    TIME_LO       RO      sample time 31:0, latches TIME_HI
0x01C    TIME_HI       RO      15:0 sample time 47:32 as latched
0x020    CFG           RW      0 enable, 2:1 Lmax (0: 4, 1: 8, 2: 64), 6:4 N\
                               :sub:`ID`\ :sup:`(2)` mask, 13:8 W (2 to 63),
                               20:16 advance a (0 to 17)
0x024    T_PSS         RW      15:0 T\ :sub:`pss`
0x028    T_SSS         RW      15:0 T\ :sub:`sss`
0x02C    T_DMRS        RW      15:0 T\ :sub:`dmrs`
0x030    CFG_ACT       RO      active copy of CFG
0x034    T_PSS_ACT     RO      active copy of T_PSS
0x038    T_SSS_ACT     RO      active copy of T_SSS
0x03C    T_DMRS_ACT    RO      active copy of T_DMRS
0x040    CNT_SAMPLES   RO      samples accepted
0x044    CNT_CAND      RO      candidates accepted into the queue
0x048    CNT_DROP      RO      candidates dropped on a full queue
0x04C    CNT_DETECTED  RO      DETECTED records sent
0x050    CNT_NO_SSS    RO      NO_SSS records sent
0x054    CNT_NO_DMRS   RO      NO_DMRS records sent
0x058    CNT_OVERRUN   RO      OVERRUN records sent
0x05C    CNT_TRUNC     RO      TRUNCATED records sent
0x060    CNT_FLUSHED   RO      FLUSHED records sent
0x064    CNT_RATE_ERR  RO      cycles with a sample stalled
0x068    CNT_SEGMENTS  RO      segment changes
=======  ============  ======  =================================================

Reset values: CFG 0x0009_0872 (disabled, Lmax 8, all three sequences, W = 8,
a = 9) in both copies, T_PSS 960, T_SSS 6554, T_DMRS 25500, generation 0,
everything else 0. The block resets disabled, so it finds nothing until
firmware commits a configuration with the enable bit set.

The counters are 32 bits and wrap. CNT_SAMPLES counts in the cycle a sample is
accepted, CNT_CAND and CNT_DROP in the cycle a candidate enters or misses the
queue, CNT_SEGMENTS in the cycle the first sample of a segment is accepted.
The record counters count in the cycle after the last beat of their record is
taken, and the interrupt bits of a record are set in that cycle. So CNT_CAND
equals the sum of the six record counters plus the candidates whose record
has not left, modulo 2\ :sup:`32`. A clear in the cycle of an increment
leaves the counter at 1.

Reading TIME_LO returns the low word of the sample time and latches the high
word, which TIME_HI returns until the next TIME_LO read, so software reads a
consistent 48-bit value low word first.

============  ============  ==================================================
IRQ bit       Name          Set when
============  ============  ==================================================
0             RECORD        a record has left ``m_axis``
1             DETECTED      a DETECTED record has left
2             DROP          a candidate was dropped
3             OVERRUN       an OVERRUN record has left
4             TRUNCATED     a TRUNCATED record has left
5             RATE_ERR      a sample stalled
6             COMMIT_ERR    a commit was refused
7             FLUSH_DONE    a flush has ended (see Job endings)
============  ============  ==================================================

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. A write of
1 clears a status bit, and a set in the same cycle wins.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

Firmware writes the shadow copy (CFG, T_PSS, T_SSS, T_DMRS) and then CMD bit
COMMIT. The commit checks the shadow copy and, when it passes, copies it to
the active copy and adds one to the 4-bit generation (15 wraps to 0), both in
the cycle of the write. A refused commit changes nothing but STATUS and
IRQ_STATUS: it sets STATUS bit 4, the reason, and IRQ bit COMMIT_ERR. A commit
that passes clears STATUS bit 4 and the reason. The check refuses with the
lowest code that holds:

====  ========  ===============================================================
Code  Name      Condition
====  ========  ===============================================================
1     LMAX      Lmax code 3
2     WINDOW    W below 2
3     ADVANCE   a above 17
====  ========  ===============================================================

Each sample takes the generation that is active in the cycle it is accepted,
so a sample accepted in the cycle of a commit write takes the old one. A lag
applies the configuration of its sample's generation, and a lag whose
generation differs from the previous lag's restarts every search (step 1 of
the peak search), so each search runs under one configuration from its first
lag to its candidate. A commit made while a search is open therefore discards
it uncounted. A candidate reported at the lag before the change keeps the old
snapshot, also when it enters the queue in or after the cycle of the commit.
When two commits come less than 32 cycles apart, the lags of samples accepted
between them may run under the later configuration and carry its generation,
and a record never mixes two configurations.

A commit that clears the enable bit stops new candidates from the next lag
of a sample accepted after it. Candidates already queued and the running job
finish and send their records. The job engine does not read the active
copy.

Commands that meet
~~~~~~~~~~~~~~~~~~

* COMMIT and FLUSH in one CMD write: the commit takes effect and the flush
  ends the candidates present in the cycle of the write.
* CLEAR with any other bit: the counters clear and the other bits act as
  alone.
* A candidate entering the queue in the cycle of a FLUSH write is flushed
  too, one entering later is not. A candidate that a segment change and a flush both mark ends
  FLUSHED.
* A segment change while a job reads: the job stops before sample c and ends
  TRUNCATED if its last sample is at or after c. A job all of whose samples
  were read before the change finishes normally.
* A flush while the running job is in the SSS or DMRS: the job ends FLUSHED.

Performance
-----------

With every sample of a candidate in the ring, the job engine takes at most
1,536 cycles per candidate back to back, including 10 % random backpressure
on ``m_axis``. A single candidate with no later one gets its record without
waiting for another candidate: the FFT drains on its own.
