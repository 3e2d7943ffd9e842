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
                            size has not been run either.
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

Loss of signal does not yet freeze anything but the commits of adaptation,
which is not built, so in this release it is reported on ``los`` and by
interrupt only.
