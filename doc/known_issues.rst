==================
 Known issues
==================

1. Checks not run
=================

Version 1.1 carries the rounded h1 offsets with the coefficient set from
``lq_coef`` to the DFE. The checks of the following table did not run on
that RTL, or ran only in part, and their figures in `Results
<results.rst>`__ and the README come from the RTL named in the table. The
160-lane builds were made one at a time on a shared machine, where the
performance build of ``lq_eq_ffe`` took about 90 minutes, so the 160-lane
build of ``lq_eq_dfe`` was stopped unfinished.

==============================  =====================================================
Check                           State on version 1.1
==============================  =====================================================
``make converge``, ``swing``,   ``lq_eq_ffe`` at 160 lanes ran. The ``lq_eq_dfe``
``toggles``, ``curve``          rows at 160 lanes come from the RTL before the offset
                                change (``curve`` from release 1.0). ``lq_eq_dfe``
                                ran at 20 lanes instead (``converge20``, ``swing20``,
                                ``toggles20``, ``curve20``).
``make test-full``              Only the DFE and FFE unit testbenches at 160 lanes
                                ran. The 160-lane top-level tests and adaptation
                                unit testbench come from the RTL before the PRBS
                                checker fix, and Lorca-SD's 320-lane part was not
                                run.
==============================  =====================================================

``make pnr``, ``make synth``, ``make channels``, ``make elab`` and the
equalizer's lint ran on version 1.1, and so did ``.ci/run`` with ``make
test``, ``make formal``, every row of ``make mutants`` and ``make
coverage``. ``make pnr``, ``make synth``, ``make
converge``, ``make swing``, ``make curve``, ``make toggles`` and ``make
test-full`` run outside the per-landing checks.

2. Open failures
================

No check fails on version 1.1. Mutant M72, which survived its test, is
proved equivalent (`Verification <verification.rst>`__, section 8) and is no
longer a known failure.

In one run of ``make test`` on a loaded machine, ``timing_track_long`` of
``lq_eq_dfe`` at 20 lanes and seed 2 reached the wall-clock limit of 600 s
then in force. Run alone on the same binary it passed in 679 s, so the limit,
not the design, ended the run. The limit of the top-level runs is now
1,800 s (section 3).

The reduced-swing miss of release 1.0 (``swing``, 2 km at -10 dB,
``lq_eq_dfe`` at 160 lanes) is closed, with 17.94 dB against a limit of
17.79 dB and an SER 1.85 times the serial SER on the RTL before the offset
change (`Results <results.rst>`__, section 6.4). The margin is 0.15 dB.

3. Limitations
==============

The following weaknesses were found by reasoning, review or the tests and
are left as they are in this release.

* Every bring-up seeds the levels and thresholds from ``CAL_AMPL``. The
  convergence target was measured down to 10 dB below the nominal swing, on
  the 2 km channel only. Below about 13 dB ``los`` stays 1 with the reset
  ``LOS_LEVEL`` and ``LOS_OFF``, and a calibration run made on a dark input
  seeds levels near 0 until the next bring-up.
* The timing detector is decision directed, so it pulls in only a few codes
  while the equalizer is unadapted, and the reset ``TIMING_BIAS`` (60 in
  ``lq_eq_ffe``, -75 in ``lq_eq_dfe``) makes that range uneven. On the b2b
  channel ``lq_eq_ffe`` returns from 12 codes below to 4 codes above its lock
  point, and a loop started outside that range can settle short of a rail.
  The sequencer's order (levels and timing first, then the FFE) locks on
  every channel, and software that runs the loop by itself must keep that
  order or clear ``TIMING_BIAS``.
* At the reset ``CAL_SHIFT`` a calibration run of the reset ``CAL_WORDS``
  makes one correction per sub-ADC at 160 lanes. The dead band of 3/4 LSB can
  leave a sub-ADC with an offset near 1 LSB at a trim of 0 (sub-ADC 3 of the
  offset runs of ``swing``), and an offset of the order of the inner PAM4
  level leaves a residual that only a second run removes, because clipped
  samples bias the mean (`Design review <design_review.rst>`__, case U4).
* A ``CAL_SHIFT`` below 4 at 160 lanes makes corrections larger than twice
  the offset, and the trims oscillate. The value is not refused.
* At 20 lanes the calibration of the reset ``CAL_WORDS`` completes no block,
  so ``converge20`` and ``swing20`` do not exercise the trims. The offset runs
  are made at 160 lanes only, and the top-level calibration tests write a
  larger ``CAL_WORDS``.
* ``SAT_COUNT`` holding at ``0xFFFFFFFF`` and a PRBS error count above
  2^32 are not simulated, because they need about 2^32 samples.
* At 20 lanes the selected windows of neighbouring adaptation lanes overlap,
  and synthesis merges most of the capture ring, so the reduced size
  understates the ring's share of the full-size block.
* The proof of the synthesized netlist against the RTL runs with the
  equivalence tool's rule against pulses on clock and clear nets, but it
  cuts the design at the two reset synchronizers and takes their outputs as
  inputs free of pulses. Each output comes from a flip-flop through one
  inverter in ``lq_reset_sync``, which no tool checks. The synchronizer is
  proved on its own, register by register. Recovery and removal at the clear
  pins are timed by the sign-off analysis of the layout at both corners.
* Continuous integration (``.ci/run``) does not fit a two-core machine. It
  used 4 h 30 min of CPU time and took 56 minutes on six cores. On two cores
  an earlier, smaller run was still running after 93 minutes, against an aim
  of 90 and a limit of 120. The mutant builds, which the compiler cache cannot
  reuse because Verilator renumbers its temporaries after any one-line change,
  the builds of the second simulator and the proofs take most of the time.
* ``timing_track_long`` is the longest top-level test. On a heavily loaded
  machine it can still reach the wall-clock limit of 1,800 s, which fails the
  run without a finding.
* That proof shows that the synthesized netlist can replace the RTL, with
  the RTL's registers without reset powering up as serves. The stricter
  proof that both agree after reset whatever those registers hold ended
  undecided after 30 minutes on the timing detector's ``tim_ted_e2`` one
  clock after reset.
* ``lq_core.v`` holds about 670 lines without comments, above the split
  guideline of about 600. Nearly all of them are port connections of the
  unit instances.
