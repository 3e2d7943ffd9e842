=================
 Design review
=================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. Findings R1 to R11 come from that review. A second review of
the plan, made in the same way, gave cases S1 to S4. A review of the timing
bias start, the single reset synchronizer and the 3011 ps clock constraint,
made in the same way, gave cases B1 to B4. Its other cases did not fail, among
them ``SEQ_LEN_FFE`` written above and below the count of the FFE step,
``SEQ_CTRL.EN`` written 0 and 1 during bring-up, a held code written on either
side of 64, ``TIMING_BIAS`` of the other sign, the code crossing 64, loss of
signal after the start point, ``HOLD``, the entry to TRACK and both resets in
mid-operation. The following table gives each failing case, its severity, the
fix and the test or run that covers it. Each fix names the section of this
datasheet that now holds it. The tests named are those of `Verification
<verification.rst>`__, section 6 Tests, unless another section is given.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 33 22

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - high
     - In ``lq_eq_dfe`` the timing detector used the error after DFE
       correction. Once h1 adapts, the detector sees only the pre-cursor and
       drives the phase code to a rail.
     - The detector works on trimmed ADC samples and final decisions
       (`Interface <interface.rst>`__, section 8.1 Detector).
     - ``timing_track_long``: a tracking run of 2^22 symbols in both
       variants with the FFE and h1 adapting, the phase code held within its
       bound. ``timing_lock_*`` on each channel.
   * - R2
     - high
     - Pinning the main tap does not stop phase drift, because the pre- and
       post-cursor taps adapt to cancel what a detector on equalized data
       measures.
     - As R1, so the lock point depends on the channel only. The main tap
       stays pinned (`Interface <interface.rst>`__, section 7.3 Updates).
     - ``timing_track_long``, as R1.
   * - R3
     - high
     - With four gated taps, tracking keeps about 74 % of the acquisition
       register toggles against the 60 % target.
     - The final adder was moved into the decision stage. This fix is
       superseded by S4.
     - Toggle measurement, ``make toggles`` (`Results <results.rst>`__,
       section 5 Register toggles).
   * - R4
     - medium
     - h1 was switched at D1 but read at D4, so with commits a few words apart
       a word's error used the next set's h1. A 1-bit tag aliased with three
       sets in flight.
     - Set fields travel with the word, one copy per stage. The tag has 2
       bits, and every reading stage asserts that field tag equals word tag
       (`Design <design.rst>`__, section 5 Coefficient sets and commit).
     - ``commit_consecutive``, with the tag assertions bound
       (`Verification <verification.rst>`__, section 4 Assertions).
   * - R5
     - high
     - A soft datapath reset in tracking left the sequencer in tracking, so
       every tap fell below the gate threshold at the first commit and stayed
       gated.
     - The soft reset also resets the sequencer and reruns bring-up. Gating
       needs a completed acquisition step since the last cold start
       (`Interface <interface.rst>`__, sections 10.3 Start and reset and 7.5
       Tap gating in tracking).
     - ``seq_soft_reset_track``: soft reset in tracking, bring-up from cold
       and gating held until a new acquisition commit.
   * - R6
     - high
     - Loss of signal during offset calibration restarted bring-up at timing
       acquisition, so the trims were never calibrated.
     - Restart at the earliest step not completed since the last cold start,
       never later than timing acquisition (`Interface <interface.rst>`__,
       section 10.2 Loss of signal).
     - ``seq_los_each_step``: loss of signal in every step and the restart
       step checked.
   * - R7
     - medium
     - An APB access between the release of ``rst_n`` and the synchronized
       release completed with ``pready`` high and was lost.
     - ``pready`` is 0 while the synchronized reset is asserted
       (`Interface <interface.rst>`__, section 3.3 Ready during reset).
     - ``hard_reset_traffic``, ``soft_reset_traffic``, with the APB assertions
       bound (`Verification <verification.rst>`__, section 4 Assertions).
   * - R8
     - high
     - The adaptation capture ring of 6 to 8 slots of 1,050 bits exceeds the
       flow's memory limit of 4,096 bits.
     - The ring is built from registers written one slot per update, never
       inferred as a memory, and counted in the area budget
       (`Design <design.rst>`__, section 7 Implementation).
     - Synthesis cell report of ``make synth``, in which no memory is
       inferred, and the ring assertions of the adaptation checker
       (`Verification <verification.rst>`__, section 4 Assertions).
   * - R9
     - medium
     - At 20 lanes the block is still about 65,000 to 85,000 cells, because
       the ring and adaptation do not scale with the lane count.
     - 20 lanes is the reduced size for place and route, run whole
       (`Design <design.rst>`__, section 7 Implementation).
     - Not run yet (`Known issues <known_issues.rst>`__, section 1 Checks not
       run).
   * - R10
     - medium
     - The error-rate clause leaves about 0.42 dB of implementation loss, and
       6 fractional coefficient bits cost up to 0.26 dB.
     - 7 fractional bits, unity 128 (`Design <design.rst>`__, section 2 Number
       formats).
     - Fixed-coefficient channel runs, ``make channels``
       (`Channel model <channel.rst>`__, section 5 Fixed-coefficient runs),
       and the convergence runs, ``make converge`` (`Results <results.rst>`__,
       section 3 Convergence).
   * - R11
     - medium
     - The latency was counted one cycle short, because the last P symbols of
       a word wait for the next word, and longer around a valid gap.
     - The latency counts that cycle, and the tail around gaps is specified
       (`Interface <interface.rst>`__, section 2.2 Symbol alignment and the
       P-symbol tail, and `Design <design.rst>`__, section 3 Pipeline and
       latency).
     - ``latency``, ``valid_gaps_tail``.
   * - S1
     - high
     - A tap gated in tracking never adapts again, so a slowly drifting
       channel degrades the link without loss of signal.
     - Built: in tracking, gated taps are released for ``GATE_LENGTH`` updates
       every ``GATE_PERIOD`` commits and evaluated again
       (`Interface <interface.rst>`__, section 7.5 Tap gating in tracking).
     - ``adapt_gate_release``: a channel changed in tracking, and a gated
       tap returns.
   * - S2
     - medium
     - The next adaptation commit overwrote coefficients written by software,
       because the accumulators still held the cold start.
     - Built: every software write to a shadow field also loads the matching
       accumulator, with the value in its top bits and zeros below
       (`Interface <interface.rst>`__, section 7.6 Cold start and software
       writes).
     - ``adapt_software_resume``.
   * - S3
     - high
     - A software commit during loss of signal was accepted but never
       applied.
     - Built: loss of signal blocks only adaptation's commits. A software
       commit applies to the first valid word on the port in its access cycle
       or later, with the shadow set of acceptance, because shadow writes and
       commits are refused while it is pending (`Interface <interface.rst>`__,
       section 6.2 Software commit).
     - ``commit_los_rising``, ``commit_during_los``,
       ``commit_pending_refusal``.
   * - S4
     - high
     - The per-lane operand registers made the 60 % toggle target
       unreachable, as the architecture itself predicted 74 %.
     - Built: the operand registers were removed. Gated operands are forced to
       0 by AND gates ahead of the trees, and the tree is one stage ending in
       the 10-bit z register, so the FFE keeps about 10 register bits a lane
       and the 98-bit history (`Design <design.rst>`__, sections 4.2 Polyphase
       FFE and 6 Power).
     - Gating scenario of the FFE unit testbench, in which gated operands must
       stay at 0 (`Verification <verification.rst>`__, section 5 Unit
       testbenches and proof), and the toggle measurement, ``make toggles``
       (`Results <results.rst>`__, section 5 Register toggles).
   * - B1
     - medium
     - Section 8.1 of the interface gave the toward-64 rule for the earlier
       steps only, so the FFE step below its start count had two readings.
       In ``lq_eq_ffe`` with ``SEQ_LEN_FFE`` 8192, a token of the FFE step at
       word count 1,000 with ``phase_code`` 58, ``TIMING_BIAS`` 60 and
       ``CAL_AMPL.AMPL`` 128 takes B_e = 0 by one reading and 60 by the
       other, which Design, section 4.6, and the model follow, and
       ``TIMING_INTEG`` then differs by 60.
     - The rule names the FFE step below the start count (Interface, section
       8.1 Detector).
     - Model self-check of the bias before the start point on either side of
       code 64 and at 64, and the comparison of ``phase_code`` with the model
       in every cycle of ``seq_bringup_*`` and ``timing_pulse_*``.
   * - B2
     - low
     - Section 4 of the interface released ``rst_n`` at the second rising
       edge without exception. When ``rst_n`` rises within the recovery time
       of the first flip-flop, that flip-flop can take it one edge late, and
       both resets then release at the third edge, as the synchronizer is
       built to do.
     - The later edge is stated, with both parts still released together
       (Interface, section 4 Resets).
     - Unit testbench of the reset synchronizer (Verification, section 5.1
       Unit testbenches).
   * - B3
     - low
     - Design, section 7 Implementation, states that no logic drives a clear
       pin, while Known issues, section 3, states that each output of
       ``lq_reset_sync`` reaches the clear pins from a flip-flop through one
       inverter.
     - The sentence of `Design <design.rst>`__, section 7, names the
       inverter.
     - None needed.
   * - B4
     - medium
     - Results, section 7, gives the clock as 3012 ps and the layout figures
       of the RTL with two reset synchronizers, while the block is now
       constrained to 3011 ps and has one synchronizer.
     - `Results <results.rst>`__, section 7, gives the 3011 ps constraint
       and the figures of a layout run on the current RTL.
     - ``make pnr``.

2. Review of adaptation, timing recovery, monitor and sequencer
===============================================================

The interface specification of the adaptation, timing recovery, monitor and
sequencer units was given, with the requirements and the architecture, to a
reviewer who had no part in it. The reviewer worked cases through it cycle by
cycle and recomputed the loop and convergence budgets with small numerical
models. The following table gives the faults found and their fixes, each with
the section of `Interface <interface.rst>`__ that now holds it. As in the
first table, the tests named are those of `Verification <verification.rst>`__,
section 6 Tests, unless another section is given.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 33 22

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - high
     - The integral added ted >>> KI, which rounds toward minus infinity. At
       KI = 12 the increment was only ever -1 or 0, so in tracking the
       integral fell without bound and walked the code to rail 0.
     - The integral holds the unshifted sum of ted, and KI shifts it on use
       (section 8.2 Loop).
     - ``timing_track_long``, ``timing_lock_*``.
   * - T2
     - high
     - The reset gains gave a damping of 0.03 to 0.09, so acquisition rang
       for longer than the TIMING step.
     - Reset gains KP 2 and KI 12 in acquisition, KP 3 and KI 14 in tracking,
       and the stable range stated (section 8.2 Loop).
     - ``timing_lock_*`` at the reset gains, ``timing_phy_delay`` (PHY delay
       0 to 8).
   * - T3
     - high
     - The sign-based offset calibration estimated the median, which on PAM4
       traffic lies anywhere between the inner levels, so the trims
       random-walked by about 2.7 LSB.
     - The engine estimates the mean over blocks of 2^CAL_SHIFT samples per
       sub-ADC (section 6.5 Offset calibration and trims), with new reset
       values of ``CAL_SHIFT`` and ``CAL_WORDS`` (section 5.1 Map).
     - ``calibration``, ``calibration_zero_samples``.
   * - T4
     - high
     - After reset the sequencer started calibration while frozen by loss of
       signal and a second one on restart, so TRACK came after 2^21 symbols.
     - No calibration starts and no step ends while ``los`` is 1 (section 10.2
       Loss of signal). Shorter reset calibration (section 5.1 Map).
     - ``seq_auto_start``, ``seq_los_each_step``, ``make converge``.
   * - T5
     - medium
     - h1 adapted about 15 times slower than the FFE taps at equal steps,
       because its regressor is a symbol amplitude, not a sample.
     - Reset h1 steps 7 in acquisition and 5 in tracking (section 5.2 Fields,
       ``STEP_ACQ`` and ``STEP_TRK``).
     - ``make converge``.
   * - T6
     - medium
     - With a signal more than about 5.5 dB below the default level scale,
       levels and thresholds lock in a two-level fixed point.
     - Levels and thresholds are seeded from the amplitude measured during
       calibration (`Interface <interface.rst>`__, section 7.7 Seed from the
       measured amplitude).
     - ``cal_ampl_seed``, ``make swing`` and ``make swing20`` at 0, -6 and
       -10 dB (`Results <results.rst>`__, section 3.3). The -10 dB run of
       ``lq_eq_dfe`` at 160 lanes misses and is listed in `Known issues
       <known_issues.rst>`__, section 2.
   * - T7
     - medium
     - Counters compared for equality never fired after a register was
       lowered below their running count.
     - Every counter is compared as "or above" (sections 6.4 Loss of signal,
       7.4 Commits, 7.5 Tap gating in tracking and 9.1 Error power and
       histogram).
     - Unit testbench of adaptation with random register changes
       (`Verification <verification.rst>`__, section 5 Unit testbenches and
       proof), and ``los_window_change``.
   * - T8
     - medium
     - A step limit of 0 wound up the integral, which then slewed the code to
       a rail when the limit was raised.
     - The integral holds whenever ted points beyond a limit met in the
       update, at a rail or at the step limit (section 8.2 Loop).
     - ``timing_rail``.
   * - T9
     - low
     - Error-power words read across a window end are torn.
     - A read sequence bracketed by ``MON_COUNT`` is specified (section 9.1
       Error power and histogram).
     - ``monitor_errpow_hist``.

The reviewer also listed nine places where two careful engineers would
build different hardware. Each now has one reading in the specification:
loss of signal wins over a step that ends in the same cycle, no calibration
starts while frozen, a window is copied even if ``MON_CTRL.EN`` falls before
the copy, ``PRBS_CTRL.EN`` acts in the output cycle, a shadow write is
accepted in the first cycle with ``STATUS.PENDING`` at 0, the 32-bit counts
wrap, ``PHASE_RAIL`` is set on every update held at a rail, only tokens
applied while ``RELEASE`` is 1 count toward ``GATE_LENGTH``, and
``GATE_CLEAR`` wins over an adaptation commit in the same cycle.

3. Review of calibration, seed, timing bias and bring-up
========================================================

The changes to calibration, the level seed, the detector bias, the sequencer's FFE step and the reset values were reviewed by a reviewer who had no part in them and got the requirements and the changed sections of `Interface <interface.rst>`__. The following table gives each failing case, its severity, the fix and the test or run that covers it. Sections named in the fix column are those of `Interface <interface.rst>`__.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 33 22

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - U1
     - high
     - The detector bias had a reset value of 0 in both tops, so bring-up from
       reset values locked the 3 km ``lq_eq_dfe`` run at code 64 again, where
       the serial equalizer does best at 59.
     - ``TIMING_BIAS_RESET`` is set per top from measured lock codes and SNR
       (section 8.1 Detector of `Interface <interface.rst>`__).
     - ``make converge`` and ``make converge20`` (`Results <results.rst>`__,
       section 3).
   * - U2
     - medium
     - The text said that a positive bias moves the code lower. Near the lock
       point the detector mean falls as the code rises, so a positive bias
       moves it higher.
     - Direction stated with the sign of the slope (section 8.1 Detector).
     - ``timing_bias_lock``, model self-check.
   * - U3
     - medium
     - A fixed bias moves the lock point by a number of codes that grows as
       the swing falls, because the detector sum scales with the swing. At -6
       dB the same bias moved the code twice as far.
     - The bias is scaled by ``CAL_AMPL`` (section 8.1 Detector).
     - ``timing_bias_lock``, ``make swing`` (`Results <results.rst>`__,
       section 3).
   * - U4
     - high
     - At the reset ``CAL_SHIFT`` of 14 a run of the reset ``CAL_WORDS`` makes
       one correction per sub-ADC at 160 lanes. An offset of the order of the
       inner level (+40 LSB) is biased by clipped samples and leaves a
       residual of about 4 LSB.
     - None in the design. The limit is stated in section 6.5 Offset
       calibration and trims, and a second run removes the residual.
     - Not tested. Listed in `Known issues <known_issues.rst>`__, section 3.
   * - U5
     - medium
     - A dead band of one LSB leaves an offset of exactly 1 LSB uncorrected in
       about half of the sub-ADCs.
     - Dead band of 3/4 LSB (section 6.5).
     - ``calibration_pam4_zero``, ``calibration_pam4_offsets``,
       ``bringup_offsets_b2b``, model self-check of the band edges.
   * - U6
     - medium
     - The map gave -256 and 256 as the reset values of ``SHADOW_T0``,
       ``SHADOW_T2``, ``ACTIVE_T0`` and ``ACTIVE_T2`` while the cold start
       takes ``THRESH_INITj`` (-200 and 200).
     - Map corrected (section 5.1 Map).
     - Register reset test of ``lq_tests_regs``.
   * - U7
     - medium
     - With ``GATE_CTRL.EN`` at 1 after reset, a software commit gates taps
       below ``GATE_THRESH`` and their flags stay set, so a later write of
       such a tap is applied as 0.
     - No change in the design, because gating in tracking must be on by
       default. The rule and the remedy (clear ``EN`` before applying a set as
       written) are stated in section 6.2 Software commit.
     - ``gating_after_reset``, ``serial_invariant``.
   * - U8
     - low
     - A calibration run on a dark input seeds levels near 0.
     - None. Under the sequencer a bring-up after loss of signal seeds them
       again (section 7.7).
     - Not tested.
   * - U9
     - low
     - The seed follows the swing only down to the signal at which ``los``
       stays 1.
     - Bound stated in section 7.7 Seed from the measured amplitude.
     - ``make swing`` reaches -10 dB.
   * - U10
     - low
     - The row of section 11 on ``CAL_START`` while adaptation runs named
       another cycle than section 7.7.
     - Row reworded.
     - None needed.
   * - U11
     - low
     - A calibration run of zero words had no defined cycles.
     - ``CAL_BUSY`` reads 1 in cycle c + 1 only (section 6.5).
     - ``calibration_zero_words``.
   * - U12
     - low
     - The ``SEED`` field cited the wrong section.
     - Reference corrected (section 5.2 Fields).
     - None needed.
   * - U13
     - low
     - A ``CAL_SHIFT`` below 4 at 160 lanes makes corrections larger than
       twice the offset, and the trims oscillate.
     - Stated in section 6.5.
     - Not tested.

4. Review of the reset changes and the netlist checks
=====================================================

The synchronous entry of ``CTRL.DP_RESET``, the reads of the coefficient sets
during the cold start and the netlist checks of ``make pnr`` were reviewed by
a reviewer who had no part in them. The reviewer found no departure from
sections 4 and 6.1 of `Interface <interface.rst>`__ in the RTL. The following
table gives each failing case in the checks, its severity, the fix and what
covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 33 22

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - N1
     - high
     - The control path check passed small netlists with logic on a clock or
       clear path: a net with two drivers, an assign beside a cell, a gate
       named like a synchronizer flop, escaped names, attributes, positional
       ports, an open set pin, and scan flops and latches, which it skipped.
     - The check reads the netlist with a tokenizer, fails on any statement it
       cannot read, takes every register and latch cell from the library and
       fails on two drivers, an open pin, a falling edge or a latch.
     - None. The check was later removed, because a home-made netlist
       checker is out of scope, and the gap it covered is listed in `Known
       issues <known_issues.rst>`__, section 3.
   * - N2
     - medium
     - The polarity of clear paths was not checked, so an inverted reset or a
       clear tied asserted passed.
     - Each set and clear pin must be asserted by the reset source in reset,
       or tied inactive.
     - None since the check was removed, as for N1.
   * - N3
     - medium
     - ``a_soft_reset_timing`` took ``CTRL.DP_RESET`` from the design's own
       register and was disabled in the pin reset, so a late CTRL register or
       a datapath leaving reset before the register file went unseen.
     - The checker models CTRL from accepted transfers (``a_ctrl_register``)
       and asserts the datapath reset during the pin reset
       (``a_dp_reset_in_pin_reset``).
     - Both faults fire the checker in a scratch testbench.
   * - N4
     - medium
     - The second equivalence step removed the log and report of the first.
     - Each step writes its own job and keeps its own files.
     - ``make pnr``.
   * - N5
     - low
     - The documents called the first equivalence step a proof of equality,
       where it proves that the netlist can replace the RTL from reset.
     - Reworded in `Results <results.rst>`__, section 7.2, and the netlist
       checks of `Verification <verification.rst>`__, section 9.
     - None needed.
