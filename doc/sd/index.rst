==========
 Lorca-SD
==========

Lorca-SD is a maximum-likelihood 1+D sequence detector for one 200 Gb/s PAM4
lane at 106.25 GBd. It takes 320 eight-bit samples per clock at 332.03 MHz,
equalized to the 1+D target, and returns 320 Gray-coded PAM4 symbols per
clock. A 4-state trellis is reduced by min-plus matrix products over
half-blocks of 16 symbols and decided in windows of 64 symbols. Sixteen
reference levels adapt by sign-error LMS, and an optional decoder undoes a
1/(1+D) mod 4 transmit precoder. The block is written in Verilog-2005 with the
top module ``lq_sd`` and has an APB3 register port on its own clock.

1. Documents
============

The datasheet is made of the documents in the following table.

======================================  ============================================
Document                                Contents
======================================  ============================================
`Design <design.rst>`__                 architecture, number formats, pipeline,
                                        units, cost
`Interface <interface.rst>`__           ports, stream, detection arithmetic,
                                        adaptation, monitor, resets, register map
`Results <results.rst>`__               detection targets, latency, synthesis,
                                        layout
`Verification <verification.rst>`__     models, stimuli, tests, proofs, mutants,
                                        coverage, netlist checks
`Design review <design_review.rst>`__   review findings and their coverage
`Known issues <known_issues.rst>`__     checks not run, open failures,
                                        limitations
======================================  ============================================

2. Release
==========

This datasheet describes version 1.0 (``VERSION`` major 1, minor 0). At 320
lanes every detection target with an operating point is met and synthesis
meets the clock at the slow corner by its estimate. At 32 lanes the block is
laid out whole with every net routed, no router DRC violation and no
negative setup or hold slack at either corner, and its routed netlist is
proved equal to the RTL (`Results <results.rst>`__). The 2 km stimulus, which
has no operating point, the undecided serial-recursion proof and the checks
that were not run are listed in `Known issues <known_issues.rst>`__.

3. Register header
==================

Software sees the block through ``sw/lq_sd_regs.h``, generated from
``rtl/include/lq_sd_regmap.vh``.
