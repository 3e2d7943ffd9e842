=======================
 Lorca-SD known issues
=======================

1. Checks not run
=================

The block is laid out at 32 lanes only, so the timing figure at 320 lanes
is the synthesis estimate at the slow corner (`Results <results.rst>`__,
section 3). ``make pnr``, ``make sd_detect`` and ``make synth`` run outside
the per-landing checks. The layout figures come from ``make pnr
PNR_TOPS=lq_sd``, which lays out this block alone.

The netlist test runs one test (``stream_random``) on one seed, without the
bound checkers. The first equivalence step cuts the design at the reset
synchronizer and takes its two outputs as inputs free of pulses. Each output
comes from a flip-flop through one inverter in ``lq_reset_sync``, which no
tool checks. The synchronizer is proved on its own, register by register,
and recovery and removal at the clear pins are timed by the layout's
sign-off analysis at both corners.

2. Open failures
================

The following table lists the tests and measured targets that fail on the
current RTL. A failing test stays in the suite and is reported by its target
as a known failure, which does not fail the per-landing checks.

==========================  ======================================================
Test or target              Failing case
==========================  ======================================================
``sd_detect``,              The serial detector does not reach a symbol error
``sd_detect32``, 2 km,      rate of 1e-4 at any noise level (0.18 without and
with and without            0.10 with precoding at the lowest noise searched), so
precoding                   the detection targets have no operating point on this
                            stimulus. At 106.25 GBd the chirp and dispersion of
                            the 2 km setting put a near-null in the channel
                            response, and the 15-tap FFE leaves a large error
                            ahead of the detector even without noise. The
                            block's error rate is at most 2.1 % above the serial
                            detector's there (`Results <results.rst>`__).
==========================  ======================================================

3. Limitations
==============

The following weaknesses were found by reasoning, review or the tests and
are left as they are.

* The synthesized block has about 1.5 million cells at 320 lanes (``make
  synth``), above the plan's estimate of 0.8 to 1.1 million. The level-1 sums of the span tree
  and the 5,120 branch-metric squares take about 40 % of the gates.
* The accumulators are seen by the tests only through their top 8 bits
  (``SHADOW_REFi``), so the lower bits are compared with the model only by
  their effect on later reads.
* ``COMMIT_COUNT`` and ``UPDATE_COUNT`` wrapping at 0xFFFF_FFFF, the
  saturation of the 64-bit PRBS count and an error power sum near 2^48 are
  not reached by a test, because they need billions of words.
* At BLOCK 4 and 8 many windows are tied, because a noiseless 1+D line has
  paths of equal cost that differ by alternating level steps, so the 8 and
  40-lane tests compare decisions with the model only, not with a clean-line
  reference, and the 8-lane tests not with a PRBS31 reference either.
* The fold checker sees half-block matrices, not branch metrics, so tie order
  inside the tree is checked by the tree proof and the span tree bench only.
* The fold proofs hold the metrics to 2 bits (``fold``) and 1 bit
  (``fold_path``, ``fold_serial``), and ``fold_serial`` checks one word, so
  at full width the claim against the serial recursion rests on the fold
  checker in simulation.
* Sizes outside the list of the size check, such as BLOCK 2 or ADAPT_LANES 0,
  stop elaboration through other errors (a zero replication, a non-constant
  expression) and not through the size check's own message.
* ``adapt_saturation`` expects the references to reach the rails within its
  words, which holds for the tested sizes. With one adaptation lane (32
  lanes, BLOCK 32) it fails its own check, with no difference from the model.
