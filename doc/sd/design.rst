===================
 Lorca-SD design
===================

1. Overview
===========

Lorca-SD (``lq_sd``) is a maximum-likelihood sequence detector for one
200 Gb/s PAM4 lane at 106.25 GBd whose samples have been equalized to a 1+D
partial-response target. It runs on the same 332.03 MHz clock as Lorca-EQ,
so one word carries 320 symbols, and every unit handles a whole word in each
cycle with no stall. It is a block of its own, with its own clock, reset and
APB3 register port, and it shares with the equalizer only the reset
synchronizer and the PRBS31 checker.

The detector follows a 4-state trellis whose state is the previous symbol.
Each transition (p, c) has a reference level r[p][c], the expected sample.
Sixteen references are held as a set, so the same detector covers 1+D, 1+aD
and unequal level spacing. The references start from an ideal 1+D grid and
are adapted by sign-error LMS on a rotating subset of lanes.

Parallel detection uses min-plus matrix products. The metrics of a span of
steps form a 4 by 4 matrix whose entry [s][e] is the best path metric from
state s before the span to state e at its end, with the survivor symbols
between them. Two adjacent spans combine by a min-plus product, which is
associative, so a half-block of 16 steps is reduced by a four-level tree in
four cycles instead of a 16-step chain. This is the composition of per-lane
state maps by an associative operator that the equalizer's look-ahead DFE
uses, applied to path metrics instead of decisions (Efinger and Speidel, "A
Parallel Equalizer for High-Speed Electronic Dispersion Compensation",
section "Parallel Equalizer Architecture").

.. code-block:: text

               +-----------+   +-----------+   +-------------+   +--------+
   in_valid -->| lq_sd_    |-->| lq_sd_    |-->| lq_sd_      |-->| lq_sd_ |--> dec_valid
   in_data  -->| metric    |   | tree      |   | decide      |   | out    |--> dec_data
               | I1, M1    |   | T1 - T4   |   | F1, F2, C1  |   | O1     |
               +-----------+   +-----------+   +-------------+   +--------+
                  ^     | samples                    | decisions      |
      active set  |     v                            v                v
               +-------------------------------------------+   +-------------+
   hold ------>| lq_sd_adapt: errors, LMS, sets, commits   |-->| lq_sd_      |
               +-------------------------------------------+   | monitor     |
                                  ^                            +-------------+
               +------------------------------------------------------------+
   APB3 <----->| lq_sd_regs: register file, commands, status                |
               +------------------------------------------------------------+

The units are listed in the following table.

==============  ===================  ===========================================
Unit            Module               Function
==============  ===================  ===========================================
Branch metrics  ``lq_sd_metric``     input register, 16 branch metrics per lane
                                     from per-group registered copies of the
                                     active set
Span tree       ``lq_sd_tree``       min-plus tree over each half-block, with
                                     survivors, one level per stage
Decision        ``lq_sd_decide``     window fold, final choice, survivor
                                     selection, carry into the next word
Output          ``lq_sd_out``        precoding decode with its carry, Gray map,
                                     output register
Adaptation      ``lq_sd_adapt``      errors, sign-error LMS, accumulators,
                                     shadow and active sets, commits, tags
Monitor         ``lq_sd_monitor``    error power with a window snapshot, PRBS31
                                     checker
Registers       ``lq_sd_regs``       APB3 slave and register file
==============  ===================  ===========================================

The parameters are ``LANES`` (320 shipped), ``BLOCK`` (32) and
``ADAPT_LANES`` (10), with the rules of `Interface <interface.rst>`__,
section 1. The exact arithmetic of detection, adaptation and the monitor is
given once, in that document, sections 3, 6 and 7.

2. Number formats
=================

The formats that cross unit boundaries are listed in the following table. They
are fixed in ``rtl/include/lq_sd_defs.vh``.

======================  =======================================================
Quantity                Format
======================  =======================================================
Sample                  8-bit two's complement, nominal outer 1+D levels
                        near +-96
Reference               8-bit two's complement, sample LSBs
Branch metric           7 bits, min(floor((y - r)^2 / 16), 127)
Span metric, 2^l steps  7 + l bits, 11 bits for a half-block at BLOCK 32
Span survivor           2^l - 1 symbols of 2 bits, earliest in the low bits
Fold sums u, v          12 bits, u + v 13 bits at BLOCK 32
Error                   9-bit two's complement
Accumulator             20 bits, reference in bits [19:12]
Set tag                 2 bits, commits modulo 4
Decision                2-bit level index, Gray map 00, 01, 11, 10
======================  =======================================================

The squared metric is clipped at 127, where the difference reaches 46 LSB,
about one and a half level spacings of the 1+D grid. A competing path that
differs by one level spacing (32 LSB) therefore keeps its full metric at the
noise of the detection targets, while the clip bounds the metric width. Metric
widths grow by one bit per tree level and need no normalization, because
every metric restarts from the branch metrics of its own window.

3. Pipeline and latency
=======================

Every stage is one register stage. The stages are listed in the following
table, for a word accepted on the port in cycle t.

=======  ==============  ============================================  ========
Stage    Unit            Work                                          Cycle
=======  ==============  ============================================  ========
I1       Branch metrics  input register, set copies loaded             t + 1
M1       Branch metrics  16 branch metrics per lane                    t + 2
T1..T4   Span tree       one min-plus level per stage                  t + 3..6
F1       Decision        alpha and beta, carry read and loaded         t + 7
F2       Decision        u and v with their survivors                  t + 8
C1       Decision        m*, survivor selection                        t + 9
O1       Output          precoding decode, Gray map, output register   t + 10
=======  ==============  ============================================  ========

The latency is L = 6 + log2(BLOCK / 2) cycles, 10 at BLOCK 32, plus the
cycle in which the last half-block of a word waits for the next word: 11
cycles against the limit of 12. A merge level is an add, a 4-way minimum of
metrics of up to 13 bits and a one-hot select onto about 40 metric and
survivor bits. At the slow ASAP7 corner that is about 1.9 ns, so one level
per stage is used (design review, case SD4).

The carry of the previous word's last two half-blocks is loaded as each valid
word enters F1, and the word that enters F1 reads the carry as it stood
before. Block 0 of that word takes its first half Y from the carry into the
F1 register, so F2 and C1 never read the carry again (design review, case
SD1).

4. Units
========

4.1 Branch metrics
------------------

The input register takes the port word. The active set is held in registered
copies, one for every group of 32 lanes, which load on the edge that accepts
the first word of a new set, so a word's 16 metrics per lane come from one
set and the set's fan-out is bounded. The metric is computed from the magnitude of
the difference, clipped at 46, with a 6 by 6-bit square and a shift instead
of a full multiplier.

4.2 Span tree
-------------

Each level pairs the span matrices of the level below in the fixed bracketing
of the interface, section 3.2. One product forms 64 sums, 16 minimums of four
with the lowest index on ties, and selects the survivor of each entry by the
winning middle state. At 320 lanes the tree holds 300 products per word.

4.3 Decision
------------

F1 forms alpha from the warm-up and beta from the tail of every block, and
loads the carry. Of h(2K - 2) the carry keeps only the four column minimums,
which are all that alpha reads of it. F2 forms u with s_u from alpha and Y, and v with e_v from Z
and beta. C1 chooses m* and selects the block's survivors. Every block reads
half-blocks that the tree computes anyway for its neighbours, so nothing in a
word waits for a later word.

4.4 Output
----------

The output unit applies the optional precoding decode, carrying the raw
decision of the last lane into the next valid word, and maps levels to Gray
code in the output register.

4.5 Adaptation
--------------

The update decision, its step and the lane rotation are taken when the word
is accepted. The samples of the word's adaptation lanes and the word's 16
active references wait in a delay line until the decisions arrive, so a
commit while the word is in flight does not change its error (design review,
case SD3). The error stage forms e = y - r for each lane, the gradient stage
sums the signs per transition, and the accumulator stage adds them with
saturation. The shadow set is the top 8 bits of the accumulators. A commit is
attached to a valid input word, and the set copies of the branch metric unit
load on the edge that accepts it.

4.6 Monitor
-----------

The error power unit squares the errors of the adaptation lanes of every
word, sums them over a window of 2^ERR_WINDOW words and takes a snapshot at
the window's end. The PRBS31 checker is the equalizer's, instantiated with
320 lanes on the output port.

4.7 Registers and resets
------------------------

The register file follows the equalizer's conventions: zero wait states,
``pslverr`` for unmapped addresses, read-only writes and refused commands,
and ``pready`` held low while the synchronized ``rst_n`` is asserted. The
register file and the datapath take the two outputs of one reset
synchronizer, whose single first flip-flop decides the release edge of both.
The soft datapath reset enters it as data, so ``rst_n`` alone drives every
asynchronous clear. The reference sets and accumulators take
``rst_n`` only and load the grid synchronously while the datapath reset is
active, so that the grid can follow ``REF_UNIT``.

5. Cost
=======

The tree does one 4 by 4 min-plus product per step, about four
add-compare-select operations per symbol, four times a serial detector, in
exchange for a depth of four levels instead of a chain of 2 x BLOCK steps.
The estimate at 320 lanes is 0.8 to 1.1 million cells and about 120,000
flip-flops, most of them in the branch metric register and the tree. The
design has no RAM. The measured figures are in `Results <results.rst>`__.
