========================
 Lorca-SD design review
========================

1. Findings
===========

The plan of the sequence detector was reviewed before design work by a
reviewer who had no part in it, covering ordinary operation, limits and mode
changes, and budgets. The reviewer checked each case with small programs and
reported only faults that could be shown. The following table gives each
failing case, its severity, the fix and the test or run that covers it. The
tests are those of `Verification <verification.rst>`__, and each runs at 320,
32 and 8 lanes unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SD1
     - high
     - The carry of the previous word's last two half-blocks was loaded in
       C1, two cycles after the next word reads it in F1 and F2. On
       back-to-back words block 0 folded stale half-blocks, so about 5 % of
       the output lanes were wrong at 320 lanes and 50 % at 32.
     - The carry is read and loaded as each valid word enters F1, and block
       0's first half travels with the word from there (`Design
       <design.rst>`__, section 3, and `Interface <interface.rst>`__, section
       3.4).
     - ``sd1_back_to_back``, ``sd1_gapped`` and ``sd1_carry_change``, every
       word against the model. The datapath checker's carry assertions.
   * - SD2
     - high
     - Tie-broken survivors are not associative. At BLOCK 4 the window 0, 0 /
       16, 32 / 32, 64 / 0, -80 has two paths of equal cost, and the fold and
       a serial detector decide differently, so "every decision equals the
       serial decision" is false.
     - The invariant is stated on metrics: the decided path has the serial
       least window cost, and the decisions equal the serial ones where that
       least cost is reached by one path. Bracketing and tie order are fixed
       (`Interface <interface.rst>`__, sections 3.2 and 3.3), and the model
       follows them.
     - The fold proof at BLOCK 4 (``sd_formal``), the fold checker in the
       top-level tests at 8 lanes, ``sd2_all_equal``, ``sd2_tie_rich``, the
       model self-check's tie case and the span tree bench.
   * - SD3
     - medium
     - The error used "the set that produced the word's branch metrics", but
       only shadow and active sets exist. A commit while a word was in
       flight changed its error, and with a commit on every update the 2-bit
       tags aliased.
     - The word's 16 references travel with its adaptation samples to the
       error stage (`Interface <interface.rst>`__, section 6.4).
     - ``sd3_commit_consecutive``: commits on consecutive update words with
       adaptation on, the sets and accumulators compared through the
       register port. The adaptation checker's tag assertions.
   * - SD4
     - medium
     - Two merge levels per stage miss 3.012 ns at the slow corner, and the
       flip-flop budget was counted low.
     - One level per stage, latency 10 plus the tail cycle against a limit of
       12 (`Design <design.rst>`__, section 3).
     - ``sd4_latency`` at 320 and 32 lanes, ``make synth`` at 320 lanes
       and ``make pnr`` at 32 lanes (`Results <results.rst>`__, sections 3
       and 4).
   * - SD5
     - medium
     - Lanes r + j x LANES / 10 at 32 lanes never adapt lanes 15 and 31 and
       round differently in RTL and model. At 8 lanes two lanes count twice.
     - ``ADAPT_LANES`` is a parameter that divides ``LANES``, with the stride
       LANES / ADAPT_LANES (`Interface <interface.rst>`__, section 6.3).
     - ``sd5_adapt_lanes``, every rotation in turn, accumulators compared.
