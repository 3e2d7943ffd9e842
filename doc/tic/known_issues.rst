========================
 Lorca-TIC known issues
========================

1. Checks not run
=================

``make pnr`` has not been run on Lorca-TIC. Synthesis at 160 lanes gives
59,705 cells (``make synth``), above the 40,000 cells up to which the whole
block is laid out at the shipped size, so the layout size is 32 lanes, and
the block has no layout, no routed-netlist equivalence proof and no netlist
test. Its timing
figure is the synthesis estimate at the slow corner (`Results
<results.rst>`__). ``make tic_with_eq`` ran at 80 lanes only, not at 160.

2. Open failures
================

No test or measured target fails on the current RTL.

3. Limitations
==============

The following weaknesses were found by reasoning, review or the runs and are
left as they are.

* Synthesis at 160 lanes gives 59,705 cells and 11,235 flip-flops, above the
  planning estimate of 30,000 to 50,000 cells and 8,000 to 10,000 flip-flops.
* Three of the four proofs are bounded. ``stats`` reaches windows of up to
  six words, ``loop_codes`` one code step from a free state, and
  ``loop_sums`` holds the steps at their reset values at 4 lanes and 2
  sub-ADCs. Longer windows and free steps rest on the bound checkers in
  simulation (`Verification <verification.rst>`__, section 3).
* The code hysteresis of tracking lets a skew code rest up to one code from
  its accumulator. On the sine at 0.41 fs the tracked codes of seed 1 come
  0.27 dB below the best codes (``make tic_track``), so that target keeps a
  margin of only 0.23 dB.
* The tracking toggles were counted on seed 1 of every stimulus only.
* ``make tic_with_eq`` meets its symbol error rate limit with a ratio of 1.97
  against 2, a margin well inside the spread of the two error counts. At 80
  lanes a window holds only 640 samples of each sub-ADC, and the engine's
  offset and gain codes end up to 5 and 9 codes from the best codes
  (`Results <results.rst>`__, section 6).
* Lock counts only the loops enabled for the window, so it can be reported
  in the OFFSET or GAIN phase once those loops settle, before the skew loop
  has run. Software should take lock as settled only in TRACK.
* ``RUN`` cleared in the cycle an update is applied, while that update
  completes a phase or reaches the lock count, has an outcome in the
  interface that no test reaches.
* The proof of mutant M82 from reset takes about 7 minutes of one core in
  ``make mutants``.
* A code write cannot meet the code step of an update through APB3, so the
  outcome given for it in the interface is not reached by any test.
* The estimators assume random, DC-balanced traffic or a sine whose phases
  spread evenly over the sub-ADCs. A periodic pattern with a period of
  SUBADCS samples biases the gain and skew zeros, and no test covers it.
