==========================
Nnewi-EQ test plan
==========================

1 Design
========

The block is verified by simulation against a bit-exact reference model, by
unit testbenches for the hardest units, and by formal proofs of the supervisor
and tap update rules. The top-level testbench is cocotb (``dv/tb``). It drives
the ADC lanes and the APB port, steps the model of ``dv/model`` in lockstep and
compares every output beat, APB read, timing-error word and interrupt with it.
The unit testbenches (``dv/unit``) check their unit against a reference of
their own. Every RTL module carries concurrent assertions at its end, and they
run in every simulation.

Tests are listed in ``dv/testlist`` and run on the simulator (``make test``).
The tests of ``dv/coverlist`` run again under Verilator for line, branch and
cover point coverage (``make coverage``). A test name below is a row of one of
these lists, and a name followed by a function (``top_cover_sup_p4:
cover_recenters``) is one cocotb test of that row.

A test that is a row of both lists runs in both steps of CI, because the two
runs check different things. The simulator holds four states and starts every
register unknown, and the testbenches fail when an output bit they read is not
0 or 1, so its run shows that no output depends on a register that reset leaves
unset. Verilator holds two states and starts every register at zero, or at
random values in the random-start tests, so it cannot show that.

Some tests run in the long tier only (``make test TIER=long``), because a
shorter CI test checks the same rule. They are listed below with that test.

========================  ==============================================================
Long-tier test            CI test that checks the same rule
========================  ==============================================================
top_corner_limits         top_corner_limits_p4 (lock follows DISP_LIM, at P = 4)
top_qam_polstep           top_qam_polstep_p4 (the same 16QAM rotation step at P = 4)
top_qam_polstep_walk      top_qam_polstep_walk_p4 (the same re-center in the relock at P = 4)
top_qam_phase             top_qam_phase_p4 (16QAM and QPSK phases without noise, and the
                          1 GHz offset, at P = 4), top_qam_gap (16QAM at P = 48)
top_regs_no16qam          unit_regs_no16qam, top_model_no16qam (register map and data
                          path of the build without 16QAM)
top_regs_noprbs           unit_regs_noprbs, top_model_noprbs (the same for the build
                          without the PRBS checker)
top_regs                  top_regs_p4 (the same register tests in the layout build),
                          unit_regs (the register file of the default build)
top_frozen                top_frozen_p4 (frozen taps at P = 4), top_model (every
                          output of the default build bit-exact)
top_update                top_update_p4 (the gradient against an independent sum at
                          P = 4), unit_tap_update (the tap update of the default build)
top_gap                   top_gap_p4, top_corner_dropout and top_qam_gap (gaps in the
                          default build)
top_reset                 top_reset_p4 (every reset test, these two included)
top_latency               top_latency_p4 (the same latency and reset-in-traffic cases at
                          P = 4), assertion ``a_latency`` in every CI run at P = 48
top_random_init           top_random_init_p4 (the same random start state and frozen
                          taps at P = 4, also under Verilator)
top_corner_dead           top_corner_dead_p4 (the same dead-input case at P = 4)
top_cma_p4                top_cma (CMA convergence and no bit error at 20 dB, default
                          build), top_step10_p4 under Verilator (lock of the layout
                          build from a blind start)
unit_carrier_wander_p4,   unit_carrier_p4 and unit_carrier_p48 (the estimator's values,
unit_carrier_wander_p48   bit-exact). The wander bound itself is checked in the long tier
                          only, because the layout build's run takes several minutes
========================  ==============================================================

Cover points are cover properties of checker modules in ``dv/cover``, which are
bound into the design by module name (``dv/cover/nnq_cover_bind.sv``). They
read ports, nets of the top level and a few internal signals, and change
nothing. Only the coverage runs and the rows of ``dv/testlist`` that name
``dv/cover/top.f`` compile them, so they never reach lint or synthesis. A point
is named by its checker and its label, for example
``nnq_top_cover.c_rebuild_track``, and counts once however many instances and
tests hit it.

2 Coverage target
=================

``make coverage`` fails when any of the rules below is broken.

.. list-table:: Coverage rules
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Rule
   * - Lines of the RTL
     - At least 90%, with the reasoned exclusions of
       ``dv/coverage_exclusions.txt``
   * - Branches of the RTL
     - At least 90%, with the same exclusions
   * - Cover points
     - Every point hit. A point listed in ``dv/cover/unhit.txt`` with its
       reason is printed as a miss by name and does not fail the target, in
       the same way as a known failing test. A listed point that is hit, or
       that no longer exists, fails the target.

The report prints the cover points hit out of the total and names every miss.

3 Features and rules
====================

The tables below follow the sections of the specification. Each row gives
the tests that check the rule, bit-exact against the model unless the row
says otherwise, and the cover points that show the stimulus reached it.

3.1 Streams, latency and reset
------------------------------

The stream and reset rules are checked as follows.

.. list-table:: Streams, latency and reset
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Latency of 53 clocks in every mode, no stall (4.2)
     - top_latency, top_latency_p4, assertion ``a_latency``
     - c_phase_0, c_phase_1
   * - An input gap of N beats is an output gap of N beats, loops hold (1, 4.2)
     - top_gap, top_gap_p4, top_corner_dropout, every top-level test
       through the output valid check of the testbench
     - c_gap_at_restart, c_gap_at_rebuild, c_gap_at_recenter,
       c_gap_at_load, c_gap_at_skip, c_gap_at_repeat, c_swap_in_gap
   * - Outputs quiet and no transfer in reset, first transfer in the cycle
       of the release (3)
     - every top-level test through ``NnqEnv.reset``, top_reset_p4
       (reset_idle, reset_apb_transfer), top_regs (regs_reset_alone),
       top_cover_misc_p4 (cover_registers), unit_ingest_p4 and
       unit_ingest_p48 (test_beats_before_ready)
     - c_read_first_cycle, c_write_first_cycle
   * - A reset in mid-traffic behaves as one from power-up (3)
     - top_reset_p4 (reset_traffic), top_reset, top_model
       (model_reset_in_traffic), top_latency and top_latency_p4
       (latency_reset_in_traffic),
       the unit tests named reset_mid_traffic
     -
   * - A reset around each recovery action, a command and a skew swap (3)
     - top_reset_p4 (reset_rebuild, reset_recenter,
       reset_restart_divergence, reset_restart_timeout,
       reset_restart_software, reset_tap_load, reset_skew_engine)
     -
   * - A random start state leaves reset quiet and then matches the model (3)
     - top_random_init, top_random_init_p4 (also under Verilator)
     -
   * - Configuration sampling offsets and the tag (4.3)
     - top_model, top_update, unit_regs_p4 (test_commit_activation)
     - c_switch_to_16qam_locked, c_switch_to_qpsk_locked

3.2 Datapath
------------

The datapath rules are checked as follows.

.. list-table:: Datapath
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - DC removal, its update and saturation (6.1)
     - unit_ingest_p4, top_model, top_cover_misc_p4 (cover_limits)
     - c_dc_high, c_dc_low
   * - Gain normalization and its limits (6.1)
     - unit_ingest_p4, top_model, top_cover_misc_p4 (cover_limits)
     - c_agc_high, c_agc_low
   * - Loss of signal: low beats by their spread, set and release after
       LOS_COUNT beats, a gap inside a run, one dead lane, D, A, taps and F
       held, no clipped ingest output of the returning signal, relock
       within 50,000 symbols (6.1, 6.8)
     - top_corner_dead, top_corner_dead_s2, top_corner_dead_stuck (lanes at
       -128 and +100), top_corner_dead_p4, top_corner_dead_stuck_p4,
       top_los_p4, top_los_weak_p4 (3 LSB rms, no loss), the model
       self-test test_loss_of_signal_by_hand
     -
   * - Detector at unit level: set and release after LOS_COUNT beats, a
       run in one lane, a gap inside a run, LOS_COUNT 0 and 3, LOS_FLOOR 0,
       the hold and loss tags, DC and gain held per lane and under a loss,
       every beat against the reference of the unit (6.1)
     - unit_ingest_p4, unit_ingest_p48 (test_loss_of_signal, and the other
       tests with the detector at its reset values)
     -
   * - A low beat without the loss is held from the loops but counted by
       the supervisor, so the windows do not move (6.1, 6.8)
     - unit_ingest_p4, unit_ingest_p48 (test_loss_of_signal), unit_supervisor,
       unit_supervisor_p4 (test_loss_of_signal), the model self-test
       test_low_beat_keeps_the_windows, top_cover_sup_p4 (about 1 % of its
       beats are low)
     -
   * - Skew set used from t_a + 128, one set for all lanes, a second commit
       abandons the first computation (6.1)
     - unit_ingest_p4, top_model (two commits in quick succession),
       top_cover_misc_p4 (cover_skew_swaps)
     - c_swap_to_set_0, c_swap_to_set_1, c_swap_after_restart,
       c_swap_in_gap, c_activation_at_swap
   * - Butterfly convolution with frozen taps, bit for bit (6.2)
     - top_frozen, top_frozen_p4, unit_butterfly_p4 (independent
       convolution), top_random_init and top_random_init_p4
       (random_init_frozen)
     - c_phase_0, c_phase_1, c_y_high, c_y_low
   * - Slip carried by the first valid beat of the re-centered set (6.2)
     - unit_butterfly_p4 (test_slip_stamp), top_cover_sup_p4
       (cover_recenters)
     - c_gap_at_skip, c_gap_at_repeat
   * - CMA and radius-directed error, positions, saturation (6.3)
     - unit_error_p4 (saturation, rde_thresholds), top_model,
       top_cover_misc_p4 (cover_limits)
     - c_e_high, c_e_low
   * - 16QAM error radius-directed in TRACK and in ACQUIRE from the first
       good window, back to R2_16QAM when the good count clears, with the
       state and good count of cycle t_b + 14 (6.3). No bit error on the
       noiseless 16QAM gap channel after 30,000 settling symbols
     - model self-tests (test_16qam_error_*), unit_error_p4
       (qam_good_count), unit_supervisor_p4 (test_good_count_actions), every
       16QAM top row against the model (top_qam_phase_p4, top_qam_noise_p4,
       top_qam_polstep_p4, top_qam_gap), top_qam_gap_still_s22
     - c_load_at_good_count, c_sw_restart_at_good_count
   * - Tap update, exact scaled gradient, loop delay of 16 clocks (6.4)
     - top_update, top_update_p4 (against an independent gradient),
       unit_tap_update_p4
     - c_acc_xx_high to c_acc_yy_low (both limits of each filter)
   * - A held beat writes no update, and updates resume with the next beat
       that is not held (6.1, 6.4)
     - unit_tap_update, unit_tap_update_p4 (hold)
     -
   * - Software load, snapshot, restart, rebuild and re-center, and their
       order when they meet (6.4)
     - unit_tap_update_p4 (actions_meet), top_model, top_cover_sup_p4,
       assertions ``a_restart_set``, ``a_load_set``, ``a_rebuild_set``,
       ``a_recenter_set``
     - c_load_at_restart, c_load_at_rebuild, c_load_at_recenter,
       c_sw_restart_at_restart, c_sw_restart_at_rebuild,
       c_sw_restart_at_recenter
   * - Carrier recovery, frequency estimate, NCO across a slip, phase
       estimates, unwrap (6.5)
     - unit_carrier_p4, unit_carrier_p48, top_model, top_cma_p4,
       top_corner_switch
     - c_soft_high, c_soft_low
   * - 16QAM frequency term over pairs of inner and outer ring symbols,
       ring thresholds of cycle t_b + 14, QPSK terms unchanged (6.5)
     - unit_carrier_p4, unit_carrier_p48, unit_carrier_no16qam (thresholds,
       their ends and the format changing under traffic), model self-test,
       assertion ``a_qpsk_keeps_pairs``
     -
   * - 16QAM sub-block frequency term, S_last across beats, gaps and
       restarts, term selection by format, TRACK, the count N and the sign
       of the lag products, the phasor of 4 dphi_b (6.5)
     - unit_carrier_p4, unit_carrier_p48 (TRACK, format, FREQ_SHIFT and
       FREQ_EN changing under traffic), model self-test
       (test_16qam_sub_block_frequency_term, test_16qam_sub_block_term_range),
       assertions ``a_count_cleared``, ``a_block_last_restart``,
       ``a_block_last_holds``, ``a_fine_after_settling``
     -
   * - 16QAM frequency wander at most twice the QPSK wander, 22 dB, 0 and
       1 GHz, the build's FREQ_SHIFT (6.5)
     - unit_carrier_wander_p4, unit_carrier_wander_p48
     -
   * - No step of the frequency estimate when 16QAM starts (6.5)
     - top_corner_switch
     -
   * - Noiseless 16QAM in the layout build, four phases and a 1 GHz
       offset, no bit error after settling (6.5, 7.3)
     - top_qam_phase_p4
     -
   * - 16QAM at 22 dB through the PMD channel in the layout build, bit
       error ratio at most 1e-3 from 10,000 symbols after lock, no restart
       (6.5, 6.6)
     - top_qam_noise_p4
     -
   * - Search refinement by the window's decision correlation, within
       2,559 units of the test phase, a zero window keeping it (6.5)
     - unit_carrier_p4, unit_carrier_p48, model self-test, assertion
       ``a_correction_bounded``
     -
   * - Noiseless 16QAM at P = 48 with the 16QAM STEP values, four phases
       and a 1 GHz offset on seeds 1 to 4, no bit error after settling
       (6.5, 7.3)
     - top_qam_phase, top_qam_phase_s2, top_qam_phase_s3, top_qam_phase_s4
     -
   * - Differential decoding and inner bits (6.6)
     - unit_decision_p4, top_model, top_cma
     -
   * - Timing detector, loop filter and its saturation (6.7)
     - unit_timing_p4, top_model, top_cover_misc_p4 (cover_limits)
     - c_integ_high, c_integ_low

3.3 Supervisor
--------------

The supervisor rules are checked as follows. The cover points of this table
are those of ``nnq_top_cover`` and ``nnq_sup_cover``.

.. list-table:: Supervisor
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section 6.8)
     - Tests
     - Cover points
   * - Windows, metrics and conditions
     - unit_supervisor, unit_supervisor_p4, top_model
     -
   * - A window keeps the W it opened with, so WIN_LOG2 lowered or raised
       in mid-window takes effect with the next window, also after an abort
     - unit_supervisor, unit_supervisor_p4 (test_window_length_change)
     -
   * - A window keeps the WIN_LOG2 it opened with. With the taps frozen on
       an equal-power coupling and every threshold open but the dispersion
       test, WIN_LOG2 lowered from 7 to 6 when the first window has counted
       about 100 beats leaves that window at 128 beats, decided mixed, the
       next ones at 64 beats, and lock never set
     - top_window_lowered_p4
     -
   * - A decision in the cycle of a restart or software load enters no
       TRACK, in ACQUIRE and in TRACK
     - unit_supervisor, unit_supervisor_p4 (test_decision_meets_action)
     -
   * - Lock gained and lost with hysteresis, lock never on one polarization
     - top_target_lock, top_target_step35, top_step10_p4
     - c_switch_to_16qam_locked, c_switch_to_qpsk_locked
   * - Restart on divergence, from ACQUIRE and TRACK
     - top_cover_sup_p4 (cover_restarts), unit_supervisor_p4
     - c_restart_div_acquire, c_restart_div_track
   * - Restart on acquisition time-out
     - top_cover_sup_p4 (cover_restarts)
     - c_restart_tmo_acquire
   * - A beat with loss of signal clears the window, aborts a due decision
       and drops lock without an action, the acquisition count holds, and a
       held beat is not counted
     - unit_supervisor, unit_supervisor_p4 (test_loss_of_signal),
       top_corner_dead (ACQ_TIMEOUT 8, no restart in 1,536 dead beats),
       top_los_p4
     -
   * - Dispersion limits from DISP_LIM, per format, lock follows a change
       of the limits in both directions
     - top_corner_limits, top_corner_limits_p4, unit_supervisor,
       unit_supervisor_p4 (limits placed on the count in test_boundaries),
       the model self-test test_dispersion_limits_programmed
     -
   * - Decision error of a window whose beats are all 16QAM against
       DEC_LIM as active in t_bN + 61, off the grid at X or at Y: off the
       grid keeps a window from good, far off the grid makes it bad. Limits
       on, under and over the ratio, a window with one QPSK beat not
       tested, none with CR_BYPASS set in t_bN + 61, beats in flight of a
       window aborted by a tap write or a loss of signal kept out of the
       next one, D = 0, and the build without 16QAM
     - unit_supervisor, unit_supervisor_p4 (test_grid_outputs,
       test_grid_limits, test_grid_qpsk_beat, test_grid_abort,
       test_grid_loss_of_signal, test_grid_zero_decision, and DEC_LIM
       placed on the ratio in test_boundaries), unit_snr_p4, unit_snr_p48
       (D_b and E_b of every beat), the model self-tests
       test_decision_error_*, top_qam_polstep_p4
     - c_off_grid_acquire, c_off_grid_keep_acquire, c_off_grid_track,
       c_off_grid_keep_track
   * - A 16QAM rotation step under lock that leaves a wrong combination on
       the rings: lock lost within two windows, never set after them over a
       window whose bit error ratio from the PRBS flags exceeds 1e-3, and
       back within 50,000 symbols under the same bound without a restart
       (Relock time)
     - top_qam_polstep_p4, top_qam_polstep (20 degrees, PRBS31 at 22 dB,
       carrier offset and phase noise, reset values but CTRL and STEP)
     -
   * - A walked window in ACQUIRE counts toward lock, and a re-center keeps
       lock and the good count. The walk test does not fire on this channel
       at the reset T_WALK, so after a 35-degree step as above T_WALK is
       committed as 0 for the decision of the second good window of the
       relock alone. That window re-centers, and the third, one tap off
       center, re-centers again. STATUS shows RECENTER in the cycle of each
       re-center, CNT_RECENTER counts both, and LOCK is set by the decision
       of the third good window at the cycle that the window timing gives
       (Relock time), within 50,000 symbols and without a restart
     - top_qam_polstep_walk_p4 (ends eight windows after the relock),
       top_qam_polstep_walk
     -
   * - Software restart and tap load from ACQUIRE and TRACK
     - top_cover_sup_p4 (cover_restarts)
     - c_restart_sw_acquire, c_restart_sw_track, c_load_acquire,
       c_load_track
   * - Rebuild from ACQUIRE and TRACK
     - top_cover_sup_p4 (cover_rebuilds), top_target_singular
     - c_rebuild_acquire, c_rebuild_track
   * - Re-center in both directions from ACQUIRE and TRACK, lock kept in
       TRACK
     - top_cover_sup_p4 (cover_recenters)
     - c_recenter_acquire, c_recenter_track
   * - A good walked window in ACQUIRE counts toward lock. At a good count
       of LOCK_COUNT - 1 its decision re-centers and sets LOCK in one cycle,
       and TRACK follows without a restart. At a lower count the re-center
       keeps the count with its own window added, and lock is gained
       LOCK_COUNT good windows after a restart (LOCK_COUNT 1 to 4, both
       directions, every output compared in every cycle)
     - unit_supervisor, unit_supervisor_p4 (test_recenter_gains_lock,
       test_recenter_keeps_count), top_cover_sup_p4 (a re-center that gains
       lock)
     - c_recenter_at_good_count, c_recenter_enters_track
   * - Good count and lock in the decisions. A counted good window adds
       one and any other window clears the count, LOCK_COUNT reached sets
       LOCK also in a decision that re-centers, a re-center keeps the count
       unless LOS arrives with it, and every other action or LOS clears the
       count and LOCK
     - ``make formal`` (prove task), assertions ``a_good_window_counts``,
       ``a_other_window_clears``, ``a_count_gains_lock``,
       ``a_recenter_gains_lock``, ``a_recenter_keeps_count``,
       ``a_recenter_keeps_lock`` and ``a_action_clears_count`` in every run
     -
   * - A tap load, a software restart and a commit in the cycle of each
       recovery action
     - top_cover_sup_p4
     - c_load_at_*, c_sw_restart_at_*, c_commit_at_restart,
       c_commit_at_rebuild, c_commit_at_recenter
   * - Recovery state lasts one cycle, no decision on a window that saw an
       action
     - ``make formal``, assertions ``a_recovery_one_cycle``,
       ``a_recovery_bound``, ``a_decide_after_abort``,
       ``a_action_after_abort``, ``a_lock_after_abort``,
       ``a_sup_err_after_abort`` in every run
     -

3.4 Monitors
------------

The monitor rules are checked as follows.

.. list-table:: Monitors
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - SNR estimate, window and conversion (6.9)
     - unit_snr_p4, top_monitor_p4 (against the floating-point estimate)
     -
   * - 16QAM beat sums D_b and E_b of each beat to the supervisor, none in a
       build without 16QAM (6.8, 6.9.1)
     - unit_snr_p4, unit_snr_p48, unit_snr_no16qam
       (test_random_with_gaps)
     -
   * - PRBS check of every polynomial, sync, error count and event (6.10)
     - unit_prbs_p4 (test_patterns_and_formats), top_monitor_p4
     - c_sync_prbs7, c_sync_prbs15, c_sync_prbs23, c_sync_prbs31
   * - PRBS error counters stop at 2^32 - 1, also when one beat crosses
       the limit, and restart from 0 on a clear or reset (6.10.4)
     - unit_prbs_limit_p4, unit_prbs_limit_p48, top_prbs_limit_p4 (read
       and clear through the registers)
     - c_limit_cross_x, c_limit_hold_x, c_limit_clear_x, and the same
       for y

3.5 Registers
-------------

The register rules are checked as follows. The cover points are those of
``nnq_apb_cover``, which is bound into the top level and into the register
unit testbench.

.. list-table:: Registers
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Read wait state, write without one (7.1)
     - every test through the APB driver, unit_regs_p4
     - c_read_rw, c_write_rw
   * - Access types RW, RO, WO, W1C and RC, byte strobes (7.1, 7.2)
     - unit_regs_p4 (test_read_write_strobes, test_read_only_and_unmapped),
       top_regs_p4, top_cover_misc_p4 (cover_registers)
     - c_read_* and c_write_* of each type, c_write_rw_strobed
   * - PSLVERR with read data 0 and no effect (7.1)
     - unit_regs_p4, top_regs_p4, top_cover_misc_p4 (cover_registers)
     - c_error_read_unmapped, c_error_write_unmapped,
       c_error_read_unaligned, c_error_write_unaligned,
       c_error_snap_word15, c_error_load_word15
   * - A build without 16QAM refuses a write that sets FMT (7.4)
     - unit_regs_no16qam (test_fmt_write), top_regs_no16qam
     - c_error_fmt_refused
   * - Reset values, FREQ_SHIFT by build (7.3)
     - unit_regs_p4 (test_reset_values, test_register_header), unit_regs,
       top_regs (regs_reset_values), top_regs_p4
     -
   * - Shadow, staging and commit, last commit wins, commit in a gap (7.4)
     - unit_regs_p4, top_regs (regs_commit_pending, regs_commit_in_gap)
     - c_commit_at_restart, c_commit_at_rebuild, c_commit_at_recenter
   * - Command order, counters, interrupts (7.5, 7.6)
     - unit_regs_p4 (test_event_counters, test_counter_saturation,
       test_interrupts), top_model
     -
   * - DEC_LIM in every build, shadowed, with its reset value and fields in
       the register header (7.2, 7.3, 7.4)
     - unit_regs, unit_regs_no16qam, unit_regs_p4 (test_reset_values,
       test_commit_activation, test_register_header), top_regs_p4,
       top_regs_no16qam, the model self-test test_decision_error_register
     -
   * - LOS_CTRL and DISP_LIM fields through the commit, STATUS.LOS and
       interrupt bit 8 in the second byte (7.2, 7.6)
     - unit_regs_p4 (test_commit_activation, test_read_only_and_unmapped,
       test_interrupts, test_register_header), top_regs_p4, top_corner_dead
       (irq_o against the model with bit 8 enabled)
     -

The event counters are checked at saturation by test_counter_saturation and
have no cover point. The PRBS error counters would need 2^32 - 1 flags to
reach their limit, so unit_prbs_limit_p4 and unit_prbs_limit_p48 write the
stored counts (``count_q`` of ``nnq_prbs_check``) a few flags below it from
the testbench while no beat is in flight, after a clear, and then send bit
errors. top_prbs_limit_p4 writes them to the limit in the top level and reads
and clears them through PRBS_ERR_X and PRBS_ERR_Y. The frequency accumulator F of section 6.5 has no limit to cover,
because it stays within the range of 2^g F_b, which is below 2^30 in each
component at P = 48 (96 terms of at most 2^19, g = 4) and at most 2^30 at
P = 4 (8 terms, g = 8), so it cannot overflow its 32 bits.

4 Cover points
==============

The cover points and what each shows are listed below. Every one is hit by
the tests of ``dv/coverlist`` unless ``dv/cover/unhit.txt`` lists it.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 36 64

   * - Point
     - Hit when
   * - nnq_top_cover.c_restart_div_acquire, c_restart_div_track
     - A restart on divergence is made from ACQUIRE or from TRACK
   * - nnq_top_cover.c_restart_tmo_acquire
     - A restart on acquisition time-out is made (only ACQUIRE can time out)
   * - nnq_top_cover.c_restart_sw_acquire, c_restart_sw_track
     - A RESTART command acts in ACQUIRE or TRACK
   * - nnq_top_cover.c_load_acquire, c_load_track
     - A TAP_LOAD command acts in ACQUIRE or TRACK
   * - nnq_top_cover.c_rebuild_acquire, c_rebuild_track
     - A rebuild is made from ACQUIRE or TRACK
   * - nnq_top_cover.c_recenter_acquire, c_recenter_track
     - A re-center is made from ACQUIRE or TRACK
   * - nnq_top_cover.c_commit_at_restart, c_commit_at_rebuild,
       c_commit_at_recenter
     - A commit becomes active in the cycle of a supervisor action
   * - nnq_sup_cover.c_load_at_restart, c_load_at_rebuild,
       c_load_at_recenter
     - A tap load acts in the cycle in which the supervisor requests the
       action, so the order of section 6.4 decides
   * - nnq_sup_cover.c_sw_restart_at_restart, c_sw_restart_at_rebuild,
       c_sw_restart_at_recenter
     - A software restart acts in the cycle of a requested action
   * - nnq_sup_cover.c_load_at_good_count, c_sw_restart_at_good_count
     - A tap load or software restart acts while the good count selects the
       radius-directed error in ACQUIRE
   * - nnq_sup_cover.c_recenter_at_good_count
     - A re-center is made in ACQUIRE with a good count of 1 or more, which
       it keeps
   * - nnq_sup_cover.c_recenter_enters_track
     - A re-center is made in the cycle in which its decision sets LOCK
   * - nnq_sup_cover.c_off_grid_acquire, c_off_grid_keep_acquire
     - A window decided in ACQUIRE meets every other condition of a good
       window and is off the grid, within DEC_KEEP or beyond it
   * - nnq_sup_cover.c_off_grid_track, c_off_grid_keep_track
     - A window decided in TRACK is not bad by any other condition and is
       off the grid, so lock is kept within DEC_KEEP and lost beyond it
   * - nnq_top_cover.c_gap_at_restart, c_gap_at_rebuild, c_gap_at_recenter,
       c_gap_at_load
     - No valid beat arrived 7 cycles before the action, where the first
       beat of the new set would be
   * - nnq_top_cover.c_gap_at_skip, c_gap_at_repeat
     - A slip of each direction reaches the butterfly with an invalid beat
       and must wait for a valid one
   * - nnq_top_cover.c_phase_0, c_phase_1
     - A valid beat leaves the butterfly with sample phase 0 or 1
   * - nnq_top_cover.c_switch_to_16qam_locked, c_switch_to_qpsk_locked
     - The format of consecutive valid beats changes while lock is reported
   * - nnq_top_cover.c_y_high, c_y_low, c_e_high, c_e_low, c_soft_high,
       c_soft_low
     - An equalized symbol, an error or a soft output of a valid beat is at
       its upper or lower limit
   * - nnq_tap_cover.c_acc_xx_high, c_acc_xx_low, and the same for xy, yx
       and yy
     - A gradient update leaves an accumulator of the filter at its upper
       or lower limit
   * - nnq_lane_cover.c_dc_high, c_dc_low, c_agc_high, c_agc_low
     - The DC estimate or the gain accumulator of a lane saturates
   * - nnq_timing_cover.c_integ_high, c_integ_low
     - The timing integrator saturates at either end
   * - nnq_ingest_cover.c_swap_to_set_0, c_swap_to_set_1
     - The skew set swaps to each of its two banks
   * - nnq_ingest_cover.c_swap_after_restart
     - A swap follows a computation that a second commit restarted
   * - nnq_ingest_cover.c_swap_in_gap
     - A swap is made in a cycle without a valid beat
   * - nnq_ingest_cover.c_activation_at_swap
     - A commit becomes active in the cycle in which a swap is due
   * - nnq_prbs_cover.c_sync_prbs7 to c_sync_prbs31
     - The checker is in SYNC with each polynomial selected
   * - nnq_prbs_limit_cover.c_limit_cross_x, c_limit_cross_y
     - An addition carries a PRBS error counter past 2^32 - 1 from below
       the limit
   * - nnq_prbs_limit_cover.c_limit_hold_x, c_limit_hold_y
     - A non-zero addition meets a PRBS error counter at its limit
   * - nnq_prbs_limit_cover.c_limit_clear_x, c_limit_clear_y
     - A clear reaches a PRBS error counter at its limit
   * - nnq_apb_cover.c_read_rw to c_write_rc
     - A read and a write of each access type complete without error
   * - nnq_apb_cover.c_write_rw_strobed
     - A write with some but not all strobes completes
   * - nnq_apb_cover.c_error_*
     - An access completes with PSLVERR for each error case: unmapped read
       and write, unaligned read and write, word 15 of a snapshot and of a
       load filter, and FMT in a build without 16QAM
   * - nnq_top_cover.c_read_first_cycle, c_write_first_cycle
     - A read is in its access phase, or a write completes, in the first
       cycle out of reset

5 Directed cover tests
======================

The tests of ``dv/tb/test_top_cover.py`` run at P = 4 and are checked against
the model. They make the supervisor act in every window of 2^6 beats with
programmed thresholds: NORM_MAX at 0 for divergence, LOCK_TH at 0 with
ACQ_TIMEOUT at 1 for the time-out, T_DET at its top for a rebuild, and T_WALK
at 0 with a center spike followed by a half-size tap for re-centers that walk
down and up in turn and slip every time. With continuous input every action
comes 121 cycles after the previous one, so a command can be placed in the
cycle of the next action. Each placement is tried at the computed cycle and
one cycle either side.

The loss-of-signal detector runs at its reset values. About 1 % of the beats
of this stimulus are low in some lane, in runs of at most 2. They never set
LOS, and the supervisor counts them, so the period stays fixed.

.. list-table:: Directed cover tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - cover_restarts
     - Software restart and load in both states, divergence from TRACK and
       then every window, acquisition time-out every window, with a load, a
       software restart, a commit and a gap at the restarts
   * - cover_rebuilds
     - Rebuild from TRACK and then every window, with the same commands and
       gap
   * - cover_recenters
     - Re-centers under lock with gaps over their slips, then re-centers
       from ACQUIRE with the same commands and gap
   * - cover_format_switch
     - QPSK to 16QAM and back under lock, with frozen taps
   * - cover_limits
     - Taps of 511 and -512, a step of 0 and no gain control, then an
       unstable DC loop and the gain target at both ends
   * - cover_skew_swaps
     - Skew commits alone, in quick succession, across a gap, and in each
       cycle around a due swap
   * - cover_registers
     - A write across the reset release, every access type and every error
       case

6 Measurements outside CI
=========================

The SNR that each format needs for a bit error ratio of 1e-4 is measured on
the bit-exact model by ``make ber-penalty`` (``dv/model/ber_penalty.py``),
because the RTL is checked bit-exact against the model by the tests above.
Every point runs the channel of the acquisition target (10 sections of
0.03-sample DGD, random rotations) at one SNR on channel seeds 1 and 2, and
bits are counted from 10,000 symbols after lock (from symbol 40,000 for
DP-QPSK and 60,000 for DP-16QAM at the earliest), 2,000,000 bits per seed and
point for DP-QPSK and 2,400,000 for DP-16QAM. The errors and bits of both
seeds are added per point. The SNR is swept in steps of 0.25 dB from the
theoretical value up, and the crossing is interpolated linearly in log BER
between the two points around it. The theory is the exact bit error ratio of
the differentially decoded format on an AWGN channel with the slicer and bit
labels of the specification (section 6.6), computed in closed form from the
Gaussian tail probability of each symbol component. The target writes the
measured SNR, the theory and their difference (the penalty) for both formats
to ``build/ber_penalty.txt``.
