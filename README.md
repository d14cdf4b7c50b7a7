# Nnewi-EQ

Nnewi-EQ is a dual-polarization coherent receiver equalizer and carrier-recovery
engine for 25 GBd DP-QPSK and DP-16QAM, written in SystemVerilog for ASAP7 at
533 MHz. It takes four ADC lanes at two samples per symbol, 96 samples per lane
per clock, and delivers 48 symbols per polarization per clock with soft values
and differentially decoded hard bits, at a fixed latency of 53 clocks and with
no backpressure.

The equalizer reached release 1.0 on an earlier revision. Later revisions
added a loss-of-signal detector in the ingest, programmable limits of the
lock test, frequency loop settings that follow the build, a second stage of
the 16QAM phase search, a 16QAM frequency term from sub-block sums after the
NCO, 16QAM step values and one APB4 slave port shared by both blocks. This
revision adds a decision error test of 16QAM windows to the supervisor's
lock test, so that lock is neither kept nor gained on an output that has
converged to a wrong combination of the inputs, and port budgets that
compose across the borders of the layouts, with RTL changes that take the
logic off the borders of the tap update, butterfly, carrier recovery,
register file, supervisor state machine, top level and compensator layouts.
The frequency estimate's sub-block term and the reset synchronizer of each
block are now layouts of their own, so that every layout of both blocks is
proved equal to its RTL. The features below are built and tested
at the top level, every target of the requirements stands beside its
measured figure and the make target that measured it, and the known issues
are listed at the end of the equalizer's part. `make synth` and `make pnr`
pass on this revision for both blocks, and every layout is proved equal to
its RTL under the same rules (section Layout).

The repository also holds the first companion block, the chromatic-dispersion
compensator `nnq_cdc_top` ([CD compensator](#cd-compensator)), which can run
alone or in front of the equalizer.

## Block diagram

```
 ADC lanes     +--------+   +-----------+   +----------+   +----------+
 XI XQ YI YQ ->| ingest |-->| butterfly |-->| carrier  |-->| decision |--> soft, hard bits
 (2P x 8 bit)  +--------+   +-----------+   | recovery |   +----------+    (P per pol)
                 |   DC, AGC,    |    ^      +----------+     |   |
                 |   skew        |    | taps, d     ^         |   +--> SNR estimate
                 |               v    |             | restart |   +--> PRBS checker
                 |          +-------+ +------------+|         |
                 |          | error |>| tap update |<---+     |
                 |          +-------+ +------------+    |     |
                 |               |          ^    actions|     |
                 v               v          |           |
            +--------+      +------------------------+  |
            | timing |      | supervisor             |--+
            +--------+      +------------------------+
                 |
                 +--> timing-error word to the synthesizer

 APB4 <--> registers (configuration, status, counters, interrupts, tap snapshot and load)
```

## Features

The features below are built, wired into the top level `nnq_top` and tested
there.

| Unit | Function |
|---|---|
| Ingest | Per-lane DC removal and feedback AGC, integer skew of 0 to 31 samples and a 5-tap Lagrange fractional delay, coefficients from a sequential engine, the whole skew set swapped at one beat, loss-of-signal detector on the spread of each lane's beat that holds the DC and gain loops, the tap and frequency updates and the supervisor's windows while the input is dead |
| Butterfly | Four complex 15-tap T/2-spaced FIRs with decimation by two, 10-bit taps, 14-sample history, carry-save trees, built from slices |
| Error | CMA error with R2 per format, radius-directed error for 16QAM, gradient positions carried in the beat tag, error power per beat |
| Tap update | Block gradient over the gradient positions, 20-bit accumulators, power-of-two step from acquisition to tracking, leakage, freeze, software tap load, restart, rebuild and re-center with stale updates discarded, loop delay of 16 clocks |
| Supervisor | Lock from the error power with hysteresis, from the dispersion ratio of each output and, in 16QAM windows, from the decision error of the carrier-recovered symbols, singularity from the X-Y correlation and the tap determinant, divergence from the tap norm, walk from the energy centroid of the in-band taps, recovery actions, event counters and interrupts, lock limits in a register, reset values that meet the QPSK targets |
| Carrier recovery | Fourth-power frequency estimate and NCO with slip compensation; for 16QAM the estimate acquires on pairs of inner and outer ring symbols and, once lock has held, follows the phase steps between sub-block sums of the fourth powers of those rings after the NCO; Viterbi-Viterbi (QPSK) per sub-block and 16-phase blind phase search (16QAM) over a 16-symbol window, the chosen phase refined by the angle of the window's correlation with its decisions; unwrap across beats, second rotation |
| Decision | QPSK and 16QAM slicers, differential quadrant decoding across beats, rotation-invariant inner bits |
| Monitors | EVM-based SNR estimate per polarization in 1/256 dB, PRBS checker (PRBS7 to PRBS31) with sync and error counters |
| Timing | Gardner detector on the ingest output with a PI loop filter and the 16-bit timing-error word, reset gains that settle a 200 ppm offset through the synthesizer |
| Registers | APB4 slave (the port module of `rtl/common`, shared with the CD compensator), shadow, staging and active configuration, commit at a beat boundary, tap snapshot and load buffer, interrupts |

The block specification, with every port, register, number format, loop
timing and rule, is [doc/interface.rst](doc/interface.rst). The design review
record is [doc/design_review.rst](doc/design_review.rst), and the test plan,
with the tests and cover points of every rule, is
[doc/test_plan.rst](doc/test_plan.rst). The C register header is
[sw/include/nnq_regs.h](sw/include/nnq_regs.h).

## Builds

The build configuration is one parameter of the top level, selected by the
macro `NNQ_BUILD`.

| Build | Macro value | P | 16QAM | PRBS |
|---|---|---|---|---|
| Default | `NNQ_CFG_DEFAULT` | 48 | yes | yes |
| Layout | `NNQ_CFG_LAYOUT` | 4 | yes | yes |
| No 16QAM | `NNQ_CFG_NO16QAM` | 48 | no | yes |
| No PRBS | `NNQ_CFG_NOPRBS` | 48 | yes | no |

## Running the checks

The test command is `make ci`. It runs lint (Verilator `-Wall` and slang on
every build), the elaboration check (no latch, loop, undriven or multiply
driven net, every build), the model self-tests and every unit and top-level
test of the CI tier of `dv/testlist` on the simulator, line and branch
coverage of `dv/coverlist` under Verilator, the formal proofs of `formal/`,
and the mutants of `dv/mutants/table.tsv`. `.ci/run` installs the system
and Python packages it uses, checks that every tool is present and calls
`make ci`.

The steps of `make ci` are the targets listed in `CI_STEPS` in the Makefile,
run in turn. Each runs under its own time-out (`TIMEOUT_` and the step's
name), which fails the run with the step's name, and a step without a
time-out fails. A new block adds its targets to `CI_STEPS` with a time-out
for each. Parallel jobs are sized from the CPUs the run may use
(`scripts/cpus.sh`, which reads the CPU affinity and any CPU quota of the
cgroup), and `JOBS` overrides that.

Lint and elaboration of the four builds run side by side, and the simulator
compiles each test on its own, because it keeps no compiled image when the
cocotb interface is loaded (`tools/README.rst`). Under Verilator the tests
of one build share its model, and every model of both blocks shares one
build of Verilator's run-time library. A model's cold code (constructors,
the registration of coverage points and the initial settling) is compiled
at -O0, the rest at -O1, and a model of less than 10 MB of C++ is compiled
as one file. The mutant runner takes the run of each of its
tests without a fault from the `make test` of the same `make ci`. That run
counts only when the same row of `dv/testlist` ran there on the same sources
and simulator and passed. The run of a faulty copy stops at its first failed
test case, which already catches the fault.

The times below were measured by running `.ci/run` on a clean clone of
revision 3f1fb1e, whose code is that of this revision, with an empty HOME
and `CI=true`, on two CPUs (`taskset -c 0,1`) of an otherwise idle 8-core
machine. The run passed in 47.3 minutes.

| Step | 2 CPUs (3f1fb1e) |
|---|---|
| System and Python packages, tool check | 17 s |
| `make lint-elab` (lint and elaboration of the four builds) | 103 s |
| `make test` (65 tests of the CI tier and the model self-tests) | 1,172 s |
| `make coverage` (33 tests under Verilator) | 550 s |
| `make formal` | 94 s |
| `make mutants` (48 rows, 13 runs without a fault taken from `make test`) | 477 s |
| The equalizer's steps | 39.9 min |
| `make cdc-lint-elab` | 23 s |
| `make cdc-test` (19 tests and the model self-tests) | 111 s |
| `make cdc-coverage` (8 runs under Verilator) | 161 s |
| `make cdc-formal` | 44 s |
| `make cdc-mutants` (30 rows, 6 runs without a fault taken from `make cdc-test`) | 87 s |
| The compensator's steps | 7.1 min |
| `make ci` | 47.0 min |

| Target | What it runs |
|---|---|
| `make lint-elab` | Lint and elaboration of the four builds side by side (the CI step) |
| `make lint` | Verilator and slang on the four builds |
| `make elab` | Elaboration check of the four builds |
| `make test` | Model self-tests, unit tests and top-level tests (CI tier) |
| `make test TIER=long` | The same plus the full-length top-level runs |
| `make mutants` | Each test of the mutant table run once without a fault (taken from `make test` within `make ci`), then each planted test bug applied to a copy and run against its test or proved equivalent |
| `make coverage` | The coverage list under Verilator, failing below 90% of lines or branches or on a cover point of the test plan not hit |
| `make formal` | The supervisor and tap update proofs (see `formal/README.rst`) |
| `make synth-layout` | Synthesis of the layout build |
| `make synth` | Synthesis of the default builds of both blocks (a long run outside CI) |
| `make synth-default` | Synthesis of the equalizer's default build alone |
| `make pnr` | `make pnr-block` for the equalizer, then for the compensator (a long run outside CI) |
| `make pnr-block` | Layout and equivalence of every unit and slice of `pnr/units.mk`, a new netlist of the layout build, netlist tests, results table |

The tools behind each target, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

The figures below were measured on the RTL with the make target named in each
row. Target figures are those of the requirements. The simulator runs every
top-level test bit-exact against the reference model of `dv/model`. The
target runs write only the format (and, for the singular start, the tap
load), so they measure the register reset values.

| Figure | Target | Measured | Target name or test |
|---|---|---|---|
| Symbols per polarization per clock | 48 | 48, every clock, no stall | `make test` (top_model, and top_latency in the long tier) |
| ADC-to-bit latency | constant, at most 64 clocks | 53 clocks in every mode | `make test` (top_latency, top_latency_p4) |
| Lock, DP-QPSK at 12 dB, 10 sections of 0.03-sample DGD | within 100,000 symbols | 27,648 symbols on seed 1 | `make test` (top_target_lock) |
| The same, seeds 2 to 4 | within 100,000 symbols | 27,648 symbols on each seed, bit error ratio 1.9e-4 to 2.3e-4 after convergence, SNR estimate within 0.009 dB of the floating-point estimate | `make test TIER=long` (top_target_lock_s2 to _s4) |
| SNR estimate after lock against the floating-point estimate on the same symbols, P = 48 | within 0.3 dB | at most 0.009 dB over 22 windows of 3,072 symbols, both polarizations (seed 1) | `make test` (top_target_lock) |
| The same at P = 4 | within 0.3 dB | at most 0.006 dB over the 4 windows of the test, both polarizations | `make test` (top_monitor_p4) |
| Singular start, two distinct polarizations | within 200,000 symbols | distinct from symbol 8,832, lock at 27,840, the same on seeds 1 to 4 | `make test` (top_target_singular), `make test TIER=long` (_s2 to _s4) |
| Rotation step of 35 degrees under lock | back in lock within 50,000 symbols, no restart | lock lost 9,216 symbols after the step, back after 33,792, no restart, the same on seeds 1 to 4; lock held through steps of 1, 10 and 20 degrees | `make test` (top_target_step35), `make test TIER=long` (_s2 to _s4, top_target_step1, 10, 20) |
| Lock on programmed supervisor values (window 2^6, LOCK_COUNT 4, STEP_ACQ 7) | within 100,000 symbols | 18,432 symbols | `make test` (top_target_programmed) |
| 45-degree equal-power coupling, DP-QPSK at 12 dB | lock within 100,000 symbols, never on mixed outputs | lock at 33,792, 39,936, 58,368 and 46,080 symbols on seeds 1 to 4, none on a mixed output, bit error ratio 1.5e-4 to 2.8e-4 after lock | `make test TIER=long` (top_corner_coupling45, _s2 to _s4) |
| Lock reported while both outputs carry one polarization | never | never, in every test that runs the supervisor | `make test` |
| 16QAM without noise, four fixed phases and a 1 GHz carrier offset, P = 48 | no bit error (test) | no bit error after 30,000 symbols on seeds 1 to 4; the model gives none on seeds 1 to 8 | `make test TIER=long` (top_qam_phase, _s2 to _s4) |
| Rotation step of 20 degrees under DP-16QAM lock, 22 dB, channel of target 2 with a carrier offset and phase noise, 16QAM step values | lock dropped within two windows while the bits are wrong, back in lock within 50,000 symbols, no restart | lock lost in the decision of the window that holds the step (192 cycles after it), back after 3,328 symbols at P = 4 and 33,792 at P = 48, no restart, bit error ratio at most 1e-3 in every window under lock after the two windows; before the decision error test lock held over 13 to 15 % bit errors | `make test` (top_qam_polstep_p4), `make test TIER=long` (top_qam_polstep) |
| The same on the model, steps of 15, 20 and 25 degrees, seeds 1 to 4 | as above | lock lost in the window that holds the step in all 24 runs, back after 3,328 to 3,840 symbols (P = 4) and 33,792 to 39,936 (P = 48), no restart; E/D of separated outputs 6.9 to 19.1 /1024, of the mis-converged state 57 to 80 /1024 | `dv/model/study_polstep.py` (outside CI) |
| Rotation step of 35 degrees under DP-16QAM lock as above, with a re-center in ACQUIRE between good windows of the relock (T_WALK 0 for the decision of the second good window) | back in lock within 50,000 symbols, no restart | back on the decision of the third good window, counted through both re-centers of the relock, 48,816 symbols after the step at P = 48 and 5,604 at P = 4, no restart | `make test` (top_qam_polstep_walk_p4), `make test TIER=long` (top_qam_polstep_walk) |
| The same on the model, P = 48, steps of 20 and 35 degrees, seeds 1 to 24, and QPSK at 12 dB (35 degrees, seeds 1 to 12) | as above | two re-centers in ACQUIRE in every run, back after 36,528 to 42,672 symbols (20 degrees) and 42,672 to 48,816 (35 degrees), QPSK after 36,528, no restart | `dv/model/study_polstep.py --walk` (outside CI) |
| 16QAM without noise, 26-degree carrier step during an input gap | no bit error after the fill of the gap (the sub-blocks whose search window holds outputs formed before the gap, 16 symbols here), but bits 1 and 0 of the next symbol (specification section 6.5) | 5 symbols in error in the fill, none elsewhere (seed 1); 7 in the fill and bits 1 and 0 of the next symbol (seed 4) | `make test` (top_qam_gap), `make test TIER=long` (top_qam_gap_s4) |
| 16QAM at 22 dB with the 16QAM step values (STEP_ACQ 7, STEP_TRK 9), bit error ratio from symbol 60,000 | test bound 1e-3 | no bit error in 480,000 bits on each of seeds 1 to 4 | `make test TIER=long` (top_qam, top_qam_s2 to _s4) |
| 16QAM at 22 dB in the layout build (P = 4), bits from 10,000 symbols after lock | test bound 1e-3 | no bit error in 151,072 bits (seed 1) | `make test` (top_qam_noise_p4), `make test TIER=long` (_s2, _s3) |
| SNR for a bit error ratio of 1e-4 after convergence, channel of target 2 (seeds 1 and 2 pooled), against the exact bit error ratio of the differentially decoded format with the block's slicer | 16QAM's penalty at most 1 dB above QPSK's | DP-QPSK 12.33 dB against 11.80 dB (penalty 0.53 dB), DP-16QAM 19.14 dB against 18.53 dB (penalty 0.62 dB), so 0.09 dB apart; before the phase refinement and the 16QAM step values, 16QAM needed 19.63 dB (penalty 1.10 dB) | `make ber-penalty` (on the bit-exact model, outside CI) |
| 16QAM without noise in the layout build (P = 4), 0.30 rad and a 1 GHz carrier offset | no bit error (test) | no bit error in 144,000 bits after 30,000 symbols, in each case | `make test` (top_qam_phase_p4) |
| The same at four fixed phases and the 1 GHz offset, and QPSK at the four phases (P = 4) | no bit error (test) | no bit error after settling in any case | `make test TIER=long` (top_qam_phase_all_p4) |
| Wander of the frequency estimate, 16QAM against QPSK at 22 dB, 0 and 1 GHz, the build's FREQ_SHIFT, peak after settling in 2^-16 turn per symbol | 16QAM at most twice QPSK (test bound) | P = 48: 1.0 against 1.0 (0 Hz), 0.6 against 0.6 (1 GHz). P = 4: 2.0 against 2.0, 2.4 against 2.4. Before the sub-block term: 36.0 against 1.0, 18.4 against 0.6, 14.0 against 2.0 and 14.6 against 2.4 | `make test TIER=long` (unit_carrier_wander_p48, unit_carrier_wander_p4) |
| Tap walk at +10 and -10 ppm sampling-clock offset, 288,000 symbols at 20 dB, open loop with STEP_TRK = 7 (the reset value of 11 cannot follow 10 ppm at P = 48) | re-centering follows the walk, lock held, no restart | 5 re-centers for 5.2 samples of drift after lock, the largest in-band tap within one tap of the center, lock held, every wrap flagged and matched by the output delay step (2 repeats at +10 ppm, 3 skips at -10 ppm), no bit error outside the one symbol of each slip | `make test TIER=long` (top_corner_walk, top_corner_walk_m10) |
| Closed timing loop at +200 and -200 ppm, reset gains | settles within the stated time and residual (specification section 6.7.4) | P = 4: settled at beats 341 and 335, 0.035 samples rms (limits 1,000 beats, 0.08). P = 48: beats 1,145 and 1,186, 0.012 and 0.013 samples rms (limits 2,100 beats, 0.02) | `make test` (top_timing_loop_p4), `make test TIER=long` (top_timing_loop) |
| Relock after a dead input (1,536 beats of constant codes after lock, ACQ_TIMEOUT 8) | within 50,000 symbols after the signal returns, no clipped ingest output sample | 22,224 symbols on seeds 1 and 2 and with lanes stuck at -128 and +100 (seed 3); loss of signal set 19 beats after the input went dead and released 19 beats after it returned; gain, DC, taps and frequency estimate unchanged across the loss; no restart; no clipped sample; P = 4: 1,852 symbols | `make test` (top_corner_dead_p4, top_corner_dead_stuck_p4), `make test TIER=long` (top_corner_dead, top_corner_dead_s2, top_corner_dead_stuck) |
| Lock under programmed dispersion limits | lock follows DISP_LIM | limits of 64 (below the 72 to 73 of separated outputs): no lock; reset limits: lock 384 beats after the commit; 64 under lock: lock lost 128 beats later with no action; 255: lock 384 beats later; the same at P = 4 | `make test` (top_corner_limits_p4), `make test TIER=long` (top_corner_limits) |
| 3 LSB rms input at P = 4, reset LOS_FLOOR | no loss of signal | none in 4,000 beats, gain from 1.0 to 1.89 | `make test` (top_los_weak_p4) |
| Line and branch coverage | 90% | 99.1% of lines (3,211 of 3,239) and 99.0% of branches (883 of 892), 93 of 93 cover points, with the 20 reasoned exclusions of `dv/coverage_exclusions.txt` | `make coverage` |
| Cover points of the test plan | every one hit | 87 of 87 | `make coverage` |
| Formal properties | proved | 22 supervisor properties (3 of them helpers of the window count) and 4 tap update properties proved unbounded, each also a concurrent assertion run in every simulation | `make formal` |
| Mutants (deliberate test bugs) | 30 or more, each caught, proved equivalent or waived (two waivers at most) | 48 rows, 25 of them in control logic: 39 caught by their test, 7 proved equivalent, 2 waived | `make mutants` |
| Layout build (P = 4), slow corner, 1875 ps | met | 1,088,457 cells, met with 20 ps to spare by the synthesizer's estimate of the layout (high effort) | `make synth-layout` (part of `make pnr`) |
| Layout of the layout build, unit by unit and slice by slice, under port budgets that compose between layouts | every net routed, no router DRC, no negative setup or hold slack at WC or BC, each routed netlist proved equal | all 45 layouts (section Layout): every net routed, no router DRC, no negative slack, three of them with the platform's hold buffers; all 45 proved equal | `make pnr` |
| Netlist of the layout build | leaves reset from X with every control output known, passes one top-level test | both, on the netlist of this revision: gate_reset_x and gate_model_p4 | `make pnr` (`make pnr-gate`) |
| Default build (P = 48), slow corner, 1875 ps | met | 7,172,398 cells, missed by 21 ps by the synthesizer's estimate (high effort), latest path from the ingest lane's loss-of-signal low flag to its output | `make synth-default` (part of `make synth`) |
| Build without 16QAM (P = 48) | synthesizes, 1875 ps | 4,627,120 cells, missed by 15 ps by the estimate (medium effort) | `make synth-no16qam SYN_EFFORT=medium` |
| Build without the PRBS checker (P = 48) | synthesizes, 1875 ps | 6,097,053 cells, missed by 23 ps by the estimate (medium effort) | `make synth-noprbs SYN_EFFORT=medium` |
| Paths across slice borders (P = 48), 1875 ps | met | butterfly alone met with 162 ps to spare; in the ingest and the tap update alone the border paths meet but for the rebuild path between two tap filters (-6 ps), and the units as a whole miss by 91 ps (skew engine) and 33 ps (gradient slice) (medium effort) | `make synth-borders SYN_EFFORT=medium` |

The full build synthesizes each slice module once for all its places.
Above 4 million cells the synthesizer's estimate does not time the paths
that cross the border of a module built once, and its log says so.
`make synth-borders` therefore builds each unit that holds slices (ingest,
butterfly and tap update) alone at P = 48, with its slices built once and
its ports under the budgets of `syn/nnq.sdc`. These builds hold 0.6 to 2.3
million cells, so their estimate times every path across the slice borders,
and the target fails if a log says that it does not. The last register of
each butterfly slice and gradient slice lies in the unit, so every slice
output drives one flop. The remaining misses of the P = 48 builds are listed
in the known issues.

The whole long tier (`make test TIER=long`, 123 rows with those of the CI
tier) ran on the RTL of this revision and every row passed. Most of its
figures in the table were measured on earlier revisions (known issues).

The simulator runs the default build (P = 48) at about 60 to 250 clocks per
second under cocotb, with the model in lockstep, and the layout build at
about 500 to 1,000. The reference model runs about 1,700 to 2,000 beats per
second at P = 48.

## Layout

The layout build (P = 4, `NNQ_CFG_LAYOUT`) has 1,088,457 cells by
`make synth-layout`, far more than one layout may hold (40,000 cells), so
`make pnr` lays it out unit by unit and the larger units slice by slice.
Each unit or slice is synthesized alone with the parameters it has in the
layout build, laid out by the stock OpenROAD-flow-scripts flow on ASAP7
from `pnr/config.mk` and the block's own constraints `syn/nnq.sdc`, and its
routed netlist is proved equal to its RTL. Every port carries the separate
minimum and maximum input and output delays of that SDC. A slice laid out
once stands for each of its instances.

The port budgets compose across every border between two layouts, so the
layouts together show the block at 1875 ps. The maximum input and output
delays (992.5 ps each) add up to the period less the setup uncertainty plus
100 ps for the wiring between layouts and 50 ps for the clock skew between
them, which leaves each side 842.5 ps. For hold the sender holds its outputs
237.5 ps past the edge and the receiver takes its inputs as changing 187.5
ps after it, which leaves the same 50 ps of skew. A path from an input
straight to an output cannot meet these budgets, and no layout has one.
The synchronized reset crosses the top level's buffer tree from the reset
synchronizer's layout to every other layout and has a budget of its own,
with 400 ps for that tree (1100 ps at the synchronizer's output, 1185 ps at
the reset input of every other layout). The wiring, the skew and the reset tree
are budgets for the block's integration, which no layout of this repository
measures. The units, slices and their parameters are listed in
`pnr/units.mk`, and `make pnr-unit UNIT=NAME` runs one of them.

The table below shows how the laid-out units and slices cover the layout
build. Cells in the build are those of `make synth-layout`.

| Unit | Cells in the build | Laid out (instances) | Not laid out |
|---|---|---|---|
| Timing, decision, PRBS checker, SNR estimate, registers, error | 69,089 | each whole unit (1) | nothing |
| Ingest | 65,492 | `nnq_ingest_lane` (4), `nnq_skew_engine` (1), `nnq_ingest_glue` (1) | nothing |
| Butterfly | 182,547 | `nnq_bf_slice`, one symbol (8), `nnq_butterfly_glue` (1) | nothing |
| Tap update | 312,947 | `nnq_grad_slice` of 7 and of 8 taps (4 each), `nnq_tap_filter` with and without the center spike (2 each), `nnq_grad_select` (1), `nnq_tap_update_glue` with the tap bank's own logic (1) | nothing |
| Supervisor | 121,894 | `nnq_sup_beat`, `nnq_sup_accum`, `nnq_sup_ratio`, `nnq_sup_fsm` (1 each), `nnq_sup_quot` of the correlation, determinant and walk tests (1 each), `nnq_sup_disp` (2), `nnq_sup_energy` of the raw and of the in-band taps (1 each), `nnq_sup_metrics` (1), `nnq_sup_taps_glue` with the bank copy, the DC gains and the band filter (1), `nnq_supervisor_glue` (1) | nothing |
| Carrier recovery | 336,443 | `nnq_freq_est_pol`, one polarization of the frequency estimate (2), `nnq_freq_est_fine`, its sub-block term (1), `nnq_freq_est_glue` (1), `nnq_nco` (1), `nnq_phase_vv` (2), `nnq_rotator` for the frequency and for the phase (1 each), `nnq_bps_cost` of each group of test phases (2 each), `nnq_bps_search` (2), `nnq_carrier_glue` with `nnq_unwrap` (2), the delay lines and the phase search's own registers (1) | nothing |
| Top level and reset synchronizer | 45 | `nnq_reset_sync` (1), `nnq_top_glue` (1) | nothing |

A unit built from slices is laid out as its slices and its own logic, the
glue layout `nnq_UNIT_glue`. The unit is synthesized with its slice modules
as black boxes, one box for each set of parameters, and
`scripts/hollow.py cut` removes the boxes from the netlist. The glue module
keeps the unit's own cells, and its ports are the nets that cross between
these cells and the outside, one port for each net. Nets between boxes, or
between a box and a port of the unit, touch no glue cell and stay wiring of
the unit. The cut also writes a map of every port bit of the unit and every
box pin to a glue port, a port of the unit or a constant. A glue layout runs
the same flow, settings and constraints as the other units, with a pin on
every track, a core sized for its pins and no port buffers, because its pins
face the slices inside the unit. For the proof, `hollow.py fill` writes a
wrapper from the map with the unit's name and ports, which instantiates the
routed glue and the boxes, and the equivalence checker proves it equal to
the unit's RTL with the same boxes, compared at their pins. A wrong map
therefore fails the proof. The registers, ingest and decision units take
type parameters and cannot be boxes, so the top level's glue (the ready
flop) is proved together with their own logic as synthesized, with their
slices as boxes. The reset synchronizer is laid out alone and is a box of the
top glue, because the equivalence checker finds no partner in the reference
for a flop that drives the clears inside the same proof. A sliced unit can itself be a box
of another glue layout. The frequency estimate is a box of the carrier
recovery's glue, and its own glue layout holds its logic around its two
polarization slices and its sub-block slice (`nnq_freq_est_fine`), so each
proof covers one level of the hierarchy. The sub-block slice also cuts the
estimate's loop from the accumulator through the CORDIC and the steer
products. The estimate's glue and slices keep no flop that synthesis can
remove as constant or merge with another, because the equivalence checker
then finds no partner for the reference's own (`tools/README.rst`).

Under these budgets every path from a flop to an output port of a layout,
and every input port, must hold for about 237.5 ps at the BC corner, which
the layout's own clock tree and clock-to-output delay cover only in part. The
repair after the clock tree (`pnr/hold.tcl`) therefore pads each such path
and may insert up to as many hold buffers as the layout has cells, with 25
ps in hand for the difference between global and detailed routes. The wide
glue layouts of the butterfly and of the supervisor's tap metrics and the
in-band energy slice need more delay per buffer than the plain buffers give,
and their repair may use the platform's hold buffers (HB1xp67 to HB4xp67),
which the platform's list of barred cells otherwise excludes. Their router
DRC is 0, but the choice is a setting of this repository that the platform's
owner should confirm. The top level's glue and the reset synchronizer hold
a few cells only, so their cores are kept wide and their repair runs in
rounds, as the compensator's do.

The results are listed below. They come from one run of `make synth` and
then `make pnr` on a clean checkout of revision 83ac70b on 8 CPUs, which
took 37 and 107 minutes for both blocks. Its RTL, constraints and layout
settings are those of this revision. The checks of the table script were
tightened after that run, and the new script passed over the same results
of both blocks. `make pnr` fails if any unit is missing
from the table or any figure misses its limit: a clock other than 1875 ps,
a cell count of 40,000 or more, an unrouted net, a router DRC violation, a
port without a minimum or a maximum delay, negative setup or hold slack at
either corner, a proof that is not equivalent or whose job lets anything
off, or a netlist test that fails. Each figure is measured on the routed
design with extracted parasitics, at 1875 ps, at the WC corner (0.63 V,
100 C) and the BC corner (0.77 V, 25 C). Cells are the logic cells after
layout, without fillers and taps, hold buffers included. Every row has 0
unrouted nets and 0 router DRC violations, and every routed netlist is
proved equal to its RTL from any power-up state under the same job.

| Unit or slice | Cells | Setup WC (ps) | Hold BC (ps) | Setup BC (ps) | Hold WC (ps) | Unrouted nets | Router DRC | Equivalence |
|---|---|---|---|---|---|---|---|---|
| nnq_timing | 5,574 | 186.4 | 23.5 | 527.9 | 62.7 | 0 | 0 | equivalent |
| nnq_decision | 4,075 | 44.6 | 22.0 | 467.4 | 67.9 | 0 | 0 | equivalent |
| nnq_prbs_check | 1,848 | 207.7 | 24.6 | 545.1 | 72.4 | 0 | 0 | equivalent |
| nnq_snr_est | 22,201 | 206.0 | 21.1 | 535.6 | 55.5 | 0 | 0 | equivalent |
| nnq_regs | 36,551 | 194.6 | 9.3 | 515.7 | 46.3 | 0 | 0 | equivalent |
| nnq_error | 27,820 | 61.9 | 9.4 | 489.5 | 42.2 | 0 | 0 | equivalent |
| nnq_sup_quot_walk | 644 | 27.0 | 26.3 | 449.7 | 77.8 | 0 | 0 | equivalent |
| nnq_sup_quot_det | 642 | 36.6 | 26.1 | 454.3 | 70.9 | 0 | 0 | equivalent |
| nnq_sup_quot_corr | 676 | 32.0 | 26.3 | 442.3 | 73.4 | 0 | 0 | equivalent |
| nnq_nco | 2,037 | 234.7 | 23.8 | 558.7 | 73.6 | 0 | 0 | equivalent |
| nnq_skew_engine | 1,510 | 147.0 | 23.0 | 513.7 | 65.3 | 0 | 0 | equivalent |
| nnq_sup_fsm | 1,750 | 20.5 | 29.2 | 446.4 | 75.2 | 0 | 0 | equivalent |
| nnq_sup_disp | 1,535 | 31.3 | 23.3 | 453.0 | 69.8 | 0 | 0 | equivalent |
| nnq_grad_select | 15,698 | 16.5 | 3.8 | 435.3 | 103.4 | 0 | 0 | equivalent |
| nnq_phase_vv | 8,058 | 73.1 | 21.7 | 475.7 | 68.2 | 0 | 0 | equivalent |
| nnq_sup_ratio | 9,538 | 80.4 | 20.2 | 483.1 | 34.0 | 0 | 0 | equivalent |
| nnq_sup_accum | 14,868 | 29.6 | 18.7 | 442.1 | 55.6 | 0 | 0 | equivalent |
| nnq_rotator_phase | 12,675 | 247.5 | 20.0 | 557.4 | 65.3 | 0 | 0 | equivalent |
| nnq_rotator_freq | 13,505 | 252.0 | 20.5 | 559.4 | 46.7 | 0 | 0 | equivalent |
| nnq_ingest_lane | 17,435 | 158.7 | 21.5 | 516.5 | 38.3 | 0 | 0 | equivalent |
| nnq_freq_est_pol | 26,142 | 111.3 | 15.9 | 504.4 | 42.5 | 0 | 0 | equivalent |
| nnq_freq_est_fine | 11,419 | 157.1 | 24.0 | 512.1 | 50.9 | 0 | 0 | equivalent |
| nnq_tap_filter_spike | 39,191 | 48.0 | 8.6 | 435.8 | 42.9 | 0 | 0 | equivalent |
| nnq_tap_filter_zero | 38,538 | 45.9 | 5.1 | 441.2 | 41.6 | 0 | 0 | equivalent |
| nnq_bf_slice | 28,394 | 70.9 | 26.2 | 472.6 | 65.2 | 0 | 0 | equivalent |
| nnq_sup_beat | 32,803 | 184.5 | 13.3 | 522.6 | 46.7 | 0 | 0 | equivalent |
| nnq_grad_slice_t7 | 30,245 | 239.3 | 20.9 | 543.3 | 37.4 | 0 | 0 | equivalent |
| nnq_grad_slice_t8 | 34,664 | 251.2 | 15.3 | 549.0 | 43.8 | 0 | 0 | equivalent |
| nnq_sup_energy_tap | 32,426 | 113.2 | 7.0 | 493.2 | 56.7 | 0 | 0 | equivalent |
| nnq_sup_energy_band | 39,032 | 34.3 | 1.4 | 468.5 | 57.0 | 0 | 0 | equivalent |
| nnq_sup_metrics | 26,102 | 63.7 | 8.2 | 476.2 | 53.4 | 0 | 0 | equivalent |
| nnq_sup_taps_glue | 26,000 | 211.5 | 10.1 | 534.2 | 47.2 | 0 | 0 | equivalent |
| nnq_butterfly_glue | 21,609 | 204.7 | 8.5 | 528.0 | 42.9 | 0 | 0 | equivalent |
| nnq_ingest_glue | 6,459 | 59.1 | 20.1 | 465.5 | 59.6 | 0 | 0 | equivalent |
| nnq_supervisor_glue | 5,293 | 262.5 | 17.2 | 564.0 | 47.1 | 0 | 0 | equivalent |
| nnq_tap_update_glue | 24,706 | 272.0 | 7.3 | 546.8 | 55.9 | 0 | 0 | equivalent |
| nnq_freq_est_glue | 8,574 | 81.3 | 22.5 | 486.5 | 48.4 | 0 | 0 | equivalent |
| nnq_carrier_glue | 28,898 | 259.3 | 13.5 | 549.0 | 45.9 | 0 | 0 | equivalent |
| nnq_reset_sync | 21 | 155.9 | 26.7 | 461.4 | 83.4 | 0 | 0 | equivalent |
| nnq_top_glue | 17 | 219.2 | 24.4 | 561.7 | 151.4 | 0 | 0 | equivalent |
| nnq_bps_search | 33,587 | 151.0 | 19.2 | 498.3 | 40.2 | 0 | 0 | equivalent |
| nnq_bps_cost_g0 | 24,529 | 79.6 | 18.4 | 481.7 | 61.6 | 0 | 0 | equivalent |
| nnq_bps_cost_g1 | 24,013 | 93.2 | 18.0 | 491.8 | 63.7 | 0 | 0 | equivalent |
| nnq_bps_cost_g2 | 22,674 | 139.3 | 17.0 | 509.9 | 61.3 | 0 | 0 | equivalent |
| nnq_bps_cost_g3 | 24,584 | 126.4 | 15.1 | 496.5 | 64.4 | 0 | 0 | equivalent |

The decision error unit nnq_sup_grid lies in the supervisor's glue layout.
Synthesized alone under these budgets, no unit or slice of the table has a
path from an input to an output. The lists of `pnr/units.mk` and
`pnr/cdc_units.mk` are kept by hand: `make pnr` checks the layouts they name,
not that they cover the hierarchy of the build. A comparison by hand with
the hierarchy of both layout builds and the parameters of every box found
every instance covered, on the lists before nnq_freq_est_fine and the reset
synchronizers were added.

The netlist of `make synth-layout` runs in the simulator on the platform's
cell models (`make pnr-gate`, `dv/gate/testlist`). Started from an unknown
state, with unknown data inputs, it must leave reset with `out_valid_o`,
`ted_valid_o`, `pready_o`, `pslverr_o` and `irq_o` known and keep them
known for 200 clocks (gate_reset_x). It must also pass top_model_p4
bit-exact against the reference model at a scale of 0.05 (gate_model_p4),
shorter than the CI's 0.25 because the netlist runs at about 0.8 seconds
per clock. `make pnr` synthesizes the layout build anew and runs both
tests, one at a time, because one simulation of the netlist takes up to 19
GB of memory while the netlist is elaborated. The results of that run are
listed below.

| Netlist test | Result |
|---|---|
| gate_reset_x | 1 passed, 0 failed |
| gate_model_p4 | 2 passed, 0 failed |

## Known issues

The list below holds every failing test, missed or unmeasured target and
part of the flow not yet run. None of them corrupts data, hangs the block or
leaves out a feature. Tests marked known in `dv/testlist` are reported by
`make test` but do not fail it.

| Item | State |
|---|---|
| Timing of the P = 48 builds | On this revision the default build misses 1875 ps by 21 ps by the estimate (7,172,398 cells, high effort, `make synth`), with its latest path from the ingest lane's loss-of-signal low flag to the lane's output. `make synth` reports the miss and does not fail on it. On the release revision it missed by 17 ps (high effort), and the builds without 16QAM and without the PRBS checker by 15 and 23 ps (medium effort). Every remaining path crosses the border of a kept unit: the status outputs of the SNR estimate, supervisor and timing loop into the register file (-10 to -23 ps), and the configuration outputs of the register file into the timing loop, supervisor, ingest lanes and tap filters (-2 to -10 ps). The fix needs a register on the far side of each crossing, in those units. The layout build (P = 4) meets 1875 ps. A further round registered every status word inside the register file, registered the configuration at the input of the ingest lanes, timing loop, tap update and supervisor (each field read one cycle earlier), and moved the rebuild to the last select of the accumulators. On that RTL the default build missed by 19 ps (6,045,956 cells, high effort): the ingest lane's low flag of the loss-of-signal detector (-18.7 ps), the lane's coefficient fan-out into the fractional-delay products (-13.2 ps), configuration into the timing loop (-9.2 ps), the status select in front of the read data (-7.5 ps), the active set into the configuration outputs (-6.4 ps) and the rebuild between two tap filters (-5.8 ps). Because that round moved visible cycles without closing timing, only its pipelined skew engine, which moves none, is part of this revision. |
| Slice borders at P = 48 | In the tap update built alone the rebuild path between two tap filters missed by 6 ps and the gradient slice sum by 33 ps. The skew engine is now pipelined (operand split into two half products, three coefficients interleaved, a run still done well before the swap at t_a + 128): alone at P = 4 it meets with 208 ps to spare (`make synth-unit UNIT=skew_engine`, medium effort). The ingest alone at P = 48 was not synthesized again on this RTL. With the configuration registers of the second round it missed by 8 ps (was 91), on the fan-out of the lane's gain register into its multiply. The tap update alone was not synthesized again. |
| 16QAM rotation step under lock | top_qam_polstep_p4 and top_qam_polstep run seed 1 and a 20-degree step. On the model, with the 16QAM error radius-directed from the first good window, none of the 24 runs (seeds 1 to 4, steps of 15, 20 and 25 degrees, P = 4 and 48) exceeds a bit error ratio of 1e-3 in a window after the relock, and every run drops lock 1.5 windows after the step and relocks within 3,840 symbols at P = 4 and 39,936 at P = 48 without a restart. Under the constant-modulus error up to lock, 4 of the 12 runs at P = 4 did, in one window right after the relock (0.18 to 0.28 %), and no limit of the decision error separates such windows from clean ones. After a step of 10 degrees, 3 of 4 seeds at P = 4 keep lock and re-converge under it through windows of 0.05 to 0.94 % bit errors (seeds 2 to 4, three to eight windows), which no test row covers. The 10-degree step at P = 48 and 16QAM below 18 dB were not measured. The walk test never fired during a relock on this channel at the reset T_WALK (the walk centroid stays below 0.04 tap in the windows after the step of seeds 1 to 20, against 0.75 tap), so the rows with a re-center in the relock force it with a T_WALK write, and a relock in which it fires on its own was not seen. A decision that re-centers and gains lock sets LOCK in the cycle of the re-center, so when that re-center wraps, the first beat under lock carries its one-symbol slip, flagged in its tag (specification section 6.4). On the model 14 of the 24 forced runs at 20 degrees and 13 of 24 at 35 degrees had bit errors after the relock (146 and 130 in all), below the bound of 1e-3 in every window, and in the run that was traced they all fell in that first beat. |
| Noiseless 16QAM gap channel, slow seed | The 16QAM error is radius-directed from the first good window (specification section 6.3), so the seeds that left symbol errors before lock on the noiseless gap channel (22, 24 and 29 of seeds 1 to 40 on the bit-exact model at P = 48) are clean, and top_qam_gap_still_s22 passes. Seed 35 still gives 71 symbols in error after the 30,000 settling symbols. Its outputs stay mixed for four windows (dispersion count 105 to 111) and drift toward one polarization until a rebuild after the fourth window, at beat 576, and the errors fall on beats 625 to 773, while the equalizer converges after the rebuild and before the first decision that follows it. LOCK is low through all of them and is set at beat 1,057. At P = 4 the seed is clean, because the settling length is 7,500 beats there. No requirement sets a 16QAM acquisition time, and the seed has no row in the test list. |
| 16QAM frequency estimate | The sub-block term is taken only once lock has held for 2^FREQ_SHIFT updates, so until then 16QAM has the wander of the ring-pair term (14 to 36 units peak). While the sub-block term is in use, a step of the carrier frequency larger than 1/(16L) turn per symbol is not followed until lock is lost, a restart or FREQ_EN clears F, and no test covers that limit. The 10-bit table of the final rotation biases the estimate by up to 1.4 units of dphi, depending on the frequency (specification section 6.5). Only offsets of 0 and 1 GHz were measured. The floating-point twin takes the equalizer as locked from the start. |
| Size of the carrier recovery | The frequency estimate is laid out as a slice for each polarization (`nnq_freq_est_pol`, 23,876 cells synthesized alone), a slice of its sub-block term (`nnq_freq_est_fine`, 9,963 cells) and its own logic (`nnq_freq_est_glue`, 7,287 cells), 65,002 cells in all against 62,749 for the unit before the split, each synthesized alone. The two polarization slices repeat the table of the symbol phases and the border is registered, so the estimate holds 6,497 registers against 6,054. Its area at P = 48, and the area and timing of the phase search's correlation sums and six-stage refinement, were not measured. In the layout build the phase estimator now has no spare stage. The estimate's delay of F ahead of the CORDIC gave up one of its stages to the border registers and keeps six. |
| Loss-of-signal detector on a live signal | A beat that is low in some lane is held from its DC, gain, tap and frequency updates even when no loss of signal follows: about 1% of the beats of the directed cover stimulus at P = 4, and 12% at 3 LSB rms (specification section 6.1). The supervisor counts such beats, so its windows no longer move with them. The first LOS_COUNT - 1 beats of a dead input are counted too, and a window that they close is aborted only if the beat that sets the loss reaches the supervisor before the window's decision. That holds at the reset LOS_COUNT of 16 without a gap, and not for a long LOS_COUNT or a run with gaps (specification section 6.8). |
| Hold buffers and the checks of `make pnr` | nnq_butterfly_glue, nnq_sup_taps_glue and nnq_sup_energy_band meet hold only with the platform's hold buffers, whose use the platform's owner should confirm. `make pnr` checks the layouts that `pnr/units.mk` and `pnr/cdc_units.mk` name, and does not check that they cover the hierarchy of each build. The sign-off counts a port delay given once, without `-min` or `-max`, as both (the constraints give the two separately on every port), and counts as unrouted only a net with no wire at all. |
| Timing loop margins | At the reset gains the loop has a phase margin of 44 degrees at P = 48 and 37 at P = 4. A synthesizer with about twice the assumed gain, or with more delay, can make it ring. |
| Bit errors at 12 dB | Zero bit errors after convergence is out of reach at 12 dB SNR (the ideal differential QPSK floor is about 7e-5). The tests check a bound of 1e-3 at 12 dB and zero errors at 20 dB. |
| Long-tier figures | Every row of the long tier passed on the RTL of this revision, but the figures that the results table gives for it were measured on earlier revisions. |
| CI time on two CPUs | The equalizer's steps take most of the 45 minutes allowed on two CPUs of an 8-core machine (the step table of section Running the checks), and other runs of the same code on that machine took up to 44.2 minutes for them, so the margin is thin. On two CPUs of a slower machine, the code of an earlier revision, 08de6d6, took 69 minutes for them, so a slower machine can exceed the limit. |
| Length of the netlist test | gate_model_p4 runs top_model_p4 at a scale of 0.05 instead of the CI's 0.25, because the netlist of the layout build runs at about 0.8 seconds per clock in the simulator. |

## CD compensator

The CD compensator (`nnq_cdc_top`) is the first companion block of the
equalizer. It removes the chromatic dispersion of the line in the frequency
domain, by overlap-save with an FFT of N = 256 points and an overlap of 64,
and takes and gives beats in the format of the equalizer's ADC port (four
lanes of 96 samples of 8 bits per clock, with a valid). It can run alone or
directly in front of `nnq_top`. It has its own APB4 register file, interrupt
and reset, and a fixed latency of 36 clocks from the beat that completes a
block to that block's first output beat.

### Block diagram

```
 lanes      +--------+   +-----------------+   +----------+   +------------------+   +--------+
 XI XQ YI ->| framer |-->| split, N/2 FFT  |-->| spectral |-->| N/2 inverse FFT, |-->| output |--> lanes
 YQ (S x 8) +--------+   | (per pol.)      |   | multiply |   | combine          |   +--------+   (S x 8)
                         +-----------------+   +----------+   +------------------+       |
                                                 ^     |                                   +--> saturation counts
                               active set, swap  |     +--> dispersion monitor
                                           +-----------+            |
                         staging set <-----| coef bank |<-- engine  |
                                           +-----------+     ^      |
 APB4 <--> registers (beta, gain, commit, staging and active access, monitor, counters, interrupts)
```

### Features

The units below are built, wired into `nnq_cdc_top` and tested there.

| Unit | Function |
|---|---|
| Framer | Input register, half-blocks A and B of N/2 points per polarization, the overlap of M = N/4 samples and the S/3 carried samples, one half-block per valid beat |
| Forward transform | Split stage that holds half-block A across input gaps, then a fully parallel N/2-point decimation-in-frequency FFT per polarization with constant twiddles, every stage halving, bit-reversed output |
| Spectral multiply | One complex multiply per lane by the coefficient of its even or odd bin, the swap count stamped into each half-block's tag, built from two slices of half the lanes |
| Coefficient bank | Active and staging sets of N coefficients in flops, one-clock swap at a block boundary, refusal of software access while the engine runs or a swap is pending |
| Coefficient engine | H(k) = G exp(j 2 pi (beta k^2 - k/8)) for every signed bin from a quarter-wave table, one coefficient per clock, N + 8 clocks per commit, restart on a new commit |
| Inverse transform | N/2-point decimation-in-time inverse FFT per half and the combine stage (two slices of half the lanes), saturating |
| Output | Overlap drop, two beats of S per block, rounding and saturation to 8 bits, saturation counters per polarization |
| Dispersion monitor | Up to 8 programmed bin pairs per half-block, the block's coherent tone per polarization, its power summed over 2^T blocks in windows that a swap or a settings write ends, built from two slices |
| Registers | APB4 slave with beta, gain and commit, staging writes and active readback, monitor settings and results, counters, status and interrupts |

The specification, with every port, register, number format, timing rule
and the outcome of every pair of requests that meet on one resource, is
[doc/cdc_interface.rst](doc/cdc_interface.rst). Its test plan is
[doc/cdc_test_plan.rst](doc/cdc_test_plan.rst), its review findings are
section 2 of [doc/design_review.rst](doc/design_review.rst), and its
register header is [sw/include/nnq_cdc_regs.h](sw/include/nnq_cdc_regs.h).

### Builds

The build is one parameter of the top level, selected by the macro
`NNQ_CDC_BUILD`.

| Build | Macro value | N | S | Latency |
|---|---|---|---|---|
| Default | `NNQ_CDC_CFG_DEFAULT` | 256 | 96 | 36 clocks |
| Reduced | `NNQ_CDC_CFG_REDUCED` | 32 | 12 | 24 clocks |

### Checks

`make ci` runs the block's own steps after the equalizer's. The targets are
listed below.

| Target | What it runs |
|---|---|
| `make cdc-lint-elab` | Verilator `-Wall`, slang and the elaboration check of both builds |
| `make cdc-test` | Model self-tests, unit benches of the transforms, engine and monitor, and the top-level tests of `dv/cdc/testlist` (CI tier) |
| `make cdc-test TIER=long` | The same plus the long runs, the dispersion search and the chained system test |
| `make cdc-coverage` | Line and branch coverage of `rtl/cdc` under Verilator and the block's cover points, failing below 90% or on a point not hit |
| `make cdc-formal` | The block's proofs at the reduced build (see `formal/README.rst`) |
| `make cdc-mutants` | The block's rows of the mutant table (deliberate test bugs) |
| `make synth-cdc` | Synthesis of the default build (a long run outside CI) |
| `make synth-cdc-reduced` | Synthesis of the reduced build |
| `make cdc-pnr` | Layout and equivalence of every unit and slice of `pnr/cdc_units.mk` (reduced build), a new netlist of the reduced build, netlist tests, results table (the compensator's half of `make pnr`) |
| `make cdc-pnr-unit UNIT=NAME` | Synthesis, layout and equivalence of one of them |
| `make cdc-pnr-gate` | Netlist tests of `dv/cdc/gate/testlist` |

### Measured results

The figures below were measured with the make target named in each row.
Every top-level test compares every output beat and register read
bit-exact with the cycle model of `dv/cdc/model`. Target figures are those
of the plan.

| Figure | Target | Measured | Target name or test |
|---|---|---|---|
| Samples per lane per clock | 96 every clock at N = 256 | 96, a valid output beat in every clock of a continuous input | `make cdc-test` (cdc_top_stream) |
| Latency from the beat that completes a block to its first output beat | constant, at most 40 clocks | 36 clocks for all 1,040 blocks at N = 256, 24 at N = 32, across gaps, swaps and register traffic | `make cdc-test` (cdc_top_targets, cdc_top_targets_n32) |
| Output error against the floating-point overlap-save twin, noiseless DP-QPSK, 11 dispersions from -2,500 to +2,500 ps/nm, N = 256 | at least 30 dB below the signal | at least 40.3 dB below the signal at every dispersion, both polarizations | `make cdc-test TIER=long` (cdc_top_targets_long); `make cdc-test` checks -2,500, 0 and +2,500 ps/nm (cdc_top_targets) |
| Engine time from a commit to a complete staging set | within N + 64 clocks | N + 8 (264 clocks at N = 256) | `make cdc-test` (cdc_top_targets, unit_cdc_engine_n32, unit_cdc_engine_n256) |
| Compensator in front of the equalizer, both default builds, DP-QPSK at 12 dB, the equalizer's lock channel with +2,000 and -2,000 ps/nm | lock within 100,000 symbols, bit error ratio at most 1e-3 after convergence, SNR estimate within 0.3 dB of the chain with the floating-point compensator | lock after 27,648 symbols at both, bit error ratio 2.5e-4 and 2.6e-4, SNR estimate within 0.043 and 0.039 dB of the twin chain, every equalizer output beat equal to the bit-exact model chain | `make cdc-test TIER=long` (system_cdc_eq_p2000, system_cdc_eq_m2000) |
| Monitor sweep in steps of 100 ps/nm, 12 dB, 20 ppm sampling-clock offset, T = 11, each swept value committed at the block window's peak offset (specification section 8.4) | largest result within 300 ps/nm of the channel's dispersion, across the range | for channels of -2,500, -1,300, 0, +1,200 and +2,500 ps/nm, largest result at -2,500, -1,200, -100, +1,300 and +2,400 (seed 1), -2,500, -1,400, +100, +1,200 and +2,500 (seed 2), -2,400, -1,200, -100, +1,200 and +2,500 (seed 3), so within 100 ps/nm on every channel and seed; about 53 minutes a seed on the model with three seeds at once | `make cdc-test TIER=long` (dv/cdc/model/test_search_target.py on the bit-exact model); the RTL equals the model on three sweep points (top_cdc_search_m2500, _p1200, _p2500) and on a short point in CI (top_cdc_search_short) |
| Line and branch coverage of `rtl/cdc` and `rtl/common` | 90% | 100% of lines (730) and branches (168) with the 15 reasoned exclusions of `dv/cdc/coverage_exclusions.txt` (119 points) | `make cdc-coverage` |
| Cover points of the test plan | every one hit | 59 of 59 | `make cdc-coverage` |
| Formal properties at N = 32 | proved | staging owner, swap only with an even half and one stamp per block, two output beats per block at the fixed latency, blocks in flight bounded, engine done within N + 8 clocks; all unbounded | `make cdc-formal` |
| Mutants (deliberate test bugs) | 30 rows, each caught, proved equivalent or waived (two at most) | 30 rows, 15 in control logic: 27 caught, 2 proved equivalent, 1 waived | `make cdc-mutants` |
| Synthesis of the default build, slow corner, 1875 ps | met | 2,096,584 cells, 335,404 registers, met with 3 ps to spare by the synthesizer's estimate of the layout (high effort) | `make synth-cdc` (part of `make synth`) |
| Synthesis of the reduced build | synthesizes | 216,870 cells, 34,091 registers, met with 2 ps to spare by the estimate | `make synth-cdc-reduced` |
| Layout of the reduced build, unit by unit and slice by slice, under port budgets that compose between layouts | every net routed, no router DRC, no negative setup or hold slack at WC or BC, each routed netlist proved equal | all 22 layouts and the cell-less top glue (section Layout below): every net routed, no router DRC, no negative slack, five of them with the platform's hold buffers; all 23 proved equal | `make pnr` (or `make cdc-pnr`) |
| Netlist of the reduced build | leaves reset from X with every control output known, passes one top-level test | both, on the netlist of this revision: cdc_gate_reset_x and cdc_gate_stream_n32 (stream_continuous, stream_gaps) | `make cdc-pnr-gate` |

### Layout

The reduced build (N = 32) has 216,870 cells, far more than one layout may
hold, so `make cdc-pnr` lays it out unit by unit from `pnr/cdc_units.mk`,
with the project's one layout config (`pnr/config.mk`) and the block's
constraints, in the same way as the equalizer and under the same port
budgets (section Layout of the equalizer). The framer, bank, engine, output,
split and registers are laid out whole, and so is each stage of both
transforms. The multiply, the monitor and the combine are built from two
slices of half their lanes, each laid out once for both places, and their
own logic is a glue layout of each. The reset synchronizer is laid out alone
and is a box of the top level's glue, which then holds no cell of its own.
That glue is not laid out, and its proof takes the boxes and the kept units
in the wrapper alone. Every border between
them is driven from a flop or has its logic on one side: the bank registers
its readback and no longer sends the swap and stamp, which the multiply and
the register file form from the bank's count and the pending flag, the APB
slave forms its write effects from a flop, the slices decode the half-block
tag themselves and the framer holds its own ready flop. The stages and glue
layouts pad nearly every output for hold, and their repair after the clock
tree runs in up to four rounds. In the first two stages of both transforms
and in the multiply's glue, plain buffers fill the rows before every output
holds at BC, so their repair may also use the platform's hold buffers, as in
the equalizer's wide glue layouts (section Layout of the equalizer).

The two combine slices are synthesized without the rewrites that are
hardest to prove (`PNR_CHECKABLE_name` in `pnr/cdc_units.mk`, and
`tools/README.rst`). Otherwise synthesis merges each twiddle product with
its rounding into one sum of shifted terms and leaves some of those merges
unproved, and the equivalence checker gave no answer on nnq_cdc_combine_low
within its 60 minutes and took 33 minutes on nnq_cdc_combine_high. Built this
way the slices have 5% and 13% more area before layout, and their proofs
took 41 s and 106 s on three threads.

The rows below come from the compensator's half of the same run of `make
pnr` on this revision, under the same checks as the equalizer's rows. Each
figure is measured on the routed design with extracted parasitics at 1875
ps. Every row has 0 unrouted nets and 0 router DRC violations, and every
routed netlist is proved equal to its RTL from any power-up state.

| Unit or slice | Cells | Setup WC (ps) | Hold BC (ps) | Setup BC (ps) | Hold WC (ps) | Unrouted nets | Router DRC | Equivalence |
|---|---|---|---|---|---|---|---|---|
| nnq_cdc_regs | 3,042 | 75.8 | 4.7 | 473.1 | 67.9 | 0 | 0 | equivalent |
| nnq_cdc_engine | 2,668 | 184.0 | 23.3 | 529.9 | 66.3 | 0 | 0 | equivalent |
| nnq_cdc_framer | 9,583 | 239.6 | 20.4 | 557.3 | 72.5 | 0 | 0 | equivalent |
| nnq_cdc_bank | 13,478 | 230.3 | 20.8 | 550.8 | 69.4 | 0 | 0 | equivalent |
| nnq_cdc_output | 11,285 | 126.0 | 18.5 | 501.4 | 72.9 | 0 | 0 | equivalent |
| nnq_cdc_fft_s1 | 11,747 | 43.7 | 18.8 | 456.0 | 49.7 | 0 | 0 | equivalent |
| nnq_cdc_fft_s2 | 11,776 | 47.2 | 18.3 | 457.4 | 52.6 | 0 | 0 | equivalent |
| nnq_cdc_ifft_s1 | 12,242 | 40.5 | 17.7 | 456.5 | 54.9 | 0 | 0 | equivalent |
| nnq_cdc_ifft_s2 | 12,450 | 38.8 | 17.2 | 452.8 | 54.8 | 0 | 0 | equivalent |
| nnq_cdc_split | 25,270 | 137.9 | 18.5 | 506.4 | 63.9 | 0 | 0 | equivalent |
| nnq_cdc_fft_s4 | 21,570 | 67.1 | 20.1 | 471.1 | 62.8 | 0 | 0 | equivalent |
| nnq_cdc_fft_s8 | 22,927 | 57.5 | 18.1 | 464.2 | 48.0 | 0 | 0 | equivalent |
| nnq_cdc_ifft_s4 | 22,486 | 33.7 | 16.7 | 455.8 | 44.7 | 0 | 0 | equivalent |
| nnq_cdc_ifft_s8 | 24,163 | 29.2 | 16.7 | 457.9 | 43.1 | 0 | 0 | equivalent |
| nnq_cdc_combine_low | 26,565 | 31.2 | 15.5 | 453.5 | 55.0 | 0 | 0 | equivalent |
| nnq_cdc_combine_high | 28,826 | 15.0 | 18.1 | 449.8 | 51.8 | 0 | 0 | equivalent |
| nnq_cdc_monitor_slice | 24,013 | 68.6 | 18.5 | 488.3 | 81.2 | 0 | 0 | equivalent |
| nnq_cdc_mult_slice | 34,168 | 146.8 | 16.2 | 497.8 | 41.8 | 0 | 0 | equivalent |
| nnq_cdc_combine_glue | 163 | 191.2 | 23.2 | 547.5 | 65.0 | 0 | 0 | equivalent |
| nnq_cdc_mult_glue | 7,516 | 138.9 | 21.8 | 509.2 | 58.6 | 0 | 0 | equivalent |
| nnq_cdc_monitor_glue | 9,530 | 62.3 | 21.0 | 481.6 | 52.4 | 0 | 0 | equivalent |
| nnq_cdc_reset_sync | 21 | 155.9 | 26.7 | 461.4 | 83.4 | 0 | 0 | equivalent |
| nnq_cdc_top_glue | no cells, not laid out | | | | | | | equivalent |

With plain buffers alone, nnq_cdc_fft_s1, nnq_cdc_fft_s2, nnq_cdc_ifft_s1,
nnq_cdc_ifft_s2 and nnq_cdc_mult_glue missed hold at BC by 100 to 138 ps on
their outputs (a flop, an inverter and the port buffer), because the repair
found no room in the rows for more buffers. The top glue's reset output
meets both its maximum of 1100 ps and the hold padding of its minimum with
plain buffers.

### Known issues

| Item | State |
|---|---|
| Layout | nnq_cdc_fft_s1, nnq_cdc_fft_s2, nnq_cdc_ifft_s1, nnq_cdc_ifft_s2 and nnq_cdc_mult_glue meet hold only with the platform's hold buffers, whose use the platform's owner should confirm. The combine slices are synthesized without the rewrites that are hardest to prove, with 5% and 13% more area before layout. |
| Timing of the units alone | Timed alone without wires under the port budgets, the input-to-register paths of the transform stages, the combine slices, the output stage and the monitor glue needed 31 to 165 ps more than the 842.5 ps of their side, while the synthesizer's estimate met them by 0 to 6 ps. Every layout meets setup at WC, with 15.0 ps (nnq_cdc_combine_high) or more, so the margin of these paths lies in the layout's own sizing. |
| Margin of the dispersion search | Each sweep point's result varies by 1.3% (one standard deviation) at T = 11, against a fall of 0.8 to 2.7% within 300 ps/nm of the peak, and the data (PRBS15) repeats about six times in a window, so a single noiseless record moves the peak by about 60 ps/nm. The peak offsets of the search hold for N = 256 and a roll-off of 0.1 only. Fifteen channel and seed results are a small sample. |
| Random initial state under coverage | cdc_top_random_init_n32 runs on the simulator only. Under Verilator's random start the synchronized reset can start low and its flops keep random values until the first clock edge. |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL of the equalizer, one folder per unit, file list `rtl/nnq.f` |
| `rtl/cdc/` | RTL of the CD compensator, file list `rtl/cdc/cdc.f` |
| `rtl/common/` | APB4 slave port and reset synchronizer of both blocks |
| `dv/cdc/` | The compensator's models, testbench, unit benches, system test, netlist tests, cover points and test lists |
| `dv/model/` | Bit-exact reference model, floating-point twin, channel generator |
| `dv/tb/` | Top-level cocotb testbench and tests |
| `dv/common/` | Test environment base shared by the testbenches of both blocks |
| `dv/unit/` | Unit testbenches of the units |
| `dv/mutants/` | Table of deliberate test bugs |
| `dv/cover/` | Cover points of the test plan, bound into the units |
| `dv/gate/` | Netlist tests of the layout build |
| `doc/` | Specifications, test plans and review record of both blocks |
| `syn/` | Timing constraints |
| `pnr/` | Layout settings and the units and slices laid out |
| `sw/include/` | Register headers of both blocks |
| `tools/` | Tool-specific make include and scripts |
| `scripts/` | Test runner, mutant runner, coverage report, table generators |
