==================
 Lorca-SD results
==================

1. Detection
============

The detection targets were measured by ``make sd_detect`` at 320 lanes and
by ``make sd_detect32`` at 32 lanes, on every stimulus and precoding case of
`Verification <verification.rst>`__, section 2, at the noise where the serial
detector reaches a symbol error rate of 1e-4. Errors are counted over 2^22
symbols after the first 2^20. The following table gives the noise of each
case and the error rates at 32 lanes. The ratio is the block's error rate
over the serial detector's on the same samples, against a limit of 1.25 with
the references frozen at the rounded true conditional means and 1.5 from the
reset references with adaptation on.

=========  =======  ======  =========  =========  ======  =========  ======
Stimulus   Precode  Sigma   Serial     Frozen     Ratio   Adaptive   Ratio
=========  =======  ======  =========  =========  ======  =========  ======
ideal      off      5.065   9.394e-5   1.078e-4   1.147   1.078e-4   1.147
ideal      on       5.278   9.727e-5   1.020e-4   1.049   1.059e-4   1.088
eye80      off      4.991   9.441e-5   1.025e-4   1.086   1.173e-4   1.242
eye80      on       4.994   9.537e-5   9.489e-5   0.995   9.918e-5   1.040
500m       off      1.105   9.060e-5   9.513e-5   1.050   9.203e-5   1.016
500m       on       1.185   9.584e-5   1.097e-4   1.144   1.040e-4   1.085
2km        off      0.063   1.766e-1   1.767e-1   1.001   1.797e-1   1.018
2km        on       0.063   1.044e-1   1.046e-1   1.002   1.065e-1   1.021
=========  =======  ======  =========  =========  ======  =========  ======

Sigma is in sample LSBs for the first two stimuli and in ADC LSBs ahead of
the FFE for the optical ones. Every case with an operating point meets both
targets at 32 lanes. On the 2 km stimulus the serial detector does not reach
1e-4 at any noise, so those rows have no operating point and are listed in
`Known issues <known_issues.rst>`__. In the ideal case without precoding the
frozen and adaptive runs give the same error count, because the adapted
references settle within one LSB of the grid, so its ratio of 1.147 comes
from the windowed decision itself.

The following table gives the ratios at 320 lanes, measured by ``make
sd_detect``.

=========  =======  ========  =========  ======  =========  ======
Stimulus   Precode  Serial    Frozen     Ratio   Adaptive   Ratio
=========  =======  ========  =========  ======  =========  ======
ideal      off      9.39e-5   1.078e-4   1.147   1.118e-4   1.190
ideal      on       9.73e-5   1.020e-4   1.049   1.025e-4   1.054
eye80      off      9.44e-5   1.025e-4   1.086   1.085e-4   1.149
eye80      on       9.54e-5   9.489e-5   0.995   9.394e-5   0.985
500m       off      9.06e-5   9.513e-5   1.050   9.131e-5   1.008
500m       on       9.58e-5   1.097e-4   1.144   1.054e-4   1.100
2km        off      1.77e-1   1.767e-1   1.001   1.797e-1   1.018
2km        on       1.04e-1   1.046e-1   1.002   1.060e-1   1.016
=========  =======  ========  =========  ======  =========  ======

The frozen runs give the same error counts as at 32 lanes, since each block's
window is the same whatever the lane count. The adaptive runs differ, because 320 lanes adapt
10 lanes of every 320-symbol word where 32 lanes adapt 8 of every 32, so the
references see ten times fewer updates per symbol. Every case with an
operating point meets both targets at 320 lanes too.

2. Latency and throughput
=========================

``sd4_latency`` measures 10 cycles from the input port to the decision port
at 32 lanes (``make sd_tb_test``) and at 320 lanes (``make test-full``), and
11 cycles counting the cycle in which the last half-block of a word waits for
the next word, against the limit of 12. A word is accepted in every cycle,
and every output word is compared with the model on continuous and gapped
streams.

3. Synthesis
============

``make synth SYNTH_TOPS=lq_sd`` synthesizes the block at 320 lanes with the
ASAP7 RVT slow-corner libraries and a clock of 3.011 ns. The results are
given in the following table.

=======================  ====================================================
Quantity                 Value
=======================  ====================================================
Cells                    1,503,680
Flip-flops               134,824
Cell area                192,125 um2
Setup slack              +65 ps (estimate with wires, clock tree and port
                         buffers)
Worst path               the PRBS checker's ``EN`` flag at the output of its
                         error count stage to the saturating 64-bit count
=======================  ====================================================

The span tree's level-1 sums take about 21 % of the gates and the 5,120
branch-metric squares about 18 %, by the synthesis tool's own count. The
full-size block is not laid out, so its slack remains an estimate (`Known
issues <known_issues.rst>`__).

4. Layout at 32 lanes
=====================

The block is placed and routed whole at LANES 32, BLOCK 32 and ADAPT_LANES 8
by ``make pnr`` (``make pnr PNR_TOPS=lq_sd`` for this block alone). This size
keeps the full 16-step span tree of the shipped block. The layout settings
are those of the equalizer (``syn/pnr/config.mk``), with the block's own size
and constraints (``syn/lq_sd.sdc``). The netlist is synthesized for the ASAP7
RVT cells at the slow corner and taken through the OpenROAD flow scripts to
a routed and filled layout. The core is filled to 50 %, and the die is a
square of 210.9 um.

4.1 Constraints
---------------

The clock is 3011 ps, the 3011.76 ps period of 332.03125 MHz taken down to
whole picoseconds, with an uncertainty of 60 ps for setup and 20 ps for hold.
Every input but ``clk`` and every output has a maximum delay of 752.75 ps (a
quarter of the period) and a minimum delay of 20 ps. ``rst_n`` is not timed
at the port, because it is released through the reset synchronizer, whose
two outputs are timed for recovery and removal. This false path is the only
timing exception. Timing is signed off after extraction at the slow (WC,
ASAP7 SS libraries) and the fast corner (BC, ASAP7 FF libraries).

4.2 Results
-----------

A layout passes when every net is routed, the router reports no DRC
violation and no setup or hold slack is negative at either corner. The
following table gives the results of ``make pnr PNR_TOPS=lq_sd``, which two
runs on the same RTL gave alike. Slacks are in ps. Cells are logic cells
without fill and tap cells, and the cells and registers after synthesis leave
out the reset synchronizer, which is synthesized alone.

=========================  ================
Figure                     ``lq_sd``, 32
=========================  ================
Cells after synthesis      162,608
Registers                  16,986
Cells after routing        181,227
Cell area (um2)            22,852.5
Setup slack, WC            462.2
Hold slack, WC             46.3
Setup slack, BC            976.5
Hold slack, BC             9.5
Router DRC violations      0
Unrouted nets              0
Synchronizer alone         proved
RTL to synthesized         proved
Synthesized to routed      proved
Netlist reset from X       pass
Netlist test               pass
=========================  ================

The latest path at WC runs from ``pwdata`` to the reference accumulators of
the adaptation, a write of a shadow reference behind the input delay. The
tightest hold paths at WC run between neighbouring stages of the
adaptation's delay line, which carries the samples and references of each
update word, and at BC from the survivors of the last tree level into the
decision unit's carry.

The routed netlist is checked against the RTL in the two steps of the
equalizer's flow, both with the equivalence tool's rule against pulses on
clock and clear nets (`Verification <verification.rst>`__, section 8). In
the second run the first step, the synthesized netlist against the RTL with
both cut at the reset synchronizer, took 43 s and 3.2 GB with three threads.
The synchronizer alone took under 1 s, and the routed against the
synthesized netlist 3 s. The netlist test is ``stream_random`` of the
top-level harness in the ``sd32`` configuration, run on the synthesized
netlist against the model.

5. Checks
=========

The checks gave the results in the following table. Every target but ``make
test-full`` is part of the per-landing checks.

=====================================  ====================  =================================
Check                                  Target                Result
=====================================  ====================  =================================
Lint, 320, 32 and 8 lanes              ``make lint``         clean, 5 illegal sizes refused
Elaboration, 320 and 32 lanes          ``make elab``         no latch, loop, undriven or
                                                             multiply driven net
Model self-check                       ``make test``         632 passed, 0 failed
Span tree bench, 32 and 8 lanes        ``make test``         16 passed, 0 failed
Serial detector check                  ``make test``         10 passed, 0 failed
Reset synchronizer bench               ``make test``         28 passed, 0 failed
Top-level tests, seeds 1 and 2         ``make test``         326 passed, 0 failed (54 or 55 per
                                                             seed at 40, 32 and 8 lanes)
Top-level tests at 320 lanes           ``make test-full``    10 passed, 0 failed (5 per seed)
Second simulator, 8 and 32 lanes       ``make test``         55 and 54 passed, 0 failed
Proofs, 8 lanes                        ``make formal``       ``tree``, ``tag``, ``fold``,
                                                             ``fold_path`` and ``fold_serial``
                                                             pass
Mutants M41 to M70                     ``make mutants``      28 killed, M45 and M58 waived as
                                                             equivalent
Line and branch coverage               ``make sd_coverage``  100 % and 100 %, 29 of 29 cover
                                                             points
=====================================  ====================  =================================
