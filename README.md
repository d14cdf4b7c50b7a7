# Nnewi-EQ

Nnewi-EQ is a dual-polarization coherent receiver equalizer and carrier-recovery
engine for 25 GBd DP-QPSK and DP-16QAM, written in SystemVerilog for ASAP7 at
533 MHz. It takes four ADC lanes at two samples per symbol, 96 samples per lane
per clock, and delivers 48 symbols per polarization per clock with soft values
and differentially decoded hard bits, at a fixed latency of 53 clocks and with
no backpressure.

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
| Ingest | Per-lane DC removal and feedback AGC, integer skew of 0 to 31 samples and a 5-tap Lagrange fractional delay, coefficients from a sequential engine, the whole skew set swapped at one beat |
| Butterfly | Four complex 15-tap T/2-spaced FIRs with decimation by two, 10-bit taps, 14-sample history, carry-save trees, built from slices |
| Error | CMA error with R2 per format, radius-directed error for 16QAM, gradient positions carried in the beat tag, error power per beat |
| Tap update | Block gradient over the gradient positions, 20-bit accumulators, power-of-two step from acquisition to tracking, leakage, freeze, software tap load, restart, rebuild and re-center with stale updates discarded, loop delay of 16 clocks |
| Supervisor | Lock from the error power with hysteresis, singularity from the X-Y correlation and the tap determinant, divergence from the tap norm, walk from the energy centroid, recovery actions, event counters and interrupts |
| Carrier recovery | Fourth-power frequency estimate and NCO with slip compensation, Viterbi-Viterbi (QPSK) per sub-block and 16-phase blind phase search (16QAM) over a 16-symbol window, unwrap across beats, second rotation |
| Decision | QPSK and 16QAM slicers, differential quadrant decoding across beats, rotation-invariant inner bits |
| Monitors | EVM-based SNR estimate per polarization in 1/256 dB, PRBS checker (PRBS7 to PRBS31) with sync and error counters |
| Timing | Gardner detector on the ingest output with a PI loop filter and the 16-bit timing-error word |
| Registers | APB4 slave, shadow, staging and active configuration, commit at a beat boundary, tap snapshot and load buffer, interrupts |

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
and the mutants of `dv/mutants/table.tsv`. `.ci/run` installs the Python
packages of `dv/requirements.txt`, checks that every tool is present and
calls `make ci`, which took 40 minutes on 8 cores.

| Target | What it runs |
|---|---|
| `make lint` | Verilator and slang on the four builds |
| `make elab` | Elaboration check of the four builds |
| `make test` | Model self-tests, unit tests and top-level tests (CI tier) |
| `make test TIER=long` | The same plus the full-length top-level runs |
| `make mutants` | Each planted test bug applied to a copy and run against its test |
| `make coverage` | The coverage list under Verilator, failing below 90% of lines or branches or on a cover point of the test plan not hit |
| `make formal` | The supervisor and tap update proofs (see `formal/README.rst`) |
| `make synth-layout` | Synthesis of the layout build |
| `make synth` | Synthesis of the default build (a long run) |

The tools behind each target, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

The figures below were measured on the RTL with the make target named in each
row. Target figures are those of the requirements. The simulator runs every
top-level test bit-exact against the reference model of `dv/model`.

| Figure | Target | Measured | Target name or test |
|---|---|---|---|
| Symbols per polarization per clock | 48 | 48, every clock, no stall | `make test` (top_latency, top_model) |
| ADC-to-bit latency | constant, at most 64 clocks | 53 clocks in every mode | `make test` (top_latency, top_latency_p4) |
| Lock, DP-QPSK at 12 dB, 10 sections of 0.03-sample DGD | within 100,000 symbols | 27,648 symbols on seed 1 | `make test` (top_target_lock) |
| The same, seeds 2 to 4 | within 100,000 symbols | all lock within the target | `make test TIER=long` (top_target_lock_s2 to _s4) |
| Singular start, two distinct polarizations | within 200,000 symbols | distinct from symbol 8,832, lock at 27,840 (seed 1) | `make test` (top_target_singular) |
| Rotation step of 35 degrees under lock | back in lock within 50,000 symbols, no restart | lock lost 9,216 symbols after the step, back after 33,792, no restart | `make test` (top_target_step35) |
| 45-degree equal-power coupling, DP-QPSK at 12 dB | lock within 100,000 symbols, never on mixed outputs | lock at 33,792, 39,936, 58,368 and 46,080 symbols on seeds 1 to 4, none on a mixed output, bit error ratio 1.5e-4 to 2.8e-4 after lock | `make test TIER=long` (top_corner_coupling45, _s2 to _s4) |
| SNR estimate against the floating-point estimate | within 0.3 dB | 10.453 against 10.450 dB (X), 10.785 against 10.779 dB (Y) at P = 4 | `make test` (top_monitor_p4) |
| 16QAM without noise, four fixed phases and a 1 GHz carrier offset | no requirement (test: no bit error) | no bit error after 30,000 symbols | `make test` (top_qam_phase) |
| 16QAM at 22 dB, bit error ratio from symbol 60,000, STEP_ACQ 8 | no requirement (test bound 1e-3) | 4.2e-6 and 1.9e-5 on seeds 1 and 4, and 1.0e-5 and 2.1e-6 on seeds 2 and 3 on the bit-exact model | `make test TIER=long` (top_qam, top_qam_s2 to _s4) |
| Tap walk at +10 and -10 ppm sampling-clock offset, 288,000 symbols at 20 dB, open loop with STEP_TRK = 7 (the reset value of 11 cannot follow 10 ppm at P = 48) | re-centering follows the walk, lock held, no restart | 5 re-centers for 5.2 samples of drift after lock, the largest in-band tap within one tap of the center, lock held, every wrap flagged and matched by the output delay step (2 repeats at +10 ppm, 3 skips at -10 ppm), no bit error outside the one symbol of each slip | `make test TIER=long` (top_corner_walk, top_corner_walk_m10) |
| Lock reported while both outputs carry one polarization | never | never, in every test that runs the supervisor | `make test` |
| Line and branch coverage | 90% | 99.6% of lines and 99.1% of branches, with the reasoned exclusions of `dv/coverage_exclusions.txt` | `make coverage` |
| Cover points of the test plan | every one hit | 79 of 79 | `make coverage` |
| Formal properties | proved | 12 supervisor and 4 tap update properties proved unbounded, each also a concurrent assertion run in every simulation | `make formal` |
| Layout build (P = 4), slow corner, 1875 ps | met | 884,811 cells, 133,392 registers, met with 10 ps to spare by the synthesizer's estimate of the layout | `make synth-layout` |
| Default build (P = 48), slow corner, 1875 ps | met | 5,899,950 cells, 796,230 registers, missed by 164 ps by the synthesizer's estimate, which cannot time paths across the borders of the slices built once | `make synth` |
| Build without 16QAM (P = 48) | synthesizes, 1875 ps | 4,581,559 cells, 584,768 registers, missed by 56 ps by the estimate | `make synth-no16qam SYN_EFFORT=medium` |
| Build without the PRBS checker (P = 48) | synthesizes, 1875 ps | 6,019,888 cells, 795,681 registers, missed by 60 ps by the estimate | `make synth-noprbs SYN_EFFORT=medium` |

The simulator runs the default build (P = 48) at about 60 to 250 clocks per
second under cocotb, with the model in lockstep, and the layout build at
about 500 to 1,000. The reference model runs about 1,700 to 2,000 beats per
second at P = 48.

## Known issues

The list below holds every failing test, missed target and feature not yet
built. Tests marked known in `dv/testlist` are reported by `make test` but do
not fail it.

| Item | State |
|---|---|
| 16QAM in the layout build | With the test channel's loop settings, the P = 4 equalizer leaves noiseless 16QAM with an rms error of 10 to 17 LSB after 48,000 symbols, and the model counts about 1,500 bit errors in the last 18,000 symbols at 0.30 rad. The 16QAM top-level tests run at P = 48 only. |
| 16QAM frequency estimate | On 16QAM with no carrier offset, the fourth-power estimate wanders by up to 130 units of 2^-16 turn per symbol (FREQ_SHIFT 8), because the middle-ring symbols add self-noise. The phase search follows the residual, and the 16QAM tests pass with it. |
| top_timing_loop_p4 | With the timing loop closed through the testbench synthesizer at 200 ppm, the timing-error word does not settle to the clock offset. The loop gains and the start phase of the test are not established. |
| Bit errors at 12 dB | Zero bit errors after convergence is out of reach at 12 dB SNR (the ideal differential QPSK floor is about 7e-5). The tests check a bound of 1e-3 at 12 dB and zero errors at 20 dB. |
| Dispersion limits of the lock test | The limits are fixed constants (specification section 6.8). Below about 8 dB, or with more residual ISI than the test channel leaves, a separated QPSK output cannot gain lock, and software cannot move the limits. |
| Recovery from a dead input | The gain loop runs the gain up while the input is constant (about 5.4 times unity after 1,536 beats), so the returning signal is clipped and the equalizer passes through rebuilds and re-centers. Lock returns 81,264 and 89,856 symbols after the signal (top_corner_dead, seeds 2 and 1), close to the 100,000-symbol acquisition target. |
| Timing of the P = 48 builds | After two rounds of RTL fixes the default build misses 1875 ps by 164 ps by the synthesizer's estimate, and the two reduced builds by 56 and 60 ps (at medium effort). In all three the latest path runs from the ready flop of the ports into the register file. The layout build meets the clock. |
| Layout, equivalence of the routed netlist, gate-level simulation | Not built or run (make pnr does not exist yet). |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, file list `rtl/nnq.f` |
| `dv/model/` | Bit-exact reference model, floating-point twin, channel generator |
| `dv/tb/` | Top-level cocotb testbench and tests |
| `dv/unit/` | Unit testbenches of the units |
| `dv/mutants/` | Table of deliberate test bugs |
| `doc/` | Specification and review record |
| `syn/` | Timing constraints |
| `sw/include/` | Register header |
| `tools/` | Tool-specific make include and scripts |
| `scripts/` | Test runner, mutant runner, coverage report, table generators |
