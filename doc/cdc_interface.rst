==================================================
Nnewi-EQ CD compensator interface specification
==================================================

1 Design
========

The CD compensator (``nnq_cdc_top``) removes the chromatic dispersion of the
line in the frequency domain. It takes and gives beats in the format of the
equalizer's ADC port, four lanes of S samples of 8 bits every clock, so it
can run alone or sit between the ADC lanes and the equalizer. The datapath
is a free-running pipeline without stalls or backpressure.

The filter is overlap-save with an FFT of N points and an overlap of M = N/4
points, so each block advances by 3N/4 = 2S samples, exactly two input beats.
The two polarizations X = XI + jXQ and Y = YI + jYQ pass through two identical
pipelines that share one set of coefficients. A block flows through the
pipeline as two half-blocks of N/2 points, one per clock. The forward FFT is
split by its first decimation-in-frequency stage, so the sum half of a block
gives the even bins and the difference half the odd bins, both in bit-reversed
order. Each lane of the spectral multiply therefore sees one fixed even bin and
one fixed odd bin. The inverse transform mirrors this and ends in a combine
stage that gives the time block in natural order. The output stage drops the
first M samples of each block and sends the rest as two beats.

A coefficient engine computes the coefficients from a dispersion value and a
gain into a staging set, which is swapped into the active set between two
blocks. A dispersion monitor measures the clock tone of the compensated
spectrum, so software can search for the dispersion of an unknown line.

This document states everything that is visible at the ports and registers.
A testbench and a reference model can be written from it alone. All numbers
are bit-exact unless a section says otherwise.

1.1 Build parameters
--------------------

The build is chosen by the configuration struct ``nnq_cdc_cfg_t`` of the top
level, whose one field is the FFT size N. The derived sizes are listed below.

==================  ===========  ===========  =================================
Parameter           Default      Reduced      Meaning
==================  ===========  ===========  =================================
N (FFT_SIZE)        256          32           FFT size, a power of two
M                   64           8            Overlap, N/4
S                   96           12           Samples per lane per beat, 3N/8
L                   7            4            Stages of an N/2-point transform,
                                              log2(N) - 1
==================  ===========  ===========  =================================

The build macro ``NNQ_CDC_BUILD`` selects ``NNQ_CDC_CFG_DEFAULT`` or
``NNQ_CDC_CFG_REDUCED`` for the top level.

1.2 Notation
------------

The notation below is used throughout.

=====================  =========================================================
Notation               Meaning
=====================  =========================================================
``x >>> n``            Arithmetic right shift (floor division by 2^n)
rnd(x, n)              ``(x + 2^(n-1)) >>> n`` for n > 0
sat_w(x)               x clipped to [-2^(w-1), 2^(w-1) - 1]
usat_w(x)              x clipped to [0, 2^w - 1]
conj(z)                Complex conjugate
rev(i)                 The L-bit index i with its bits in reverse order
k_s                    Signed bin of bin k (0 to N-1): k for k < N/2, else k - N
cycle c                The clock cycle that ends with rising edge c + 1
=====================  =========================================================

Complex products are computed exactly on integers, as
``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``, before any rounding. Rounding
and saturation are applied to each component separately. A value "presented
in cycle c" is on the ports during cycle c and is sampled at the rising edge
that ends it. A register write "completes in cycle c" and takes effect at the
end of cycle c.

2 Ports
=======

All ports are synchronous to ``clk``. Multi-sample ports are packed arrays
whose element 0 is the earliest sample in time.

.. table:: Port list

   =================  =========  ============  ===============================================
   Port               Direction  Width         Description
   =================  =========  ============  ===============================================
   clk                in         1             Clock, 533.33 MHz nominal
   rst_n              in         1             Asynchronous reset, active low
   adc_valid_i        in         1             The four lanes carry a valid beat
   adc_xi_i           in         S x 8         Lane XI samples, two's complement
   adc_xq_i           in         S x 8         Lane XQ samples
   adc_yi_i           in         S x 8         Lane YI samples
   adc_yq_i           in         S x 8         Lane YQ samples
   paddr_i            in         12            APB address (byte address)
   psel_i             in         1             APB select
   penable_i          in         1             APB enable
   pwrite_i           in         1             APB write
   pwdata_i           in         32            APB write data
   pstrb_i            in         4             APB write strobes
   pprot_i            in         3             APB protection, ignored
   prdata_o           out        32            APB read data
   pready_o           out        1             APB ready
   pslverr_o          out        1             APB error
   out_valid_o        out        1             The output lanes carry a valid beat
   out_xi_o           out        S x 8         Compensated lane XI
   out_xq_o           out        S x 8         Compensated lane XQ
   out_yi_o           out        S x 8         Compensated lane YI
   out_yq_o           out        S x 8         Compensated lane YQ
   irq_o              out        1             Interrupt, level, active high
   =================  =========  ============  ===============================================

The output lanes carry no meaning while ``out_valid_o`` is low. They have the
format of the input lanes, so they can drive the equalizer's ADC port
directly.

3 Clock and reset
=================

The block has one clock domain. ``rst_n`` asserts asynchronously and is
released synchronously inside the block after two rising edges of ``clk``.
While the internal reset is asserted:

* ``pready_o``, ``pslverr_o``, ``out_valid_o`` and ``irq_o`` are low,
* input beats are ignored (treated as invalid),
* no APB transfer completes.

The block leaves reset on the third rising edge of ``clk`` after ``rst_n``
rises: two edges release the internal reset and one more sets the ready flop
of the ports. From that cycle ``pready_o`` is high (but for read wait states)
and input beats are accepted. A transfer that is pending across the release
completes then, or one cycle later for a read. Reset returns every register,
both coefficient sets, the engine, the monitor and the framer to the values in
this document, so a reset in mid-traffic is followed by the same behaviour as
a reset from power-up. Blocks that were inside the pipeline are lost, the
overlap is zero and the next valid beat starts a new block.

4 Streams and latency
=====================

4.1 Framing
-----------

Samples are numbered continuously over valid beats only. Invalid beats are not
framed, so the output is the filter of the valid sample stream with the gaps
removed. After reset the valid beats alternate between A beats and B beats,
starting with an A beat. Block j is formed from the j-th A beat (a) and the
j-th B beat (b) together with the overlap v, which is the last M samples of
the previous block's B beat (zero for the first block after reset). Its N
complex points are, for each polarization:

=======================  =====================================
Points                   Samples
=======================  =====================================
x[0] to x[M-1]           v[0] to v[M-1]
x[M] to x[N/2-1]         a[0] to a[2S/3-1]
x[N/2] to x[N/2+S/3-1]   a[2S/3] to a[S-1]
x[N/2+S/3] to x[N-1]     b[0] to b[S-1]
=======================  =====================================

Points x[0] to x[N/2-1] are half-block A and x[N/2] to x[N-1] half-block B.
Each valid input beat therefore completes one half-block, and the B beat
completes the block.

4.2 Latency
-----------

The first output beat of a block is presented in cycle c + D, where c is the
cycle in which its B beat is presented, and the second in cycle c + D + 1,
with ``out_valid_o`` high in both. D = 4L + 8, which is 36 clocks in the
default build and 24 in the reduced build. The latency is the same for every
block, across gaps, swaps and register accesses. Two blocks need at least two
input beats each, so their output beats never overlap, and a continuous input
gives a continuous output. ``out_valid_o`` is low in every other cycle.

The latency is divided between the units as follows.

=============================================  =================
Stage                                          Clocks
=============================================  =================
Input register and framer                      2
Split stage (even half)                        2
N/2-point FFT                                  2L - 2
Spectral multiply                              4
N/2-point inverse FFT                          2L - 2
Combine (from the even half)                   3
Output                                         1
Total                                          4L + 8
=============================================  =================

The spectral multiply takes the even half of a block in cycle m = c + 2L + 2
and its odd half in cycle m + 1. This cycle is the block's multiply cycle, to
which the coefficient swap (section 7.3) and the monitor windows (section 8.2)
refer.

5 Numbers
=========

The formats that cross unit boundaries are listed below.

==================  ======================  ======================================
Quantity            Format                  Note
==================  ======================  ======================================
Input sample        8 bit signed            Per lane
Spectral sample     16 bit signed, each     Between the FFT, the multiply and the
                    component               inverse FFT
Twiddle             16 bit signed, each     16384 is 1.0
                    component
Coefficient         12 bit signed, each     1024 is 1.0
                    component
Gain G              11 bit unsigned         1024 is 1.0
Dispersion beta     20 bit signed           2^-24 turn per bin squared
Output sample       8 bit signed            Per lane
==================  ======================  ======================================

6 Datapath
==========

6.1 Twiddles and the sine table
-------------------------------

One table of 257 values, Q[i] = round(16384 sin(2 pi i / 1024)) for i = 0 to
256 (round to nearest), serves both the twiddles and the coefficient engine.
For a table phase p (0 to 1023) the sine sin_q(p) is Q[p] for p up to 256,
Q[512 - p] up to 512, -Q[p - 512] up to 768 and -Q[1024 - p] above, and
cos_q(p) = sin_q((p + 256) mod 1024). The twiddle of index p is

``T(p) = cos_q(p * 1024 / N) - j sin_q(p * 1024 / N)``,

which is round(16384 exp(-j 2 pi p / N)).

6.2 Forward transform
---------------------

Every stage of the forward transform is a radix-2 decimation-in-frequency
butterfly. A stage of span h takes the pairs (a, b) = (z[g + i], z[g + i + h])
for every group start g that is a multiple of 2h and i = 0 to h - 1, and
writes

``z[g + i] = rnd(a + b, 1)``

``z[g + i + h] = rnd((a - b) T(i N / 2h), 15)``.

Each stage thus halves the values. The forward transform cannot overflow
16 bits, because no stage increases the largest magnitude, so it has no
saturation.

The split stage is the first stage, of span h = N/2, over the whole block with
points scaled to ``x[n] * 2^7``. It gives the sum half (points 0 to N/2 - 1)
and the difference half (points N/2 to N - 1). Each half then passes the
N/2-point transform alone, as stages of span N/4, N/8 and so on down to 1, the
same rule applied within the half. The sum half leaves the split stage two
cycles after the framer has completed the block, and the difference half one
cycle later. After the last stage, element i (0 to N/2 - 1) of a half holds
the spectrum at bin k = 2 rev(i) for the sum half and k = 2 rev(i) + 1 for the
difference half, scaled by 2^7 / N. The sum half is called the even half and
the difference half the odd half from here on. The rounding errors of the
stages add up to less than 2.2 log2(N) LSB in magnitude in every bin, against
the exact DFT of ``x * 2^7`` divided by N.

6.3 Spectral multiply
---------------------

Element i of each half and polarization is multiplied by the active
coefficient H[k] of its bin k:

``Y = sat_16(rnd(X H[k], 10))``.

Both polarizations use the same coefficient. The set used by a block is fixed
in its multiply cycle (section 7.3).

6.4 Inverse transform and combine
---------------------------------

Every stage of the inverse transform is a radix-2 decimation-in-time butterfly.
A stage of span h takes the pairs (a, b) = (z[g + i], z[g + i + h]) as above
and writes

``t = rnd(b conj(T(i N / 2h)), 14)``

``z[g + i] = sat_16(a + t)``

``z[g + i + h] = sat_16(a - t)``,

where t is not saturated. Each half passes the N/2-point inverse transform
alone, as stages of span 1, 2, 4 and so on up to N/4, and leaves it in natural
order as e (from the even half) and o (from the odd half). The combine stage
is a last stage of span N/2 over the block with e as the first half and o as
the second, which gives the time block y[0] to y[N - 1]. The inverse stages do
not scale, so y is ``2^7`` times the filtered input. Without saturation the
rounding errors of the inverse stages and the combine add up to less than
2.7 N LSB in magnitude against the exact inverse DFT of the multiply output
times N, because each stage doubles the errors of the stages before it.

6.5 Output
----------

The output drops y[0] to y[M - 1]. Sample i (0 to S - 1) of the first output
beat is y[M + i] and of the second y[M + S + i], converted as

``out = sat_8(rnd(y, 7))``

for each component. XI and XQ carry the real and imaginary parts of the X
polarization, YI and YQ those of Y.

The saturation counters SAT_X and SAT_Y count the output values of valid
beats (each I or Q value) that saturation changed, per polarization, and hold
at 2^32 - 1. The count of a beat presented in cycle c is added at the end of
cycle c + 1. A write to a counter clears it at the end of the cycle in which it
completes, and an addition due at the end of that cycle is lost. The SAT
interrupt is set with every addition of a non-zero count, also one that a
clear in the same cycle loses.

6.6 Filter response
-------------------

With the coefficients of section 7.1, the block delays its input by M/2
samples within each block and applies ``G exp(j 2 pi beta k_s^2)`` to its
spectrum. With beta 0 and G 1.0 the output equals the input delayed by M/2
samples, up to rounding.

7 Coefficients
==============

7.1 Coefficient values
----------------------

The coefficient of bin k (0 to N - 1) for the dispersion word B and the gain
G is computed with exact integer arithmetic:

``phi = (B k_s^2 - k_s 2^21) mod 2^24``

``p = ((phi + 2^13) >>> 14) mod 1024``

``H[k] = rnd(G cos_q(p), 14) + j rnd(G sin_q(p), 14)``

phi is the phase in units of 2^-24 turn. The term ``-k_s 2^21`` is -k_s/8 turn,
which delays the response by M/2 samples and centres a symmetric dispersion
response inside the overlap. Every coefficient fits 12 bits without
saturation.

7.2 Coefficient engine
----------------------

A commit (CMD.COMMIT) takes BETA and GAIN as they are at the end of the cycle
X in which it completes. The engine writes the coefficient of bin k into the
staging set at the end of cycle X + 8 + k, for k = 0 to N - 1, and at the end
of cycle X + N + 7 it requests the swap and sets the ENGINE interrupt. STATUS.BUSY
is high from cycle X + 1 to cycle X + N + 7. The staging set is complete
N + 8 clocks after the commit.

A commit that completes while the engine runs restarts it with the new values
on the same schedule, so the last commit wins, and every word of the staging
set is written by the last run. The abandoned run writes nothing after the
cycle of the new commit, so cycles X + 1 to X + 7 of a restart carry no write. A commit that completes while a swap is
pending cancels the swap and restarts the engine. A commit that completes in
the cycle of a run's last write restarts the engine too, so no swap becomes
pending, but the last write still sets the ENGINE interrupt.

7.3 Active and staging sets
---------------------------

The block holds two sets of N coefficients, the active set used by the
multiply and the staging set. After reset both hold the coefficients of
beta 0 and G 1024. The staging set has one owner at a time, the engine while
it runs or software otherwise.

A swap is pending from the end of the engine's run, or from the end of the
cycle in which a software swap request (CMD.SWAP) completes, until the next
block reaches the multiply. The swap takes place at the end of the first cycle
in which a swap is pending and the multiply takes an even half. That even half,
its odd half in the next cycle, and every later block use the new set. The
swap copies the whole staging set into the active set, increments the swap
count (8 bits, wrapping), records the source of the new active set in
STATUS.SOURCE (engine or software) and sets the SWAP interrupt. During an input
gap no block reaches the multiply, so the swap waits and STATUS.PENDING stays
high. Both halves of a block therefore use one set, and no block uses a partly
written set.

The swap count in use when a block's even half is taken is the block's stamp.
The monitor follows it (section 8.2).

7.4 Software access
-------------------

Software can write the staging set itself. STG_ADDR selects the bin, and a
write to STG_DATA stores the word into the staging set at that bin, bytes
masked by ``pstrb_i``, and increments STG_ADDR modulo N. A write to STG_DATA
or a swap request (CMD.SWAP) that completes while STATUS.BUSY or
STATUS.PENDING is high (in the cycle in which it completes) is refused with
``pslverr_o`` and has no effect, and STG_ADDR does not move. A commit is never
refused.

ACT_ADDR selects a bin of the active set, and a read of ACT_DATA returns the
active coefficient of that bin as it was in the first cycle of the read's
access phase, then increments ACT_ADDR modulo N at the end of the cycle in
which the read completes. A read in a swap's cycle therefore returns the word
of the old set.

8 Dispersion monitor
====================

8.1 Block tone
--------------

The monitor measures the clock tone of the compensated spectrum. Lanes 2q and
2q + 1 (q = 0 to N/4 - 1) of a half hold bins k and k + N/2, whose product
``Y[k] conj(Y[k + N/2])`` carries the tone. Sixteen selects MON_SEL0 to
MON_SEL15 choose the pairs: select s (0 to 7) takes pair PAIR of the even half,
select s + 8 pair PAIR of the odd half, each only if its EN bit is set. PAIR
values of N/4 or more take pair PAIR mod N/4 (only log2(N/4) bits are stored).

For each polarization and block, the products of the enabled selects are summed
exactly into C, and then

``Cs = sat_20(C >>> 10)``

``E = Cs.re^2 + Cs.im^2``

``A = usat_48(A + E)``

over the blocks of a window. Y is the multiply output of section 6.3.

8.2 Windows
-----------

A window is a run of 2^T consecutive blocks (T = MON_CTRL.LOG2_BLOCKS, 0 to 15)
with one stamp. While MON_CTRL.EN is high, windows follow each other without
a gap. A window ends early, without a result, in two cases:

* a block arrives whose stamp differs from the window's, and that block starts
  the next window, so the next window begins with the first block multiplied
  by the new set,
* a register write to MON_CTRL or to any MON_SEL completes in cycle X, and the
  next window begins with the first block whose multiply cycle is X + 1 or
  later, with the new settings.

A window whose last block has its multiply cycle at or before X is complete
and still gives its result at the time of section 8.3, even when EN is
cleared by the write. A result never mixes two coefficient sets or two
settings. While EN is low no window runs and the results keep their values.

8.3 Results
-----------

When a window's last block has been added, at the end of cycle m + 12 where m
is that block's multiply cycle, A of each polarization is copied to
MON_X and MON_Y, the window's stamp to MON_STATUS.STAMP, MON_STATUS.COUNT is
incremented (16 bits, wrapping) and the MONITOR interrupt is set. The results
are not changed again until the next window ends, which is at least 2^T blocks
later, so software reads both words of a result after the interrupt.

8.4 Dispersion search
---------------------

Software finds the dispersion by sweeping a dispersion value D in steps,
committing the BETA of a setting derived from D for each step, and taking the
D with the largest result. The tone lives in the pairs whose low bin k is
within 0.025 N of N/4 for a roll-off of 0.1 (the roll-off times N/4). The low
bin k of a pair is even for the even half and odd for the odd half, and its
pair is q = rev(k >> 1) >> 1. At N = 256 these are the 13 pairs below, which
the dispersion-search target uses with T = 11 (2^11 blocks per point at
12 dB).

======================  ======================================================
Half                    Pairs q (low bin k)
======================  ======================================================
Even (MON_SEL0 to 6)    46 (58), 30 (60), 62 (62), 1 (64), 33 (66), 17 (68),
                        49 (70)
Odd (MON_SEL8 to 13)    46 (59), 30 (61), 62 (63), 1 (65), 33 (67), 17 (69)
======================  ======================================================

The result of a line of dispersion D does not peak at the setting D. The
line delays the two bins of a pair against each other by ``b N^2`` samples
(section 9), 25 samples at 2,500 ps/nm and N = 256, and the monitor sees the
tone only within the N samples of one block. The part of the block that holds
both bins of the tone therefore shrinks as the delay grows, which weights the
result towards settings nearer zero. For a raised-cosine pulse with a
roll-off of 0.1 (root-raised-cosine filters at both ends of the line), the
expected result peaks at the setting D + P(D). The peak offset P(D) places
the largest ``|E[C]|^2`` for independent unit symbols without noise, averaged
over the sampling phase and computed in floating point. The search commits,
for each swept D, the BETA of section 9 for the setting D + P(D).

The peak offsets at N = 256 are listed below for positive D. A negative D
takes the offset of -D with the opposite sign, and P is linear between the
columns.

=============  ===  ===  ===  ===  =====  =====  =====  =====  =====  =====  =====
D (ps/nm)      0    250  500  750  1,000  1,250  1,500  1,750  2,000  2,250  2,500
=============  ===  ===  ===  ===  =====  =====  =====  =====  =====  =====  =====
P(D) (ps/nm)   0    -25  -49  -71  -90    -105   -116   -124   -129   -132   -134
=============  ===  ===  ===  ===  =====  =====  =====  =====  =====  =====  =====

The offset depends on N and on the roll-off, so the table holds only for the
default build and the line above.

9 Dispersion and sign
=====================

Signals are written as sums of ``exp(+j 2 pi f t)`` at the baseband frequency
f. A line of accumulated dispersion D (in s/m, where 1 ps/nm is 10^-3 s/m)
multiplies the spectrum of each polarization by
``exp(+j pi lambda^2 D f^2 / c)``, with lambda = 1550 nm and c = 299,792,458
m/s. For the positive D of standard fibre at 1550 nm this delays the low
optical frequencies more than the high ones. At a sample rate fs, bin k_s is
f = k_s fs / N, so the line turns bin k_s by ``+b k_s^2`` turns with

``b = lambda^2 D fs^2 / (2 c N^2)``,

and the block compensates the line when BETA = round(-2^24 b). At
fs = 50 GS/s one ps/nm is -2.5644 BETA units at N = 256 and -164.12 units at
N = 32. BETA covers +-3,194 ps/nm at N = 32 and steps of 0.39 ps/nm at
N = 256.

10 Registers
============

10.1 Access
-----------

A write completes in its first access cycle, with no wait state. A read has
one wait state: ``pready_o`` is low in the first cycle of its access phase and
high in the second, in which it completes. The read data are taken in the
first access cycle, so a read returns the register as it was in the cycle
before the one in which it completes. ``pready_o``, ``prdata_o`` and
``pslverr_o`` come from registers. ``prdata_o`` and ``pslverr_o`` are
meaningful only in the cycle in which a transfer completes. Addresses are byte
addresses. An access to an address that is not in the map, or not word
aligned, completes with ``pslverr_o`` high, read data 0 and no effect. A write
to a read-only register is ignored without error. ``pstrb_i`` masks the bytes
of every write, to CMD and IRQ_STATUS as well. Read data is given for fields
as listed and 0 elsewhere.

10.2 Map
--------

The register map is listed below. Type RW is read-write, RO read-only, WO
write-only (reads 0), W1C read with write-one-to-clear, RC read-only with a
write of any value clearing it.

.. table:: Register map

   ==========  ============  ====  ======================================================
   Offset      Name          Type  Fields
   ==========  ============  ====  ======================================================
   0x000       ID            RO    [31:0] 0x4E4ECD01
   0x004       BUILD         RO    [3:0] log2(N), [15:8] S
   0x008       CMD           WO    [0] COMMIT, [1] SWAP
   0x00C       STATUS        RO    [0] BUSY, [1] PENDING, [3:2] SOURCE (0 reset values,
                                   1 engine, 2 software), [15:8] swap count
   0x010       BETA          RW    [19:0] dispersion word, two's complement
   0x014       GAIN          RW    [10:0] G
   0x020       STG_ADDR      RW    [log2(N)-1:0] bin of the next staging write
   0x024       STG_DATA      WO    [11:0] real part, [27:16] imaginary part
   0x028       ACT_ADDR      RW    [log2(N)-1:0] bin of the next active read
   0x02C       ACT_DATA      RO    [11:0] real part, [27:16] imaginary part
   0x030       MON_CTRL      RW    [0] EN, [11:8] LOG2_BLOCKS (T)
   0x034       MON_STATUS    RO    [15:0] COUNT, [23:16] STAMP
   0x038       MON_X_LO      RO    [31:0] bits 31 to 0 of the X result
   0x03C       MON_X_HI      RO    [15:0] bits 47 to 32 of the X result
   0x040       MON_Y_LO      RO    [31:0] bits 31 to 0 of the Y result
   0x044       MON_Y_HI      RO    [15:0] bits 47 to 32 of the Y result
   0x048       SAT_X         RC    [31:0] saturated X output values
   0x04C       SAT_Y         RC    [31:0] saturated Y output values
   0x050       IRQ_STATUS    W1C   [0] ENGINE, [1] SWAP, [2] MONITOR, [3] SAT
   0x054       IRQ_ENABLE    RW    [3:0] enables, bits as IRQ_STATUS
   0x080       MON_SEL0      RW    [log2(N/4)-1:0] PAIR, [8] EN
   ...         ...           ...   ...
   0x0BC       MON_SEL15     RW    as MON_SEL0
   ==========  ============  ====  ======================================================

The reset values are 0 but for GAIN (1024) and MON_CTRL.LOG2_BLOCKS (11).
A write to SAT_X or SAT_Y clears the counter whatever its strobes, and a write
to MON_CTRL or a MON_SEL restarts the monitor (section 8.2) whatever its
strobes, while the strobes still decide which bytes of the settings change.
A write of CMD with both bits set completes with ``pslverr_o`` high and no
effect. A CMD write whose strobe excludes byte 0 has no effect and no error.

10.3 Interrupts
---------------

An interrupt bit of IRQ_STATUS is set at the end of the cycle of its event and
stays set until software writes a one to it. A write of one and an event in
the same cycle leave the bit set. ``irq_o`` is the OR of IRQ_STATUS and
IRQ_ENABLE bit by bit, delayed by one register, so it rises in the cycle after
an enabled bit is set and falls in the cycle after the last enabled bit is
cleared.

10.4 Requests that meet
-----------------------

The outcome of every pair of requests that can meet on one resource is listed
below. A decision that depends on a status bit reads the bit as it is during
the cycle in which the request completes.

.. table:: Outcome of meeting requests

   ==========================================  ===========================================
   Requests                                    Outcome
   ==========================================  ===========================================
   Commit while the engine runs                The engine restarts, the last commit wins
   Commit while a swap is pending              The swap is cancelled and the engine
                                               restarts
   Commit in the cycle in which a swap takes   The swap takes place and the engine starts
   place
   Staging write or swap request while the     Refused with ``pslverr_o``, no effect
   engine runs or a swap is pending
   Staging write while a swap is pending       Refused, the pending swap takes place with
   during an input gap                         the next block
   Swap pending during an input gap            Waits for the next block, status shows it
   Swap and the even half of a block in the    The block uses the new set, its odd half too
   same cycle
   Swap in the middle of a monitor window      The window ends without a result, the next
                                               one starts with the new set
   Monitor register write in a window          The window ends without a result, the next
                                               one starts with the new settings
   Active set read in the cycle of a swap      Returns the word of the old set
   Counter clear and an addition in the same   The counter is 0, the addition is lost
   cycle
   IRQ_STATUS clear and an event in the same   The bit stays set
   cycle
   BETA or GAIN write while the engine runs    The run keeps the values of its commit
   ==========================================  ===========================================
