==================
 Known issues
==================

1. Not built yet
================

The block is being built in the order given by the specification: first the
whole path from ADC word to decisions with coefficients set over APB, then
adaptation and timing recovery, then the monitor and the sequencer. The
following table lists what is missing from the current release and why.

==========================  ======================================================
Item                        Reason
==========================  ======================================================
Adaptation                  Second in the build order. Coefficients, h1 and
                            thresholds are written by software and committed.
Timing recovery             Needs the adaptation lane capture. ``phase_code`` is
                            held at 64.
Monitor                     Error power, histogram and PRBS31 checker come after
                            adaptation. Their registers answer ``pslverr``.
Sequencer                   Bring-up needs adaptation and timing recovery.
                            Software runs calibration and commits instead.
Toggle measurement          Compares tracking with acquisition, so it needs
                            adaptation.
Convergence target          Needs adaptation and timing recovery. The
                            fixed-coefficient channel runs stand in for now.
Place and route             Waits for the complete block. Synthesis at full
                            size runs (``make synth``), timing by the
                            synthesis estimate only.
Line and branch coverage    Joins once every unit runs at the top level.
==========================  ======================================================

2. Open failures
================

The following table lists the tests that fail on the current RTL. A failing
test stays in the suite until the design is fixed.

==========================  ======================================================
Test                        Failing case
==========================  ======================================================
none                        no failing test recorded yet
==========================  ======================================================

3. Limitations
==============

The following weaknesses were found by reasoning or by the tests and are left
as they are in this release.

* Loss of signal does not yet freeze anything but the commits of adaptation,
  which is not built, so it is reported on ``los`` and by interrupt only.
* A simulation that starts from a random state can report a checker failure
  at the first clock edge, because a flop whose asynchronous reset is already
  low at time zero sees no reset edge before that clock. The tests report
  these as notes and count every failure after the first edge.
* For a lane count whose tenth is not a power of two, an out-of-range
  adaptation lane select gives y_hat 0 in ``lq_slicer`` but wraps in
  ``lq_dfe``. Nothing reads these outputs until adaptation is built, which
  must only produce selects in range.
* ``SAT_COUNT`` holding at ``0xFFFFFFFF`` is not simulated at the top level,
  because it needs about 2^32 samples.
* Timing closure at 332.03 MHz rests on the synthesis estimate (``make
  synth``), which met the clock with a few picoseconds to spare at 160 lanes
  after trading slack for area. The FFE tree is one stage, so the path from
  the active gate flags through the tree to z is the one to watch in layout.
