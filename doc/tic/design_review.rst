=========================
 Lorca-TIC design review
=========================

1. Findings on the plan
=======================

The plan of the calibration engine was reviewed before design work by a
reviewer who had no part in it and was given only the requirements and the
plan. The reviewer worked cases through it and ran short Monte Carlo
experiments of the skew estimator, and reported only faults that could be
shown. The following table gives each failing case, its severity, the fix
and the test or run that covers it. The tests are those of `Verification
<verification.rst>`__, and each runs at 32 and 8 lanes in the per-landing
checks and at 160 lanes under ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TIC1
     - high
     - The offset error was S1[k], measured minus target, while the trim adds
       code x LSB_O to the offset. A sub-ADC with +3 LSB of offset drove its
       code up, its offset grew, and the code ended at +63 with about 10.9
       LSB left, so every sub-ADC railed.
     - Every error is a target minus a measured value, eO = -S1 (`Interface
       <interface.rst>`__, section 5.1).
     - ``sign_offset``, ``sign_gain`` and ``sign_skew``: one sub-ADC's
       offset, gain or delay alone moved, its code must move the other way,
       and every cycle is compared with the model.
   * - TIC2
     - high
     - Gain and skew were pinned to a reference sub-ADC. With gains uniform
       within +-6 %, mismatches against one sub-ADC reach +-12 % against a
       range of +-7.9 %, and 55 % of the draws railed.
     - No sub-ADC is pinned. The gain and skew errors sum to zero, and the
       loops remove the common part of every update, exactly, because every
       gain and skew update is a multiple of SUBADCS (`Interface
       <interface.rst>`__, section 5.2).
     - ``review_tic2``, the conservation assertion of the loop checker and
       its proof, and the acquisition runs of ``make tic_acquire`` with no
       code at a rail.
   * - TIC3
     - medium
     - S3[k] scales with the mean gain of sub-ADCs k - 1 and k, so a gain
       residual of half a code moved the skew zero by 0.48 codes rms at
       0.41 fs and cost 0.57 dB of SNDR on average. A sine exactly at 0.11
       or 0.41 fs gave every sub-ADC 25 phases, which biased the zero by 1
       to 3 codes.
     - The pair statistic is normalized to first order by the gain
       estimates of its two sub-ADCs with products only (`Interface
       <interface.rst>`__, section 5.1), and the sine stimuli are offset
       from those fractions by about 1e-4 fs.
     - ``review_tic3``, and the sine runs at 0.41 fs of ``make tic_acquire``
       against the 0.5 dB target.
   * - TIC4
     - medium
     - Lorca-EQ's digital offset trims and the engine's analog offset loop
       both remove sub-ADC offsets. If the equalizer learned a trim of 5 LSB
       first and the engine then nulled the analog offset, the equalizer
       subtracted 5 LSB from a zero-mean stream and its error rate rose three
       to four times.
     - Offset has one owner. The engine runs to TRACK first, and the
       equalizer's offset calibration is left out of its bring-up with its
       trims at 0 (`Interface <interface.rst>`__, section 11).
     - ``make tic_with_eq``: both blocks on one ADC stream.
   * - TIC5
     - low
     - The plan's 4,000 flip-flops left out the per-lane stage, the snapshot
       and the tree registers, which matters for the 40,000-cell choice of
       layout size.
     - The estimate is 8,000 to 10,000 flip-flops and 30,000 to 50,000
       cells (`Design <design.rst>`__, section 5).
     - ``make synth`` at 160 lanes (`Results <results.rst>`__).

2. Findings on the specification
================================

The specification was reviewed again after the RTL was written, because it
fixes details that the plan left open (the sign-error skew loop, the update
latency, the settle count after every update, the window latches and the
refused writes). A reviewer who had no part in it worked cases through the
interface and the design without the RTL. The following table gives the
findings.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - medium
     - The snapshot was said to stay constant for T_U + 16 cycles. With
       ``hold`` in the cycle after a window's last word and ``SETTLE`` at 26
       or less, the next window of 16 words ends while the first error
       stream is still running, and the design gave no rule for that.
     - The promise holds only after an update that is not cancelled, and a
       new snapshot restarts the error stream and the common-part sums
       (`Interface <interface.rst>`__, section 8.1, `Design <design.rst>`__,
       section 2).
     - ``corner_hold_estimate`` with ``SETTLE`` 0, every cycle against the
       model.
   * - R2
     - medium
     - ``RUN`` cleared in cycle t + T_U - 1 while the update completes a
       phase or reaches the lock count: the phase and the lock followed both
       the window state and the update, and two readings disagreed on the
       ``TRACK`` and ``LOCK`` bits.
     - A row of section 10 of the interface: the update's codes, counts and
       rails appear, the phase and lock go to IDLE and 0, and no ``TRACK`` or
       ``LOCK`` bit is set. The model and the RTL already did so.
     - Not reached by a test (see `Known issues <known_issues.rst>`__).
   * - R3
     - low
     - With a PHY delay of exactly 64 cycles, lane 0 of a window's first
       sampled word was paired with a sample taken with the old codes.
     - The codes must reach the samples within ``SETTLE`` - 1 cycles
       (`Interface <interface.rst>`__, section 2.2). The PHY model delays
       them by 48.
     - The target runs of `Results <results.rst>`__.
   * - R4
     - low
     - The registers the design lists already come to about 9,500
       flip-flops, above the estimate of 8,000 to 10,000 once the update
       slots and control are added.
     - The estimate is replaced by the synthesized figures (`Design
       <design.rst>`__, section 5).
     - ``make synth`` at 160 lanes.
   * - R5
     - low
     - Lock counts only the enabled loops, so with an offset of 6 LSB it is
       reported in the OFFSET phase after 14 windows, before the gain and
       skew loops have run.
     - None. Lock means that the running loops have settled, and it is
       listed in the `Known issues <known_issues.rst>`__.
     - ``seq_lock``.
   * - R6
     - low
     - The design said that the soft reset enters its synchronizer as data,
       which read as an assertion two cycles after the write.
     - The design states that the bit and its next value enter as data, so
       the engine is in reset from the cycle after the write.
     - ``reset_soft_traffic`` and the model's reset timing.
