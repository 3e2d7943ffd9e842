==================
 Known issues
==================

1. Checks not run
=================

Every check of the README ran on the current RTL: ``.ci/run`` with ``make
lint``, ``test``, ``elab``, ``formal``, every row of ``make mutants``, the
three coverage targets and the reduced-size runs, and outside it ``make
pnr``, ``make synth``, ``make test-full``, ``make converge``, ``swing``,
``toggles``, ``curve`` and ``curve20``, ``make channels``, ``make
sd_detect`` and the Lorca-TIC targets. ``make pnr``, ``make synth`` and the
160-lane and 320-lane targets run outside the per-landing checks.

2. Open failures
================

No check fails on the current RTL.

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
  while the equalizer is unadapted. The sequencer holds a bias that points
  away from code 64 off until part-way through the FFE step (interface,
  section 8.1), and the two pulse tests with a lock point about 10 codes
  from 64 lock on both variants. That start point, half of ``SEQ_LEN_FFE`` in
  ``lq_eq_ffe`` and an eighth in ``lq_eq_dfe``, was chosen on those two
  pulses and on the convergence and swing runs of the four channels. An
  eighth let ``lq_eq_ffe`` slip to the high rail on the post-cursor pulse,
  and half cost ``lq_eq_dfe`` the -10 dB swing target, so neither variant has
  much room on either side. In software mode the bias acts from the start,
  and software that runs the loop by itself must keep the sequencer's order
  (levels and timing first, then the FFE) or clear ``TIMING_BIAS`` until the
  FFE has adapted. Where the eye at code 64 is more closed than in the pulse
  tests (for example with an echo of 0.35 in place of 0.3), bring-up can fail
  whatever ``TIMING_BIAS`` is, and so can the pre-cursor pulse test on
  ``lq_eq_ffe`` with ``TIMING_BIAS`` at 0: it can end at a rail, one UI from
  the lock point, or with both rail bits of ``TIMING_STATUS`` at 0 and the eye
  still closed, near the lock point or away from it, so a clear
  ``TIMING_STATUS`` with the sequencer in TRACK is no sign of lock.
  Software that knows the lock point of its channel can write it to
  ``PHASE_CODE`` during the OFFSET step.
* The reset ``TIMING_BIAS`` was chosen on the four channels of the channel
  document. On other channels the lock point can lie a few codes from the
  best phase of the equalizer (interface, section 8.1), and software then
  writes ``TIMING_BIAS`` for its channel.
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
  cuts the design at the reset synchronizer and takes its two outputs as
  inputs free of pulses. Each output comes from a flip-flop through one
  inverter in ``lq_reset_sync``, which no tool checks. That both outputs
  release on one edge when a flip-flop of the synchronizer takes the release
  of ``rst_n`` one edge late is shown by the unit testbench of the
  synchronizer in simulation, not by a proof. The synchronizer is
  proved on its own, register by register. Recovery and removal at the clear
  pins are timed by the sign-off analysis of the layout at both corners.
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
