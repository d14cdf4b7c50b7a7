==============================
Nnewi-EQ design review record
==============================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported faults they could
show. A second reading of the plan added the cases of section 1.2. The plan
was fixed for each finding, and the tables name the test or run that covers
it. Test names are those of ``dv/testlist``.

1.1 First review
----------------

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - QPSK with a residual phase of 0.1 rad and no noise. arg(sum y^4)/4
       returns theta + pi/4 and puts every symbol on a decision boundary.
     - high
     - The QPSK estimate is arg(-sum y^4)/4, so both estimators share the
       axis-aligned reference.
     - top_model (bit-exact), top_cma (no bit error at 20 dB), top_qam_phase
       (QPSK phases without noise), top_corner_switch (QPSK to 16QAM and
       back under lock).
   * - 2
     - P = 4, output 0 with d = 0 needs sample -14, two beats back, and the
       ingest skew needs 35 samples, four beats back.
     - high
     - Histories are sized in samples (14 for the butterfly and gradient
       windows, 35 for ingest), shift only on valid beats and are checked at
       elaboration.
     - top_frozen_p4 and top_model_p4 with gaps, unit_butterfly_p4.
   * - 3
     - Re-center under lock with d stamped at ingest. Up to eight beats are
       filtered with shifted taps and the old phase.
     - high
     - d lives in the tap set and reaches the butterfly with the taps, so
       both change on one beat.
     - Butterfly assertion that taps and d reach the multipliers in one
       clock, unit_tap_update (re-centers with and without a wrap), model
       self-test of output continuity across a re-center.
   * - 4
     - Skew changed from 3.9 to 4.1 samples. The integer part switches at
       once and the fraction 60 beats later. A second commit in the middle
       of the computation mixes lanes.
     - high
     - The engine latches all lanes at start, a new activation restarts it,
       and the whole skew set swaps at one beat, 128 cycles after
       activation.
     - unit_ingest_p4 and unit_ingest_p48 (activations at t_a + 1, + 60,
       + 127, + 128), top_model (skew change and two quick commits,
       bit-exact).
   * - 5
     - Software loads singular taps just after a window boundary, and the
       evaluation in flight asserts lock on the old taps.
     - high
     - Any tap write other than a gradient update aborts the window and the
       evaluation, clears lock, and lock rests only on a window that began
       after the write.
     - Supervisor SVA and formal properties (no decision or lock within a
       window of an action), unit_supervisor (loads aimed at the window
       close, the decision and the action cycle).
   * - 6
     - A 35-degree step just after a window boundary relocks in 44,000 to
       61,000 symbols.
     - high
     - Pipelined tap metrics, decisions 44 cycles after the window closes,
       windows down to 64 beats, loss of lock returns to the acquisition
       step, relock bound in the specification.
     - top_target_step35 at the worst window phase, top_target_step1, 10
       and 20 in the long tier.
   * - 7
     - A commit written during a long input gap, followed by more shadow
       writes, puts the uncommitted set live.
     - medium
     - A commit copies the shadows to a staging set, a pending bit shows
       it, and the last commit wins.
     - top_regs (commit during a gap with later shadow writes), unit_regs.
   * - 8
     - Rebuild after the X filters walked half a tap centers Y half a
       symbol from X.
     - medium
     - Rebuild reverses about twice the X centroid, limited to 12..16.
     - unit_tap_update (rebuilds at r = 12 to 16 with off-center X
       filters), model self-test of r, top_target_singular.
   * - 9
     - The P = 4 build is several hundred thousand cells, past the limit
       for one layout.
     - high
     - Layout unit by unit from one configuration and constraint file,
       with slice modules.
     - make synth and make synth-layout, cell counts per unit in the
       README. make pnr lays out the units and slices listed in the
       README, with the parts not yet laid out named there.
   * - 10
     - Target runs are about two million symbols.
     - medium
     - Simulator rate measured, long runs sharded one process per test and
       seed.
     - The test runner runs one process per test line. Rates are in the
       README.
   * - 11
     - A re-center wrap skips or repeats a symbol and the NCO phase jumps.
     - low
     - The slip is carried in the tag, and the NCO advances P - 1 or
       P + 1 increments on that beat.
     - unit_carrier_p4 (slips of both kinds on a continuous carrier), model
       self-test of the phase across a slip, top_corner_walk and
       top_corner_walk_m10 (wraps in both directions, bit-exact, each slip
       matched by the output delay step).

1.2 Second reading
------------------

The cases below were found by a second reading of the plan. Nothing was run
for them then.

.. list-table:: Second reading findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 12
     - Dead input. CMA error and error power are 0, the correlation test
       0 > 0 fails, lock is reported, and leakage decays the taps to 0.
     - high
     - A floor on each output's mean power (PWR_MIN) for lock, and a tap
       norm below NORM_MIN treated as divergence.
     - top_corner_dead (lock drops, a restart follows, lock returns),
       unit_supervisor (quiet and small-norm windows).
   * - 13
     - The 16QAM lock metric changes scale when the error unit switches to
       the radius-directed error at lock, so loss of lock is missed.
     - medium
     - The error power uses the radius-directed error for 16QAM in every
       supervisor state.
     - unit_error (both formats and supervisor states).
   * - 14
     - Snapshot, load and restart leave out the sample phase d.
     - medium
     - The tap set holds d. Snapshot and load carry it, and reset and
       restart set it to 0.
     - top_frozen (load with d = 1, snapshot), unit_tap_update (restart).
   * - 15
     - A commit moves a gradient position. The error unit and the tap
       update select at different stages, so e(3) meets x(20) for some
       beats.
     - high
     - The positions travel in the beat tag, and both units select by the
       tag.
     - top_model (positions changed under traffic, bit-exact), top_update.

1.3 Dispersion test in the lock condition
-----------------------------------------

The dispersion test of the supervisor (section 6.8 of the specification) was
added after the block was built, and the change was reviewed in the same way.
The case that led to it and the findings of that review are listed below.

.. list-table:: Dispersion test findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 16
     - 45-degree equal-power coupling behind sections whose angles sum to
       zero. The center spike sits on the maximum of the CMA cost of both
       rows, the error power of the mixed state is below LOCK_TH because the
       CMA lowers the output gain, lock is reported after 27,648 symbols on
       mixed outputs and the tracking step holds them there (bit error ratio
       0.2 to 0.3).
     - high
     - Lock also requires the dispersion ratio of both outputs below a fixed
       limit per format, and a window above a higher limit drops lock.
       STEP_ACQ resets to 6, so the outputs leave the saddle within the
       100,000-symbol target.
     - top_corner_coupling45 (seeds 1 to 4 on the bit-exact model, seed 1 on
       the RTL), unit_supervisor, unit_supervisor_p4.
   * - 17
     - A partly mixed state measures 1.24 to 1.31 against a single QPSK limit
       of 1.25, so a run of windows on either side of the limit can gain lock
       and drop it again.
     - medium
     - Hysteresis: a good window needs D at or below 77 (1.20), lock is kept
       up to 84 (1.31), and 94 and 100 for a window with 16QAM beats. The
       largest separated window measured in TRACK is 1.14 (QPSK, 12 dB,
       coupling corner included) and 1.39 (16QAM, 22 dB).
     - top_target_lock (no loss after lock), top_qam, top_corner_switch.
   * - 18
     - The limits are fixed, so a user below about 8 dB or with more residual
       ISI cannot move them.
     - low
     - None in this revision. The limits are stated in the specification
       with the SNR below which a separated QPSK output cannot gain lock.
     - None (limitation stated).
   * - 19
     - The squared-power sums could wrap at the largest window, and the
       truncation of ``|y|^2 >> 5`` biases the ratio at small output power.
     - low
     - QX and QY hold 48 bits at W = 15. The power at which the truncation
       matters (``|y|^2`` below 32) lies far below PWR_MIN, which is stated.
     - test_nnq_model (dispersion boundary cases by hand).

1.4 Phase search window
-----------------------

The 16QAM phase search was changed from one 8-symbol sub-block to a window
of 16 symbols, and the change was reviewed in the same way. Row 20 is the
failure that led to it, and rows 21 to 23 are the findings of its review.

.. list-table:: Phase search window findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 20
     - 16QAM without noise at 0.30 rad. A sub-block whose 8 symbols all lie
       on one class of the middle ring fits a phase 37 degrees away as well
       as the carrier phase. The unwrap passes the step, and the sub-block is
       decided 39 degrees off (18 bit errors). At 22 dB on seed 4 the bit
       error ratio is 2.5e-3.
     - high
     - The search sums each test phase's cost over the sub-block and the
       sub-blocks before it, 16 symbols in all and across beats, before the
       minimum.
     - unit_carrier_p4 and unit_carrier_p48 (middle-ring sub-blocks at the
       phase whose image falls on a test phase, residual frequency across
       the search range), top_qam_phase (four phases and a 1 GHz offset),
       top_qam and top_qam_s2 to _s4.
   * - 21
     - Input gap during which the carrier phase moves. A cost from before
       the gap summed with the first sub-block after it can pick a phase
       between the two.
     - medium
     - The first valid beat after a gap reads the search history as zero,
       so its windows hold its own sub-blocks only.
     - unit_carrier_p4 and unit_carrier_p48 (26-degree step across a gap,
       bit-exact), top_qam_gap.
   * - 22
     - A sub-block length that does not divide 16 gives no whole number of
       sub-blocks per window.
     - low
     - The search checks at elaboration that SUBBLOCK divides 16, and the
       model refuses such a build.
     - Lint and elaboration of the four builds, model self-test.
   * - 23
     - Seed 4 at 22 dB measures 7.1e-4 against the bound of 1e-3, a small
       margin on one seed.
     - low
     - No design change. Every seed from 1 to 4 runs in the long tier, and
       the README gives the measured ratios.
     - top_qam and top_qam_s2 to _s4 (``make test TIER=long``).

1.5 Walk metric
---------------

The walk metric was changed after top_corner_walk showed re-centers once
per 2.9 samples of drift at 10 ppm. The change was reviewed in the same way,
by working its cases on the model. The findings are listed below.

.. list-table:: Walk metric findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 24
     - A 10 ppm clock walk. The receive filter leaves the band near half
       the sample rate empty, so the part of the center spike that lies
       there never adapts. The raw energy centroid reads -1.33 taps when
       the response has walked 4.7 taps, and one re-center fires in 5.8
       samples of drift.
     - high
     - The walk centroid is taken on the taps smoothed by [1 2 1], and
       T_WALK resets to 0.75 tap, so re-centers come once per sample and
       the largest in-band tap stays within one tap of the center.
     - top_corner_walk (+10 ppm) and top_corner_walk_m10 (-10 ppm),
       unit_supervisor, model self-tests of the centroid.
   * - 25
     - At 0.75 tap a converged filter slightly off center on an ordinary
       channel could re-center, and every second re-center slips a symbol.
     - high
     - None needed. On the model no re-center fires under lock on any
       top-level channel without a clock offset (target lock, singular and
       step seeds 1 to 4, steps 1, 10 and 20, dgd05, coupling45, dropout,
       switch, dead, qam seeds 1 to 4). In top_corner_dead a rebuild about
       r = 12 after the signal returns is followed by one re-center in
       acquisition, without a slip, which centers the filters. It costs
       windows: lock returns 89,856 symbols after the signal instead of
       59,808 at the old threshold, inside the 100,000-symbol target. On
       seed 2 two re-centers (up, then down) fire in acquisition and lock
       returns after 72,384 symbols instead of 66,912.
     - Every top-level scenario without a clock offset fails on a
       re-center, except one in the recovery from a dead input before the
       next lock.
   * - 26
     - The taps follow a clock walk with a lag that grows with the step
       exponent. At STEP_TRK = 11 and 10 ppm (P = 48) lock drops within a
       sample of drift, and at 10 the taps stop following and the output
       slips with no flag.
     - medium
     - The specification gives the step that a walk needs. The walk cases
       run open loop and program STEP_TRK = 7. In a link the timing loop
       removes the offset.
     - top_corner_walk, top_corner_walk_m10.
   * - 27
     - The rebuild point r still uses the raw X-filter centroid, which
       after a long walk can sit on the left-over spike.
     - low
     - SX0 and SX1 are taken on the same smoothed taps.
     - unit_supervisor (rebuild points on exact bounds), model self-test
       of r, top_target_singular.
   * - 28
     - The wider walk sums could wrap at full-scale taps.
     - low
     - Widths stated in the specification and checked at elaboration.
     - make lint and make elab on every build.

1.6 Layout and timing closure
-----------------------------

The findings below came from laying out the layout build piece by piece,
from the timing of the P = 48 builds and from probes of the tests. Each was
worked to its cause before the fix.

.. list-table:: Closure findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 29
     - 16QAM without noise, a 26-degree carrier step during an input gap,
       seed 4. The first 5 outputs after the gap are formed from samples
       held before it, so the window of sub-block 1 holds both phases and
       is decided 28 degrees off. The differential decoder carries that
       quadrant into bits 1 and 0 of the next symbol, one symbol past the
       16 that the test excused.
     - low
     - No design change. Section 6.5 of the specification states the fill
       after a gap and the one-symbol differential tail, and the test takes
       the fill from the measured delay.
     - top_qam_gap, top_qam_gap_s4, model self-tests of the gap split.
   * - 30
     - Noiseless 16QAM channels that couple 0.43 to 0.59 of the power
       across converge slowly at STEP_ACQ 8 (lock at 46,080 to 58,368
       symbols, seed 35 after a rebuild at 110,256).
     - low
     - No design change. No requirement sets a 16QAM acquisition time. The
       case is kept visible as a known failing long-tier test.
     - top_qam_gap_still_s22 (known).
   * - 31
     - The gradient select had a path from its phase input to its sample
       outputs without a register, which missed setup by 20.3 ps when laid
       out alone under the port budgets.
     - medium
     - The select registers the phase-shifted window and the decoded
       position, and the window delay is one stage shorter, so the gradient
       sees the same samples in the same clock.
     - unit_tap_update, unit_tap_update_p4, top_model_p4, layout of
       nnq_grad_select.
   * - 32
     - The 16QAM phase search (64,292 cells at P = 4) does not fit one
       layout.
     - medium
     - Split into four cost slices of four test phases each and a window
       search module, with the same registers and latency.
     - unit_carrier_p4, unit_carrier_p48, top_qam_phase, top_qam_gap,
       layouts of nnq_bps_cost_g0 to _g3 and nnq_bps_search.
   * - 33
     - The rebuild path of the tap bank (saturating negation and reversal
       select between two filters) had no register inside the bank and
       missed setup by 186.6 ps in the layout of the tap update's own
       logic.
     - medium
     - The receiving filter forms the reversed row itself in front of its
       accumulator register, and the bank passes the raw source rows.
     - unit_tap_update, unit_tap_update_p4, top_target_singular, the tap
       update proof (negated parts added), layouts of the tap filters and of
       nnq_tap_update_glue.
   * - 34
     - At P = 48 the decision's output register drove the PRBS checker as
       well as the ports, and the path missed 1875 ps by 20 ps.
     - medium
     - The checker holds its own copy of the decision's output register,
       loaded from the decision's last stage.
     - unit_decision, unit_prbs, top_model_p4, ``make synth``.
   * - 35
     - The output of a butterfly slice and of a gradient slice fanned out
       across the slice border, so the whole build could not time those
       paths.
     - medium
     - The last register of each slice moved into the unit, so each slice
       output drives one flop, and ``make synth-borders`` times every path
       across the slice borders of a unit built alone at P = 48.
     - unit_butterfly, unit_tap_update, ``make synth-borders``.
   * - 36
     - The mutant runner counted any failing test as a catch, so a test
       that failed without the fault caught every row given to it.
     - medium
     - Each test named by the table first runs once without a fault, and a
       row counts as caught only when that run passes.
     - ``make mutants``.

1.7 Loss of signal
------------------

The loss-of-signal detector of the ingest (section 6.1 of the
specification) was reviewed before its RTL was written, by a reviewer who
had no part in its design. The reviewed design measured the beat power after
DC removal, released on the first beat at the floor and held the loops only
once the state was set. The findings and their fixes are listed below.

.. list-table:: Loss-of-signal findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 37
     - DP-QPSK at 12 dB arriving at 6 LSB rms per lane. The gain loop can
       bring it to target (gain 5.3 of at most 16), but a floor of 64 marks
       every beat low, the loss never ends and the block never acquires.
     - medium
     - LOS_FLOOR must lie well below AGC_TARGET / 256, the weakest input
       the largest gain can bring to target, and the specification states
       the bound. A first fix reset it to that bound, 4, but top_los_weak_p4
       then found 78 % of the beats at 3 LSB rms low at P = 4, because a
       lane's 8 samples spread well below its mean square, and the loss
       never ended. LOS_FLOOR resets to 1 (12 % low, in runs of at most 3).
     - top_los_weak_p4 (3 LSB rms at reset values, no loss of signal, the
       gain rising), unit_regs_p4 and top_regs_p4 (reset value).
   * - 38
     - Every lane stuck at -128 at P = 48. Measured after DC removal, no
       beat is low until D has followed the code for about 120 beats, while
       the gain loop lowers A. The hold then keeps the stuck D and the
       lowered A, and the returning signal is offset and too weak. The 23
       beats before the hold also move D at any code.
     - medium
     - Each lane is judged by the spread of its raw beat,
       ``S * sum(a^2) - (sum a)^2`` against ``LOS_FLOOR * S^2``, which is 0
       for a constant of any code. The flag is formed by cycle t_b + 4, so a
       low beat makes no DC or gain update in its lane from the first low
       beat on, and LOS holds every lane.
     - top_corner_dead_stuck (P = 48, lanes at -128 and +100),
       top_corner_dead_stuck_p4, top_corner_dead, top_corner_dead_p4 (D and
       A of the design and the model unchanged across the loss, no clipped
       ingest output of the returning signal).
   * - 39
     - Input near the floor (mean square between 0.9 and 1.1 times it).
       Releasing on the first beat at the floor makes the state chatter,
       and every set clears the supervisor's window and raises an interrupt.
     - low
     - LOS clears only after LOS_COUNT consecutive beats that are not low,
       the same run that sets it.
     - top_los_p4 (beats alternating on both sides of the floor, no change
       of state and no further event).
   * - 40
     - Beats between the start of a dead input and the set of LOS (16 plus
       about 7 at reset) still update the taps and F with gradients that all
       point one way.
     - low
     - A low beat is held from the first one. The tag carries a hold bit,
       and a held beat makes no tap update and no update of F and is not
       counted by the supervisor.
     - top_corner_dead, top_corner_dead_p4 (taps and F unchanged across the
       loss), unit_carrier_p4 (held beats in the reference),
       unit_supervisor (test_loss_of_signal).

1.8 Partitioned 16QAM frequency estimate
----------------------------------------

The 16QAM frequency term was changed to keep only the pairs of inner and
outer ring symbols, selected with the ring thresholds of the error, and the
change was reviewed in the same way. Row 41 is the failure that led to it,
rows 42 to 44 are the findings of its review, and row 45 was found by the
wander test of the layout build. Row 43 is also the cause of the bit errors
of 16QAM in the layout build.

.. list-table:: Partitioned frequency estimate findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 41
     - 16QAM without carrier offset. The middle ring's fourth powers lie at
       plus or minus 106 degrees from those of the other rings, so the
       estimate wanders by up to 130 units of 2^-16 turn per symbol at
       FREQ_SHIFT 8.
     - medium
     - A 16QAM beat keeps the pairs whose two symbols both lie on the inner
       or the outer ring (RDE_TH12 and RDE_TH23, read in cycle t_b + 14) and
       rounds the conjugate product one bit lower. A QPSK beat is unchanged.
     - unit_carrier_p4, unit_carrier_p48 and unit_carrier_no16qam
       (bit-exact, thresholds and format changing under traffic), model
       self-test, unit_carrier_wander_p4 and _p48, top_qam_phase.
   * - 42
     - QPSK and 16QAM of equal power at 22 dB. The partitioned 16QAM
       estimate still wanders 5 to 10 times as far as the QPSK one. QPSK
       uses every pair, and the noise of consecutive differences cancels
       along the run, while a middle-ring symbol breaks the run and about a
       quarter of the pairs is kept.
     - medium
     - No design change within the partition. The wander test keeps its
       bound of twice the QPSK wander and fails, and the README lists it as
       a known issue with the measured figures.
     - unit_carrier_wander_p4 and _p48 (known).
   * - 43
     - The frequency average holds 2^FREQ_SHIFT * P symbols, 12 times fewer
       at P = 4 than at P = 48. At FREQ_SHIFT 8 the unpartitioned estimate
       on noiseless 16QAM at P = 4 wanders by up to 363 units, the phase
       search follows it with a lag of 6 symbols, and 0 to 72 bits of 72,000
       per polarization are in error after settling (model, seeds 1 to 3,
       four phases each, every run with errors on one polarization at
       least).
     - high
     - The FREQ_SHIFT reset value depends on the build, so that
       2^FREQ_SHIFT * P lies nearest 12,288 symbols (12 at P = 4), and the
       test settings write the build's value.
     - top_qam_phase_p4, unit_regs_p4 (reset value and header),
       unit_carrier_wander_p4 (run at the build's value), model self-test.
   * - 44
     - Switch from QPSK to 16QAM under lock. The terms shrink by about 64
       times and a quarter of the pairs is kept, so the first 16QAM beats
       weigh little against F. The angle of F is kept, so the estimate
       does not step.
     - low
     - No design change.
     - top_corner_switch (dphi of the model, bit-exact with the RTL: over
       the 256 beats after the switch to 16QAM no change from one beat to
       the next exceeds the largest over the 256 beats before it, 1 unit on
       seed 1). On the way back the QPSK terms outweigh F within a few
       beats, and dphi moved from -4 to 5 before that switch to -4 to 8
       after it, by up to 4 units per beat (seed 1).
   * - 45
     - 16QAM at 22 dB in the layout build, FREQ_SHIFT 12, gain 16. The
       floor of the update biases each component of F by about -2048
       against an F of about 85,000, so the 16QAM estimate sits about 60
       units low (unit_carrier_wander_p4: 70 peak, 59 rms).
     - medium
     - The gain of the frequency term follows the build, 2^g with g the
       FREQ_SHIFT reset less 4 (256 at P = 4), so F keeps the headroom and
       the bias it has at P = 48.
     - unit_carrier_p4 (bit-exact), unit_carrier_wander_p4, model self-test
       (scalar reference at P = 4 and 16), top_qam_phase_p4.

1.9 Sub-block 16QAM frequency term
----------------------------------

The 16QAM frequency term was changed again, to fourth powers of the ring
symbols after the NCO, summed over sub-blocks and differenced between
consecutive sub-blocks. The change was reviewed in the same way, with the
review working cases through the rule and running the model. Row 46 is the
failure that led to it, rows 47 to 49 are the findings of its review, row
50 was found by the wander test of the default build, and row 51 by
synthesis of the unit.

.. list-table:: Sub-block frequency term findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 46
     - QPSK and 16QAM of equal power at 22 dB, 0 and 1 GHz. The ring-pair
       term keeps about a quarter of the pairs, so the noise of
       consecutive differences no longer cancels along the run, and the
       16QAM estimate wanders 7 to 36 times as far as the QPSK one (peak
       14.0 and 14.6 against 2.0 and 2.4 at P = 4, 36.0 and 18.4 against
       1.0 and 0.6 at P = 48).
     - medium
     - Once F has settled, a 16QAM beat updates F with Q_b, formed from
       the fourth powers of the ring symbols turned by four times their
       NCO phase, summed over sub-blocks of L symbols (16 at P = 48, 4 at
       P = 4). The lag products of consecutive sub-blocks carry the
       residual frequency, their imaginary part is divided by L, and the
       result is turned by four times dphi_b. The ring-pair term still
       acquires F, and the QPSK term is unchanged.
     - unit_carrier_wander_p4 and _p48, unit_carrier_p4, unit_carrier_p48
       and unit_carrier_no16qam (bit-exact), model self-test
       (test_16qam_sub_block_frequency_term), study_freq.py.
   * - 47
     - DP-16QAM from reset at 22 dB on the PMD channel with a 1 GHz
       offset, P = 48. With the hand-over to Q_b decided by a count of
       2^FREQ_SHIFT updates alone, Q_b takes over at 12,288 symbols, before
       the equalizer locks (21,504 to 39,936 symbols). On one seed of
       eight dphi runs to about -5,500 against 2,621, lock is reported and
       never lost, and the last 12,000 symbols carry a bit error ratio of
       0.27.
     - high
     - The count N is 0 after any cycle that follows a cycle not in
       TRACK, so Q_b takes over 2^FREQ_SHIFT updates after lock. A beat
       with a lag product whose real part is negative takes the ring
       pairs. Loss of lock, restart and FREQ_EN at 0 return F to the ring
       pairs. On the model, the failing case then ends within one unit of
       2,621 on the seven of seeds 1 to 8 that lock within 1,500 beats
       (bit error ratio 1.0e-5 to 4.5e-4 over the last 12,000 symbols),
       and seed 6 does not lock, with the same frequency rule as before.
     - Model self-test (term selection by state, count and sign),
       unit_carrier_p4 and _p48 (TRACK entered and left under traffic,
       bit-exact), top_qam, top_qam_s2, top_qam_phase_p4,
       top_corner_switch.
   * - 48
     - The range of the sub-block term was stated as 1 / (8 L) turn per
       symbol. R_s follows the residual only while Re T_s > 0, that is
       below 1 / (16 L). At L = 16 and a residual of 300 units, R_s points
       at 167 degrees instead of 6.6 degrees and turns F away from the
       carrier.
     - medium
     - The specification states 1 / (16 L) (256 units of dphi in the
       default build, 1024 in the layout build), and a beat with a
       backward lag product takes the ring pairs (row 47).
     - Model self-test (test_16qam_sub_block_term_range, residuals of 0.5,
       0.9 and 1.1 times the limit at P = 4 and 48).
   * - 49
     - The stage table of the change placed the sum of Q_b and the update
       of F in cycle t_b + 23, which would put two carry-propagate adds in
       one stage.
     - medium
     - Q_b is registered at the end of t_b + 22, and the update cycle adds
       only the select of the term ahead of the existing shifter and
       leaky add. The update stays in t_b + 23.
     - unit_carrier_p4 and _p48 (bit-exact against the timing of the
       reference). Synthesis of the unit (row 51).
   * - 50
     - 16QAM at 1 GHz in the default build. The turn by four times dphi_b
       used the 1024-step table, whose steps of 64 units leave up to 32
       units in the angle of Q_b, and the loop settled about 1.4 units of
       dphi low (unit_carrier_wander_p48: 1.6 peak against a bound of 1.2).
     - medium
     - The phasor of 4 dphi_b is the table entry times 64, turned on by
       the rest of the angle to first order. The rounding of the 10-bit
       table leaves up to 1.4 units of dphi, depending on dphi, which the
       specification states.
     - unit_carrier_wander_p48, unit_carrier_p4 and _p48 (bit-exact).
   * - 51
     - Synthesis of the unit in the layout build, before repair. The TRACK
       input reached the accumulator of F through the term select (-189 ps
       from the port), the rotation of the fourth powers and the turn by
       4 dphi_b each held two products and their add (-165 ps and -81 ps),
       the NCO phase port reached the table through the index add (-137
       ps), and the lag products followed the select of S_last by the
       first beat after a gap (-87 ps).
     - medium
     - The supervisor state is registered on entry, so the update of beat
       b reads the state of cycle t_b + 22, and the term select is
       registered a cycle ahead of the update. The products of both turns
       are registered apart from their sums, which the following sum
       stages take. The NCO gives the table index of four times each
       phase. The sum before sub-block 0 is chosen a cycle ahead.
     - unit_carrier_p4, _p48 and _no16qam (bit-exact), model self-test.
       Synthesis of the unit has not been run again after the fix.

1.10 Phase search refinement and 16QAM steps
---------------------------------------------

The 16QAM phase search gained a second stage, which refines the chosen test
phase by the angle of the window's correlation with its decisions, and the
16QAM STEP values changed. The change was reviewed in the same way. Rows 52
and 53 are the failures that led to it, and rows 54 to 56 are the cases of
its review, which found no fault.

.. list-table:: Phase search refinement findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 52
     - Noiseless 16QAM phase channel of seed 2 at P = 48 (near equal-power
       coupling). 4 bit errors at 0.75 rad and 13 with a 1 GHz offset after
       30,000 symbols. Lock comes at 39,936 symbols, and at STEP_TRK 11 the
       output error vector is -20 dB after lock and still -22.5 dB 80,000
       symbols later, so isolated symbols with 15 to 18 degrees of angle
       error cross a decision boundary (symbols 42,869, 44,320 and 75,636),
       while the phase of their sub-blocks lies within 3 degrees of a phase
       fitted on the sent symbols.
     - high
     - 16QAM is run at STEP_ACQ 7 and STEP_TRK 9 (section 7.3). Seed 2 then
       locks at 33,792 symbols with no bit error after 30,000, and the
       seeds 1 to 8 have none.
     - top_qam_phase_s2, _s3 and _s4 (long tier), top_qam and top_qam_s2 to
       _s4, top_qam_gap_still_s22.
   * - 53
     - The search decides among 16 test phases 1024 units apart, so an
       estimate carries up to 512 units (2.8 degrees) of grid error. On the
       noiseless 10-section channel the output error vector is -25.1 dB
       against -26.5 dB with a fitted phase per sub-block.
     - medium
     - The window also sums C, the rotated symbols times the conjugate of
       their levels, and iterations 3 to 8 of the angle recipe on the sum
       at the chosen phase refine the estimate (section 6.5). The same
       channel gives -26.4 dB. The estimator keeps its depth of 20 clocks.
     - unit_carrier_p4, unit_carrier_p48 and unit_carrier_no16qam
       (bit-exact, fixed phases within 64 units), model self-tests of the
       search and the refinement, top_model, top_qam_phase_p4.
   * - 54
     - A window of small sum, for example G = (40, 1) at 261 units, is
       refined to 35 units, because x >>> i reaches 1 or 0.
     - low
     - No design change. The sums of a settled window are near 4,500, and a
       near-empty window is no worse than the grid pick.
     - Model self-test of the refinement (pinned cases).
   * - 55
     - A window with Re G < 0 before convergence, with no half-plane fold.
     - low
     - No design change. The correction stays within 2,559 units of the
       chosen test phase.
     - Model self-test of the refinement (range and pinned cases), unit
       assertion a_correction_bounded.
   * - 56
     - The search core at P = 4 fills the whole estimator depth of 20
       clocks (19 at P = 48), so no stage is left spare.
     - low
     - No design change. The search refuses at elaboration a depth below its
       core.
     - Lint and elaboration of the four builds.

1.11 Chance low beats of a live signal
--------------------------------------

The directed cover runs found one more case once they ran with the
loss-of-signal detector at its reset values. It was fixed in the
specification, the model and the supervisor, and no reviewer outside the
change worked cases through the fix.

.. list-table:: Chance low beat findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 57
     - Live QPSK at P = 4 with 2 LSB of noise. About 1% of beats are low in
       some lane by chance (eight samples near plus or minus 30), runs of
       at most 2 beats, so the loss of signal is never set. Every such beat
       was held and left out of the supervisor's window count, which moved
       every later window boundary by one cycle, so commands and gaps timed
       on the window period missed the re-center they aimed at.
     - medium
     - The supervisor counts every valid beat that does not carry the loss
       of signal. A low beat is still held from the DC, gain, tap and
       frequency updates (listed in the known issues).
     - top_cover_sup_p4 and top_cover_misc_p4 with the detector on
       (c_commit_at_recenter, c_gap_at_skip), model self-test
       test_low_beat_keeps_the_windows, unit_supervisor, top_corner_dead,
       top_corner_dead_p4, top_corner_dead_stuck_p4.

1.12 Decision error of 16QAM windows
------------------------------------

A 16QAM rotation step under lock showed that row 13's fix did not cover its
own case. The supervisor's lock test gained a decision error test, and the
change was given with the requirements to a reviewer who had no part in it.
Rows 59 to 63 are that review's findings, and rows 64 and 65 came from the
model study of the step.

.. list-table:: Decision error findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 58
     - DP-16QAM at 22 dB on the channel of target 2, a 20-degree step of the
       center section 600 beats after lock. The equalizer converges to a
       wrong combination of its inputs whose points lie near the three
       rings. E stays near 310,000 against LOCK_TH 1,200,000, and D at 92
       to 95 against DISP_KEEP 100, so lock holds for the rest of the run
       while 10 to 15% of the bits are wrong (three of four channels at
       P = 48, four of four at P = 4).
     - high
     - Windows whose beats are all 16QAM are also tested on the decision
       and error powers of the carrier-recovered symbols against DEC_LIM
       (specification section 6.8). The wrong state is decided bad in the
       window that holds the step, and the tap update returns to STEP_ACQ
       and the constant-modulus error, which leaves it.
     - top_qam_polstep_p4, top_qam_polstep (long tier), model self-tests of
       the decision error test, unit_supervisor, unit_supervisor_p4, cover
       points c_off_grid_acquire, c_off_grid_keep_acquire,
       c_off_grid_track and c_off_grid_keep_track.
   * - 59
     - 16QAM with CR_BYPASS set and a 1 GHz carrier offset. The soft
       outputs are not derotated, so E/D is about 70/1024 in every window,
       no window is good and the acquisition timeout restarts the taps
       every 64 windows.
     - medium
     - The test is not made while CR_BYPASS is set in cycle t_bN + 61.
     - unit_supervisor (CR_BYPASS toggled near the decisions), model
       self-test.
   * - 60
     - WIN_LOG2 lowered from 7 to 6 when a window has counted 100 beats.
       The window closes at 101 beats, but E and the output power means
       are shifted by 6, so the dispersion count of a mixed output reads
       64/101 of its value and the window can be decided good.
     - medium
     - Each window keeps the W it opened with (specification section
       6.8). The W is held in a register from the window's first counted
       beat, the close compares the count with 2^W of that register, and
       E and the window means are shifted by it, so a change of WIN_LOG2
       takes effect with the next window.
     - unit_supervisor and unit_supervisor_p4 (test_window_length_change,
       WIN_LOG2 lowered from 7 to 6 after 100 beats among its cases), the
       window proof of make formal.
   * - 61
     - A TAP_LOAD of a singular set completes in cycle t_bN + 63, so the
       load and the decision of a good window fall in one cycle. The
       specification did not say whether lock is gained.
     - medium
     - No design change. The specification states that a decision made in
       the cycle of a restart or software load does not enter TRACK.
     - unit_supervisor, model self-tests of the command timing.
   * - 62
     - A commit of DEC_LIM in cycle t_bN + 62. The decision rules named
       cycle t_bN + 64 for every field but the threshold compares.
     - low
     - The specification names DEC_LIM and CR_BYPASS of cycle t_bN + 61 in
       the decision rules and the sampling table.
     - unit_supervisor.
   * - 63
     - The register header had no DEC_LIM.
     - low
     - Offset, fields and reset value added.
     - unit_regs, unit_regs_no16qam.
   * - 64
     - The lowest decision error of a mis-converged output after a step was
       51.4/1024 against DEC_KEEP 48, a margin of 0.3 dB.
     - medium
     - DEC_KEEP resets to 40. Clean windows stay at or below 20.8/1024.
     - Model study of steps of 15, 20 and 25 degrees, seeds 1 to 4, P = 4
       and 48 (``dv/model/study_polstep.py``).
   * - 65
     - After the step the equalizer settles through windows with up to 5% of
       the bits flagged at E/D from 9 to 38/1024, which overlaps the clean
       range, so lock can return one or two windows before the last
       isolated errors stop.
     - low
     - No design change. No limit of the decision error separates these
       windows, and a lower DEC_GOOD only delays the relock. The test
       bounds the bit error ratio under lock at 1e-3.
     - top_qam_polstep_p4, top_qam_polstep.

1.13 Re-center during a relock
------------------------------

A relock after a rotation step showed that decision rule 3 threw away the
good windows counted before a re-center in ACQUIRE.

.. list-table:: Relock finding
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 72
     - DP-16QAM at 22 dB on the channel of target 2, P = 48, a 35-degree
       rotation step of the center section under lock, and a good window
       of the relock that is also walked (T_WALK 0 for its decision). Rule
       3 re-centers in ACQUIRE and the re-center clears the good count, so
       lock returns LOCK_COUNT windows later. On the model the relock
       took 69,984 symbols from the step, against 50,000.
     - high
     - A walked window in ACQUIRE is also counted as in rule 4, and a
       re-center keeps lock and the good count, because it leaves the
       output unchanged but for the tap that falls off (specification
       section 6.8). A rebuild, a restart, a software load and a loss of
       signal still clear the count.
     - top_qam_polstep_walk_p4, top_qam_polstep_walk (long tier),
       unit_supervisor and unit_supervisor_p4 (test_recenter_gains_lock, a
       good, walked window at a good count of LOCK_COUNT - 1, and
       test_recenter_keeps_count), the good count and lock proofs of make
       formal, model self-tests, mutant M85, cover points
       c_recenter_at_good_count and c_recenter_enters_track.

2 CD compensator
================

The compensator's plan was given, with the requirements and the equalizer's
port format, to one reviewer who had no part in it, covering ordinary
operation, limits, errors and mode changes, and the budgets. The reviewer
checked the framing, the split and combine stages, the centring term, the
repacking and the dispersion memory in a floating-point model at N = 256 and
N = 32 and found them correct. The plan was fixed for each finding below
before its RTL was written. Test names are those of ``dv/cdc/testlist``,
with the test case after a colon where a module holds several.

.. list-table:: Compensator plan findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - The monitor summed the clock tone coherently over 2^T blocks. At a
       20 ppm sampling offset the tone turns once every 521 blocks, so a
       window of 2^14 blocks keeps under 1% of it and the maximum of a sweep
       is random.
     - high
     - Products are summed coherently within one block only, and the squared
       magnitude of each block sum is accumulated over 2^T blocks.
     - The dispersion search of the bit-exact model at a 20 ppm sampling
       offset (dv/cdc/model/test_search_target.py, long tier), and the RTL
       against the model on sweep points (top_cdc_search_short and the
       long-tier top_cdc_search rows).
   * - C2
     - With a roll-off of 0.1 the tone lives in about 13 pairs. A rotating
       eighth of the pairs needs about 2^14 blocks per sweep point, about
       1.7 million clocks per sweep, which no budget held.
     - medium
     - A programmed set of up to 8 pairs per half-block is taken in every
       block, and the specification gives T = 11 and the 13 pairs of the
       search.
     - unit_cdc_monitor_n32 and unit_cdc_monitor_n256 (pair select and
       block sum), the search run time recorded with the figure.
   * - C3
     - A swap pending during an input gap. Software, seeing the engine idle,
       loads its own table, traffic resumes after word 100 and the one-clock
       copy mixes two tables in the active set.
     - medium
     - Staging writes and software swap requests are refused with PSLVERR
       while the engine runs or a swap is pending.
     - cdc_top_bank_n32:bank_refusals (writes and swap requests during a
       pending swap in a gap), the owner proof of ``make cdc-formal``.
   * - C4
     - The set was written into the tag at the framer, but the swap is
       decided at the multiply 11 to 13 clocks later, so blocks in flight
       carried the wrong set and the monitor put them in the wrong window.
     - medium
     - The swap count is stamped into the tag at the multiply, in the clock
       the set is used, and the monitor opens and closes its windows on that
       stamp.
     - cdc_top_bank_n32:bank_swap_places (every place in a block and in a
       gap, bit-exact), cdc_top_monitor_n32:monitor_windows_swaps, the swap
       proof of ``make cdc-formal`` (both halves carry one stamp).
   * - C5
     - The chained target pointed at a bit error bound that the equalizer's
       lock target does not state, so the chained test had no pass
       condition after convergence.
     - low
     - The target states lock within 100,000 symbols, a bit error ratio of
       at most 1e-3 after convergence, and the equalizer's SNR estimate
       within 0.3 dB of the chain with a floating-point compensator on the
       same samples.
     - system_cdc_eq_p2000 and system_cdc_eq_m2000 (long tier) check all
       three.
   * - C6
     - A stage rule that allowed one carry-propagate add of 24 bits or more
       let two chained 18-bit adds (about 1.85 ns) share a stage.
     - low
     - One multiplier or one carry-propagate add per stage, as in the
       equalizer.
     - ``make synth-cdc`` of the default build against 1875 ps.

3 Port budgets of the layouts
=============================

Both blocks are signed off layout by layout, so the port budgets of the
constraints must compose across every border between two layouts. Row 66
is the fault that started the change, and rows 67 to 71 came from a review
of the new budgets and from the first layouts under them.

.. list-table:: Port budget findings
   :header-rows: 1
   :widths: 3 32 7 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 66
     - Input and output budgets of 0.40 T each let a sender use 0.60 T to
       its port and the receiver 0.60 T from it, 1.2 T together with the
       wiring untimed. The tap bank formed its action nets after its flops,
       and the tap update glue met its 0.40 T output budget by 10.4 ps, so
       they settled near 1,075 ps into filters timed for 750 ps. For hold,
       receivers were credited 187.5 ps while senders held 103.75 ps.
     - high
     - Input and output maximum delays of 992.5 ps, so that their sum
       leaves the period less the setup uncertainty, 100 ps of wiring and
       50 ps of skew between layouts. Output minimum delay -227.5 ps
       against an input minimum of 187.5 ps, which leaves the same skew
       for hold.
     - Every layout of both blocks again (README, Layout).
   * - 67
     - A layout with a path from an input port straight to an output port
       fails the new budgets by 150 ps plus its delay, and a path through
       two borders does not compose.
     - high
     - Every border is driven from a flop or has its logic on one side. The
       tap filters decode the supervisor's actions themselves, and the
       compensator's bank, register file and glue layouts were changed in
       the same way, with no change at the ports of either block.
     - Synthesis of each unit alone lists no input-to-output path; the
       top-level and unit tests of the changed units.
   * - 68
     - Every port path loses 242.5 ps, so the layout results measured under
       the old budgets no longer show sign-off.
     - medium
     - The layouts run again under the new budgets.
     - make pnr-unit and make cdc-pnr-unit for each layout.
   * - 69
     - The synchronized reset fans out from the top glue to every other
       layout through the top level's buffer tree, longer than a wire
       between neighbours, so its release was outside the composition.
     - medium
     - The reset has a budget of its own with 400 ps for that tree: 1100 ps
       at the output of the reset synchronizer's layout and 1185 ps at every
       other layout's input. The synchronizer takes the larger share because
       its output is also padded for hold at BC, and a chain of buffers is
       about 2.4 times slower at WC. The tree itself is a task of the block's
       integration.
     - Recovery and removal in every layout.
   * - 70
     - The top glue layouts timed their raw asynchronous rst_n as data.
     - low
     - The reset synchronizer of either block is laid out alone, and the
       false path from its raw reset input covers that layout.
     - Layouts of nnq_reset_sync and nnq_cdc_reset_sync.
   * - 71
     - With an input minimum delay of 0, every receiver padded its input
       paths behind its own clock tree of about 150 ps. The tap filter grew
       to 45,478 cells with about 7,000 hold buffers.
     - medium
     - The padding sits on the sender, whose tree latency already counts
       toward it (row 66's minimum delays). The tap filters still take about
       6,800 hold buffers each, and the repair after the clock tree may
       insert as many buffers as a layout has cells. Three wide glue and
       slice layouts of the equalizer and five of the compensator (the
       first two stages of both transforms and the multiply's glue) meet
       hold only with the platform's hold buffers.
     - Layouts of nnq_tap_filter_zero and nnq_tap_filter_spike (38,615 and
       38,217 cells), nnq_cdc_fft_s1, nnq_cdc_fft_s2, nnq_cdc_ifft_s1,
       nnq_cdc_ifft_s2 and nnq_cdc_mult_glue.
