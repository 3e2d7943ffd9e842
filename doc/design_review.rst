=================
 Design review
=================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. Findings R1 to R11 come from that review. A second review of
the plan, made in the same way, gave cases S1 to S4. The following table gives each failing case, its
severity, the fix and the test or run that covers it. Section numbers refer
to the Lorca-EQ Architecture unless a document of this datasheet is named.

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
       (section 8).
     - No test yet: timing recovery is not built. Planned as a long tracking
       run in both variants with the phase code held within a bound.
   * - R2
     - high
     - Pinning the main tap does not stop phase drift, because the pre- and
       post-cursor taps adapt to cancel what a detector on equalized data
       measures.
     - As R1, so the lock point depends on the channel only. The main tap
       stays pinned.
     - No test yet: timing recovery is not built. Same run as R1 with the
       FFE adapting.
   * - R3
     - high
     - With four gated taps, tracking keeps about 74 % of the acquisition
       register toggles against the 60 % target.
     - The final adder was moved into the decision stage. This fix is
       superseded by S4.
     - No test yet: the toggle measurement needs adaptation.
   * - R4
     - medium
     - h1 was switched at D1 but read at D4, so with commits a few words apart
       a word's error used the next set's h1. A 1-bit tag aliased with three
       sets in flight.
     - Set fields travel with the word, one copy per stage. The tag has 2
       bits, and every reading stage asserts that field tag equals word tag.
     - ``commit_consecutive``, with the tag assertions bound.
   * - R5
     - high
     - A soft datapath reset in tracking left the sequencer in tracking, so
       every tap fell below the gate threshold at the first commit and stayed
       gated.
     - The soft reset also resets the sequencer and reruns bring-up. Gating
       needs a completed acquisition step since the last cold start.
     - No test yet: the sequencer is not built. The soft reset of the built
       units is covered by ``soft_reset_traffic``.
   * - R6
     - high
     - Loss of signal during offset calibration restarted bring-up at timing
       acquisition, so the trims were never calibrated.
     - Restart at the earliest step not completed since the last cold start,
       never later than timing acquisition.
     - No test yet: the sequencer is not built.
   * - R7
     - medium
     - An APB access between the release of ``rst_n`` and the synchronized
       release completed with ``pready`` high and was lost.
     - ``pready`` is 0 while the synchronized reset is asserted.
     - ``hard_reset_traffic``, ``soft_reset_traffic``, with the APB
       assertions bound.
   * - R8
     - high
     - The adaptation capture ring of 6 to 8 slots of 1,050 bits exceeds the
       flow's memory limit of 4,096 bits.
     - The ring is built from registers written one slot per update, never
       inferred as a memory, and counted in the area budget.
     - No test yet: adaptation is not built. Checked later in the synthesis
       cell report.
   * - R9
     - medium
     - At 20 lanes the block is still about 65,000 to 85,000 cells, because
       the ring and adaptation do not scale with the lane count.
     - 20 lanes is the reduced size for place and route, run whole.
     - No run yet: place and route is not run.
   * - R10
     - medium
     - The error-rate clause leaves about 0.42 dB of implementation loss, and
       6 fractional coefficient bits cost up to 0.26 dB.
     - 7 fractional bits (unity 128).
     - Fixed-coefficient channel runs, ``make channels``
       (`Channel model <channel.rst>`__). The convergence runs need
       adaptation.
   * - R11
     - medium
     - The latency was counted one cycle short, because the last P symbols of
       a word wait for the next word, and longer around a valid gap.
     - The latency counts that cycle, and the tail around gaps is specified
       (`Interface <interface.rst>`__, section 2.2).
     - ``latency``, ``valid_gaps_tail``.
   * - S1
     - high
     - A tap gated in tracking never adapts again, so a slowly drifting
       channel degrades the link without loss of signal.
     - Specified: in tracking, gated taps are un-gated for ``GATE_LENGTH``
       updates every ``GATE_PERIOD`` commits and evaluated again.
     - No test yet: adaptation is not built.
   * - S2
     - medium
     - The next adaptation commit overwrote coefficients written by software,
       because the accumulators still held the cold start.
     - Specified: every software write to a shadow field also loads the
       matching accumulator, with the value in its top bits and zeros below.
     - No test yet: adaptation is not built.
   * - S3
     - high
     - A software commit during loss of signal was accepted but never
       applied.
     - Built: loss of signal blocks only adaptation's commits. A software
       commit applies to the first valid word on the port in its access cycle
       or later, with the shadow set of acceptance, because shadow writes and
       commits are refused while it is pending.
     - ``commit_los_rising``, ``commit_during_los``,
       ``commit_pending_refusal``.
   * - S4
     - high
     - The per-lane operand registers made the 60 % toggle target
       unreachable, as the architecture itself predicted 74 %.
     - Built: the operand registers were removed. Gated operands are forced to
       0 by AND gates ahead of the trees, and the tree is one stage ending in
       the 10-bit z register, so the FFE keeps about 10 register bits a lane
       and the 98-bit history.
     - FFE unit testbench, gating scenario (gated operands stay at 0). No
       toggle measurement yet: it needs adaptation.
