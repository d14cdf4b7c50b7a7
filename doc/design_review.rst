==============================
Nnewi-EQ design review record
==============================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported faults they could
show. A second reading of the plan added the cases of section 1.2. The plan
was fixed for each finding, and the table names the test or run that covers
it. A row whose unit is not yet built names the test that the test plan
holds for it and says so.

1.1 First review
----------------

The findings of the first review are listed below.

.. table:: First review findings

   ==  ==============================================  ========  ================================================  ===========================================
   #   Failing case                                    Severity  Fix                                               Test or run
   ==  ==============================================  ========  ================================================  ===========================================
   1   QPSK with a residual phase of 0.1 rad and no    high      QPSK estimate is arg(-sum y^4)/4, so both         test_top_model (bit-exact against the
       noise. arg(sum y^4)/4 returns theta + pi/4 and            estimators share the axis-aligned reference.      model), test_top_cma (zero bit errors).
       puts every symbol on a decision boundary.                                                                   The format switch under lock is not built
                                                                                                                   yet.
   2   P = 4, output 0 with d = 0 needs sample -14,    high      Histories are sized in samples (14 for the        test_top_frozen and test_top_model at P = 4,
       two beats back, and the ingest skew needs 35              butterfly and gradient windows, 35 for ingest),   with gaps.
       samples, four beats back.                                 shift only on valid beats and are checked at
                                                                 elaboration.
   3   Re-center under lock with d stamped at ingest.  high      d lives in the tap set and reaches the butterfly  Not built yet (re-center). The butterfly
       Up to eight beats are filtered with shifted               with the taps, so both change on one beat.        asserts that taps and d change on whole
       taps and the old phase.                                                                                     beats. test_top_frozen loads d with the taps.
   4   Skew changed from 3.9 to 4.1 samples. The       high      The engine latches all lanes at start, a new      test_top_model (skew change under traffic
       integer part switches at once and the                     activation restarts it, and the whole skew set    and two commits in quick succession,
       fraction 60 beats later. A second commit                  swaps at one beat, 128 cycles after activation.   bit-exact).
       mid-computation mixes lanes.
   5   Software loads singular taps just after a       high      Any non-gradient tap write aborts the window and  Not built yet (supervisor). Planned formal
       window boundary and the evaluation in flight              evaluation, clears lock, and lock rests only on   property and directed test.
       asserts lock on the old taps.                             a window that began after the write.
   6   A 35-degree step just after a window boundary   high      Pipelined tap metrics, evaluation within 64       Not built yet (supervisor). Planned
       relocks in 44,000 to 61,000 symbols.                      beats, loss of lock returns to the acquisition    rotation-step test at the worst window phase.
                                                                 step, relock formula in the specification.
   7   A commit written during a long input gap,       medium    A commit copies the shadows to a staging set,     test_top_regs (commit during a gap with later
       followed by more shadow writes, puts the                  a pending bit shows it, and the last commit       shadow writes), unit test of the register file.
       uncommitted set live.                                     wins.
   8   Rebuild after the X filters walked half a tap   medium    Rebuild reverses about twice the X centroid,      Not built yet (rebuild).
       centers Y half a symbol from X.                           limited to 12..16.
   9   The P = 4 build is several hundred thousand     high      Layout unit by unit from one configuration and    Not run yet (synthesis and layout).
       cells, past the limit for one layout.                     constraint file, with slice modules.
   10  Target runs are about two million symbols.      medium    Simulator rate measured, long runs sharded one    The test runner runs one process per test.
                                                                 process per test and seed.                        Rates are recorded in the README.
   11  A re-center wrap skips or repeats a symbol and  low       The slip is flagged in the tag and the NCO        Not built yet (re-center).
       the NCO phase jumps.                                      advances P - 1 or P + 1 increments.
   ==  ==============================================  ========  ================================================  ===========================================

1.2 Second reading
------------------

The cases below were found by a second reading of the plan. Nothing was run
for them then.

.. table:: Second reading findings

   ==  ==============================================  ========  ================================================  ===========================================
   #   Failing case                                    Severity  Fix                                               Test or run
   ==  ==============================================  ========  ================================================  ===========================================
   12  Dead input. CMA error and error power are 0,    high      Planned: a floor on each output's mean power for  Not built yet (supervisor).
       the correlation test 0 > 0 fails, lock is                 lock, and a minimum tap norm treated as
       reported, and leakage decays the taps to 0.               divergence.
   13  16QAM lock metric changes scale when the error  medium    The error power uses the radius-directed error    Unit test of the error unit (both formats
       unit switches to the radius-directed error at             for 16QAM in every supervisor state.              and supervisor states).
       lock, so loss of lock is missed.
   14  Snapshot, load and restart leave out the        medium    The tap set holds d. Snapshot and load carry it,  test_top_frozen (load with d = 1, snapshot).
       sample phase d.                                           and reset and restart set it to 0.
   15  A commit moves a gradient position. The error   high      The positions travel in the block tag, and both   test_top_model (position change under
       unit and the tap update select at different               units select by the tag.                          traffic, bit-exact).
       stages, so e(3) meets x(20) for some beats.
   ==  ==============================================  ========  ================================================  ===========================================
