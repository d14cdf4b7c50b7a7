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

The runs and their measured times are listed below. The CI times were taken
with ``make cdc-test JOBS=2`` on two cores, where the whole CI tier of the
block (its unit benches included) took 110 s, and the long times with two runs
side by side on six cores.

.. table:: Runs of the test list

   ==========================  =====  =====  ========  ====================================
   Run                         N      Tier   Time (s)  Tests
   ==========================  =====  =====  ========  ====================================
   cdc_top_stream_n32          32     ci     5         stream_continuous, stream_gaps,
                                                       stream_odd_beat_held, stream_limits
   cdc_top_bank_n32            32     ci     9         bank_commit_states, bank_swap_places,
                                                       bank_refusals, bank_software_load
   cdc_top_monitor_n32         32     ci     22        monitor_windows_swaps,
                                                       monitor_settings_writes,
                                                       monitor_long_window
   cdc_top_regs_n32            32     ci     4         regs_reset_values, regs_access,
                                                       regs_address_steps,
                                                       regs_interrupts, regs_saturation
   cdc_top_reset_n32           32     ci     7         reset_mid_traffic, reset_first_transfer
   cdc_top_random_n32          32     ci     11        random_mix
   cdc_top_random_init_n32     32     ci     5         random_init_mix, from a random state
   cdc_top_targets_n32         32     ci     7         target_latency, target_engine_time
   cdc_top_stream              256    ci     17        stream_continuous, stream_gaps,
                                                       stream_limits
   cdc_top_regs                256    ci     8         regs_reset_values, regs_access
   cdc_top_targets             256    ci     31        all three targets, error at 3 points
   cdc_top_targets_long        256    long   112       all three targets, error at 11 points
   cdc_top_bank_long           256    long   244       all of test_cdc_bank
   cdc_top_monitor_long        256    long   207       all of test_cdc_monitor
   cdc_top_random_long         256    long   141       random_mix
   cdc_top_reset_long          256    long   223       all of test_cdc_reset
   cdc_top_random_n32_long     32     long   55        random_mix, eight times longer
   ==========================  =====  =====  ========  ====================================

2.1 Netlist tests
-----------------

The synthesized netlist of the reduced build (``make synth-cdc-reduced``)
runs on the platform's cell models in the simulator, without timing, by the
runs of ``dv/cdc/gate/testlist``. ``make cdc-pnr-gate`` starts them, and
``make cdc-pnr`` runs them after the layouts. They are listed below.

.. table:: Netlist runs

   ====================  =========================================================
   Run                   Check
   ====================  =========================================================
   cdc_gate_reset_x      Every register and data input starts unknown and both
                         ports are idle. out_valid_o, pready_o, pslverr_o and
                         irq_o must be known in reset and in each of the 200
                         cycles after its release.
   cdc_gate_stream_n32   stream_continuous and stream_gaps of cdc_top_stream_n32,
                         bit-exact against the model
   ====================  =========================================================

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
     - c_mult_sat_x, c_mult_sat_y, c_inverse_sat_x, c_inverse_sat_y,
       c_combine_sat_x, c_combine_sat_y
   * - Output rounding and saturation, beat order (6.5)
     - cdc_top_stream_n32 (stream_continuous), cdc_top_regs_n32
       (regs_saturation)
     - c_sat_x, c_sat_y
   * - Saturation counters per polarization, addition one cycle after the
       beat, clear in the cycle of an addition, hold at 2^32 - 1 (6.5)
     - cdc_top_regs_n32 (regs_saturation), cdc_top_random_n32,
       cdc_top_stream_n32 and cdc_top_stream (counters and IRQ_STATUS read
       out of reset and after every stream), cdc_top_cover_n32
       (cover_counter_limit)
     - c_sat_x, c_sat_y, c_sat_clear_meets_add_x,
       c_sat_clear_meets_add_y, c_sat_limit_x, c_sat_limit_y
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
       X + N + 7, no run without a commit (7.2)
     - cdc_top_targets (target_engine_time), cdc_top_bank_n32,
       unit_cdc_engine_n32 (test_quiet_without_commit, 4N + 64 cycles
       after reset and after every run)
     - c_engine_done
   * - Commit in every engine state, last commit wins, a commit cancels a
       pending swap, a commit in the swap's cycle (7.2, 10.4)
     - cdc_top_bank_n32 (bank_commit_states), cdc_top_bank_long,
       cdc_top_cover_n32 (cover_cancel_before_block)
     - c_commit_idle, c_commit_before_write, c_commit_writing,
       c_commit_last_write, c_commit_pending, c_commit_in_swap_cycle,
       c_swap_cancelled, c_even_after_cancel
   * - Swap with the even half, in an odd half's cycle, in an idle cycle
       and after a long gap, from both sources, with both halves of a block
       on one set and the stamps (7.3)
     - cdc_top_bank_n32 (bank_swap_places), cdc_top_random_n32,
       cdc_top_random_long
     - c_swap_place_even, c_swap_place_odd, c_swap_place_idle,
       c_swap_in_gap, c_swap_engine, c_swap_software
   * - STATUS.PENDING during a gap, SOURCE and swap count (7.3)
     - cdc_top_bank_n32 (bank_swap_places, bank_refusals)
     - c_pending_in_gap
   * - Staging writes with strobes, STG_ADDR increment and wrap, active
       readback with ACT_ADDR increment, a read in a swap's cycle returns the
       old word (7.4)
     - cdc_top_bank_n32 (bank_software_load), cdc_top_regs_n32
       (regs_address_steps reads both addresses and the other registers
       back after every access, refused writes included)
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
       results held while EN is low, the result of a window complete before
       a settings write, the tone saturated at 20 bits and the accumulators
       held at 2^48 - 1 (8.1, 8.2, 8.3)
     - cdc_top_monitor_n32, cdc_top_monitor_n32 (monitor_long_window) at
       the reset T of 11, cdc_top_cover_n32 (cover_monitor_limit)
     - c_monitor_result, c_result_after_settings, c_tone_sat_x,
       c_tone_sat_y, c_acc_limit_x, c_acc_limit_y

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
       with both bits. A CMD write without byte 0 has no effect (10.1, 10.2)
     - cdc_top_regs_n32 (regs_access), cdc_top_random_n32
     - c_refused_unmapped, c_refused_misaligned, c_refused_cmd_both,
       c_cmd_no_byte0
   * - A counter clear and a monitor restart whatever the strobes (10.2)
     - cdc_top_regs_n32 (regs_saturation), cdc_top_monitor_n32
       (monitor_settings_writes), cdc_top_random_n32
     - c_mon_restart_without_strobes
   * - Interrupt bits, W1C with strobes, enables, irq_o one cycle after the
       bit, a clear in the cycle of an event (10.3)
     - cdc_top_regs_n32 (regs_interrupts), every test through the irq_o
       check
     - c_irq_clear_meets_event

4 Coverage
==========

4.1 Coverage runs
-----------------

The runs of ``dv/cdc/coverlist`` repeat CI runs of the test list under
Verilator with line, branch and cover point coverage (``make cdc-coverage``).
They are the reduced-build runs on one model, with cdc_top_monitor_n32
without its long window, the directed runs of section 4.4, and one
default-build stream run on a second model. The default-build model is built
without line coverage and gives only its cover points. Its line and branch
points are the same source positions as those of the reduced build, and
they double the compile time of that model (610 s of CPU against 295 s).
On two CPUs of a shared machine ``make cdc-coverage JOBS=2`` took 280 s, with
390 s of CPU.

cdc_top_random_init_n32 runs on the simulator only. With Verilator's random
start state the synchronized reset can start low and never fall, so the flops
that it clears keep their random values up to the first clock edge, where
``a_no_ready_in_reset`` fails.

4.2 Coverage target
-------------------

``make cdc-coverage`` fails when any of the rules below is broken.

.. list-table:: Coverage rules
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Rule
   * - Lines of ``rtl/cdc``
     - At least 90%, with the reasoned exclusions of
       ``dv/cdc/coverage_exclusions.txt``
   * - Branches of ``rtl/cdc``
     - At least 90%, with the same exclusions
   * - Cover points
     - Every point hit. A point listed in ``dv/cdc/cover/unhit.txt`` with its
       reason is printed as a miss by name and does not fail the target. A
       listed point that is hit, or that no longer exists, fails the target.

The exclusions are constant functions that run only at elaboration, the
saturating arms of functions, which return from the function and which
Verilator 5.052 never counts even when they run, and one arm that no build
reaches. The cover points of section 4.3 show that the saturating arms run.
The reset synchronizer and the APB package are shared with the equalizer,
lie outside ``rtl/cdc`` and are not counted.

4.3 Cover points
----------------

Cover points are cover properties of checker modules in ``dv/cdc/cover``,
which are bound into the units by module name
(``dv/cdc/cover/nnq_cdc_cover_bind.sv``). They read ports and a few internal
signals of the units and change nothing. Only the coverage runs compile them.
A point is named by its checker and its label and counts once however many
instances, builds and runs hit it. The model counts most of them under the
same name without the ``c_`` prefix, and the tests of section 3 fail when
their stimulus misses a point they aim at.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Hit when
   * - nnq_cdc_top_cover.c_build_default, c_build_reduced
     - A block reaches the multiply in the default and in the reduced build
   * - nnq_cdc_top_cover.c_read_first_cycle, c_write_first_cycle
     - A read is in its access phase, or a write completes, in the first
       cycle out of reset
   * - nnq_cdc_top_cover.c_reset_busy, c_reset_pending, c_reset_held_a,
       c_reset_blocks_in_flight
     - The reset asserts while the engine runs, while a swap is pending,
       while the framer holds an A beat, or with blocks in the pipeline
   * - nnq_cdc_top_cover.c_gap_between_halves, c_long_gap
     - An invalid cycle lies between the A and the B beat of a block, or
       more than 2L + 3 cycles lie between two valid beats
   * - nnq_cdc_engine_cover.c_commit_idle, c_commit_before_write,
       c_commit_writing, c_commit_last_write
     - A commit completes with the engine idle, or restarts a run between
       its commit and its first write, during its writes, or in the cycle of
       its last write
   * - nnq_cdc_engine_cover.c_engine_done
     - The engine ends a run
   * - nnq_cdc_bank_cover.c_commit_pending, c_swap_cancelled,
       c_commit_in_swap_cycle
     - A commit completes while a swap is pending, cancels it, or meets the
       swap in its cycle
   * - nnq_cdc_bank_cover.c_even_after_cancel
     - An even half reaches the multiply in the cycle after a commit
       cancelled the pending swap
   * - nnq_cdc_bank_cover.c_swap_place_even, c_swap_place_odd,
       c_swap_place_idle
     - A swap follows a first pending cycle that had the even half of a
       block, its odd half, or no half at the multiply
   * - nnq_cdc_bank_cover.c_swap_in_gap
     - A swap waits more than four cycles for a block
   * - nnq_cdc_bank_cover.c_swap_engine, c_swap_software
     - A swap takes an engine set or a software set
   * - nnq_cdc_top_cover.c_pending_in_gap
     - STATUS is read while a swap waits with no block in the pipeline
   * - nnq_cdc_top_cover.c_refused_stage_busy, c_refused_stage_pending,
       c_refused_swap_busy, c_refused_swap_pending
     - A staging write or a swap request is refused while the engine runs
       or while a swap is pending
   * - nnq_cdc_top_cover.c_refused_stage_pending_gap,
       c_refused_swap_pending_gap
     - The same while a swap is pending with no block in the pipeline
   * - nnq_cdc_top_cover.c_act_read_at_swap
     - An ACT_DATA read takes its data in the cycle of a swap
   * - nnq_cdc_monitor_cover.c_window_ended_by_swap,
       c_window_ended_by_settings
     - A block with another stamp, or the first block after a settings
       write, meets an open window
   * - nnq_cdc_monitor_cover.c_monitor_result
     - A window ends with a result
   * - nnq_cdc_monitor_cover.c_result_after_settings
     - A result is given in the twelve cycles after a settings write, for a
       window that was complete before it
   * - nnq_cdc_monitor_cover.c_tone_sat_x, c_tone_sat_y
     - The block tone of a polarization saturates at 20 bits
   * - nnq_cdc_monitor_cover.c_acc_limit_x, c_acc_limit_y
     - An addition carries an accumulator to 2^48 - 1 or meets it there
   * - nnq_cdc_mult_cover.c_mult_sat_x, c_mult_sat_y
     - The spectral multiply saturates a value of each polarization
   * - nnq_cdc_inverse_cover.c_inverse_sat_x, c_inverse_sat_y
     - An inverse stage saturates a value of each polarization
   * - nnq_cdc_inverse_cover.c_combine_sat_x, c_combine_sat_y
     - The combine saturates a value of each polarization
   * - nnq_cdc_output_cover.c_sat_x, c_sat_y
     - An output value of each polarization saturates
   * - nnq_cdc_output_cover.c_sat_clear_meets_add_x,
       c_sat_clear_meets_add_y
     - A counter clear completes in the cycle of a non-zero addition
   * - nnq_cdc_output_cover.c_sat_limit_x, c_sat_limit_y
     - An addition carries a counter to 2^32 - 1 or meets it there
   * - nnq_cdc_top_cover.c_irq_clear_meets_event
     - A write of one to an IRQ_STATUS bit completes in the cycle of its
       event
   * - nnq_cdc_top_cover.c_refused_unmapped, c_refused_misaligned,
       c_refused_cmd_both
     - A transfer ends with PSLVERR for each cause of the map
   * - nnq_cdc_top_cover.c_cmd_no_byte0
     - A CMD write without byte 0 completes with no effect
   * - nnq_cdc_top_cover.c_mon_restart_without_strobes
     - A write without strobes to MON_CTRL or a MON_SEL restarts the monitor

4.4 Directed cover tests
------------------------

The tests of ``dv/cdc/tb/test_cdc_cover.py`` (run cdc_top_cover_n32) reach
the limits and one placement that the other tests leave out, and are checked
against the model like every other test.

.. list-table:: Directed cover tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - cover_monitor_limit
     - A table with H[0] and H[N/2] a quarter turn apart, the eight even
       selects on pair 0 and T = 10. Every even sample is 126 + 126j and
       every odd one 0, so bins 0 and N/2 are large, both parts of the tone
       saturate and both accumulators pass 2^48 - 1 after 513 of the 1024
       blocks. The results read all ones.
   * - cover_counter_limit
     - Both saturation counters are written to 2^32 - 6 by the testbench with
       no beat in flight, and the model takes the same value. Full-scale
       beats through a table of extreme coefficients carry them to the limit
       and hold them there, and a write clears each in turn.
   * - cover_cancel_before_block
     - With a block every four cycles, a swap request completes in the cycle
       of an odd half and a commit two cycles later, in the cycle before the
       next even half, which must keep the old set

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
   Dispersion search, 12 dB, 20 ppm        test_search_target.py on     300 ps/nm
   sampling-clock offset, T = 11 (5)       the model (long tier),
                                           top_cdc_search_short,
                                           top_cdc_search_m2500,
                                           _p1200, _p2500
   ======================================  ===========================  ==================

The error target takes its line from the equalizer's channel generator with
its dispersion and no noise, commits BETA for the channel's dispersion after a
reset, and compares the output stream of every block with the floating-point
overlap-save twin on the same 8-bit samples. The CI run keeps the same check
at the two ends and the middle of the range with fewer blocks, and the long
run takes the eleven points with 48 blocks each.

The search target sweeps the bit-exact model in steps of 100 ps/nm with the
peak offsets of the specification's dispersion search, one fresh channel
record per point, for channels of -2,500, -1,300, 0, +1,200 and
+2,500 ps/nm. The CI tier checks the offset table against its floating-point
computation (test_search_target.py), and the top_cdc_search runs check the
RTL against the model on single sweep points.

6 Known limits
==============

The saturation counters cannot reach 2^32 - 1 from the input in a simulation
of useful length, so cover_counter_limit writes them close to the limit from
the testbench and checks the rest of the way. The monitor accumulators reach
2^48 - 1 from the input (cover_monitor_limit).
