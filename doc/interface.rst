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

The block leaves reset on the third rising edge of ``clk`` after ``rst_n``
rises: two edges release the internal reset and one more sets the ready flop
of the ports. From that cycle ``pready_o`` is high (but for read wait
states) and ADC beats are accepted. A transfer that is pending across the
release completes then, or one cycle later for a read. Reset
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
   DC_EN                                4       DC estimate update of beat b
   DC_SHIFT                             3       DC estimate update of beat b
   AGC_EN, AGC_GAIN                     7       Gain update of beat b
   AGC_SHIFT                            6       Gain update of beat b
   AGC_TARGET                           5       Gain update of beat b
   LOS_FLOOR                            2       Low test of beat b
   LOS_COUNT                            4       Loss-of-signal run of beat b
   FREEZE, STEP_ACQ, STEP_TRK,          22      Tap accumulator write of beat b
   LEAK_EN, LEAK_SHIFT                          (made in cycle t_b + 23)
   R2_QPSK, R2_16QAM, RDE_*             14      Error of beat b
   RDE_TH12, RDE_TH23                   14      Frequency term of beat b
   FREQ_EN                              23      Frequency accumulator update of beat b
   FREQ_SHIFT                           22      Frequency accumulator update of beat b
   FREQ_EN                              14      Frequency applied to beat b
   CR_BYPASS                            14      Output selection of beat b
   QAM_SCALE                            14      Phase search of beat b
   QAM_SCALE                            50      Slicer of beat b
   WIN_LOG2                             20      Length of the window that beat b opens
   AUTO_EN, LOCK_COUNT, SUP_TH,         64      Decision of the window that beat b
   DISP_LIM                                     closes
   ACQ_TIMEOUT, LOCK_TH, UNLOCK_TH,     63      Threshold compares of the window that
   NORM_MAX, NORM_MIN, PWR_MIN                  beat b closes
   DEC_LIM, CR_BYPASS                   61      Decision error test of the window that
                                                beat b closes
   TED_EN, KP_SHIFT, KI_SHIFT           13      Loop filter of beat b
   QAM_SCALE                            51      SNR decision levels of beat b
   SNR_LOG2                             56      Length of the window that beat b opens
   PRBS_POLY, PRBS_INV                  53      Check of beat b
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

The update of beat b is made in cycle t_b + 4 (with DC_SHIFT as active in
cycle t_b + 3) and is in force from cycle t_b + 5, so the estimate that beat b subtracts includes the updates of all
valid beats that arrived in cycles up to t_b - 4 and none later. With s the
sum of the beat's S raw samples, the update is::

   D <= sat_16(D + ((s * 256 - S * D) >>> DC_SHIFT))

In a cycle in which DC_EN is 0, no update is made and D is 0 from the next
cycle.

**Gain.** The state A is a 20-bit unsigned gain accumulator, reset to
256 * 256 (gain 1.0). The gain is ``g = A >>> 8`` (12 bits, 256 is 1.0).
Beat b uses the gain in force in cycle t_b + 2::

   bsamp[m] = sat_8((a_dc[m] * g + 128) >>> 8)

The update of beat b is made in cycle t_b + 7 (with AGC_SHIFT as active in
cycle t_b + 6 and AGC_TARGET as active in cycle t_b + 5) and is in force from
cycle t_b + 8, so the gain of beat b includes the updates of all valid beats that
arrived in cycles up to t_b - 6 and none later. With p the sum of the squares
of the beat's S values bsamp, the update is::

   A <= usat_20(A + ((AGC_TARGET * S - p) >>> AGC_SHIFT))

In a cycle in which AGC_EN is 0, no update is made and A is AGC_GAIN * 256
from the next cycle.

**Loss of signal.** For each lane, with s1 the sum and s2 the sum of the
squares of the beat's S raw samples a[m], the beat's spread is
``V = S * s2 - s1^2``, which is S^2 times the variance of the beat's samples
and 0 for a constant input of any code. A valid beat is low in a lane when
``V < LOS_FLOOR * S^2`` (LOS_FLOOR as active in cycle t_b + 2), and a beat is
low when it is low in any lane. LOS_FLOOR = 0 makes no beat low.

The detector holds the state LOS and a 16-bit run count R, both 0 after
reset. Every valid beat b updates them in cycle t_b + 4, with LOS_COUNT as
active in that cycle (0 acts as 1), and the result is in force from cycle
t_b + 5. A beat that is low while LOS is 0, or not low while LOS is 1,
increments R, and when R reaches LOS_COUNT, LOS is inverted and R is
cleared. Every other valid beat clears R. So LOS is set by LOS_COUNT
consecutive low beats and cleared by LOS_COUNT consecutive beats that are
not low, and an input gap holds both.

The loops hold during a loss as follows.

* A DC update or gain update made in a cycle in which LOS is in force is not
  made, in any lane.
* A beat makes no DC update and no gain update in a lane in which it is low.
* A beat is held when it is low or when LOS is 1 after its own update.
  A held beat makes no tap update (section 6.4) and no update of the
  frequency accumulator (section 6.5).
* A beat carries the loss when LOS is 1 after its own update. The
  supervisor does not count a beat that carries the loss (section 6.8).

A low beat that does not carry the loss is still counted by the supervisor.
A beat of a live signal can be low by chance, and leaving it out would move
every later window boundary by one beat.

A dead input therefore leaves D, A, the taps and F at their values from
before it, and the returning signal meets the gain it left. LOS_FLOOR must
lie well below the weakest input that the gain loop can bring to its
target, a mean square of AGC_TARGET / 256 at the largest gain of 16, or
such an input is taken for a loss and never acquired. The margin is needed
because a lane's beat holds only 2P samples, and at P = 4 their spread falls
well below the lane's mean square. At 3 LSB rms on the test channel, 12 % of
the beats of the layout build are low in some lane at LOS_FLOOR 1, in runs
of at most 3 beats, and 78 % at LOS_FLOOR 4, in runs of up to 28. The reset
value is 1. The skew filter, the sample histories, the NCO phase and the
timing loop run on as for any beat. STATUS.LOS shows the state, and the
loss-of-signal event (interrupt bit 8) pulses in cycle t_b + 5, the first
cycle in which LOS is in force.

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

A re-center whose d wraps (section 6.4) marks a slip. The slip is carried in
the tag of the first valid beat filtered with the re-centered set, as SKIP
when the output skips one symbol and REPEAT when it repeats one. Every other
beat carries NONE. A slip not yet carried stays pending until a valid beat
carries it, also across a later restart, load or rebuild, and a later slip
replaces it.

6.3 Error
---------

For each beat, G symbol positions pos_j (j = 0 to G-1) are taken from the
beat's tag. A position value of P or more selects symbol P-1. For each
polarization and each j, with y the equalized symbol at position pos_j::

   m    = yr^2 + yi^2
   R    = radius term (below)
   e    = sat_12(rnd(y * (R - m), 10))

The radius term depends on the format, the supervisor state and the good
count of section 6.8.

==========  ========================================  =========================================
Format      Supervisor state                          R
==========  ========================================  =========================================
QPSK        any                                       R2_QPSK
16QAM       TRACK, or ACQUIRE with a good count of    RDE radius: RDE_R1 if m < RDE_TH12,
            1 or more                                 else RDE_R2 if m < RDE_TH23, else RDE_R3
16QAM       any other                                 R2_16QAM
==========  ========================================  =========================================

The state and the good count that select R are those of cycle t_b + 14, so a
16QAM beat that meets an action cycle there takes R2_16QAM. A window decided
good has its 16QAM points on the grid, and from then on the constant-modulus
error would keep the taps moving by enough to leave isolated symbol errors
without noise, so the radius-directed error takes over from the first good
window and not only from lock.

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

**Update.** The update of beat b is made in cycle t_b + 23, with the
configuration active in cycle t_b + 22 and the supervisor state of cycle
t_b + 23, and lands in W(t_b + 16) and not earlier. This
is the loop delay of 16 clocks::

   step  = STEP_TRK if the supervisor state is TRACK, else STEP_ACQ
   delta = rnd(g, step)
   leak  = (acc >>> LEAK_SHIFT) if LEAK_EN else 0
   acc  <= sat_20(acc - leak + delta)

An update is applied only if beat b is valid and not held (section 6.1),
FREEZE is 0 and the update is not discarded. With LEAK_EN at 0 every accumulator changes by exactly the
rounded, scaled gradient of its beat.

**Software load.** A TAP_LOAD command completed in cycle c sets every
accumulator to ``w << 10`` from the load buffer and d to LOAD_PHASE, and
W(t) holds the loaded set for every t from c - 6 until updates resume. The
updates of beats that arrived before c - 6 are discarded, so the first update
after the load is that of the beat arriving in cycle c - 6.

**Snapshot.** A SNAPSHOT command completed in cycle c copies W(c - 8), all 60
taps and d, into the snapshot registers at the end of cycle c, so the next
access reads the new snapshot.

**Recovery actions.** The supervisor (section 6.8) requests restart, rebuild
and re-center. An action made in cycle a (the tap write at the end of cycle
a) is in force for W(t) from t = a - 7, and the updates of beats that
arrived before a - 7 are discarded, in the same way as a software load made
in cycle a. When actions meet in one cycle, restart wins over software load,
which wins over rebuild, which wins over re-center, and every action wins
over a gradient update. An action that loses is not made and raises no
event.

* Restart loads the reset set: the center spike and d = 0.
* Rebuild keeps the X filters and d and writes the Y filters from the X
  filters on the full accumulators:
  ``acc_yy[k] = conj(acc_xx[r - k])`` and ``acc_yx[k] = -conj(acc_xy[r - k])``
  for k = 0 to 14, with accumulators outside 0 to 14 taken as 0. Negation
  saturates to 20 bits. r is given by the supervisor (section 6.8).
* Re-center shifts all four filters by one tap toward the center. For a
  shift down (the walk centroid of section 6.8 is above tap 7),
  ``acc[k] <= acc[k + 1]`` for k = 0 to 13, ``acc[14] <= 0`` and d steps
  down by one. For a shift up, ``acc[k] <= acc[k - 1]`` for k = 1 to 14,
  ``acc[0] <= 0`` and d steps up by one. The output is unchanged but for the
  tap that falls off. When d wraps (down from 0 or up from 1) the new d is
  1 or 0 and the output stream skips one symbol (shift down) or repeats one
  (shift up), which the tag marks as a slip (section 6.2).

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
   z1  = sat_10(rnd(z, h))
   z2  = sat_10(rnd(z1 * z1, 7))
   z4  = z2 * z2
   F_b = sum over both polarizations and n = 0..P-1 of k_n * z4

For a QPSK beat h = 6 and every k_n is 1. A 16QAM beat keeps only the pairs
whose two symbols lie on the inner or the outer ring, because the fourth
powers of those rings share one phase and those of the middle ring do not.
With the ring thresholds of the error (section 6.3)::

   ring(v) = (vr^2 + vi^2 < RDE_TH12) or (vr^2 + vi^2 >= RDE_TH23)
   k_n     = 1 if ring(y[n]) and ring(y[n-1]), else 0
   h       = 7

The lower rounding keeps z2 of an outer-ring pair clear of saturation. The
beat's tag gives its format, which applies to every pair of the beat,
including the pair with y[-1], and ring(y[-1]) is taken with the thresholds
of the beat that reads it. A 16QAM beat without a kept pair has F_b = 0, and
its update is still made, so F decays by one step and keeps its angle.
These ring pairs acquire F in 16QAM. Once F has settled, a 16QAM beat
uses the sub-block term Q_b below in their place.

**Sub-block term (16QAM).** The symbols of each polarization are cut into
sub-blocks of L consecutive symbols, where L is the largest power of two
that divides P, at most 16 (16 in the default build and 4 in the layout
build). With phi[n] the NCO phase of symbol n of the beat (see NCO below)
and ring() as above::

   a1   = sat_10(rnd(y[n] * y[n], 6))
   a2   = a1 * a1
   i    = ((4 phi[n] + 32) >>> 6) mod 1024
   w[n] = (a2r C[i] + a2i S[i],  a2i C[i] - a2r S[i])   if ring(y[n]), else 0
   S_s  = sat_16(rnd(sum of w[n] over the L symbols of sub-block s, 15))

so w[n] is the fourth power of the symbol after the NCO, and S_s carries
the residual phase of sub-block s four times over. C and S are the rotation
table below. For each polarization, with S_{-1} taken from S_last::

   T_s  = S_s * conj(S_{s-1})
   R_s  = (Re T_s,  (Im T_s) >>> log2 L)
   Q_b  = sat_W(rnd(sum over both polarizations and all s of
                    (R_r Pc - R_i Ps,  R_i Pc + R_r Ps), 22))

with W = 30 - g and dphi_b the frequency applied to the beat. The sums and
products are exact. The phasor (Pc, Ps) of 4 dphi_b is the table entry of
the nearest table step, scaled by 64 and turned on by the rest r of the
angle::

   k  = wrap_16(4 dphi_b)
   j  = ((k + 32) >>> 6) mod 1024
   r  = wrap_16(k - 64 j)                       (-32 .. 31)
   Pc = 64 C[j] - rnd(S[j] * r * 201, 15)
   Ps = 64 S[j] + rnd(C[j] * r * 201, 15)

The step alone would leave an error of up to 32 units in the angle of Q_b,
and the loop would settle on it. The rounding of the 10-bit table still
leaves up to 5.5 units (1.4 units of dphi), which depends on dphi.

T_s turns by 4 L times the residual frequency per symbol, so R_s turns by
four times it while Re T_s > 0, and Q_b then turns by four times the whole
frequency, as F_b does. This holds for a residual below 1 / (16 L) turn per
symbol (256 units of dphi in the default build and 1024 in the layout
build). A beat in which some T_s has a negative real part is outside that
range and takes F_b.

S_last (complex, 16 bits signed per component, per polarization, reset 0)
holds S of the last sub-block of the previous valid beat. Every valid beat
writes it, held or not, and a QPSK beat writes 0. The first valid beat after
a gap (as for the search history below) takes S_last as 0, because the NCO
holds during the gap while the carrier moves on.

**Term selection.** The count N (16 bits, reset 0) counts the updates of F
and saturates at 65535. It is 0 after every cycle t in which the
supervisor state (section 6.8) of cycle t - 1 is not TRACK, and whenever F
is cleared. The first cycle after reset counts as following a cycle that
is not TRACK. The update of beat b, made in cycle t_b + 23, uses Q_b if all
of the following hold, and F_b otherwise:

* the beat is 16QAM,
* the supervisor state of cycle t_b + 22 is TRACK,
* N before the update is at least 2^FREQ_SHIFT (FREQ_SHIFT of the update),
* no T_s of the beat has a negative real part.

Q_b therefore takes over only after F has averaged equalized symbols for
2^FREQ_SHIFT beats, when its residual lies well inside the range above.
Before lock the equalizer output is not yet 16QAM, and Q_b could drive F
to a false frequency. A switch from QPSK under lock finds N settled and
uses Q_b at once, and both terms turn by four times the frequency, so the
angle of F does not step.

A step of the carrier frequency by more than 1 / (16 L) turn per symbol
while Q_b is in use is not followed. Loss of lock, a restart or FREQ_EN at
0 for one cycle returns F to the ring pairs.

The accumulator F (complex, 32 bits signed per component, reset 0) is updated
by every valid beat that is not held (section 6.1)::

   F <= F + ((2^g * F_b - F) >>> FREQ_SHIFT)

The gain g is the build's FREQ_SHIFT reset value less 4 (section 7.3), 4 in
the default build and 8 in the layout build, so 2^g * F_b and 2^g * Q_b stay
below 2^30 in both builds. The shift rounds down, which biases each component of F by
about -2^(FREQ_SHIFT - 1). The gain keeps that bias small against F at the
reset value, also for the small terms of 16QAM.

The update of beat b is made in cycle t_b + 23 (with FREQ_SHIFT as active in
cycle t_b + 22) and is in force from cycle t_b + 24. In a cycle in which
FREQ_EN is 0, no update is made and F and N are 0 from
the next cycle. The frequency applied to beat b is
``dphi_b = ang(F) >>> 2`` (signed 16 bit), with F as in force in cycle
t_b - 8, so it includes the updates of all valid beats that arrived in cycles
up to t_b - 32 and none later. If FREQ_EN is 0 in cycle t_b + 14,
dphi_b = 0.

**NCO.** The phase base ``phi0`` (16 bits, reset 0) gives beat b the symbol
phases ``phi[n] = wrap_16(phi0 + (n + m) * dphi_b)``, and after each valid
beat ``phi0 <= wrap_16(phi0 + (P + m) * dphi_b)``, where m is 0, +1 for a
beat whose tag marks SKIP and -1 for REPEAT. The carrier phase therefore
stays continuous across a slip.

**Rotation.** rot(y, phi) rotates y by -phi using a table of 1024 entries,
``C[i] = round(1023 cos(2 pi i / 1024))`` and
``S[i] = round(1023 sin(2 pi i / 1024))``::

   i  = ((phi + 32) >>> 6) mod 1024
   re = sat_10(rnd(yr * C[i] + yi * S[i], 10))
   im = sat_10(rnd(yi * C[i] - yr * S[i], 10))

The frequency-corrected symbol is ``y1[n] = rot(y[n], phi[n])``.

**Restart.** A restart made in cycle a (section 6.4) also clears F, N, phi0,
the search history, the unwrap state psi_prev and th_prev, and y[-1] and
S_last of both polarizations at the end of cycle a, after the updates of
that cycle, as reset does. Each of these states is read and written by beat b in one fixed
cycle, listed below, so the beats that see the cleared value follow from the
table.

==================  =====================================  ======================
State               Read and written by beat b in cycle    First beat cleared
==================  =====================================  ======================
y[-1]               t_b + 15                               t_b = a - 14
phi0                t_b + 16                               t_b = a - 15
S_last              t_b + 20                               t_b = a - 19
Search history      t_b + 28                               t_b = a - 27
psi_prev, th_prev   t_b + 42                               t_b = a - 41
F, N                written in t_b + 23                    update of t_b = a - 22
==================  =====================================  ======================

**Phase estimate (QPSK).** Each polarization's P symbols are cut into P/B
sub-blocks of B consecutive symbols. For sub-block s::

   v1   = sat_10(rnd(y1 * y1, 6))
   v2   = v1 * v1
   V_s  = - sum over the B symbols of v2
   th_s = ang(V_s) >>> 2                (signed, -8192 .. 8191)

The negation puts the QPSK points, which sit at 45 degrees, on the axis
reference that the 16QAM estimator shares.

**Phase estimate (16QAM).** A beat whose tag carries 16QAM uses a blind phase
search over a quarter turn with 16 test phases ``ph_i = (i - 8) * 1024``
(i = 0 to 15). For each sub-block s and test phase i::

   u       = rot(y1, ph_i)
   D_i,s   = sum over the B symbols of dist(ur) + dist(ui)
   C_i,s   = sum over the B symbols of u * conj(lev(2 ur) + j lev(2 ui))
   dist(v) = (2 v - QS lev(2 v))^2

where lev(x) is 3 for x >= 2QS, 1 for 0 <= x < 2QS, -1 for -2QS <= x < 0 and
-3 below (QS is QAM_SCALE), so QS lev(x) is the nearest of -3QS, -QS, QS and
3QS, a tie taking the larger point, and the constellation points sit at plus
or minus QS/2 and 3QS/2. C_i,s is the correlation of the rotated symbols with
their decisions. The costs and correlations are summed over a window of 16
symbols, the sub-block itself and the K - 1 sub-blocks before it
(K = 16 / B, 2 in the default build and 4 in the layout build)::

   E_i,s = sum over k = 0 .. K-1 of D_i,s-k
   G_i,s = sum over k = 0 .. K-1 of C_i,s-k

The sums are exact (G fits 17 bits signed per component). The search picks
the test phase m of the smallest E_i,s, the lowest i on a tie, and refines it
by iterations 3 to 8 of the angle recipe on G_m,s, without the half-plane
fold::

   x = Re G_m,s,  v = Im G_m,s,  a = ph_m
   for i = 3 .. 8:
       if v > 0:  x, v, a = x + (v >>> i), v - (x >>> i), a + T_i
       if v < 0:  x, v, a = x - (v >>> i), v + (x >>> i), a - T_i
   th_s = wrapq(a)

where wrapq(x) = ((x + 8192) mod 16384) - 8192. An iteration with v = 0
changes nothing, so a window of zeros keeps th_s = ph_m. The correction is at
most 2,559 units either way, and its last step of 41 units lies below the
64-unit step of the rotation table. The unwrap and second rotation are the
same as for QPSK. The two estimators have the same latency.

A sub-block before the first of the beat is taken from the search history,
which holds the costs D and correlations C of the last K - 1 sub-blocks of
earlier valid beats and is 0 after reset. Every valid beat writes its last
K - 1 sub-blocks into the history, in either format. The first valid beat
after a gap, that is a valid beat whose arrival cycle follows a cycle without
a valid beat or is the first cycle after reset, takes the history as 0, so
its windows hold its own sub-blocks only and the window fills again over the
next beats. B (the build's SUBBLOCK) must divide 16, which the build checks
at elaboration.

The butterfly forms the first outputs after a gap from samples that arrived
before it (section 6.2), and these outputs carry the carrier phase from
before the gap. When the phase moved during the gap, every sub-block whose
window holds such an output can be decided between the two phases. With D
outputs from before the gap, these are sub-blocks 0 to ceil(D / B) + K - 2 of
the first beat after it, that is B (ceil(D / B) + K - 1) symbols. Such an
estimate can also lie more than 45 degrees from the next one, so the unwrap
takes a quarter-turn step and the output's quadrant rotation changes
after the gap. The differential decoder carries a wrong quadrant on the last
of these symbols into bits 1 and 0 of the next symbol (section 6.6). The
test channel gives D = 5, so in the default build these are the first 16
symbols and bits 1 and 0 of the 17th.

The window is causal, so its center lies (16 - B) / 2 symbols before
the center of the sub-block (4 symbols in the default build and 6 in the
layout build). A residual frequency of f turns per symbol after the NCO
biases the estimate by that many times f. A window of 8 symbols is not used
because the middle ring of 16QAM maps onto itself under a rotation of 36.87
degrees. When all 8 symbols of a sub-block lie on one of its two classes of
four points, a phase 37 degrees away fits as well as the carrier phase, and
the unwrap passes a step of that size.

**Unwrap.** Per polarization, the sub-block phases are unwrapped in time
order, across the beat and from the last sub-block of the previous valid
beat::

   psi_0 = wrap_16(psi_prev + wrapq(th_0 - th_prev))
   psi_s = wrap_16(psi_{s-1} + wrapq(th_s - th_{s-1}))

after which psi_prev and th_prev take the values of the last sub-block. Both
reset to 0, so the first beat after reset starts at psi_0 = th_0. A gap holds
them, so the first beat after a gap is unwrapped against the last sub-block
before it. If the carrier phase held still during the gap, the block
resumes without a quadrant jump. If it moved, the sub-blocks after the gap
can bring one (see the 16QAM estimate above).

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

For 16QAM the symbol is first turned into quadrant 0 by its quadrant Q:
(a, b) = (sr, si), (si, -sr), (-sr, -si) or (-si, sr) for Q = 0, 1, 2, 3.
Bit 3 is ``a >= QS`` and bit 2 is ``b >= QS``, with QS = QAM_SCALE, so the
inner bits do not change under a rotation by a quarter turn.

6.7 Timing-error word
---------------------

A Gardner detector measures the sampling phase on the ingest output, and a
proportional-integral loop filter turns the measurement into the timing-error
word ``ted_o`` that steers the sampling synthesizer. A positive word means the
on-time samples are late with respect to the symbol centers.

6.7.1 Detector
~~~~~~~~~~~~~~

The detector reads the butterfly input samples of beat b (section 6.2), which
leave the ingest in cycle t_b + 8. Samples of even index are taken as on-time
samples and samples of odd index as mid-symbol samples. This phase is fixed
and does not follow the sample phase d of the butterfly.

For each lane l (XI, XQ, YI, YQ), let c_l[i] be sample i of the beat (0 to
S-1), and c_l[-1], c_l[-2] the last and second-last sample of the previous
valid beat of that lane. Both are 0 after reset, and an invalid beat leaves
them unchanged. The detector output of beat b is::

   g_b = sum over l and n = 0 .. P-1 of (c_l[2n] - c_l[2n-2]) * c_l[2n-1]
   u_b = sat_16(rnd(g_b, K_SUM))

with ``K_SUM = ceil(log2(4 P))``, which is 8 for P = 48 and 4 for P = 4. The
sum is exact. The products of the I and Q lanes together form the real part of
``(x[2n] - x[2n-2]) conj(x[2n-1])`` for each polarization, and both
polarizations are added.

6.7.2 Loop filter
~~~~~~~~~~~~~~~~~

The loop filter holds a 32-bit signed integrator I, reset to 0. For every
valid beat b, with TED_EN, KP_SHIFT and KI_SHIFT as active in cycle t_b + 13::

   i_b  = (u_b * 2^16) >>> KI_SHIFT
   p_b  = (u_b * 2^16) >>> KP_SHIFT
   I   <= sat_32(I + i_b)                      (when TED_EN is 1)
   w_b  = sat_16((I + p_b + 2^15) >>> 16)      (I after the update)

The integrator is written at the end of cycle t_b + 14. When TED_EN is 0 the
integrator keeps its value and w_b is 0, so the synthesizer runs open loop and
the integrator resumes from the same value when TED_EN returns to 1.

6.7.3 Output
~~~~~~~~~~~~

The word w_b is presented on ``ted_o`` in cycle t_b + 17 with ``ted_valid_o``
high for that one cycle. Every valid beat gives one word, also with TED_EN at 0.
In every other cycle ``ted_valid_o`` is low and ``ted_o`` keeps the last word,
so an input gap holds both the integrator and the word. ``ted_o`` is 0 after
reset. TED_WORD reads ``ted_o`` and TED_INTEG reads I, as any register is
read (section 7.1).

6.7.4 Loop gains
~~~~~~~~~~~~~~~~

The reset values KP_SHIFT 0 and KI_SHIFT 7 are chosen for the loop below.
The loop must pull in a clock offset of 200 ppm without slipping a symbol,
which at P = 48 takes this wide a loop, so the phase margin is moderate.
The synthesizer is assumed to integrate the word: every word it takes moves
the sampling phase by ``-w_b * 2^-12`` samples, and it takes the word two
clocks after ``ted_valid_o``. With one beat per clock, the loop delay is 19
beats (17 in the block and 2 in the synthesizer). A clock offset then gives a
steady word of ``-S * ppm * 10^-6 * 2^12`` (about -79 at P = 48 and +200 ppm).

The detector gain was measured on the test channel (DP-QPSK, roll-off 0.1,
root-raised-cosine filters at both ends of the line, 10 PMD sections, 20 dB
SNR) at the AGC target of 1024. Without the receive filter the gain is about
2.6 times as high, and the loop gains must then be lowered. The loop figures
at the reset values are listed below. A sampling-phase error is counted in samples
from the symbol center. The loop has settled at the first beat from which
that error, averaged over the 256 beats up to and including each beat, stays
within 0.05 samples. The residual error is the rms of the
per-beat error from that beat to the end of a run of 3,000 beats at P = 48
and 6,000 beats at P = 4, and the limits of the table hold for runs of that
length. The figure falls as a run grows. The loop was run closed through the
synthesizer model of the testbench at +200 and -200 ppm, with a start error of
0.5 samples.

=============================  ==============  ==============
Figure                         P = 48          P = 4
=============================  ==============  ==============
Detector gain                  119 LSB/sample  158 LSB/sample
Detector noise (rms per beat)  9 LSB           130 LSB
Damping                        0.96            1.11
Phase margin                   44 degrees      37 degrees
Gain margin                    x 2.6           x 2.0
Settling time                  2,100 beats     1,000 beats
Residual phase error (rms)     0.02 samples    0.08 samples
=============================  ==============  ==============

The settling time and the residual error in the table are the limits that the
tests top_timing_loop and top_timing_loop_p4 check. With the bit-exact
detector and loop filter, on 18 draws of the test channel at each offset,
the loop model settles in 1,075 to 1,461 beats at P = 48 with 0.011 to 0.015
samples rms, and within 360 beats at P = 4 with at most 0.062 samples rms.
The loop model and the measurement of the detector are in
``dv/model/study_timing.py``.

6.8 Supervisor
--------------

The supervisor decides lock and starts the recovery actions of section 6.4.
It measures the block over evaluation windows of 2^W valid beats, where W is
WIN_LOG2, and makes one decision per window.

**Windows.** Beats are counted when their error power is formed, in cycle
t_b + 20. A beat that carries the loss (section 6.1) is not counted, and a
beat that is only low is counted. A window takes W as active in the cycle
in which its first beat is counted, closes with its 2^W-th counted beat, and
the next window starts with the next counted beat. A change of WIN_LOG2
therefore takes effect with the next window, and W in the metrics, tests and
means of a window below is the W of that window. A tap write
other than a gradient update (restart, software load, rebuild, re-center)
made in cycle a aborts the window in progress and any decision not yet made,
and the next window starts with the first valid beat that arrived in a cycle
at or after a - 7, which is the first beat filtered with the new set. So a
decision never rests on taps that are no longer in force, and a window never
mixes the old and the new set.

**Metrics.** Let b_1 to b_N be the beats of a window (N = 2^W) and b_N the
last one. The sums below run over the window's beats and, within a beat,
over the G gradient positions n = pos_j (clamped to P - 1 as in section 6.3).
All sums are exact.

==========  ================================================================
Metric      Definition
==========  ================================================================
E           Sum of the beats' error powers (section 6.3), then ``E >>> W``
PX, PY      Sum of ``|yx[n]|^2`` and of ``|yy[n]|^2``
QX, QY      Sum of ``(|yx[n]|^2 >> 5)^2`` and of ``(|yy[n]|^2 >> 5)^2``
Q16         Set when any beat of the window carries the 16QAM format in its tag
Q16_ALL     Set when every beat of the window carries the 16QAM format in its
            tag
DX, DY      Sum of the 16QAM decision power D_b (section 6.9.1) of output X and
            of output Y
EX, EY      Sum of the 16QAM error power E_b (section 6.9.1) of output X and
            of output Y
C_l         Sum of ``yx[n] * conj(yy[n + l])`` for l = -2 to 2, the terms
            with n + l outside 0 to P - 1 left out
H_f         Sum over k of the taps w_f[k] of one filter (complex)
DET         ``H_xx * H_yy - H_xy * H_yx`` (complex)
NRM         Sum over the four filters and 15 taps of ``|w_f[k]|^2``
b_f[k]      ``w_f[k-1] + 2 w_f[k] + w_f[k+1]`` per component, with the taps
            outside 0 to 14 taken as 0
E_k         Sum over the four filters of ``|b_f[k]|^2``
S0, S1      Sum of E_k, and sum of ``(k - 7) * E_k``
SX0, SX1    Sum of ``|b_xx[k]|^2 + |b_xy[k]|^2``, and the same weighted by k
==========  ================================================================

The tap metrics use the bank in force in cycle t_bN + 20, which is W(t_bN +
12). A ratio of wide values is tested without division. The values of one
test are first shifted right arithmetically (``>>>``) by ``s = max(0, L -
15)``, where L is the bit length of the largest magnitude among them (for a
signed value, the bit length of its absolute value), and the products are
then formed exactly.

**Dispersion.** The dispersion ratio of an output, ``kappa = G * 2^W * Q /
P^2`` scaled by 2^10 for the shift of Q, is near 1.1 for a separated QPSK
output at 12 dB, near 1.35 for a separated 16QAM output at 22 dB, and between
1.5 and 1.7 for an output that carries both polarizations in equal parts. The
equalizer can sit on such a mixed state with an error power below LOCK_TH,
because the CMA lowers the output gain there, so lock also tests kappa. Per
output, with the window means ``p = min(P >>> W, 2^32 - 1)`` and ``q = min(Q
>>> W, 2^32 - 1)``, ``s = max(0, L - 15)`` for the bit length L of p, ``p' = p
>> s``, ``lift = 6 + log2(G) + 10`` and ``num = min((q << lift) >> 2s, 2^40 -
1)``, the dispersion count is the number of thresholds t from 0 to 255 with
``t * p'^2 < num``, or 256 when ``num >= 256 * p'^2`` and num is not 0. D is
the larger count of the two outputs. It is compared with the limits
DISP_GOOD and DISP_KEEP of the window's format, fields of DISP_LIM in units
of 1/64. The reset values and the dispersion measured on separated outputs
are listed below.

==========  ============  ============  ==========================================
Window      DISP_GOOD     DISP_KEEP     Separated state measured (12 dB, 22 dB)
==========  ============  ============  ==========================================
QPSK only   77 (1.20)     84 (1.31)     1.10 to 1.13 (QPSK, 12 dB)
Q16 set     94 (1.47)     100 (1.56)    1.31 to 1.39 (16QAM, 22 dB)
==========  ============  ============  ==========================================

The measured ranges are those of every window decided in TRACK in the runs
of ``top_target_lock`` and ``top_qam`` on the bit-exact model, seeds 1 to 4.
Below about 8 dB, or with more residual ISI than the test channel leaves, a
separated QPSK output reaches 1.20, so it cannot gain lock at the reset
limits. Software can raise the limits for such a link, at the cost of a
smaller margin to the mixed state at 1.5. A limit of 255 passes every count
below 256. QX and QY hold 48 bits at W = 15, so no sum wraps. An output power whose
``|y|^2`` stays below 32 has Q = 0 and counts as not mixed, which lies far
below PWR_MIN at its reset value.

**Decision error.** A 16QAM output can converge to a wrong combination of
the inputs whose points still lie near the three rings, for instance after a
polarization step under lock. Its radius-directed error power then stays
below LOCK_TH and its dispersion count below DISP_KEEP, while 10 to 15% of
its bits are wrong. A window with Q16_ALL set is therefore also tested on
the carrier-recovered symbols, by the decision and error powers D_b and E_b
of the SNR estimate. The sums of beat b reach the supervisor in cycle t_b +
56, and DX, EX, DY and EY sum them over the beats of the window, which are
the beats that E sums. The pairs (EX, DX) and (EY, DY) are each shifted as
above, with s from the larger value of the pair, and an output is off the
grid when ``1024 * EX' > DEC_GOOD * DX'`` (for X) and far off the grid when
``1024 * EX' > DEC_KEEP * DX'``, and likewise for Y. DEC_GOOD and DEC_KEEP
are taken from DEC_LIM as active in cycle t_bN + 61. The test is not made
when CR_BYPASS is set in that cycle, because the symbols are then not
derotated. A ratio E/D of 1/1024 is -30.1 dB, and the reset values 32 and 40
lie at -15.1 and -14.1 dB. A window with a QPSK beat is not tested, so no
decision rests on sums taken across a format switch. DX to EY hold 42 bits
at W = 15, so no sum wraps. A build without 16QAM has no such window.

S1 / S0 is the walk centroid, in taps from the center, and SX1 / SX0 the
centroid of the X filters. Both are taken on b, the taps smoothed by
[1 2 1], because the receive filter leaves the band from
about 0.28 to 0.5 cycles per sample empty. The gradient has almost no
component there (ADC quantization only), so the part of the center spike
that lies in that band stays where it was loaded, and a centroid of the raw
tap energy reads about half the walk of the response that carries the
signal. The smoothing has a zero at 0.5 cycles per sample and no group
delay, so a delayed response keeps its centroid and a re-center moves
S1 / S0 by one tap. NRM uses the raw taps. With every tap at full scale b
fits 12 bits, E_k 26 bits, S0 30 bits and S1 34 bits (signed), so neither
sum wraps.

**Conditions.** The conditions of a window are listed below. T_CORR, T_DET
and T_WALK are fields of SUP_TH.

=============  ================================================================
Condition      Test
=============  ================================================================
diverged       ``NRM > NORM_MAX`` or ``NRM < NORM_MIN``
singular       for some l, ``256 * |C_l'|^2 > T_CORR * PX' * PY'`` on the
               shifted values of (C_l re, C_l im for every l, PX, PY), or
               ``256 * |DET'|^2 < T_DET * NRM'^2`` on the shifted values of
               (DET re, DET im, NRM)
walked         ``16 * |S1| > T_WALK * S0``, toward the side of the sign of S1
quiet          ``PX >>> W < PWR_MIN`` or ``PY >>> W < PWR_MIN``
mixed          ``D > DISP_GOOD`` of the window's format
mixed_keep     ``D > DISP_KEEP`` of the window's format
off_grid       Q16_ALL, CR_BYPASS 0 and ``1024 * EX' > DEC_GOOD * DX'``
               or ``1024 * EY' > DEC_GOOD * DY'``
off_grid_keep  Q16_ALL, CR_BYPASS 0 and ``1024 * EX' > DEC_KEEP * DX'``
               or ``1024 * EY' > DEC_KEEP * DY'``
good           ``E < LOCK_TH``, not quiet, not singular, not mixed, not
               off_grid
bad            ``E >= UNLOCK_TH``, or quiet, or mixed_keep, or off_grid_keep
=============  ================================================================

**Decisions.** The decision of a window is made in cycle t_bN + 64 with the
configuration of that cycle, except that the compares against LOCK_TH,
UNLOCK_TH, NORM_MAX, NORM_MIN, PWR_MIN and ACQ_TIMEOUT are registered in cycle
t_bN + 63 with the configuration of that cycle, and the decision error test
uses DEC_LIM and CR_BYPASS of cycle t_bN + 61. When AUTO_EN is 0, only the
lock decisions are made and no action is requested. Otherwise the first of
these that holds is taken:

1. diverged: restart (RESTART_DIV).
2. singular: rebuild.
3. walked: re-center. In ACQUIRE the window is also counted as in rule 4.
4. In ACQUIRE: a good window increments the good count, and the count
   reaching LOCK_COUNT enters TRACK (LOCK_GAINED). Any other window clears
   the count.
5. In TRACK: a bad window returns to ACQUIRE (LOCK_LOST) without an action,
   so the tap update returns to STEP_ACQ with the taps unchanged.

In ACQUIRE, every decision that does not enter TRACK also increments the
acquisition count, whichever of the above it takes, and so does a decision
in TRACK that returns to ACQUIRE because the window is quiet. When the count
reaches ACQ_TIMEOUT and no other action is taken, a restart is requested
(RESTART_TMO). ACQ_TIMEOUT = 0 disables the timeout. LOCK (STATUS) is set on
entering TRACK, also by a decision that re-centers.

The decision takes effect in cycle t_bN + 65: the new state, LOCK, SUP_ERR,
the event pulses and any requested action appear in that cycle. The good
count and the acquisition count are cleared on entering TRACK. The good
count in force in a cycle also selects the error of the 16QAM beats (section
6.3). The acquisition count saturates at 16 bits and counts with AUTO_EN at 0
too, and the timeout holds while the count is at or above ACQ_TIMEOUT, so a
timeout masked by another action fires at the next decision.

A requested action is made in cycle t_bN + 65. The state is REBUILD,
RECENTER or RESTART in that cycle alone, and returns to ACQUIRE in the next
cycle, or to TRACK after a re-center under lock. A re-center keeps lock and
the good count, because it leaves the output unchanged but for the tap that
falls off (section 6.4). Every other action clears lock (LOCK_LOST if it was
set), the good count and, after a restart, the acquisition count. A
software load (section 6.4) acts as an action here too. A RESTART command
made in cycle c requests a restart in cycle c + 1 (RESTART_SW), which wins
over any action of the supervisor in that cycle. For a RESTART or TAP_LOAD
command completed in cycle c, LOCK is cleared and LOCK_LOST pulses, if lock
was set, in cycle c + 2. An action that loses to another in its cycle (to a
RESTART command, or a rebuild or re-center to a load) is not made and raises
no event. A decision made in the cycle of a restart or software load does
not enter TRACK, because the action clears lock and the good count.

For a rebuild, the reversal point r is 12 plus the number of the values r'
= 12, 13, 14, 15 for which ``4 * SX1 >= (2 r' + 1) * SX0``, so r is twice
the energy centroid of the X filters, rounded and limited to 12 to 16. If
SX0 is 0, r is 14. A re-center shifts down when S1 is positive and up when it
is negative.

**Walk.** A sampling-clock offset moves the response by one tap per sample
of drift, and every re-center moves it back by one tap, so re-centers come
once per sample of drift. The centroid stays within T_WALK plus the drift of
about two windows. At the reset value of 0.75 tap the largest tap of the
smoothed response stays within one tap of tap 7, and a re-center leaves
0.5 tap before the test would fire the other way.

The tap loop is of first order, so the taps lag a clock walk by an amount
that grows with the step exponent, and the timing loop of section 6.7 is
meant to remove the offset in a closed link. Open loop at 10 ppm and P = 48
(G = 8), the taps need STEP_TRK = 7 to keep the bits free of errors at 20 dB
(``top_corner_walk`` and ``top_corner_walk_m10``, make test TIER=long). The
reset value of 11 is too slow to follow such a walk.

**Relock time.** After a polarization step in TRACK, the window holding the
step is decided bad at the latest when the next window closes, and lock
returns LOCK_COUNT good windows after the equalizer has settled. With
beats of P symbols per polarization, the worst relock time from the step is
``(LOCK_COUNT + 2) * 2^W * P`` symbols plus the settling time of the
equalizer at STEP_ACQ, with the evaluation offset of 64 cycles added once.
At the reset values (W = 7, LOCK_COUNT = 3, P = 48) the bound is 30,720
symbols plus the settling time. A re-center during the relock keeps the good
count and adds the 57 beats of the window that it aborts (2,736 symbols at
P = 48). A rebuild or restart clears the count, and the relock starts again.

**Loss of signal.** When the supervisor sees a beat that carries the loss
(section 6.1), in cycle t_b + 20, the window in progress is cleared and a
decision not yet made is aborted, also one due in that cycle. Lock is
cleared (LOCK_LOST if it was set) and the state is ACQUIRE from cycle
t_b + 21, and the good count is cleared. No action is requested and the
acquisition count keeps its value. An action of that cycle is still made,
and leaves lock cleared. No window closes while the beats carry the loss, so
no timeout restart falls in a loss of any length. The next window starts
with the first beat that does not carry the loss. The first LOS_COUNT - 1
beats of a dead input are counted, and a window that one of them closes is
decided in cycle t_b + 64, so with LOS_COUNT 16 and no input gap its
decision is aborted by the beat that sets LOS. With the taps and the ingest loops
held, the first windows after the return are good, so lock returns
``LOCK_COUNT * 2^W * P`` symbols plus LOS_COUNT beats and 64 cycles after
the signal (about 22,300 symbols at the reset values and P = 48), unless a
rebuild or restart clears the good count first.

**Dead input.** A dead input (any constant code, or noise below LOS_FLOOR)
sets LOS after LOS_COUNT beats and is handled as above. With LOS_FLOOR 0 the
detector is off, and a constant input is then removed by the DC estimate, so
the outputs fall to zero. While the DC estimate removes the constant, the
window in progress carries the step on both outputs. It can be decided bad
on E, which drops lock without counting, and the next windows can be
singular, each a rebuild whose abort starts the next window at a - 7,
before quiet windows follow. Every decision in ACQUIRE counts, and so does a
loss of lock by a quiet window. The restart (RESTART_TMO) is made in the
decision that brings the count to ACQ_TIMEOUT, at the latest the
ACQ_TIMEOUT-th decision after lock is lost, or in the first later decision
that takes no other action, and repeats every ACQ_TIMEOUT decisions. With
a valid beat in every clock a decision follows the one before by 2^W
cycles, or by 2^W + 57 cycles after an action, so a restart that no other
action delays comes at most ``ACQ_TIMEOUT * (2^W + 57)`` cycles after the
loss of lock. With LOS_FLOOR 0, WIN_LOG2 6, ACQ_TIMEOUT 3 and every lane held at
code 40 after lock, lock was lost 86 cycles after the input went dead,
rebuilds followed 150 and 271 cycles after it and the restart 392 cycles
after it (P = 48). The gain loop then raises the gain (to about 5.4 times
unity after 1,536 beats), so the returning signal is clipped until the gain
settles.

**Recovery bound.** Every recovery state lasts exactly one cycle, so the
supervisor is back in ACQUIRE (or TRACK after a re-center under lock) in the
cycle after the action, and no gradient update is written in the cycle of
an action.

**Events.** Each event pulses for one cycle, sets its bit in IRQ_RAW and
increments its 16-bit saturating counter.

6.9 SNR estimate
----------------

The SNR estimate measures the ratio of decision power to error-vector power of
each polarization over a window of valid beats and converts it to decibels.
It reads the soft outputs s of every symbol (section 6.5) together with the
format of the beat, as they enter the decision unit in cycle t_b + 50.

6.9.1 Beat sums
~~~~~~~~~~~~~~~

For each polarization and valid beat b, the sums below run over the P symbols
of the beat and, within a symbol, over both components v = sr and v = si.
QS is QAM_SCALE as active in cycle t_b + 51::

   A_b  = sum of |v|
   Q_b  = sum of v^2
   l(v) = 3 QS if |v| >= QS, else QS
   D_b  = sum of l(v)^2
   E_b  = sum of (2 |v| - l(v))^2

A_b and Q_b serve QPSK, and D_b and E_b serve 16QAM and the decision error
test of the supervisor (section 6.8). l(v) is twice the level
of the nearest 16QAM point, whose levels are QS/2 and 3QS/2 (section 6.5), so
D_b and E_b are four times the decision and error powers. All four sums are
formed for every beat, whatever its format. A build without 16QAM forms only
A_b and Q_b and measures every window as QPSK.

6.9.2 Window
~~~~~~~~~~~~

A window is 2^W valid beats, with ``W = max(6, SNR_LOG2)`` taken from SNR_LOG2
as active in cycle t_b1 + 56, where b1 is the first beat of the window. The
first window starts with the first valid beat after reset, and each window
starts with the valid beat after the last beat of the previous one. Let N =
2^W, bN the last beat of the window, and SA, SQ, SD, SE the sums of A_b, Q_b,
D_b and E_b over the window. The format of the window is the format of bN.

For a QPSK window, the decision point of every symbol is the point
(sign(sr) a, sign(si) a) at the scale ``a = SA / (2 N P)``, the mean absolute
component. The decision power is ``2 N P a^2`` and the error-vector power is
``SQ - 2 N P a^2``. Both are multiplied by 2 N P, which removes the division::

   D = SA^2
   E = 2 N P * SQ - SA^2

For a 16QAM window::

   D = SD
   E = SE

E is never negative, and E = 0 only when every component has the same
magnitude (QPSK) or sits on a point (16QAM).

6.9.3 Conversion to decibels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ratio D/E is converted to a signed value in units of 1/256 dB. For X > 0,
let L(X) be the position of its leading one, ``L(X) = floor(log2 X)``, and
f(X) the eight bits below the leading one, ``f(X) = floor(X * 2^(8 - L(X))) -
256``, which for L(X) < 8 reads zero bits below the last bit of X. Then::

   lg(X) = 197283 * L(X) + T[f(X)]
   snr   = sat_16(rnd(lg(D) - lg(E), 8))

where lg(X) is 10 log10 X in units of 2^-16 dB and T is a table of 256
unsigned 18-bit entries::

   T[f] = round(2^16 * 10 * log10(1 + (f + 0.5) / 256))

with 197283 = round(2^16 * 10 * log10 2). The rounding is half away from zero
and no entry lies within 10^-6 of a tie. The value is ``snr = -32768`` when
D = 0, and ``snr = 32767`` when D > 0 and E = 0.

T reads the center of each mantissa interval, so lg(X) is within 0.0085 dB of
10 log10 X for every X > 0, and snr is within 0.02 dB of 10 log10(D/E) wherever
it does not saturate.

6.9.4 Update
~~~~~~~~~~~~

The values of both polarizations are written together. The value of a window
is in SNR_X and SNR_Y from cycle t_bN + 96 until the next window replaces it,
and SNR_VALID of both registers is set from then on. Before the first window
completes, after reset, both registers read 0. An input gap delays the next
update and changes no sum. A change of SNR_LOG2 takes effect with the next
window.

6.10 PRBS checker
-----------------

The PRBS checker counts bit errors in a pseudo-random test pattern carried by
the decoded hard bits of each polarization. It is self-synchronizing, so it
needs no seed and locks to the pattern at any phase. A build with EN_PRBS = 0
contains no checker, its registers read 0, writes to them are ignored, and the
PRBS event never fires.

6.10.1 Bit stream
~~~~~~~~~~~~~~~~~

Each polarization is checked on its own bit stream, which is built from the
hard bits of its valid beats (section 6.6), as they leave the block in cycle
t_b + 53. The symbols are taken in order n = 0 to P-1, and within a symbol
bit 1 comes before bit 0 for a QPSK beat, and bits 3, 2, 1, 0 come in that
order for a 16QAM beat. A beat therefore adds M = 2P bits (QPSK) or M = 4P
bits (16QAM) to the stream. Invalid beats add nothing.

6.10.2 Check
~~~~~~~~~~~~

The pattern is selected by PRBS_POLY and PRBS_INV as active in cycle t_b + 53.
The polynomials and their taps are listed below.

=========  =========  ===================  ======
PRBS_POLY  Pattern    Polynomial           A, B
=========  =========  ===================  ======
0          PRBS7      x^7 + x^6 + 1        6, 7
1          PRBS15     x^15 + x^14 + 1      14, 15
2          PRBS23     x^23 + x^18 + 1      18, 23
3          PRBS31     x^31 + x^28 + 1      28, 31
=========  =========  ===================  ======

With r[k] the stream bits and r[k-1] the bit before r[k], bit k is flagged
when::

   r[k] xor r[k-A] xor r[k-B] xor PRBS_INV = 1

The previous bits reach back across beats and through gaps. The history is 0
after reset. A single bit error in a locked stream is flagged three times (at
k, k + A and k + B), so the counters read three times the number of bit
errors. Set PRBS_INV for a pattern sent inverted. The flag count F_b of a
beat is the number of flagged bits among its M bits.

6.10.3 Synchronization
~~~~~~~~~~~~~~~~~~~~~~

Each polarization has a sync state, HUNT or SYNC, which is HUNT after reset.
It is updated once per valid beat, at the end of cycle t_b + 56, by the rules
below.

* In HUNT, a beat with F_b = 0 increments a run count and any other beat
  clears it. When the run count reaches 8 the state becomes SYNC and the run
  count is cleared.
* In SYNC, a beat with ``4 F_b > M`` increments a loss count and any other beat
  clears it. When the loss count reaches 4 the state becomes HUNT and the loss
  count is cleared.

A random stream flags half its bits, so four such beats in a row end the sync.

6.10.4 Error count and event
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each polarization has a 32-bit error counter, reset to 0. Every valid beat
whose state is SYNC before its own update adds its F_b to the counter, which
saturates at 2^32 - 1. Beats in HUNT add nothing, and the beat that completes
the sync has no flags. The counter is written at the end of cycle t_b + 56.
PRBS_ERR_X and PRBS_ERR_Y (type RC) clear as a whole on a write with all
four strobes set, and any other write leaves them unchanged. A clear in the
same clock as an addition leaves that addition alone in the counter.

The PRBS event (interrupt bit 7) pulses in cycle t_b + 57 when beat b flagged
errors (F_b > 0) on a polarization whose state was SYNC before the beat's own
update. It pulses also while that counter stands at its limit and does not
change. Flags in HUNT raise no event.

7 Registers
===========

7.1 Access
----------

A write completes in its first access cycle, with no wait state. A read
has one wait state: ``pready_o`` is low in the first cycle of its access
phase and high in the second, in which it completes. The read data are taken
in the first access cycle, so a read returns the register as it was in the
cycle before the one in which it completes. ``pready_o``, ``prdata_o`` and
``pslverr_o`` come straight from registers, so no path runs from an input to
them. ``prdata_o`` and ``pslverr_o`` are meaningful only in the cycle in
which a transfer completes. Addresses are byte addresses and must be word
aligned. An access to an address that is not in the map completes with
``pslverr_o`` high, read data 0 and no effect. A write to a read-only
register is ignored without error. ``pstrb_i`` masks the bytes of every
write, to CMD and IRQ_STATUS as well. Read data is given for fields as listed
and 0 elsewhere.

7.2 Map
-------

The register map is listed below. Type RW is read-write, RO read-only, WO
write-only (reads 0), W1C read with write-one-to-clear, RC read-only with a
write of any value clearing it.

.. table:: Register map

   ==========  ============  ====  ====================================================
   Offset      Name          Type  Fields
   ==========  ============  ====  ====================================================
   0x000       ID            RO    [31:0] 0x4E4E5101
   0x004       BUILD         RO    [7:0] P, [11:8] G, [15:12] B, [16] EN_16QAM,
                                   [17] EN_PRBS, [23:20] taps per filter (15)
   0x008       CMD           WO    [0] COMMIT, [1] SNAPSHOT, [2] TAP_LOAD,
                                   [3] RESTART
   0x00C       STATUS        RO    [0] COMMIT_PENDING, [1] LOCK, [2] LOS, [6:4] supervisor state
                                   (0 ACQUIRE, 1 TRACK, 2 REBUILD, 3 RECENTER,
                                   4 RESTART)
   0x010       IRQ_STATUS    W1C   [8:0] event status, masked by IRQ_ENABLE
   0x014       IRQ_ENABLE    RW    [8:0] enables
   0x018       IRQ_RAW       RO    [8:0] event status before the mask
   0x040       CTRL          RW    [0] FMT, [1] FREEZE, [2] CR_BYPASS, [3] LEAK_EN,
                                   [4] DC_EN, [5] AGC_EN, [6] FREQ_EN
   0x044       INGEST        RW    [4:0] DC_SHIFT, [12:8] AGC_SHIFT, [27:16] AGC_GAIN
   0x048       AGC_TARGET    RW    [15:0] AGC_TARGET
   0x04C       LOS_CTRL      RW    [15:0] LOS_FLOOR (variance per sample),
                                   [31:16] LOS_COUNT (valid beats, 0 acts as 1)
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
   0x088       CR            RW    [3:0] FREQ_SHIFT, [15:8] QAM_SCALE
   0x0A0       SUP_CTRL      RW    [3:0] WIN_LOG2 (6 to 15, lower values act as 6),
                                   [4] AUTO_EN, [11:8] LOCK_COUNT (0 acts as 1),
                                   [31:16] ACQ_TIMEOUT (windows)
   0x0A4       LOCK_TH       RW    [31:0]
   0x0A8       UNLOCK_TH     RW    [31:0]
   0x0AC       SUP_TH        RW    [7:0] T_CORR, [15:8] T_DET, [23:16] T_WALK
   0x0B0       NORM_MAX      RW    [27:0]
   0x0B4       NORM_MIN      RW    [27:0]
   0x0B8       PWR_MIN       RW    [31:0]
   0x0BC       DISP_LIM      RW    [7:0] DISP_GOOD of QPSK, [15:8] DISP_KEEP of QPSK,
                                   [23:16] DISP_GOOD of 16QAM, [31:24] DISP_KEEP of 16QAM
   0x0C0       CNT_LOCK      RC    [15:0] lock gained events, saturating
   0x0C4       CNT_UNLOCK    RC    [15:0] lock lost events
   0x0C8       CNT_REBUILD   RC    [15:0] rebuilds
   0x0CC       CNT_RECENTER  RC    [15:0] re-centers
   0x0D0       CNT_RST_DIV   RC    [15:0] restarts on divergence
   0x0D4       CNT_RST_TMO   RC    [15:0] restarts on acquisition timeout
   0x0D8       CNT_RST_SW    RC    [15:0] restarts by software
   0x0DC       DEC_LIM       RW    [7:0] DEC_GOOD, [15:8] DEC_KEEP (1/1024)
   0x0E0       SUP_ERR       RO    [31:0] E of the last decided window, saturated
   0x100       SNR_CTRL      RW    [3:0] SNR_LOG2 (6 to 15, lower values act as 6)
   0x104       SNR_X         RO    [15:0] SNR of X in 1/256 dB, two's complement,
                                   [16] SNR_VALID
   0x108       SNR_Y         RO    as SNR_X, for Y
   0x110       TED_CTRL      RW    [0] TED_EN, [12:8] KP_SHIFT, [20:16] KI_SHIFT
   0x114       TED_WORD      RO    [15:0] ``ted_o``
   0x118       TED_INTEG     RO    [31:0] integrator I
   0x120       PRBS_CTRL     RW    [1:0] PRBS_POLY, [4] PRBS_INV
   0x124       PRBS_STATUS   RO    [0] SYNC of X, [1] SYNC of Y
   0x128       PRBS_ERR_X    RC    [31:0] flags counted on X, saturating
   0x12C       PRBS_ERR_Y    RC    [31:0] flags counted on Y, saturating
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
INGEST          (256 << 16) | (9 << 8) | 12      Gain 1.0, AGC shift 9, DC shift 12
AGC_TARGET      1024                             Mean square per sample
LOS_CTRL        (16 << 16) | 1                   LOS_COUNT 16, LOS_FLOOR 1
SKEW_*          0
STEP            (16 << 16) | (11 << 8) | 6       LEAK_SHIFT 16, STEP_TRK 11, STEP_ACQ 6
R2_QPSK         8192
R2_16QAM        10813
RDE_R1          1638
RDE_R2          8192
RDE_R3          14746
RDE_TH12        4915
RDE_TH23        11469
GRAD_POS0/1     pos_j = j * (P / G) for j < G,
                0 for j >= G
CR              (57 << 8) | FREQ_SHIFT (below)   QAM_SCALE 57
SUP_CTRL        (64 << 16) | (3 << 8) | 0x17     Timeout 64, LOCK_COUNT 3, AUTO_EN,
                                                 WIN_LOG2 7
LOCK_TH         1200000
UNLOCK_TH       2000000
SUP_TH          (12 << 16) | (16 << 8) | 128     T_WALK 0.75 tap, T_DET 1/16,
                                                 T_CORR 1/2
NORM_MAX        524288
NORM_MIN        32768
PWR_MIN         16384
DISP_LIM        (100 << 24) | (94 << 16)         DISP_KEEP 100 and DISP_GOOD 94
                | (84 << 8) | 77                 (16QAM), 84 and 77 (QPSK)
DEC_LIM         (40 << 8) | 32                   DEC_KEEP 40, DEC_GOOD 32
SNR_CTRL        10                               Windows of 1024 valid beats
TED_CTRL        7 << 16                          Open loop, KP_SHIFT 0, KI_SHIFT 7
PRBS_CTRL       3                                PRBS31, not inverted
IRQ_ENABLE      0
LOAD_TAP        0
LOAD_PHASE      0
SNAP_TAP        0
SNAP_PHASE      0
==============  ===============================  ===================================

The FREQ_SHIFT reset value depends on the build. The frequency accumulator
averages about 2^FREQ_SHIFT beats, that is 2^FREQ_SHIFT * P symbols, and the
reset value is the whole number s for which 2^s * P lies nearest to 12,288
symbols on a log scale, which is the largest s with
``4^s * P^2 <= 2 * 12288^2``. The values of the builds are listed below.

==========================  ======  ==========  ================
Build                       P       FREQ_SHIFT  Symbols averaged
==========================  ======  ==========  ================
Default, no 16QAM, no PRBS  48      8           12,288
Layout                      4       12          16,384
==========================  ======  ==========  ================

At FREQ_SHIFT 8 the layout build would average 12 times fewer symbols, and
the estimate would wander about 3.5 times as far. The gain g of the
frequency accumulator (section 6.5) follows the same reset value. The 16QAM phase search
turns a residual frequency into a phase bias of (16 - B) / 2 times that
frequency (section 6.5), 6 symbols' worth in the layout build.

The loop, step and supervisor values above are tuned for the acquisition
channel of the targets (DP-QPSK at 12 dB through 10 sections of 0.03-sample
DGD). With them and no write other than CTRL, the block meets the lock,
singular-start and rotation-step targets (``top_target_lock``,
``top_target_singular`` and ``top_target_step35``, which write nothing
else).

DP-16QAM acquires with a smaller step than the QPSK reset value and tracks
with a larger one. The STEP value below is written with FMT = 1 in CTRL and
taken by the same commit, and STEP is written back with FMT = 0 on a return to
QPSK. Every other value holds for both formats. The lock test of the
supervisor uses its 16QAM dispersion limits (section 6.8) for every window
that holds a 16QAM beat, and tests the decision error of every window whose
beats are all 16QAM.

==============  ===============================  ===================================
Format          STEP                             Meaning
==============  ===============================  ===================================
DP-QPSK         (16 << 16) | (11 << 8) | 6       Reset value, STEP_ACQ 6
DP-16QAM        (16 << 16) | (9 << 8) | 7        STEP_ACQ 7, STEP_TRK 9
==============  ===============================  ===================================

At STEP_ACQ 6 the constant-modulus misadjustment on noiseless 16QAM holds
the output error vector near -18 dB. That error power lies well within
LOCK_TH, so lock comes early and the decisions stay noisy after it. At
STEP_TRK 11 the radius-directed error converges slowly after lock. On the
noiseless 16QAM phase channel of seed 2 the output error vector is still
-20 dB 10,000 symbols after lock and -22.5 dB 80,000 symbols after it, and
isolated decision errors remain in that time. STEP_TRK 9 reaches about -25 dB
within the same 80,000 symbols. With the values of the table the phase
channels of seeds 1 to 8 lock after 21,504 to 33,792 symbols on the
bit-exact model. ``top_qam``, ``top_qam_phase``, ``top_qam_gap`` and
``top_corner_switch`` run 16QAM with these values.

E and the output power means sum over the G gradient positions of a beat,
so LOCK_TH, UNLOCK_TH and PWR_MIN above hold for G = 8. These reset values
hold in every build. With G = 4 (the layout build), software writes half of
them to keep the margins of G = 8. The dispersion test
takes G into account and needs no change.

The acquisition timeout must exceed the time the equalizer needs to leave
the worst start state, because a restart reloads the same center spike. At
the reset values it is 64 windows (393,216 symbols), against a separation
time, lock included, of at most 58,368 symbols at 45-degree equal-power coupling
(``top_corner_coupling45`` on the bit-exact model, seeds 1 to 4).

7.4 Shadowed configuration
--------------------------

Writes to the RW registers from CTRL to DISP_LIM, and to DEC_LIM, SNR_CTRL,
TED_CTRL and PRBS_CTRL, land in shadow registers, and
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
TAP_LOAD, RESTART within one write. The timing of SNAPSHOT and TAP_LOAD is
given in section 6.4 and that of RESTART in section 6.8. A snapshot and a tap
load in the same write snapshot the taps in force before the load.

A write to an event counter clears the bytes that ``pstrb_i`` selects. A
counter read in the cycle of its increment returns the value before it, and a
clear that meets an increment in one clock clears the selected bytes and
then adds the increment, so a full clear leaves the counter at 1.

7.6 Interrupts
--------------

IRQ_RAW holds one sticky bit per event. IRQ_STATUS reads IRQ_RAW masked by
IRQ_ENABLE, and a write of 1 to an IRQ_STATUS bit clears that bit of IRQ_RAW.
When an event and a clear of its bit meet in one clock, the bit stays set.
``irq_o`` is high while any bit of IRQ_STATUS is set. The events are listed
below.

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
8      Loss of signal
=====  ==================

The PRBS and loss-of-signal events have no event counter.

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
