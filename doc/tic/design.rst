====================
 Lorca-TIC design
====================

1. Architecture
===============

Lorca-TIC watches the ADC bus of the receiver and drives the PHY's offset,
gain and skew trims of every sub-ADC. It corrects nothing in the data path.
Per-sub-ADC statistics are summed over a window of sampled words, turned
into one error per sub-ADC and trim at the end of the window, integrated in
a loop accumulator and passed to the trim port as a code, limited in rate
and range. After every update the engine waits until the PHY has settled
before it samples again, so no window mixes two sets of codes. The
interface, the arithmetic and every timing rule are given in the `Interface
<interface.rst>`__.

The units are listed in the following table.

===================  ===========================================================
Module               Function
===================  ===========================================================
``lq_tic_stats``     input register on sampled words, per-lane magnitudes and
                     differences, per-sub-ADC sum trees, window sums, snapshot
``lq_tic_estimate``  normalized means, low-signal check, offset, gain and skew
                     errors, one sub-ADC per cycle
``lq_tic_loop``      loop accumulators, steps, common part, limits, codes with
                     rate limit and hysteresis, rails
``lq_tic_trim``      code registers on the trim ports, code writes
``lq_tic_seq``       window state, sampling and decimation, phases, settle
                     count, update timing, lock, counts
``lq_tic_regs``      APB3 slave, register file, interrupts
``lq_tic``           top, reset synchronizer, size check
===================  ===========================================================

The reset synchronizer ``lq_reset_sync`` is shared with the other Lorca
blocks. Its first output releases the register file, the codes and the loop
accumulators from ``rst_n``. Its second output also takes ``CTRL.SOFT_RESET``
and its next value as data, so that the soft reset reaches the statistics,
estimation, loop update logic and sequencer in the cycle after the write and
releases them two edges after the bit is cleared. One first flip-flop decides
the release edge of both outputs, so the register file and the engine leave
a pin reset on the same edge.

2. Pipeline
===========

A word at the port in cycle t is sampled or not in that same cycle, from the
window state, the decimation count, ``hold`` and whether a word was accepted
in cycle t - 1. The stages of the statistics are given in the following
table.

=======  =========  ===========================================================
Stage    Cycle      Work
=======  =========  ===========================================================
I1       t          input register, loaded on sampled words only
L1       t + 1      abs(x), abs(x - x_prev) and the full-scale flag per lane
T1, T2   t + 2, 3   per-sub-ADC sum trees of the four statistics
A1       t + 4      window sums, and at the last word the snapshot
=======  =========  ===========================================================

The last sample of every accepted word is kept in a register for lane 0 of
the next word. Every other register of the statistics loads only when a
sampled word reaches it, so in tracking it holds its value on all but one
word in ``DECIMATE``.

Estimation starts from the snapshot in cycle t + 5. A first pass over the
sub-ADCs forms the normalized means with one barrel shifter and sums m2 and
m3. A second pass forms eO, eG and the pair statistic P with one pipelined
multiplier, and eT as the difference of neighbouring pair statistics. The
errors leave as a stream, one sub-ADC per cycle, to the loops, which form the
updates with one shifter per trim and add up the common parts. The
accumulators and codes of all sub-ADCs change together: the accumulators in
cycle t + T_U - 1 and the codes in cycle t + T_U. A new snapshot restarts the
error stream at sub-ADC 0, and the loops restart their common-part sums with
it, which happens only after a cancelled update, when the next window can end
before the stream of the cancelled one.

3. Unit boundaries
==================

The signals between the statistics and estimation on one side and the
control units on the other are fixed here. The signals among the control
units are private to them.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Width
     - Meaning
   * - ``seq_sample``
     - 1
     - from ``lq_tic_seq``: the word at the port in this cycle is sampled
       (combinational from the window state, ``adc_valid``, ``hold`` and the
       previous cycle's acceptance)
   * - ``seq_last``
     - 1
     - from ``lq_tic_seq``, with ``seq_sample``: the word is the window's
       last
   * - ``seq_discard``
     - 1
     - from ``lq_tic_seq``: drop the window in progress, every word sampled
       before this cycle included, also those still in the pipeline
   * - ``seq_win_log``
     - 5
     - from ``lq_tic_seq``: ``WINDOW`` latched for the window, steady from
       its first cycle to the end of its ESTIMATE state
   * - ``stat_s1``, ``stat_s2``, ``stat_s3``, ``stat_fs``
     - SUBADCS x STAT_W
     - from ``lq_tic_stats``: the snapshot, sub-ADC k in slice k, S1 signed
   * - ``stat_snap``
     - 1
     - from ``lq_tic_stats``: 1 in the first cycle (t + 5) that the
       snapshot holds a new window
   * - ``est_valid``
     - 1
     - from ``lq_tic_estimate``: one sub-ADC's errors this cycle
   * - ``est_index``
     - Q
     - the sub-ADC, 0 to SUBADCS - 1 in ascending order
   * - ``est_err_offset``
     - 17
     - eO[k], signed
   * - ``est_err_gain``
     - 16
     - eG[k], signed
   * - ``est_sign_skew``
     - 2
     - sgn(eT[k]) as 01 (+1), 11 (-1) or 00 (0)
   * - ``est_low_signal``
     - 1
     - mean2 < 16 x ``LOS_LEVEL``, steady while ``est_valid`` is 1
   * - ``est_last``
     - 1
     - with ``est_valid``: the last sub-ADC, no later than cycle
       t + 2 x SUBADCS + 16

4. Number formats
=================

The formats that cross unit boundaries are given in the following table.
Their constants are in ``rtl/include/lq_tic_defs.vh``.

====================  ================  ======================================
Quantity              Format            Note
====================  ================  ======================================
sample                7 bits signed     -64 to +63
window sum            STAT_W bits       8 + ceil(log2 N) + 16, 28 in the
                                        shipped block, S1 signed
m1, m2, m3            16 s, 15, 16      means x 256 x N / 2^G
eO, eG                17 s, 16 s
P, eT                 33 s, 34 s        only the sign of eT is used
update                21 bits signed    after saturation
loop accumulator      19 bits signed    code in [18:12], -63 to +63
code                  7 bits signed     -63 to +63
====================  ================  ======================================

5. Cost
=======

The block has no RAM. The bulk of the logic is the per-lane stage (320
absolute values and the full-scale flags at 160 lanes) and the 64 sum trees
of 10 leaves. The planning estimate was 30,000 to 50,000 cells and 8,000 to
10,000 flip-flops. The registers listed above already come to about 9,500
(input register 1,120, per-lane stage 2,400, tree stages 1,150, window sums
and snapshot 3,600, accumulators and codes 1,250) before the update slots,
estimation, sequencer and register file, and synthesis at 160 lanes gives
59,729 cells and 11,235 flip-flops (`Results <results.rst>`__). Layout runs
the whole block at 160 lanes if synthesis gives fewer than 40,000 cells, and
at 32 lanes otherwise, so its size is 32 lanes.
