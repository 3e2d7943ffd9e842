==================
 Known issues
==================

1. Checks not run
=================

Every check of a release has been run on the current RTL. ``make pnr``,
``make synth``, ``make converge``, ``make swing``, ``make curve`` and
``make toggles`` run outside the per-landing checks (`Results
<results.rst>`__).

2. Open failures
================

The following table lists the tests and measured targets that fail on the
current RTL. A failing test stays in the suite until the design is fixed.

==========================  ======================================================
Test or target              Failing case
==========================  ======================================================
``swing``, 2 km at -10 dB,  SNR 17.40 dB against a limit of 17.79 dB, and SER
``lq_eq_dfe``, 160 lanes    6.92e-4 against 4.16e-4. At the freeze h1 is 8 z LSB
                            and the FFE tap after the main tap is gated at 0.
                            The 20-lane run of the same case has h1 at 9 and
                            passes. An h1 acquisition step of 5 passes this case
                            (18.18 dB) but makes the 2 km and 3 km DFE runs of
                            ``converge`` miss.
==========================  ======================================================

The reduced-swing miss follows two rounds of tuning of the reset values and
remains open. Every run of ``converge`` and ``converge20``, the other seven
runs of ``swing`` and the four runs of ``swing20`` meet the target (`Results
<results.rst>`__, section 3).

3. Limitations
==============

The following weaknesses were found by reasoning, review or the tests and
are left as they are in this release.

* Every bring-up seeds the levels and thresholds from ``CAL_AMPL``. The
  convergence target was measured down to 10 dB below the nominal swing, on
  the 2 km channel only. Below about 13 dB ``los`` stays 1 with the reset
  ``LOS_LEVEL`` and ``LOS_OFF``, and a calibration run made on a dark input
  seeds levels near 0 until the next bring-up.
* At 10 dB below the nominal swing h1 is about 8 z LSB, so one LSB of h1 is
  12 % of its value.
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
* The proof of the synthesized netlist against the RTL does not look for
  pulses on clock and clear nets, because the equivalence tool finds no
  partner for a reset synchronizer output that drives clears. No tool
  checks for such pulses between the RTL and the synthesized netlist. The
  second proof, synthesized against routed netlist, keeps the rule, so the
  layout adds none. Recovery and removal at the clear pins are timed by the
  sign-off analysis of the layout at both corners.
* That proof shows that the synthesized netlist can replace the RTL, with
  the RTL's registers without reset powering up as serves. The stricter
  proof that both agree after reset whatever those registers hold ended
  undecided after 30 minutes on the timing detector's ``tim_ted_e2`` one
  clock after reset.
* ``lq_core.v`` holds about 670 lines without comments, above the split
  guideline of about 600. Nearly all of them are port connections of the
  unit instances.
