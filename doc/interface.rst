======================
 Lorca-EQ interface
======================

1. Ports
========

Both variants have the same ports, listed in the following table. All inputs
are sampled and all outputs change on the rising edge of ``clk``, except the
asynchronous assertion of ``rst_n``. LANES is 160 in the shipped block.

==============  =====  ==========  ===========================================
Port            Dir    Width       Function
==============  =====  ==========  ===========================================
``clk``         in     1           clock, 332.03 MHz
``rst_n``       in     1           asynchronous reset, active low
``adc_valid``   in     1           ``adc_data`` holds a word
``adc_data``    in     LANES x 7   samples, lane n at [7n+6:7n]
``dec_valid``   out    1           ``dec_data`` holds a word
``dec_data``    out    LANES x 2   Gray symbols, lane n at [2n+1:2n]
``phase_code``  out    7           interpolator phase, 64 (timing recovery
                                   is not built)
``los``         out    1           loss of signal
``irq``         out    1           interrupt, active high
``paddr``       in     12          APB byte address
``psel``        in     1           APB select
``penable``     in     1           APB enable
``pwrite``      in     1           APB write
``pwdata``      in     32          APB write data
``prdata``      out    32          APB read data
``pready``      out    1           APB ready
``pslverr``     out    1           APB error
==============  =====  ==========  ===========================================

Cycles are counted on ``clk``. An action "in cycle c" is sampled at the
rising edge that ends cycle c, and a register written in cycle c holds its
new value from cycle c + 1.

2. Sample stream
================

2.1 Words and latency
---------------------

A word is accepted in every cycle in which ``adc_valid`` is 1 and the datapath
is out of reset. Lane 0 is the earliest sample, and the symbol of lane n
is ``dec_data[2n+1:2n]`` with bit 2n+1 sent first. The stream has no
backpressure.

A word accepted in cycle t gives exactly one output word, with ``dec_valid``
at 1, in cycle t + 5 in ``lq_eq_ffe`` and t + 8 in ``lq_eq_dfe``. Output words
leave in the order of the input words, and ``dec_valid`` is 0 in every other
cycle. The pattern of gaps in ``adc_valid`` therefore reappears on
``dec_valid`` unchanged, delayed by the latency.

2.2 Symbol alignment and the P-symbol tail
------------------------------------------

The output stream trails the input stream by P symbols, where P is the main
tap position (1 to 4). Counting valid words W from 0 after a datapath reset,
output lane n of word W is the decision on the input sample with stream
index LANES x W + n - P.

The last P samples of input word W are therefore decided in output word
W + 1, because their pre-cursor taps need samples of input word W + 1. On a
continuous stream this adds one cycle, so the latency from a sample to its
symbol is at most 6 cycles in ``lq_eq_ffe`` and 9 in ``lq_eq_dfe``. Around a
gap in ``adc_valid`` the last P decisions of a burst stay inside the block
until the next valid word arrives, and they leave with that word's output.
The history and the DFE carry advance only on valid words, so the output is
the equalization of the concatenated valid words, whatever the gaps.

In the first output word after a datapath reset, lanes 0 to P - 1 are
decisions on the cleared history (all samples 0) and carry no data.

2.3 Arithmetic
--------------

The datapath is bit-exact to the following definitions, which a model must
follow. Sub-ADC, trims and stream index are defined in `Design <design.rst>`__,
section 2.

- The trimmed sample is x = sat7(raw - trim[k mod 16]), saturating to -64
  and +63.
- The extended vector of a word holds in x[0] to x[13] the last 14 trimmed
  samples of the previous valid word (oldest first, 0 after a datapath
  reset) and in x[14 + n] the trimmed lane n of this word.
- The FFE forms S_n = sum of c_i * x[n + 14 - i] for i = 0 to 14, with
  c_i = 0 for a gated tap, and z_n = sat10((S_n + 8) >>> 4).
- The slicer of ``lq_eq_ffe`` gives level_n as the number of j in 0 to 2
  with z_n >= T_j.
- The DFE of ``lq_eq_dfe`` uses adj[s][j] = T_j + h1 * A[s] with
  A = {-3, -1, +1, +3}, computed exactly in 12 bits, and gives level_n as the
  number of j with z_n >= adj[level_(n-1)][j]. level_(-1) is the carry, which
  is the last lane's level of the previous valid word and 0 after a datapath
  reset.
- Levels 0, 1, 2 and 3 are sent as 00, 01, 11 and 10.

Each word is processed entirely with one coefficient set (section 6.2).

3. APB3 port
============

3.1 Transfers
-------------

The port is an APB3 slave with a 12-bit byte address and 32-bit data, clocked
by ``clk``. Outside reset ``pready`` is 1, so every transfer takes a setup
cycle and one access cycle. The access cycle is the cycle with ``psel``,
``penable`` and ``pready`` all at 1. ``prdata`` and ``pslverr`` are valid in
that cycle. A read returns the register value in the access cycle, and a
write takes effect at the end of it. Registers are word aligned, and an
address with either of its two low bits set is unmapped.

Reads return signed fields sign-extended to 32 bits and unsigned fields
zero-extended. Reserved bits read 0 and are ignored on write.

3.2 Errors
----------

``pslverr`` is 1 in the access cycle, and the access has no effect, for each
of the following:

- an unmapped address, which includes the registers of units that are not
  built (``0x200`` and above) and ``SHADOW_H1`` and ``ACTIVE_H1`` in
  ``lq_eq_ffe``,
- a write to a read-only register,
- a write to ``CMD`` with a bit set outside bits 0 to 3,
- a write to ``CMD`` of which any command is refused (section 6),
- a write of ``MAIN_POS`` with bits [2:0] outside 1 to 4, of ``LOS_WINDOW``
  with bits [15:0] at 0, or of ``CAL_SHIFT`` with bits [3:0] above 14,
- a write to ``TRIM0`` to ``TRIM3`` while calibration is busy,
- a write to ``SHADOW_*`` while a commit is pending or adaptation runs,
- a write to ``TRIM*``, ``SHADOW_*`` or ``CMD`` with any command bit while the
  datapath is in reset.

An errored read returns 0.

3.3 Ready during reset
----------------------

``pready`` is 0 from the assertion of ``rst_n`` until the synchronized reset
releases. A transfer started in that time waits, and its access cycle is the
first cycle after the release. During the soft datapath reset ``pready``
stays 1.

4. Resets
=========

The block has two resets, and each can be applied alone. Their reach is given
in the following table.

=========================  ==================  ================================
Part                       ``rst_n``           ``CTRL.DP_RESET``
=========================  ==================  ================================
Register file, interrupts  reset               kept
APB port                   ``pready`` = 0      operates, datapath-owned
                                               writes refused
Trims, counters, LOS,      reset               reset
calibration
Coefficient sets           reset, cold start   reset, cold start
FFE, decision stage,       reset               reset
output
=========================  ==================  ================================

``rst_n`` asserts asynchronously and is released through a two-flop
synchronizer, so the block leaves reset at the second rising edge of
``clk`` after ``rst_n`` rises. The register file and the datapath leave reset
on the same edge.

Writing 1 to ``CTRL.DP_RESET`` in cycle c places the datapath in reset from
cycle c + 1. Writing 0 in cycle c releases it at the end of cycle c + 2, so
the datapath is out of reset from cycle c + 3. ``STATUS.DP_RESET`` reads 1
while the datapath reset is active.

While either reset is active, ``dec_valid`` is 0 and ``adc_valid`` is
ignored. A word in flight when the datapath reset asserts is discarded, so a
word accepted in cycle t gives no output if the reset is active in any cycle
from t + 1 to its output cycle. After the release the datapath starts as
follows:

- history, DFE carry, stream index and interleave phase are 0,
- trims are 0, ``SAT_COUNT`` is 0, ``los`` is 1 (without an interrupt),
  calibration is idle,
- both coefficient sets hold the cold start (section 6.1), no commit is
  pending and ``COMMIT_COUNT`` is 0.

The first cycle after the release is an ordinary cycle for the stream and for
APB. A word on the port in that cycle is accepted, and every access is
decided on the state above. The only exception is that ``ACTIVE_*`` still
read 0 in that cycle (section 6.1).

5. Register map
===============

5.1 Map
-------

The registers are listed in the following table. Access types are RO (read
only), RW (read and write), W1C (write one to clear) and WO (write only,
reads 0). The values of the datapath-owned registers are those after the cold
start with the register reset values. Every address not listed, and every
register of the adaptation, timing, monitor and sequencer units, answers
with ``pslverr``.

============  ================  ======  =============================  ==============
Address       Name              Access  Fields                         Reset
============  ================  ======  =============================  ==============
``0x000``     ``ID``            RO      [31:0] identification          ``0x4C514551``
``0x004``     ``CONFIG``        RO      see 5.2                        see 5.2
``0x008``     ``CTRL``          RW      [0] DP_RESET                   0
``0x00C``     ``CMD``           WO      see 5.2                        0
``0x010``     ``IRQ_STATUS``    W1C     see 5.2                        0
``0x014``     ``IRQ_ENABLE``    RW      [3:0] as IRQ_STATUS            0
``0x018``     ``STATUS``        RO      see 5.2                        ``0x1``
``0x040``     ``TRIM0``         RW      sub-ADC 0 to 3                 0
``0x044``     ``TRIM1``         RW      sub-ADC 4 to 7                 0
``0x048``     ``TRIM2``         RW      sub-ADC 8 to 11                0
``0x04C``     ``TRIM3``         RW      sub-ADC 12 to 15               0
``0x050``     ``SAT_COUNT``     RO      [31:0] full-scale samples      0
``0x054``     ``LOS_LEVEL``     RW      [5:0] magnitude                8
``0x058``     ``LOS_WINDOW``    RW      [15:0] words, 1 to 65535       64
``0x05C``     ``LOS_ON``        RW      [23:0] samples                 LANES x 4
``0x060``     ``LOS_OFF``       RW      [23:0] samples                 LANES x 16
``0x064``     ``CAL_WORDS``     RW      [23:0] words                   4096
``0x068``     ``CAL_SHIFT``     RW      [3:0] 0 to 14                  6
``0x100+4i``  ``SHADOW_Ci``     RW      [8:0] signed c_i, i = 0 to 14  128 (i = P), 0
``0x140``     ``SHADOW_H1``     RW      [8:0] signed h1 (DFE only)     0
``0x144``     ``SHADOW_T0``     RW      [9:0] signed T0                -256
``0x148``     ``SHADOW_T1``     RW      [9:0] signed T1                0
``0x14C``     ``SHADOW_T2``     RW      [9:0] signed T2                256
``0x150``     ``MAIN_POS``      RW      [2:0] P, 1 to 4                2
``0x154``     ``GATE_THRESH``   RW      [7:0] magnitude                4
``0x158``     ``GATE_CTRL``     RW      [0] EN                         0
``0x15C``     ``THRESH_INIT0``  RW      [9:0] signed                   -256
``0x160``     ``THRESH_INIT1``  RW      [9:0] signed                   0
``0x164``     ``THRESH_INIT2``  RW      [9:0] signed                   256
``0x180+4i``  ``ACTIVE_Ci``     RO      [8:0] signed c_i, i = 0 to 14  128 (i = P), 0
``0x1C0``     ``ACTIVE_H1``     RO      [8:0] signed h1 (DFE only)     0
``0x1C4``     ``ACTIVE_T0``     RO      [9:0] signed T0                -256
``0x1C8``     ``ACTIVE_T1``     RO      [9:0] signed T1                0
``0x1CC``     ``ACTIVE_T2``     RO      [9:0] signed T2                256
``0x1D0``     ``ACTIVE_GATED``  RO      [14:0] flag of tap i at bit i  0
``0x1D4``     ``SHADOW_GATED``  RO      [14:0] flag of tap i at bit i  0
``0x1D8``     ``COMMIT_COUNT``  RO      [31:0] applied commits         0
============  ================  ======  =============================  ==============

The reset values of the sets follow ``MAIN_POS`` and ``THRESH_INIT0`` to
``THRESH_INIT2`` at the cold start. In ``TRIMj``, byte k holds the trim of sub-ADC 4j + k in bits [6:0] (bits [8k+6:8k] of the
register), and bit 7 of every byte reads 0. The trims are not sign-extended.
``CMD`` and the datapath-owned writes are refused during the datapath reset
(section 3.2).

5.2 Fields
----------

The fields of ``CONFIG``, ``CMD``, ``IRQ_STATUS`` and ``STATUS`` are given in
the following table. ``CONFIG`` reads ``0x0100A000`` in ``lq_eq_ffe`` and
``0x0100A001`` in ``lq_eq_dfe`` at 160 lanes.

===============  =======  ===============  ========================================
Register         Bits     Field            Meaning
===============  =======  ===============  ========================================
``CONFIG``       0        DFE              1 in ``lq_eq_dfe``
``CONFIG``       15:8     LANES            lane count
``CONFIG``       23:16    VERSION_MINOR    0
``CONFIG``       31:24    VERSION_MAJOR    1
``CMD``          0        COMMIT           request a software commit
``CMD``          1        SAT_CLEAR        clear ``SAT_COUNT``
``CMD``          2        CAL_START        start offset calibration
``CMD``          3        GATE_CLEAR       clear the shadow gate flags
``IRQ_STATUS``   0        LOS_SET          ``los`` rose at a window end
``IRQ_STATUS``   1        LOS_CLEAR        ``los`` fell at a window end
``IRQ_STATUS``   2        SAT              a valid word had a full-scale sample
``IRQ_STATUS``   3        CAL_DONE         calibration finished
``STATUS``       0        LOS              state of ``los``
``STATUS``       1        CAL_BUSY         calibration runs
``STATUS``       2        DP_RESET         datapath reset active
``STATUS``       3        PENDING          a commit is pending
``STATUS``       5:4      TAG              tag of the active set
``STATUS``       6        ADAPT_RUN        adaptation runs (0, not built)
===============  =======  ===============  ========================================

Bits 4 to 6 of ``IRQ_STATUS`` and ``IRQ_ENABLE`` belong to units that are not
built and are reserved. ``irq`` is 1 while any bit of
``IRQ_STATUS & IRQ_ENABLE`` is 1.

5.3 Registers of units not yet built
------------------------------------

The addresses in the following table are reserved for the units that are not
built in this release. Until a unit is built, every access to its addresses
answers ``pslverr``. The names are fixed so that software and the register
header do not change when the unit arrives.

===============  ======================  ===============================================
Address          Name                    Planned function
===============  ======================  ===============================================
``0x200``        ``ADAPT_CTRL``          adaptation run and tracking mode
``0x204``        ``STEP_ACQ``            power-of-two steps in acquisition per group
``0x208``        ``STEP_TRK``            power-of-two steps in tracking per group
``0x20C``        ``COMMIT_INTVL``        updates between adaptation commits
``0x210-0x21C``  ``LEVEL_INIT0-3``       initial target levels L0 to L3
``0x220-0x22C``  ``LEVEL0-3``            current target levels
``0x230``        ``GATE_PERIOD``         commits between re-evaluations of gated taps
``0x234``        ``GATE_LENGTH``         updates for which gated taps adapt again
``0x238``        ``UPDATE_COUNT``        adaptation updates made
``0x280``        ``TIMING_CTRL``         timing loop hold
``0x284``        ``TIMING_GAIN``         proportional and integral gains
``0x288``        ``PHASE_STEP``          largest phase-code step per update
``0x28C``        ``PHASE_CODE``          phase code, writable while held
``0x290``        ``TIMING_STATUS``       phase code at a rail
``0x300``        ``MON_CTRL``            monitor enable
``0x304``        ``MON_WINDOW``          error-power window in valid words
``0x308-0x324``  ``ERRPOW0-3_LO/HI``     error power per level
``0x328-0x334``  ``ERRCNT0-3``           sample count per level
``0x340``        ``PRBS_CTRL``           PRBS31 checker enable
``0x344``        ``PRBS_STATUS``         PRBS31 lock
``0x348-0x34C``  ``PRBS_ERR_LO/HI``      PRBS31 error count, low word snapshots
``0x380``        ``SEQ_CTRL``            bring-up sequencer enable
``0x384``        ``SEQ_STATE``           sequencer step and completed steps
``0x388-0x394``  ``SEQ_LEN_*``           step lengths of OFFSET, TIMING, FFE and DFE
``0x400-0x4FC``  ``HIST0-63``            histogram bins of equalized samples
===============  ======================  ===============================================

6. Register behaviour
=====================

6.1 Cold start
--------------

After every datapath reset, by ``rst_n`` or ``CTRL.DP_RESET``, the cold start
is loaded into the shadow and the active set in the first cycle after the
release. It consists of c_P = 128, where P is the value of ``MAIN_POS`` in
that cycle, all other coefficients and h1 at 0, T_j equal to
``THRESH_INITj`` in that cycle, and all gate flags at 0. ``COMMIT_COUNT`` and
the tag are 0. P is held until the next cold start, so a write to
``MAIN_POS`` has no effect on the datapath before then.

While the datapath is in reset, and in the first cycle after the release, the
``SHADOW_*`` registers read the cold start formed from the current
``MAIN_POS`` and ``THRESH_INITj``, and the ``ACTIVE_*`` registers read 0.
From the second cycle after the release both read the cold start.

6.2 Software commit
-------------------

A write of ``CMD.COMMIT`` in access cycle c is refused when a commit is
pending, adaptation runs or the datapath is in reset. Otherwise it is
accepted, and the following happens:

1. The gate flags are evaluated from the shadow set. If ``GATE_CTRL.EN`` is
   1, tap i is gated when i is not P and either its shadow gate flag is set
   or abs(c_i) < ``GATE_THRESH`` (abs(-256) is 256). If ``GATE_CTRL.EN`` is 0,
   no tap is gated. The result is written to the shadow gate flags
   (``SHADOW_GATED``).
2. The pending set is the shadow set with every gated coefficient forced to
   0, with the new gate flags. ``STATUS.PENDING`` is 1 from cycle c + 1.
3. The pending set is applied to the first valid word that is on the ADC port
   in cycle c or later, and to every later word. On the edge where that word
   leaves the input register, the active set takes the pending set,
   ``COMMIT_COUNT`` increments, the tag becomes ``COMMIT_COUNT`` mod 4 and
   ``STATUS.PENDING`` falls.

The pending commit waits without limit for a valid word, and a datapath reset
discards it. The shadow coefficients themselves are not changed by a commit,
so a gated tap keeps its shadow value and reads 0 only in ``ACTIVE_Ci``.
``CMD.GATE_CLEAR`` clears the shadow gate flags, and the active flags stay
until the next commit. When ``COMMIT`` and ``GATE_CLEAR`` are written
together, the commit is evaluated with the flags held before the write, and
the flags are cleared after it, so the clear acts from the next commit on.

6.3 Saturation count
--------------------

``SAT_COUNT`` adds the number of raw samples equal to -64 or +63 in every
valid word and stops at ``0xFFFFFFFF``. A word on the port in cycle t is
included in every read whose access cycle is t + 5 or later. The ``SAT``
interrupt is set for every valid word with at least one such sample and, for
a word on the port in cycle t, reads 1 from cycle t + 5. ``CMD.SAT_CLEAR``
sets the count to 0 and leaves the interrupt alone.

6.4 Loss of signal
------------------

Loss of signal is judged over windows of ``LOS_WINDOW`` valid words, the
first starting with the first valid word after a datapath reset. In each
window C counts the trimmed samples with abs(x) >= ``LOS_LEVEL``. At the end
of a window the state changes as follows:

- if ``los`` is 1 and C >= ``LOS_OFF``, ``los`` falls and ``LOS_CLEAR`` is set,
- if ``los`` is 0 and C < ``LOS_ON``, ``los`` rises and ``LOS_SET`` is set,
- otherwise ``los`` keeps its value.

If the last word of a window is on the port in cycle t, ``los`` and
``STATUS.LOS`` change in cycle t + 5, and ``LOS_SET`` or ``LOS_CLEAR`` reads 1
from cycle t + 6.

``LOS_WINDOW`` is compared with the word count of the running window on every
word, and the window ends with the first word at which the count is at least
``LOS_WINDOW``. A value written below the running count therefore ends the
window at the next valid word. A write of ``LOS_LEVEL`` in access cycle c
applies to words on the port from cycle c + 2 on, and words on the port from
c - 4 to c + 1 may be judged with either value. ``LOS_ON`` and ``LOS_OFF``
are read at the end of each window, and a window whose last word is on the
port within four cycles of the write may use either value.

6.5 Offset calibration and trims
--------------------------------

``CMD.CAL_START`` is refused while calibration is busy or the datapath is in
reset. Otherwise ``STATUS.CAL_BUSY`` rises and the engine runs for
``CAL_WORDS`` valid words, starting from the current trims. For sub-ADC k it
clears a 16-bit signed accumulator a_k at the start and adds sgn(x) (+1, 0 or
-1) for every trimmed sample of that sub-ADC. When a_k >= 2^CAL_SHIFT, trim k
increases by 1 (up to 63) and a_k is cleared. When a_k <= -2^CAL_SHIFT, trim k
decreases by 1 (down to -64) and a_k is cleared. At the end ``CAL_BUSY``
falls, and ``CAL_DONE`` reads 1 from the cycle after. With ``CAL_WORDS`` of 0
the engine ends at once and changes no trim. The number of words between a trim change and
the first word trimmed with it is not specified, so a test checks the result:
each trim ends within 1 of the injected offset of its sub-ADC.

A write to ``TRIMj`` sets four trims at once. A write in access cycle c
applies to every word on the port in cycle c or later, which is the same
alignment as a commit.

6.6 Interrupts
--------------

Each bit of ``IRQ_STATUS`` is set by its event and cleared by writing 1 to
it. Writing 0 has no effect. The soft datapath reset does not clear
``IRQ_STATUS``. ``irq`` is formed without a register from ``IRQ_STATUS`` and
``IRQ_ENABLE``, so it follows them in the same cycle.

7. Requests that meet
=====================

The following table gives the outcome wherever two requests meet on one
register or resource. A model can be written from it together with sections
2 to 6.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Shadow write while adaptation runs
     - Refused with ``pslverr``. Adaptation is not built, so
       ``STATUS.ADAPT_RUN`` is 0 and this cannot happen yet.
   * - Shadow write while a commit is pending
     - Refused with ``pslverr``, so the pending set is exactly the shadow set
       at acceptance. Writes are accepted again from the cycle after
       ``STATUS.PENDING`` reads 0.
   * - Commit while a commit is pending
     - Refused with ``pslverr``. The first commit is not affected.
   * - Software commit in the cycle in which ``los`` rises, or while ``los``
       is 1
     - Accepted and applied as in section 6.2. Loss of signal blocks only the
       commits of adaptation, and an adaptation commit in the cycle of the
       freeze is dropped.
   * - ``CMD`` write with several commands, one of them refused
     - The whole write is refused with ``pslverr``, and none of its commands
       takes effect.
   * - ``COMMIT`` with ``GATE_CLEAR`` in one write
     - The commit is evaluated with the flags held before the write, then the
       shadow gate flags are cleared.
   * - Write of 1 to an ``IRQ_STATUS`` bit in the cycle its event occurs
     - The set wins, and the bit reads 1. Other bits written 1 in that access
       are cleared.
   * - ``CMD.SAT_CLEAR`` against counting
     - Words on the port in the four cycles up to and including the access
       cycle may or may not be counted (order free). Later words are counted.
   * - ``TRIMj`` write while calibration is busy
     - Refused with ``pslverr``. Calibration owns the trims until
       ``STATUS.CAL_BUSY`` reads 0.
   * - ``CAL_START`` while calibration is busy
     - Refused with ``pslverr``.
   * - ``MAIN_POS`` or ``THRESH_INITj`` write in the first cycle after a
       datapath reset
     - The cold start uses the value held before the write. The new value
       applies at the next cold start.
   * - Any access while ``rst_n`` or its synchronized reset is asserted
     - ``pready`` is 0 and the transfer waits. It completes in the first cycle
       after the release, with every register at its reset value.
   * - Access in the first cycle after ``rst_n`` or the soft reset is released
     - Decided on the state after reset (section 4). A shadow write or a
       commit in that cycle is accepted and acts on the cold start.
   * - Access while the soft datapath reset is active
     - Completes without wait. Writes to ``TRIM*``, ``SHADOW_*`` and ``CMD``
       are refused with ``pslverr``. Other registers are read and written as
       usual, and ``TRIM*``, ``SAT_COUNT`` and ``COMMIT_COUNT`` read 0.
   * - ``GATE_CLEAR`` while a commit is pending
     - Accepted. The shadow gate flags are cleared, and the pending set keeps
       the flags evaluated at acceptance.
   * - Datapath reset while a commit is pending
     - The commit is discarded, and the cold start is loaded at release.
   * - ``rst_n`` while the soft datapath reset is active
     - Everything is reset, including ``CTRL.DP_RESET``, so the datapath
       leaves reset together with the register file.
