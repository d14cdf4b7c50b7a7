==============================================
Nnewi-EQ CD compensator test plan
==============================================

1 Design
========

The CD compensator (``nnq_cdc_top``) is verified at its top level by a cocotb
testbench (``dv/cdc/tb``) that runs a cycle-level model of the block in
lockstep with the design. The model (``dv/cdc/model/cdc_model.py``) is written
from the specification alone. It frames the valid beats, schedules every block
through its multiply cycle and its two output beats, runs the coefficient
engine, the pending flag and the swap, the monitor windows, the saturation
counters, the interrupts and the APB slave, and it takes every number from
the bit-exact arithmetic of ``dv/cdc/model/cdc_math.py``. The model steps on
the same input pins as the design in every cycle, so it predicts every pin of
the block in every cycle.

The checker compares, in every cycle out of reset, ``out_valid_o``,
``irq_o`` and ``pready_o`` with the model, every valid output beat bit for
bit, and ``prdata_o`` and ``pslverr_o`` of every completed transfer. A second
check derives ``out_valid_o`` from the input valid alone (every second valid
beat after reset is a B beat, whose block leaves D and D + 1 cycles later)
and records the latency of every block. In reset the testbench checks that
``pready_o``, ``pslverr_o``, ``out_valid_o`` and ``irq_o`` are low and that
no transfer completes. Idle APB cycles and invalid input beats carry random
values, which the block must ignore. The concurrent assertions of the RTL run
in every simulation, and the simulator fails a run on the first one that
fails.

The model counts the events that a test sets out to reach (an engine state
at a commit, a swap place, a refusal, a window ended by a swap). A test fails
when its stimulus missed one of them, so a changed schedule cannot turn a
test into one that checks less. The model's own rules are checked by
``dv/cdc/model/test_cdc_model.py`` against values computed directly from the
specification.

2 Runs
======

Every run is one line of ``dv/cdc/testlist``, in the format of the
equalizer's list, and is started by ``make test TESTLIST=dv/cdc/testlist``
(``TIER=long`` adds the long runs). Most CI runs use the reduced build
(N = 32) with half-length stimulus (``+NNQ_SCALE=0.5``). The default build
(N = 256) runs in CI only where the build changes what is checked: the
continuous and gapped streams, the register map, and the latency, engine and
error targets. ``+NNQ_SEED`` sets the seed of every random choice.

The runs and their measured times are listed below.

.. table:: Runs of the test list

   ==========================  =====  =====  ========================================
   Run                         Build  Tier   Time (s)
   ==========================  =====  =====  ========================================
   cdc_top_stream_n32          32     ci     see section 6
   ==========================  =====  =====  ========================================

3 Features and rules
====================

The tables below follow the sections of the specification. Each row gives the
tests that check the rule, bit-exact against the model unless the row says
otherwise, and the cover points the block needs to show that its stimulus
reached the rule. A test is named by its run and, where a run holds several,
by its function (``cdc_top_bank_n32: bank_swap_places``).

3.1 Streams, latency and reset
------------------------------

The stream and reset rules are checked as follows.

.. list-table:: Streams, latency and reset
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Outputs quiet and no transfer in reset, first transfer in the first
       cycle out of reset, a read one cycle later (3)
     - every test through the reset of the testbench, cdc_top_reset_n32
       (reset_first_transfer)
     - c_read_first_cycle, c_write_first_cycle
   * - A reset in mid-traffic behaves as one from power-up, blocks in the
       pipeline are lost, the overlap is zero (3)
     - cdc_top_reset_n32 (reset_mid_traffic), cdc_top_reset_long
     - c_reset_busy, c_reset_pending, c_reset_held_a,
       c_reset_blocks_in_flight
   * - A random start state leaves reset quiet and then matches the model (3)
     - cdc_top_random_init_n32
     -
   * - Framing over valid beats, A and B beats, overlap (4.1)
     - every stream test, cdc_top_stream_n32 (stream_odd_beat_held)
     - c_gap_between_halves, c_long_gap
   * - Latency D = 4L + 8 for every block, continuous output from
       continuous input, out_valid_o low in every other cycle (4.2)
     - every test through both checks of out_valid_o, cdc_top_stream,
       cdc_top_stream_n32, cdc_top_targets (target_latency)
     - c_build_default, c_build_reduced

3.2 Datapath
------------

The datapath rules are checked as follows. The values of every unit are
compared only through the output beats and the monitor results, so a fault in
a unit shows as a mismatch of the block.

.. list-table:: Datapath
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Twiddles, forward transform, multiply, inverse transform and
       combine (6.1 to 6.4)
     - every test with traffic, bit-exact, with random tables and random
       dispersions, cdc_top_stream and cdc_top_stream_n32 (stream_limits,
       extreme coefficients and full-scale input)
     - c_multiply_saturation
   * - Output rounding and saturation, beat order (6.5)
     - cdc_top_stream_n32 (stream_continuous), cdc_top_regs_n32
       (regs_saturation)
     - c_sat_x, c_sat_y
   * - Saturation counters per polarization, addition one cycle after the
       beat, clear in the cycle of an addition (6.5)
     - cdc_top_regs_n32 (regs_saturation), cdc_top_random_n32
     - c_sat_x, c_sat_y, c_sat_clear_meets_add_x,
       c_sat_clear_meets_add_y
   * - Filter response, delay of M/2 with the reset set (6.6)
     - the model's self-test test_reset_set_delays_the_stream, every test
       before its first swap
     -

3.3 Coefficients
----------------

The coefficient rules are checked as follows.

.. list-table:: Coefficients
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Coefficient values (7.1)
     - cdc_top_bank_n32 (bank_refusals reads the engine's set back against
       the arithmetic), every swap of an engine set
     -
   * - Engine schedule, BUSY, ENGINE interrupt and swap request at
       X + N + 7 (7.2)
     - cdc_top_targets (target_engine_time), cdc_top_bank_n32
     - c_engine_done
   * - Commit in every engine state, last commit wins, a commit cancels a
       pending swap, a commit in the swap's cycle (7.2, 10.4)
     - cdc_top_bank_n32 (bank_commit_states), cdc_top_bank_long
     - c_commit_idle, c_commit_before_write, c_commit_writing,
       c_commit_last_write, c_commit_pending, c_commit_in_swap_cycle,
       c_swap_cancelled
   * - Swap with the even half, in an odd half's cycle, in an idle cycle,
       after a long gap, from both sources; both halves of a block use one
       set; stamps (7.3)
     - cdc_top_bank_n32 (bank_swap_places), cdc_top_random_n32
     - c_swap_place_even, c_swap_place_odd, c_swap_place_idle,
       c_swap_in_gap, c_swap_engine, c_swap_software
   * - STATUS.PENDING during a gap, SOURCE and swap count (7.3)
     - cdc_top_bank_n32 (bank_swap_places, bank_refusals)
     - c_pending_in_gap
   * - Staging writes with strobes, STG_ADDR increment and wrap, active
       readback with ACT_ADDR increment, a read in a swap's cycle returns the
       old word (7.4)
     - cdc_top_bank_n32 (bank_software_load)
     - c_act_read_at_swap
   * - STG_DATA and CMD.SWAP refused while the engine runs or a swap is
       pending, also during an input gap, with nothing changed (7.4, 10.4)
     - cdc_top_bank_n32 (bank_refusals), cdc_top_random_n32
     - c_refused_stage_busy, c_refused_stage_pending, c_refused_swap_busy,
       c_refused_swap_pending, c_refused_stage_pending_gap,
       c_refused_swap_pending_gap

3.4 Dispersion monitor
----------------------

The monitor rules are checked as follows.

.. list-table:: Dispersion monitor
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Block tone, selects, PAIR taken modulo N/4 (8.1)
     - cdc_top_monitor_n32 (monitor_settings_writes), cdc_top_random_n32
     -
   * - Windows of 2^T blocks back to back, a swap ends a window without a
       result and the next starts with the new set (8.2)
     - cdc_top_monitor_n32 (monitor_windows_swaps), cdc_top_monitor_long
     - c_window_ended_by_swap
   * - A settings write ends a window, the next window starts with the first
       block multiplied after the write (8.2)
     - cdc_top_monitor_n32 (monitor_settings_writes)
     - c_window_ended_by_settings
   * - Results at the end of m + 12, COUNT, STAMP, MONITOR interrupt,
       results held while EN is low (8.3)
     - cdc_top_monitor_n32, cdc_top_monitor_n32 (monitor_long_window) at
       the reset T of 11
     - c_monitor_result

3.5 Registers
-------------

The register rules are checked as follows.

.. list-table:: Registers
   :header-rows: 1
   :widths: 34 36 30

   * - Rule (specification section)
     - Tests
     - Cover points
   * - Write without a wait state, read with one, data of the first access
       cycle (10.1)
     - every test through the pready_o check, cdc_top_targets
       (target_engine_time reads STATUS in the cycles around the run's end)
     -
   * - Reset values, masks and strobes of RW registers, RO writes ignored,
       WO registers read 0 (10.1, 10.2)
     - cdc_top_regs_n32, cdc_top_regs (regs_reset_values, regs_access)
     -
   * - PSLVERR with read data 0 and no effect: unmapped, misaligned, CMD
       with both bits; a CMD write without byte 0 has no effect (10.1, 10.2)
     - cdc_top_regs_n32 (regs_access), cdc_top_random_n32
     - c_refused_unmapped, c_refused_misaligned, c_refused_cmd_both,
       c_cmd_no_byte0
   * - Interrupt bits, W1C with strobes, enables, irq_o one cycle after the
       bit, a clear in the cycle of an event (10.3)
     - cdc_top_regs_n32 (regs_interrupts), every test through the irq_o
       check
     - c_irq_clear_meets_event

4 Cover points
==============

The block has no cover checkers yet. The points below are the ones its
tests need, named as they would be in a checker bound into the top level.
The model counts each of them under the same name without the ``c_`` prefix,
and the tests named in section 3 fail when their stimulus misses a point
they aim at.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 36 64

   * - Point
     - Hit when
   * - c_build_default, c_build_reduced
     - A block reaches the multiply in the default and in the reduced build
   * - c_read_first_cycle, c_write_first_cycle
     - A read is in its first access cycle, or a write completes, in the
       first cycle out of reset
   * - c_reset_busy, c_reset_pending, c_reset_held_a,
       c_reset_blocks_in_flight
     - The reset asserts while the engine runs, while a swap is pending,
       while the framer holds an A beat, or with blocks in the pipeline
   * - c_gap_between_halves, c_long_gap
     - An invalid cycle lies between the A and the B beat of a block, or
       more than 2L + 3 cycles lie between two valid beats
   * - c_commit_idle, c_commit_before_write, c_commit_writing,
       c_commit_last_write, c_commit_pending, c_commit_in_swap_cycle
     - A commit completes with the engine idle, between the commit and the
       first write, during the writes, in the cycle of the last write, while
       a swap is pending, and in the cycle of a swap
   * - c_swap_cancelled
     - A commit cancels a pending swap
   * - c_engine_done
     - The engine ends a run
   * - c_swap_place_even, c_swap_place_odd, c_swap_place_idle
     - The first cycle of a pending swap has the even half of a block, its
       odd half, or no half at the multiply
   * - c_swap_in_gap, c_pending_in_gap
     - A swap waits more than four cycles for a block, and STATUS is read
       during such a wait with no block in the pipeline
   * - c_swap_engine, c_swap_software
     - A swap takes an engine set or a software set
   * - c_refused_stage_busy, c_refused_stage_pending, c_refused_swap_busy,
       c_refused_swap_pending
     - A staging write or a swap request is refused while the engine runs
       or while a swap is pending
   * - c_refused_stage_pending_gap, c_refused_swap_pending_gap
     - The same while a swap is pending with no block in the pipeline
   * - c_act_read_at_swap
     - An ACT_DATA read takes its data in the cycle of a swap
   * - c_window_ended_by_swap, c_window_ended_by_settings,
       c_monitor_result
     - A monitor window ends early at a swap or at a settings write, or
       ends with a result
   * - c_sat_x, c_sat_y
     - An output value of each polarization saturates
   * - c_sat_clear_meets_add_x, c_sat_clear_meets_add_y
     - A counter clear completes in the cycle of a non-zero addition
   * - c_multiply_saturation
     - The spectral multiply saturates a value
   * - c_irq_clear_meets_event
     - A write of one to an IRQ_STATUS bit completes in the cycle of its
       event
   * - c_refused_unmapped, c_refused_misaligned, c_refused_cmd_both
     - A transfer ends with PSLVERR for each cause
   * - c_cmd_no_byte0
     - A CMD write without byte 0 completes with no effect

5 Targets
=========

The targets of the block are measured by the runs below.

.. table:: Target measurements

   ======================================  ===========================  ==================
   Target                                  Run (function)               Limit
   ======================================  ===========================  ==================
   Constant latency (6)                    cdc_top_targets,             40 clocks
                                           cdc_top_targets_n32
                                           (target_latency)
   Engine time (7)                         cdc_top_targets,             N + 64 clocks
                                           cdc_top_targets_n32
                                           (target_engine_time)
   Output error against the floating-      cdc_top_targets_long         30 dB below the
   point twin, -2,500 to +2,500 ps/nm,     (target_error, 11 points),   signal
   N = 256, noiseless DP-QPSK (2, 3)       cdc_top_targets (3 points)
   ======================================  ===========================  ==================

The error target takes its line from the equalizer's channel generator with
its dispersion and no noise, commits BETA for the channel's dispersion after a
reset, and compares the output stream of every block with the floating-point
overlap-save twin on the same 8-bit samples. The CI run keeps the same check
at the two ends and the middle of the range with fewer blocks, and the long
run takes the eleven points with 48 blocks each.

6 Known limits
==============

The saturation counters and the monitor accumulators are not driven to their
limits (2^32 - 1 and 2^48 - 1), because the top level cannot reach them in a
simulation of useful length. The model holds both at their limits.
