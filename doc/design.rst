===================
 Lorca-EQ design
===================

1. Overview
===========

Lorca-EQ is a parallel PAM4 receive equalizer for one 53.125 GBd IM/DD
optical lane. One clock of 332.03 MHz carries one word of 160 symbols, so
every unit processes a whole word in each cycle and the datapath never stalls.
Samples arrive as 7-bit ADC codes and leave as 2-bit Gray-coded symbols.

Two variants are built from one core module (``lq_core``) with the parameter
``DFE``. ``lq_eq_ffe`` contains a 15-tap feed-forward equalizer (FFE) and a
three-threshold slicer, for 500 m reach at the lowest power. ``lq_eq_dfe``
replaces the slicer with a one-tap look-ahead decision-feedback equalizer
(DFE), for 2 km. The number of lanes is the parameter ``LANES`` (160 shipped,
20 for place and route), which must be ten times a power of two and at least
20. Any other value stops elaboration in both tops.

The datapath is a straight pipeline of ingress, polyphase FFE, decision stage
and output mapping. The coefficient-set unit feeds the FFE and the decision
stage with one active set per word. Adaptation, timing recovery and the monitor
take copies of the stream and never stall it. Adaptation reads the trimmed
samples and the decisions of ten rotating lanes and commits new sets through
the coefficient-set unit. Timing recovery turns its timing tokens into
``phase_code``. The monitor measures error power, a histogram and PRBS31
errors on the decisions. The sequencer drives the bring-up steps, and the
register file connects every unit to the APB3 port, which runs on the datapath
clock.

.. code-block:: text

                 +------------+    +----------+    +--------------+    +--------+
   adc_valid --->| lq_ingress |--->|  lq_ffe  |--->|  lq_slicer   |--->| lq_out |---> dec_valid
   adc_data  --->|   I1, I2   |    |    F1    |    |  S1 (FFE)    |    |   O1   |---> dec_data
                 |  trim, LOS |    | 15 taps  |    |   or lq_dfe  |    |  Gray  |
                 +------------+    +----------+    | D1-D4 (DFE)  |    +--------+
                   |       ^            ^          +--------------+         |
           los <---+       |            | active          | y_hat, levels   | output word
                   |       |            | set             v                 v
                   |       |       +----------+    +--------------+    +------------+
                   |       |       | lq_coef  |<---|   lq_adapt   |--->| lq_monitor |
                   |       |       +----------+    +--------------+    +------------+
                   |       |       shadow, commit     ^        | timing tokens
                   |       v calibration              |        v
                   | +-----------+                    |  +-----------+
                   +>|  lq_seq   |--------------------+->| lq_timing |---> phase_code
                     +-----------+  run, halt            +-----------+
                 +--------------------------------------------------------------+
   APB3 <------->|  lq_regs, lq_regs_adapt, lq_regs_mon: registers, IRQ         |---> irq
                 +--------------------------------------------------------------+

The following table lists the units.

==============  ==================  ===============================================
Unit            Module              Function
==============  ==================  ===============================================
Ingress         ``lq_ingress``      input register, offset trim and calibration,
                                    saturation count, loss of signal
FFE             ``lq_ffe``          15-tap polyphase FFE with gated operands
Coefficients    ``lq_coef``         shadow and active sets, commit, tags, gating
Slicer          ``lq_slicer``       PAM4 slicer (``lq_eq_ffe``)
DFE             ``lq_dfe``          look-ahead DFE with carry (``lq_eq_dfe``)
Output          ``lq_out``          Gray map and output register
Adaptation      ``lq_adapt``        sign-error updates of taps, h1, levels and
                                    thresholds, commits, gate release, timing
                                    tokens
Timing          ``lq_timing``       Mueller-Muller detector, loop and phase code
Monitor         ``lq_monitor``      error power, histogram, PRBS31 checker
Sequencer       ``lq_seq``          bring-up steps and the effective controls
Registers       ``lq_regs``,        APB3 slave, register file, interrupts, and the
                ``lq_regs_adapt``,  adaptation, timing, monitor and sequencer
                ``lq_regs_mon``     registers on an internal register bus
Reset           ``lq_reset_sync``   two-flop reset synchronizer with a
                                    synchronous software entry
Counting        ``lq_popcount``     pipelined population count, shared by the
                                    saturation, loss-of-signal and PRBS counts
Core, tops      ``lq_core``,        unit instances, reset tree, variant wrappers
                ``lq_eq_ffe``,
                ``lq_eq_dfe``
==============  ==================  ===============================================

2. Number formats
=================

Every number that crosses a unit boundary has the format given in the
following table. The constants are defined in ``rtl/include/lq_defs.vh``.

====================  ============================================================
Quantity              Format
====================  ============================================================
ADC sample            7-bit two's complement, -64 to +63 (both ends full scale)
Offset trim           7-bit signed per sub-ADC, in ADC LSBs
Trimmed sample x      sat7(raw - trim), -64 to +63
FFE coefficient c     9-bit signed, 7 fractional bits, unity 128
FFE output z          10-bit signed, 1/8 ADC LSB, -512 to +511
DFE tap h1            11-bit signed, 2 fractional bits (``LQ_H1_FRAC``), z LSBs
                      per unit symbol
Thresholds T0 to T2   10-bit signed, z LSBs
Adjusted thresholds   12-bit signed, z LSBs, T_j + ceil(h1 x A)
Corrected sample      12-bit signed, z LSBs, floor(z - h1 x A)
Decision              2-bit level index, 0 is the lowest level
Output symbol         Gray code, levels 0 to 3 map to 00, 01, 11, 10
Set tag               2-bit, commit count modulo 4
====================  ============================================================

Lane n of a word is the n-th symbol in time, so lane 0 is the earliest. The
sample of lane n is ``adc_data[7n+6:7n]`` and its symbol is
``dec_data[2n+1:2n]``, with bit 2n+1 sent first.

The stream index k counts the samples of valid words from the first valid word
after a datapath reset. The samples come from 16 interleaved sub-ADCs, and the
sample with index k belongs to sub-ADC k mod 16. With 160 lanes that is lane
n mod 16. For other lane counts an interleave phase counter, advanced by
LANES mod 16 on every valid word, supplies the sub-ADC of lane 0.

3. Pipeline and latency
=======================

Each stage in the following table is one register stage. Every stage has a
valid bit that is updated in every cycle, and its data registers load only
when the upstream valid bit is 1. There are no stalls and no backpressure.

=======  ================  ========================================================
Stage    Unit              Work
=======  ================  ========================================================
I1       ``lq_ingress``    input register
I2       ``lq_ingress``    trim, saturate, full-scale flags
F1       ``lq_ffe``        gated operands, whole tree, round, saturate to z,
                           history update
S1       ``lq_slicer``     level index per lane (``lq_eq_ffe``)
D1       ``lq_dfe``        12 comparisons per lane, one 4-entry map per lane
D2, D3   ``lq_dfe``        prefix composition of the maps
D4       ``lq_dfe``        resolve with the carry, update the carry
O1       ``lq_out``        Gray map, output register
=======  ================  ========================================================

The latency of each variant, from the cycle a word is on the ADC port to the
cycle its decisions are on the output port, is given in the following table.
The last P symbols of a word need pre-cursor samples of the next word and so
leave one word later. The second column counts that extra cycle on a
continuous stream.

=============  ===============  ====================  ===================
Variant        Port to port     With the P-symbol     Limit of the
               (cycles)         tail (cycles)         specification
=============  ===============  ====================  ===================
``lq_eq_ffe``  5                6                     10
``lq_eq_dfe``  8                9                     16
=============  ===============  ====================  ===================

The FFE has no operand registers and its final adder sits in F1 (`Design
review <design_review.rst>`__, case S4), which saves one cycle in each
variant.

4. Units
========

4.1 Ingress
-----------

I1 registers ``adc_valid`` and ``adc_data``. I2 subtracts the trim of each
sample's sub-ADC, saturates the result to 7 bits and flags every raw code of
-64 or +63. The saturation counter adds the number of flagged samples of every
valid word and saturates at 2^32 - 1. The count of up to LANES flags is a
pipelined adder tree, so the counter trails the stream by a few cycles.

Loss of signal is judged over windows of ``LOS_WINDOW`` valid words. In each
window the unit counts the trimmed samples whose magnitude reaches
``LOS_LEVEL``. At the end of a window, ``los`` falls if the count is at least
``LOS_OFF`` and rises if it is below ``LOS_ON``. The two thresholds give
hysteresis. After a datapath reset ``los`` is 1.

The offset calibration engine runs for ``CAL_WORDS`` valid words and
estimates the mean of each sub-ADC, because the median of PAM4 traffic can lie
anywhere between the two inner levels. Every trimmed sample is added to a
22-bit signed accumulator of its sub-ADC and counted, and after each word that
brings the count to 2^CAL_SHIFT or more the trim moves by the rounded block
mean, saturating at -64 and 63, and both are cleared. A block mean below 3/4
LSB in magnitude leaves the trim alone, so that estimation noise does not move
the trim of a sub-ADC without offset. The dead band is tested with two signed
compares of four times the block sum against a limit of 3 x 2^CAL_SHIFT,
which is set at the start of the run. The first three words of a block are
still trimmed with the old value, which is small against the 1,640 words of a
block at 160 lanes and the reset ``CAL_SHIFT``.

During a run the engine also sums the magnitudes of the trimmed samples of
lanes 0 to 15 over windows of 1,024 words and copies the rounded mean to
``CAL_AMPL``. The sum starts each window at 2^11, so its top nine bits are
already rounded and the copy needs no adder. A strobe in the first idle cycle
after a run that wrote ``CAL_AMPL`` tells adaptation that a seed can be made.

4.2 Polyphase FFE
-----------------

The FFE is the polyphase form of a serial 15-tap equalizer given by Efinger
and Speidel, "A Parallel Equalizer for High-Speed Electronic Dispersion
Compensation", section "Parallel Equalizer Architecture", for M = LANES
streams. Because M is larger than the number of taps, output lane n takes tap
i from lane n - i of the current word or, where n < i, from the previous
word. The previous word's last 14 trimmed samples are kept in a 98-bit
history register, which is the delay line carried across clock boundaries. It
loads only on valid words and is cleared by the datapath reset.

Lane n forms S_n = sum of c_i * x[n + 14 - i] over the taps i = 0 to 14,
where x[0] to x[13] are the history and x[14 + n] is lane n of the current
word, and z_n = sat10((S_n + 8) >>> 4). The main tap is c_P, so the taps
0 to P - 1 are pre-cursors. P is 1 to 4.

Each coefficient is recoded into five radix-4 Booth digits once per set,
ahead of the edge that loads the set. The FFE reads the set that the
coefficient-set unit loads next (``coef_next_coefs``, ``coef_next_gated``)
and its load strobe (``coef_load``). It recodes that set, compresses the
negate bits and the sign-correction constant to two rows, and registers the
digits, the two rows and the operand enables on the edge that also loads the
active set. The recoded set is held in one copy per 20 lanes. Each select
therefore leaves a register that serves at most 20 lanes, and all copies
switch on the same edge. The copies have no reset, because the cold start
loads them on every edge of the datapath reset and on the first edge after it.

Every lane builds the partial products of its 15 taps, compresses them in one
carry-save tree, adds the final pair, rounds half up and saturates. The whole
computation is one stage that ends in the 10-bit z register of the lane. Each
(lane, tap) sample operand passes an AND gate that forces it to zero while the
tap is gated, so a gated tap's partial products and its part of the tree stop
toggling.

4.3 Slicer
----------

In ``lq_eq_ffe`` the slicer registers, for each lane, the level index equal to
the number of thresholds T_j (j = 0 to 2) with z >= T_j. It uses the
thresholds of the word's own coefficient set.

4.4 Look-ahead DFE
------------------

The DFE of ``lq_eq_dfe`` uses the look-ahead form with multiplexer selection
of the same reference. For lane n the decision depends on the previous
decision s through the thresholds T_j + h1 * A[s], with A = {-3, -1, +1, +3}.
h1 has two fractional bits, because at 10 dB below the nominal swing it is
only about 8 z LSB on the 2 km channel, and a whole LSB would be 12 % of it.
z is an integer, so z >= T_j + h1 * A[s] holds exactly when z >= adj[s][j]
with adj[s][j] = T_j + ceil(h1 * A[s]). The 12 adjusted thresholds are
rounded up in this way once per coefficient set, not per lane, and the lane
comparators stay 12 bits wide.

At D1 each lane compares z with the 12 adjusted thresholds and registers a
map f_n of four 2-bit entries, where f_n(s) is the number of j with
z >= adj[s][j]. D2 and D3 form the prefix compositions
f_n o f_(n-1) o ... o f_0 in a parallel-prefix network with at most four
levels per stage. Each composition step is a 4:1 multiplexer per entry. At
D4 every lane resolves its decision from the carry, which is the last lane's
decision of the previous valid word, and the carry is updated. The carry loop
is one 4:1 multiplexer of 2 bits, so it closes in one cycle at any lane count.
The carry is 0 after a datapath reset.

The DFE also forms the corrected sample y_hat = floor(z - h1 * A[previous
decision]) = z - ceil(h1 * A[previous decision]) for ten rotating lanes and
one monitor lane, for adaptation and the monitor. The levels are integers, so
the sign of y_hat - L is that of the unrounded error. The four offsets
ceil(h1 * A[s]) come with the word's set, which holds ceil(h1), floor(h1),
ceil(3 h1) and floor(3 h1) (section 5). The DFE carries them from D1 to D4
beside the picked lanes' z values, and no rounding is done in the DFE.

4.5 Output
----------

O1 maps each level index to its Gray code and registers ``dec_valid`` and
``dec_data``.

4.6 Timing recovery and sequencer
---------------------------------

The Mueller-Muller sum of a timing token is formed in the cycle after the
decision stage, and the detector bias is added in the same cycle. The bias is
``TIMING_BIAS`` times ``CAL_AMPL.AMPL`` (128 before the first measurement),
shifted right by 7. Both operands are registers, so the 12 x 10 product is
formed beside the detector terms and the loop cycle only sees a 15-bit
detector output. The reset value of ``TIMING_BIAS`` is the parameter
``TIMING_BIAS_RESET`` of each top, passed through ``lq_core`` to
``lq_regs_adapt``. The sequencer gates the bias to 0 until part-way through
the FFE step, by a compare of the step's word count with ``SEQ_LEN_FFE``
shifted right by 1 (``lq_eq_ffe``) or 3 (``lq_eq_dfe``), which runs beside the
product. Before that point the bias still acts while it points toward code
64, where it cannot carry the loop toward a rail.

The sequencer enables the FFE and h1 groups together from the FFE step on, so
that h1 and not the first post-cursor tap takes the first post-cursor of the
channel.

5. Coefficient sets and commit
==============================

A coefficient set contains the 15 FFE coefficients, 15 gate flags, h1
(``lq_eq_dfe`` only), the thresholds T0 to T2, and the four h1 offsets and 12
adjusted thresholds derived from them. The offsets ceil(h1), floor(h1),
ceil(3 h1) and floor(3 h1) are formed once, from the shadow h1 at the
acceptance of a commit, and both the adjusted thresholds and the DFE's
corrected samples use them. Software writes the shadow set over APB. The active set is
the set used by the datapath, and it changes only by a commit.

After every datapath reset the cold start is loaded into both sets: the main
tap at unity at the position P given by ``MAIN_POS``, all other
coefficients and h1 at zero, the thresholds from ``THRESH_INIT0`` to
``THRESH_INIT2``, and no tap gated. P is latched at that point, so a later
write to ``MAIN_POS`` applies at the next cold start.

A commit is requested by software (``CMD.COMMIT``) and attached to one valid
word. At acceptance the gate flags are evaluated from the shadow set. When
gating is enabled, a non-main tap whose shadow coefficient magnitude is below
``GATE_THRESH``, or that is already gated in the shadow set, is gated. The
pending set is the shadow set with gated coefficients forced to zero. It is
applied to the first valid word that is on the ADC port in the access cycle of
the command or later, and to every word after it. Shadow writes and further
commits are refused while a commit is pending, so the applied set is exactly
the shadow set at acceptance. Loss of signal does not block a software
commit.

Each word carries the 2-bit tag of its set from F1 on, and each stage keeps
its own copy of the set fields it reads, with their tag. Every lane of a stage
therefore switches set on the same clock edge, and commits may come on
consecutive words. Bound assertions check at every stage that reads a set
field that the field's tag equals the word's tag, so no output word mixes two
sets. The exact rules are given in `Interface <interface.rst>`__.

5.1 Adaptation and the coefficient sets
---------------------------------------

The following rules decide how adaptation meets the coefficient sets.

- Loss of signal blocks only the commits of adaptation. An adaptation commit
  requested in the cycle in which loss of signal is seen is dropped, and the
  active set stays at the last committed set.
- Every software write to a shadow coefficient, to h1 or to a threshold also
  loads the matching accumulator, with the value in its top bits and zeros
  below. Adaptation therefore continues from the set that software wrote, and
  its next commit does not return to the cold start.
- After a calibration run that wrote ``CAL_AMPL``, the level and threshold
  accumulators are seeded with the PAM4 levels of the measured amplitude when
  ``ADAPT_CTRL.SEED`` is 1 and adaptation is stopped. The seed values take one
  adder and a saturation from the ``CAL_AMPL`` register and enter through the
  load input of the accumulators, so they stay off the update adders. A
  threshold write in the same cycle wins over the seed of its accumulator.
- In tracking, gated taps are un-gated every ``GATE_PERIOD`` commits and
  adapt for ``GATE_LENGTH`` updates, and the next commit evaluates them
  again. A tap whose best value has grown with a drifting channel is
  therefore restored without loss of signal or software action.
- In ``lq_eq_dfe`` adaptation commits never gate tap P + 1. That tap and h1
  share the first post-cursor, and with the tap gated at 0 the small h1 of a
  low swing is left to cancel it alone. Software commits gate the tap as
  any other.

6. Power
========

The design saves power in tracking by stopping activity rather than by
clock gating in RTL. Register enables are written in the RTL, and clock
gating is left to synthesis.

- A gated tap's operands are forced to zero ahead of the tree, so its partial
  products and compressors hold still.
- The FFE keeps about 10 register bits per lane (z) plus the 98-bit
  history, because it has no operand or partial-sum registers. Gated taps thus
  reduce the FFE's combinational activity, and its few register bits toggle
  only with z. The recoded copies of the active set (2,224 bits at 160
  lanes) load only when a set is applied.
- In tracking only every 64th valid word carries adaptation and timing
  tokens, so the capture ring, gradients and accumulators of both units
  change on those words only.

With these measures the register toggles of the FFE and adaptation in
tracking are about 53 % of those in acquisition on the same traffic
(`Results <results.rst>`__, section 5), against the limit of 60 %. Nearly
all of the tracking activity is the z registers of the FFE, which follow the
data whatever the number of gated taps.

7. Implementation
=================

The block has one clock. The reference flow targets ASAP7 at 332.03 MHz
(3.012 ns), the symbol rate divided by 160. The critical stage is F1, in which
the partial products, tree, final adder, rounding and saturation share one
cycle. The stage starts at registers: the I2 samples and the recoded copies of
the active set. Each copy drives at most 20 lanes, which keeps the coefficient
fanout out of the path.

Synthesis runs at LANES = 160 (``make synth``) and meets the clock by the
estimate of the synthesis tool for both variants, with the capture ring built
from registers. Place and route runs at the reduced size LANES = 20 from the
same configuration and constraints (``make pnr``), with the results in
`Results <results.rst>`__, section 7. The design contains no RAM macro and
no clock gate cell. The
asynchronous reset is released through one ``lq_reset_sync``, the only
synchronizer, which gives the reset of the register file and that of the
datapath. A single first flip-flop decides the release edge for both, so the
two parts leave reset on the same edge whatever the timing of ``rst_n``.
``CTRL.DP_RESET`` enters the datapath reset as data, so every asynchronous
clear in the block comes from ``rst_n`` through the synchronizer, whose
outputs reach the clear pins through one inverter, and no other logic drives
a clear pin.
