==================
 Known issues
==================

1. Checks not run
=================

Every unit of the block is built and runs at the top level. The following
checks of a release have not been run on the current RTL, and the reason is
given beside each.

==========================  ======================================================
Check                       Reason
==========================  ======================================================
Place and route             ``make pnr`` at 20 lanes runs outside the per-landing
(``make pnr``)              checks and has not been run. Timing rests on the
                            synthesis estimate of ``make synth``.
Equivalence of the routed   Needs the routed netlists of ``make pnr``.
netlists
Netlist simulation from X   Not run. The synthesized netlist has not been
                            simulated with a top-level test.
Cover points as coverage    The cover points of the test plan are reached by
                            their named tests but are not written as cover
                            properties, so ``make coverage`` does not count
                            them.
==========================  ======================================================

2. Open failures
================

The following table lists the tests and measured targets that fail on the
current RTL. A failing test stays in the suite until the design is fixed.

==========================  ======================================================
Test or target              Failing case
==========================  ======================================================
``converge``, 3 km,         SNR 18.10 dB against a limit of 18.28 dB and SER
``lq_eq_ffe``, 160 lanes    2.75e-4 against 1.82e-4. The calibration of the
                            OFFSET step left two trims at 1 on a channel without
                            offset, and the FFE amplifies that pattern. With
                            ``CAL_WORDS`` at 0 the same run passes (18.51 dB,
                            1.41e-4).
``converge``, 3 km,         Best of nine settings 18.52 dB against a limit of
``lq_eq_dfe``, 160 lanes    18.62 dB, and SER 2.34e-4 against 2.11e-4 with the
                            settings of the datasheet. Timing recovery locks at
                            code 64 where the serial equalizer does best at 59,
                            which costs 0.19 dB of the margin.
==========================  ======================================================

Both misses follow two rounds of tuning of the settings and remain open. The
other six runs at 160 lanes and all eight at 20 lanes meet the target
(`Results <results.rst>`__, section 3).

3. Limitations
==============

The following weaknesses were found by reasoning, review or the tests and
are left as they are in this release.

* Levels and thresholds start from ``LEVEL_INITs`` and ``THRESH_INITj``.
  With a signal more than about 5.5 dB below the level scale of the reset
  values, they can settle in a fixed point with two levels, because no sample
  reaches the outer thresholds. Software must set the initial values for
  such swings. The channel model holds its swing at the reset scale, and
  this case is not tested.
* The timing detector is decision directed, so it pulls in only about six
  codes while the equalizer is unadapted. On the 3 km channel, starting every
  adaptation group together with timing recovery from cold locked the loop
  one UI early. The sequencer's order (levels and timing first, then the
  FFE) locks on every channel, and software that runs the loop by itself
  must keep that order.
* One correction of the offset calibration has an rms error of about 0.6 LSB
  on full-swing PAM4 traffic at the reset ``CAL_SHIFT``, so a trim ends 2
  LSB from the offset in about 1 % of sub-ADCs. The calibration tests use a
  swing and a shift at which the 1 LSB bound holds on their seeds. Rounding
  the block mean also turns a zero offset into a trim of 1 in a few percent
  of sub-ADCs, which costs about 0.4 dB at 3 km.
* The reset values of ``COMMIT_INTVL``, ``GATE_PERIOD``, ``GATE_THRESH``,
  ``CAL_SHIFT``, ``LEVEL_INITs``, ``THRESH_INITj`` and the sequencer step
  lengths are not the values with which the convergence runs were measured.
  The runs write the values of `Results <results.rst>`__, section 2, before
  the cold start, and software must do the same.
* In ``lq_eq_dfe`` the FFE step lets the first post-cursor tap take the
  cursor that h1 should cancel, and the DFE step moves it to h1 only slowly.
  The convergence runs therefore set the FFE step length to 0, so that h1
  adapts from the start.
* At 20 lanes the calibration of 2048 words completes no block at the
  ``CAL_SHIFT`` of the convergence runs, so ``converge20`` does not exercise
  calibration.
* The model applies writes of ``LOS_ON`` and ``LOS_OFF`` at once, while the
  specification lets a window that ends within four cycles of the write use
  either value. A test that writes them under traffic can report a false
  ``los`` mismatch, so the tests write them only while the stream is idle.
* Bring-up with real sub-ADC offsets is not compared bit for bit, because
  the model stops predicting once a trim moves while the sequencer runs. The
  sequencer tests use ``CAL_SHIFT`` 14 so that no trim moves.
* A simulation that starts from a random state can report a checker failure
  at the first clock edge, because a flop whose asynchronous reset is already
  low at time zero sees no reset edge before that clock. The tests report
  these as notes and count every failure after the first edge.
* For a lane count whose tenth is not a power of two, an out-of-range
  adaptation lane select gives y_hat 0 in ``lq_slicer`` but wraps in
  ``lq_dfe``. Adaptation produces only selects in range, so no shipped size
  reaches this.
* ``SAT_COUNT`` holding at ``0xFFFFFFFF`` and a PRBS error count above
  2^32 are not simulated, because they need about 2^32 samples.
* At 20 lanes the selected windows of neighbouring adaptation lanes overlap,
  and synthesis merges most of the capture ring, so the reduced size
  understates the ring's share of the full-size block.
* ``lq_core.v`` holds about 645 lines without comments, above the split
  guideline of about 600. Nearly all of them are port connections of the
  unit instances.
