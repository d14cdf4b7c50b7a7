=====================================
Nnewi-EQ interface specification
=====================================

1 Design
========

Nnewi-EQ equalizes and carrier-recovers a dual-polarization coherent signal
sampled at two samples per symbol. It takes one beat of 2P samples on each of
four ADC lanes every clock and delivers P symbols per polarization every clock,
with a fixed latency and no backpressure. P is a build parameter (48 in the
default build, 4 in the layout build).

The datapath is a free-running pipeline. Every stage forwards a block tag with
each beat, whether or not the beat is valid. State that adapts (sample
histories, DC and gain estimates, taps, frequency and phase estimates, the
differential decoder) changes only for valid beats, so an input gap holds every
loop and the block resumes on the first valid beat after it.

This document states everything that is visible at the ports and registers.
A testbench and a reference model can be written from it alone. All numbers
are bit-exact unless a section says otherwise.

1.1 Notation
------------

The notation below is used throughout.

=====================  =========================================================
Notation               Meaning
=====================  =========================================================
P                      Symbols per polarization per beat (SYMS_PER_CLK)
S                      Samples per lane per beat, S = 2P
G                      Gradient symbols per beat (GRAD_SYMS)
B                      Carrier-phase sub-block length (SUBBLOCK)
``x >>> n``            Arithmetic right shift (floor division by 2^n)
rnd(x, n)              ``(x + 2^(n-1)) >>> n`` for n > 0, and x for n = 0
sat_w(x)               x clipped to [-2^(w-1), 2^(w-1) - 1]
usat_w(x)              x clipped to [0, 2^w - 1]
conj(z)                Complex conjugate
wrap_w(x)              x modulo 2^w, read as a w-bit two's complement value
t_b                    The cycle in which beat b is presented at the ADC ports
=====================  =========================================================

Complex products are computed exactly on integers, as
``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``, before any rounding.
Rounding and saturation are applied to each component separately.

2 Ports
=======

All ports are synchronous to ``clk``. Multi-sample ports are packed arrays
whose element 0 is the earliest sample or symbol in time.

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
   out_valid_o        out        1             The symbol outputs carry a valid beat
   out_x_soft_i_o     out        P x 8         X polarization soft I
   out_x_soft_q_o     out        P x 8         X polarization soft Q
   out_y_soft_i_o     out        P x 8         Y polarization soft I
   out_y_soft_q_o     out        P x 8         Y polarization soft Q
   out_x_bits_o       out        P x 4         X polarization hard bits
   out_y_bits_o       out        P x 4         Y polarization hard bits
   ted_o              out        16            Timing-error word to the synthesizer
   ted_valid_o        out        1             ted_o was updated
   irq_o              out        1             Interrupt, level, active high
   =================  =========  ============  ===============================================

The data outputs carry no meaning while ``out_valid_o`` is low. The output
has no backpressure.

3 Clock and reset
=================

The block has one clock domain. ``rst_n`` asserts asynchronously and is
released synchronously inside the block after two rising edges of ``clk``.
While the internal reset is asserted:

* ``pready_o``, ``pslverr_o``, ``out_valid_o``, ``ted_valid_o`` and ``irq_o``
  are low,
* ADC beats are ignored (treated as invalid),
* no APB transfer completes.

The first cycle in which ``pready_o`` is high accepts an APB access. Reset
returns every register, every loop state and every history to the values in
this document, so a reset in mid-traffic is followed by the same behaviour as
a reset from power-up. Beats that were inside the pipeline are lost.

4 Streams and latency
=====================

4.1 Samples and symbols
-----------------------

Within a beat, element i (0 to S-1) of each lane is sample i. The X
polarization input is ``x = XI + j XQ`` and the Y input is ``y = YI + j YQ``.
Samples are numbered continuously over valid beats only: invalid beats do not
exist for the sample streams, their histories or their loops.

Symbol n (0 to P-1) of a beat is the butterfly output computed at sample
position 2n + d of that beat, where d is the sample phase (section 6.2).

4.2 Latency
-----------

A beat presented in cycle t (sampled at the rising edge that ends cycle t)
appears at the symbol outputs in cycle t + 53, with ``out_valid_o`` high. The
latency is the same for both formats, with carrier recovery bypassed or not,
and across every recovery action. Invalid input beats appear as cycles with
``out_valid_o`` low, in the same positions, so an input gap of N beats is an
output gap of exactly N beats.

The latency is divided between the units as follows.

==========================================  ==========
Stage                                       Clocks
==========================================  ==========
Ingest (ports to butterfly input)           8
Butterfly                                   6
Carrier recovery                            36
Decision and output                         3
Total                                       53
==========================================  ==========

4.3 Block tag and configuration timing
--------------------------------------

The configuration fields ``FMT`` and ``GRAD_POS`` are stamped into the tag of
each beat when it enters the block, so a change of either applies to whole
beats at every stage. Every other field is read by the logic in a fixed
cycle relative to the beat's arrival t_b, as the table below gives. A beat
uses the value active in cycle t_b + offset.

.. table:: Configuration sampling offsets

   ===================================  ======  ===========================================
   Field                                Offset  Use
   ===================================  ======  ===========================================
   DC_EN, DC_SHIFT                      4       DC estimate update of beat b
   AGC_EN, AGC_GAIN, AGC_SHIFT,         7       Gain update of beat b
   AGC_TARGET
   FREEZE, STEP_ACQ, STEP_TRK,          23      Tap accumulator write of beat b
   LEAK_EN, LEAK_SHIFT
   R2_QPSK, R2_16QAM, RDE_*             14      Error of beat b
   FREQ_EN, FREQ_SHIFT                  23      Frequency accumulator update of beat b
   FREQ_EN                              14      Frequency applied to beat b
   CR_BYPASS                            14      Output selection of beat b
   ===================================  ======  ===========================================

The DC and gain states are also forced in cycles without a valid beat, as
section 6.1 states.

5 Numbers
=========

The formats that cross unit boundaries are listed below.

================  ======================  ==================================
Quantity          Format                  Note
================  ======================  ==================================
ADC sample        8 bit signed            Per lane
Butterfly input   8 bit signed            After DC removal, gain and skew
Tap               10 bit signed, each     256 is 1.0
                  component
Tap accumulator   20 bit signed, each     Tap is bits 19 to 10
                  component
Equalized y       10 bit signed, each
                  component
Error e           12 bit signed, each
                  component
Soft output       8 bit signed
Phase             16 bit, turns           2^16 is one turn
================  ======================  ==================================

6 Datapath
==========

6.1 Ingest
----------

Each lane is processed alone, in the order DC removal, gain, skew. Let a[m]
be the lane's valid sample stream.

**DC removal.** The state D is a 16-bit signed estimate with 8 fraction bits,
reset to 0. Beat b subtracts the estimate in force in cycle t_b + 1::

   a_dc[m] = a[m] - ((D + 128) >>> 8)          (9 bit signed)

The update of beat b is made in cycle t_b + 4 and is in force from cycle
t_b + 5, so the estimate that beat b subtracts includes the updates of all
valid beats that arrived in cycles up to t_b - 4 and none later. With s the
sum of the beat's S raw samples, the update is::

   D <= sat_16(D + ((s * 256 - S * D) >>> DC_SHIFT))

In a cycle in which DC_EN is 0, no update is made and D is 0 from the next
cycle.

**Gain.** The state A is a 20-bit unsigned gain accumulator, reset to
256 * 256 (gain 1.0). The gain is ``g = A >>> 8`` (12 bits, 256 is 1.0).
Beat b uses the gain in force in cycle t_b + 2::

   bsamp[m] = sat_8((a_dc[m] * g + 128) >>> 8)

The update of beat b is made in cycle t_b + 7 and is in force from cycle
t_b + 8, so the gain of beat b includes the updates of all valid beats that
arrived in cycles up to t_b - 6 and none later. With p the sum of the squares
of the beat's S values bsamp, the update is::

   A <= usat_20(A + ((AGC_TARGET * S - p) >>> AGC_SHIFT))

In a cycle in which AGC_EN is 0, no update is made and A is AGC_GAIN * 256
from the next cycle.

**Skew.** Each lane has a skew value with a 5-bit integer part I (0 to 31)
and an 8-bit fraction u (0 to 255). The lane is delayed by I + 2 + u/256
samples with a 5-tap Lagrange fractional-delay filter (delay D = 2 + u/256)
and an integer delay::

   c[m] = sat_8((sum_{k=0..4} h_k * bsamp[m - I - k] + 512) >>> 10)

Samples before the first valid sample after reset are 0. The coefficients
h_k (12 bit signed, 1024 is 1.0) are computed from u as follows. Let
``t_i = 512 + u - 256 * i`` for i = 0 to 4. For each k, take the four values
t_i with i != k in increasing order of i, t_a, t_b', t_c, t_d, and compute::

   q = t_a * t_b'
   q = (q + 128) >>> 8
   q = (q * t_c + 128) >>> 8
   q = (q * t_d + 128) >>> 8
   h_k = sat_12((q * R_k + 32768) >>> 16)

with the constants R = (10923, -43691, 65536, -43691, 10923). With u = 0 the
set is (0, 0, 1024, 0, 0), a pure delay of I + 2 samples.

**Skew set.** The integer parts and coefficients of all four lanes form one
skew set, which changes as a whole. When a configuration commit is activated
in cycle t_a (section 7.4), the set computed from the four SKEW values active
from that commit is used by every beat that arrives in a cycle at or after
t_a + 128, and by no earlier beat. A further activation at t_a2 < t_a + 128
abandons the first computation, and the set from t_a2 is used from
t_a2 + 128. After reset every lane uses I = 0, u = 0.

6.2 Butterfly
-------------

The butterfly input samples c_X and c_Y (complex, from the XI/XQ and YI/YQ
lanes after ingest) are numbered within each beat from 0 to S-1, and the 14
preceding valid samples are numbered -1 to -14. The outputs of beat b are::

   vx[n] = sum_{k=0..14} wxx[k] c_X[2n+d-k] + wxy[k] c_Y[2n+d-k]
   vy[n] = sum_{k=0..14} wyx[k] c_X[2n+d-k] + wyy[k] c_Y[2n+d-k]
   yx[n] = sat_10(rnd(vx[n], 7)),  yy[n] = sat_10(rnd(vy[n], 7))

for n = 0 to P-1. The taps are not conjugated. The sums are exact. The taps w
and the sample phase d are those of the tap set in force for beat b (section
6.4). After reset the history is 0.

6.3 Error
---------

For each beat, G symbol positions pos_j (j = 0 to G-1) are taken from the
beat's tag. A position value of P or more selects symbol P-1. For each
polarization and each j, with y the equalized symbol at position pos_j::

   m    = yr^2 + yi^2
   R    = radius term (below)
   e    = sat_12(rnd(y * (R - m), 10))

The radius term depends on the format and the supervisor state.

==========  ===================  =========================================
Format      Supervisor state     R
==========  ===================  =========================================
QPSK        any                  R2_QPSK
16QAM       not TRACK            R2_16QAM
16QAM       TRACK                RDE radius: RDE_R1 if m < RDE_TH12,
                                 else RDE_R2 if m < RDE_TH23, else RDE_R3
==========  ===================  =========================================

The error power of a beat is the sum over both polarizations and all j of
``er^2 + ei^2``, where the error used is the CMA error for QPSK and the
radius-directed error for 16QAM, in every supervisor state, so the lock
metric keeps its scale when the supervisor enters TRACK.

6.4 Tap update
--------------

**Tap set.** The tap set is 60 complex accumulators acc_f[k] (f = wxx, wxy,
wyx, wyy, k = 0 to 14, 20 bits per component) and the sample phase d. The tap
is ``w_f[k] = acc_f[k] >>> 10``. W(t) is the tap set applied to the beat that
arrives in cycle t. After reset, and after a restart, acc_xx[7] = acc_yy[7] =
262144 (tap 256), every other accumulator is 0, and d = 0.

**Gradient.** For beat b, with errors e_X[j] and e_Y[j] from section 6.3 and
the butterfly inputs and d of beat b::

   g_ab[k] = sum_{j=0..G-1} e_a[j] * conj(c_b[2 pos_j + d - k])

for output a in {X, Y}, input b in {X, Y} and k = 0 to 14 (wab is the filter
from input b to output a). The sum is exact.

**Update.** The update of beat b is made in cycle t_b + 23 with the
configuration of that cycle, and lands in W(t_b + 16) and not earlier. This
is the loop delay of 16 clocks::

   step  = STEP_TRK if the supervisor state is TRACK, else STEP_ACQ
   delta = rnd(g, step)
   leak  = (acc >>> LEAK_SHIFT) if LEAK_EN else 0
   acc  <= sat_20(acc - leak + delta)

An update is applied only if beat b is valid, FREEZE is 0 and the update is
not discarded. With LEAK_EN at 0 every accumulator changes by exactly the
rounded, scaled gradient of its beat.

**Software load.** A TAP_LOAD command completed in cycle c sets every
accumulator to ``w << 10`` from the load buffer and d to LOAD_PHASE, and
W(t) holds the loaded set for every t from c - 6 until updates resume. The
updates of beats that arrived before c - 6 are discarded, so the first update
after the load is that of the beat arriving in cycle c - 6.

**Snapshot.** A SNAPSHOT command completed in cycle c copies W(c - 8), all 60
taps and d, into the snapshot registers at the end of cycle c, so the next
access reads the new snapshot.

6.5 Carrier recovery
--------------------

Carrier recovery takes the equalized symbols y of both polarizations, removes
the frequency offset with an NCO and then the residual phase per sub-block.

**Angle function.** ang(z) returns the angle of a complex integer z as a
16-bit value in turns, computed as follows with exact integer arithmetic::

   if zr < 0:  x = -zr, v = -zi, a = 32768
   else:       x =  zr, v =  zi, a = 0
   for i = 0 .. 13:
       if v >= 0:  x, v, a = x + (v >>> i), v - (x >>> i), a + T_i
       else:       x, v, a = x - (v >>> i), v + (x >>> i), a - T_i
   ang(z) = wrap_16(a)

and ang(0) = 0, so an empty accumulator or an all-zero sub-block gives no
rotation.

with ``T_i = round(65536 * atan(2^-i) / (2 pi))``, that is T = (8192, 4836,
2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1). The updates of x and v
within an iteration use the values from before the iteration.

**Frequency estimate.** For each polarization, with y[-1] the last symbol of
the previous valid beat (0 after reset)::

   z   = y[n] * conj(y[n-1])
   z1  = sat_10(rnd(z, 6))
   z2  = sat_10(rnd(z1 * z1, 7))
   z4  = z2 * z2
   F_b = sum over both polarizations and n = 0..P-1 of z4

The accumulator F (complex, 32 bits signed per component, reset 0) is updated
by every valid beat::

   F <= F + ((16 * F_b - F) >>> FREQ_SHIFT)

The update of beat b is made in cycle t_b + 23 and is in force from cycle
t_b + 24. In a cycle in which FREQ_EN is 0, no update is made and F is 0 from
the next cycle. The frequency applied to beat b is
``dphi_b = ang(F) >>> 2`` (signed 16 bit), with F as in force in cycle
t_b - 8, so it includes the updates of all valid beats that arrived in cycles
up to t_b - 32 and none later. If FREQ_EN is 0 in cycle t_b + 14,
dphi_b = 0.

**NCO.** The phase base ``phi0`` (16 bits, reset 0) gives beat b the symbol
phases ``phi[n] = wrap_16(phi0 + n * dphi_b)``, and after each valid beat
``phi0 <= wrap_16(phi0 + P * dphi_b)``.

**Rotation.** rot(y, phi) rotates y by -phi using a table of 1024 entries,
``C[i] = round(1023 cos(2 pi i / 1024))`` and
``S[i] = round(1023 sin(2 pi i / 1024))``::

   i  = ((phi + 32) >>> 6) mod 1024
   re = sat_10(rnd(yr * C[i] + yi * S[i], 10))
   im = sat_10(rnd(yi * C[i] - yr * S[i], 10))

The frequency-corrected symbol is ``y1[n] = rot(y[n], phi[n])``.

**Phase estimate (QPSK).** Each polarization's P symbols are cut into P/B
sub-blocks of B consecutive symbols. For sub-block s::

   v1   = sat_10(rnd(y1 * y1, 6))
   v2   = v1 * v1
   V_s  = - sum over the B symbols of v2
   th_s = ang(V_s) >>> 2                (signed, -8192 .. 8191)

The negation puts the QPSK points, which sit at 45 degrees, on the axis
reference that the 16QAM estimator shares.

**Unwrap.** Per polarization, the sub-block phases are unwrapped in time
order, across the beat and from the last sub-block of the previous valid
beat. With wrapq(x) = ((x + 8192) mod 16384) - 8192::

   psi_0 = wrap_16(psi_prev + wrapq(th_0 - th_prev))
   psi_s = wrap_16(psi_{s-1} + wrapq(th_s - th_{s-1}))

after which psi_prev and th_prev take the values of the last sub-block. Both
reset to 0, so the first beat after reset starts at psi_0 = th_0. A gap holds
them, so the first beat after a gap is unwrapped against the last sub-block
before it and the block resumes without a quadrant jump.

**Output.** ``y2[n] = rot(y1[n], psi_s)`` for n in sub-block s. With
CR_BYPASS set, y2 = y. The soft outputs are ``sat_8(y2)``.

6.6 Decision
------------

The slicer takes the soft output s of each symbol. Its quadrant is
0 for (sr >= 0, si >= 0), 1 for (sr < 0, si >= 0), 2 for (sr < 0, si < 0) and
3 for (sr >= 0, si < 0). The quadrant difference
``q = (Q[n] - Q[n-1]) mod 4`` per polarization, with Q[-1] the last quadrant
of the previous valid beat (0 after reset), gives the hard bits 1 and 0 as
00, 01, 11, 10 for q = 0, 1, 2, 3. For QPSK, bits 3 and 2 are 0.

6.7 Timing-error word
---------------------

The timing detector is not part of this release. ``ted_o`` is 0 and
``ted_valid_o`` is low.

7 Registers
===========

7.1 Access
----------

The APB4 slave has no wait states: once out of reset ``pready_o`` is high in
every access phase. Addresses are byte addresses and must be word aligned.
An access to an address that is not in the map completes with ``pslverr_o``
high, read data 0 and no effect. A write to a read-only register is ignored
without error. ``pstrb_i`` masks the bytes of every write, to CMD and
IRQ_STATUS as well. Read data and ``pslverr_o`` are taken in the setup
phase, so a read returns the register as it was in the cycle before the
access phase. Read data is given for fields as listed and 0 elsewhere.

7.2 Map
-------

The register map is listed below. Type RW is read-write, RO read-only, WO
write-only (reads 0), W1C read with write-one-to-clear.

.. table:: Register map

   ==========  ============  ====  ====================================================
   Offset      Name          Type  Fields
   ==========  ============  ====  ====================================================
   0x000       ID            RO    [31:0] 0x4E4E5101
   0x004       BUILD         RO    [7:0] P, [11:8] G, [15:12] B, [16] EN_16QAM,
                                   [17] EN_PRBS, [23:20] taps per filter (15)
   0x008       CMD           WO    [0] COMMIT, [1] SNAPSHOT, [2] TAP_LOAD
   0x00C       STATUS        RO    [0] COMMIT_PENDING, [1] LOCK, [6:4] supervisor state
                                   (0 ACQUIRE, 1 TRACK, 2 REBUILD, 3 RECENTER,
                                   4 RESTART)
   0x010       IRQ_STATUS    W1C   [7:0] event status, masked by IRQ_ENABLE
   0x014       IRQ_ENABLE    RW    [7:0] enables
   0x018       IRQ_RAW       RO    [7:0] event status before the mask
   0x040       CTRL          RW    [0] FMT, [1] FREEZE, [2] CR_BYPASS, [3] LEAK_EN,
                                   [4] DC_EN, [5] AGC_EN, [6] FREQ_EN
   0x044       INGEST        RW    [4:0] DC_SHIFT, [12:8] AGC_SHIFT, [27:16] AGC_GAIN
   0x048       AGC_TARGET    RW    [15:0] AGC_TARGET
   0x050       SKEW_XI       RW    [12:8] integer, [7:0] fraction
   0x054       SKEW_XQ       RW    as SKEW_XI
   0x058       SKEW_YI       RW    as SKEW_XI
   0x05C       SKEW_YQ       RW    as SKEW_XI
   0x060       STEP          RW    [4:0] STEP_ACQ, [12:8] STEP_TRK, [20:16] LEAK_SHIFT
   0x064       R2_QPSK       RW    [19:0]
   0x068       R2_16QAM      RW    [19:0]
   0x06C       RDE_R1        RW    [19:0]
   0x070       RDE_R2        RW    [19:0]
   0x074       RDE_R3        RW    [19:0]
   0x078       RDE_TH12      RW    [19:0]
   0x07C       RDE_TH23      RW    [19:0]
   0x080       GRAD_POS0     RW    [5:0] pos0, [13:8] pos1, [21:16] pos2, [29:24] pos3
   0x084       GRAD_POS1     RW    [5:0] pos4, [13:8] pos5, [21:16] pos6, [29:24] pos7
   0x088       CR            RW    [3:0] FREQ_SHIFT
   0x400       SNAP_TAP      RO    64 words, filter f at 0x400 + 64 f, tap k at + 4 k
                                   (k = 0 to 14); [15:0] real, [31:16] imaginary,
                                   each sign-extended from 10 bits
   0x500       SNAP_PHASE    RO    [0] d
   0x800       LOAD_TAP      RW    as SNAP_TAP; writes take [9:0] and [25:16]
   0x900       LOAD_PHASE    RW    [0] d
   ==========  ============  ====  ====================================================

Word 15 of each filter in the SNAP_TAP and LOAD_TAP ranges is not mapped.
Filters are numbered wxx = 0, wxy = 1, wyx = 2, wyy = 3. Positions GRAD_POS
of index G and above exist but are not used.

7.3 Reset values
----------------

The configuration registers reset to the values below.

==============  ===============================  ===================================
Register        Reset value                      Meaning
==============  ===============================  ===================================
CTRL            0x70                             QPSK, DC, AGC and frequency on
INGEST          (256 << 16) | (12 << 8) | 10     Gain 1.0, AGC shift 12, DC shift 10
AGC_TARGET      1024                             Mean square per sample
SKEW_*          0
STEP            (16 << 16) | (11 << 8) | 8
R2_QPSK         8192
R2_16QAM        10813
RDE_R1          1638
RDE_R2          8192
RDE_R3          14746
RDE_TH12        4915
RDE_TH23        11469
GRAD_POS0/1     pos_j = j * (P / G) for j < G,
                0 for j >= G
CR              4
IRQ_ENABLE      0
LOAD_TAP        0
LOAD_PHASE      0
SNAP_TAP        0
SNAP_PHASE      0
==============  ===============================  ===================================

7.4 Shadowed configuration
--------------------------

Writes to the RW registers from CTRL to CR land in shadow registers, and
reads return the shadow values. A COMMIT copies every shadow into a staging
set in the clock of the write and sets COMMIT_PENDING. The staging set becomes
active with the first valid beat that arrives in a cycle after the commit's
access phase (cycle t_a in section 6.1). That beat and every later beat carry
the new FMT and GRAD_POS, and the other fields are active from cycle t_a + 1.
COMMIT_PENDING is cleared in the same clock. A commit while one is pending
replaces the staging set, so the last commit wins. Shadow writes after a
commit do not change the staging set.

A build without 16QAM rejects a write that sets CTRL.FMT: the access
completes with ``pslverr_o`` high and CTRL keeps its value.

7.5 Commands
------------

CMD bits act when the write completes, in the order COMMIT, SNAPSHOT,
TAP_LOAD within one write. Their timing is given in section 6.4. A snapshot
and a tap load in the same write snapshot the taps in force before the load.

7.6 Interrupts
--------------

IRQ_RAW holds one sticky bit per event. IRQ_STATUS reads IRQ_RAW masked by
IRQ_ENABLE, and a write of 1 to an IRQ_STATUS bit clears that bit of IRQ_RAW.
When an event and a clear of its bit meet in one clock, the bit stays set.
``irq_o`` is high while any bit of IRQ_STATUS is set. The events are listed
below. None of them is raised in this release.

=====  ==================
Bit    Event
=====  ==================
0      Lock gained
1      Lock lost
2      Rebuild
3      Re-center
4      Restart on divergence
5      Restart on acquisition timeout
6      Restart by software
7      PRBS error
=====  ==================

8 Build options
===============

The build configuration is one parameter of the top level, with the fields
below. The named builds are selected with the macro NNQ_BUILD.

============  =======  ======  ========  ========
Field         Default  Layout  No16QAM   NoPRBS
============  =======  ======  ========  ========
SYMS_PER_CLK  48       4       48        48
NUM_TAPS      15       15      15        15
GRAD_SYMS     8        4       8         8
SUBBLOCK      8        4       8         8
EN_16QAM      1        1       0         1
EN_PRBS       1        1       1         0
============  =======  ======  ========  ========
