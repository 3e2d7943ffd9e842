==========
 Lorca-EQ
==========

Lorca-EQ is a parallel PAM4 receive equalizer for one 53.125 GBd IM/DD
optical lane. It takes 160 seven-bit ADC samples per clock at 332.03 MHz and
returns 160 Gray-coded PAM4 symbols per clock. ``lq_eq_ffe`` contains a 15-tap
feed-forward equalizer and a slicer, and ``lq_eq_dfe`` adds a one-tap
look-ahead decision-feedback equalizer. Both adapt every tap and slicer level
by sign-error LMS, recover timing, monitor the equalized signal and bring
themselves up from cold. They are written in Verilog-2005 from one source and
have an APB3 register port.

1. Documents
============

The datasheet is made of the documents in the following table.

======================================  ============================================
Document                                Contents
======================================  ============================================
`Design <design.rst>`__                 architecture, number formats, pipeline,
                                        units, coefficient sets, power
`Interface <interface.rst>`__           ports, stream and APB timing, resets,
                                        register map and behaviour
`Channel model <channel.rst>`__         channel and PHY model, serial equalizer,
                                        fixed-coefficient runs
`Results <results.rst>`__               convergence, convergence curve,
                                        register toggles, layout and synthesis
`Verification <verification.rst>`__     models, harness, tests, proofs,
                                        netlist checks
`Design review <design_review.rst>`__   review findings and their coverage
`Known issues <known_issues.rst>`__     checks not run, open failures,
                                        limitations
======================================  ============================================

2. Reference
============

The polyphase FFE and the look-ahead DFE follow Efinger and Speidel, "A
Parallel Equalizer for High-Speed Electronic Dispersion Compensation",
section "Parallel Equalizer Architecture".

3. Release
==========

This datasheet describes version 1.1 (``VERSION`` minor 1), which follows
release 1.0. It gives h1 of ``lq_eq_dfe`` two fractional bits, keeps the FFE
tap after the main tap ungated in the adaptation commits of ``lq_eq_dfe``,
and makes the PRBS checker skip a word that left the port while ``EN`` was
0. The per-landing checks (lint, tests on both simulators, elaboration,
proofs, mutants and coverage, and the 20-lane convergence, reduced-swing and
toggle runs) pass on it, and every convergence and reduced-swing target at
160 lanes is met (`Results <results.rst>`__). The checks that were not run
again on it, and one surviving fault of the mutant table, are listed in
`Known issues <known_issues.rst>`__.
