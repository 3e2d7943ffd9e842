===========
 Lorca-TIC
===========

Lorca-TIC is the background calibration engine of the receiver's
time-interleaved ADC. It watches the 160 seven-bit samples per clock that 16
sub-ADCs deliver at 332.03 MHz, estimates the offset, gain and sampling-time
mismatch of every sub-ADC from live traffic, and drives the PHY's offset,
gain and skew trim codes until the mismatches are gone. It adds nothing to
the data path. Once the sequencer reaches tracking, the engine samples one
word in 64, which is where its power drops. The block is written in
Verilog-2005 with the top module ``lq_tic`` and has an APB3 register port on
its own clock.

1. Documents
============

The datasheet is made of the documents in the following table.

======================================  ============================================
Document                                Contents
======================================  ============================================
`Design <design.rst>`__                 architecture, pipeline, unit boundaries,
                                        number formats, cost
`Interface <interface.rst>`__           ports, statistics, windows, sequencer,
                                        estimation and loop arithmetic, resets,
                                        register map
`Results <results.rst>`__               PHY model, theory check, acquisition,
                                        tracking, tracking power, run with the
                                        equalizer, synthesis
`Verification <verification.rst>`__     model, testbenches, tests, proofs and
                                        checkers, coverage, mutants
`Design review <design_review.rst>`__   review findings and their coverage
`Known issues <known_issues.rst>`__     checks not run, open failures,
                                        limitations
======================================  ============================================

2. Register header
==================

Software sees the block through ``sw/lq_tic_regs.h``, generated from
``rtl/include/lq_tic_regmap.vh``.
