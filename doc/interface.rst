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
``phase_code``  out    7           interpolator phase code, 0 to 127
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
- The DFE of ``lq_eq_dfe`` uses adj[s][j] = T_j + ceil(h1 * A[s]) with
  A = {-3, -1, +1, +3}, where h1 is ``ACTIVE_H1`` / 4, computed exactly in
  12 bits, and gives level_n as the number of j with
  z_n >= adj[level_(n-1)][j]. level_(-1) is the carry, which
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

- an unmapped address, which includes ``SHADOW_H1``, ``ACTIVE_H1`` and
  ``SEQ_LEN_DFE`` in ``lq_eq_ffe``,
- a write to a read-only register,
- a write to ``CMD`` with a bit set outside bits 0 to 5,
- a write to ``CMD`` of which any command is refused (section 6),
- a write of ``MAIN_POS`` with bits [2:0] outside 1 to 4, of ``LOS_WINDOW``
  with bits [15:0] at 0, of ``MON_WINDOW`` with bits [19:0] at 0, or of
  ``CAL_SHIFT`` with bits [3:0] above 14,
- a write to ``PHASE_CODE`` while timing recovery runs and is not held
  (section 8.4),
- a write to ``TRIM0`` to ``TRIM3`` while calibration is busy,
- a write to ``SHADOW_*`` while a commit is pending or adaptation runs,
- a write to ``TRIM*``, ``SHADOW_*``, ``PHASE_CODE``, ``TIMING_STATUS`` or
  ``CMD`` with any command bit while the datapath is in reset.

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
Adaptation, timing         reset, cold start   reset, cold start
recovery, monitor,
sequencer
=========================  ==================  ================================

``rst_n`` asserts asynchronously and is released through a two-flop
synchronizer, so the block leaves reset at the second rising edge of
``clk`` after ``rst_n`` rises. If ``rst_n`` rises too close to an edge for
the first flip-flop to take it, the release can come one edge later. In
either case the register file and the datapath leave reset on the same edge.

Writing 1 to ``CTRL.DP_RESET`` in cycle c places the datapath in reset from
cycle c + 1. Writing 0 in cycle c releases it at the end of cycle c + 2, so
the datapath is out of reset from cycle c + 3. ``STATUS.DP_RESET`` reads 1
while the datapath reset is active.

While either reset is active, ``dec_valid`` is 0, ``los`` and
``STATUS.LOS`` are 1 and ``adc_valid`` is ignored. A word in flight when the
datapath reset asserts is discarded, so a word accepted in cycle t gives no
output if the reset is active in any cycle from t + 1 to its output cycle.
After the release the datapath starts as follows:

- history, DFE carry, stream index and interleave phase are 0,
- trims are 0, ``SAT_COUNT`` is 0, ``los`` is 1 (without an interrupt),
  calibration is idle,
- both coefficient sets hold the cold start (section 6.1), no commit is
  pending and ``COMMIT_COUNT`` is 0,
- the accumulators hold the cold start (section 7.6), ``phase_code`` is 64,
  the monitor and PRBS checker are cleared and the sequencer is in IDLE
  (sections 8 to 10).

The first cycle after the release is an ordinary cycle for the stream and for
APB. A word on the port in that cycle is accepted, and every access is
decided on the state above. The only exceptions are that ``ACTIVE_*`` and
``LEVELn`` still read 0 in that cycle (sections 6.1 and 7.6).

While the datapath is in reset, every register that reads datapath state
(``TRIM*``, ``SAT_COUNT``, ``CAL_AMPL``, ``COMMIT_COUNT``, ``LEVELn``, ``UPDATE_COUNT``,
``ADAPT_STATUS``, ``TIMING_STATUS``, ``TIMING_INTEG``, ``ERRPOW*``,
``ERRCNT*``, ``MON_COUNT``, ``PRBS_STATUS``, ``PRBS_ERR_*``, ``SEQ_STATE``
and ``HISTn``) reads 0, and ``PHASE_CODE`` reads 64.

5. Register map
===============

5.1 Map
-------

The registers are listed in the following table. Access types are RO (read
only), RW (read and write), W1C (write one to clear) and WO (write only,
reads 0). The values of the datapath-owned registers are those after the cold
start with the register reset values. Every address not listed answers with
``pslverr``.

============  ==================  ======  =============================  ==============
Address       Name                Access  Fields                         Reset
============  ==================  ======  =============================  ==============
``0x000``     ``ID``              RO      [31:0] identification          ``0x4C514551``
``0x004``     ``CONFIG``          RO      see 5.2                        see 5.2
``0x008``     ``CTRL``            RW      [0] DP_RESET                   0
``0x00C``     ``CMD``             WO      see 5.2                        0
``0x010``     ``IRQ_STATUS``      W1C     see 5.2                        0
``0x014``     ``IRQ_ENABLE``      RW      [6:0] as IRQ_STATUS            0
``0x018``     ``STATUS``          RO      see 5.2                        ``0x1``
``0x040``     ``TRIM0``           RW      sub-ADC 0 to 3                 0
``0x044``     ``TRIM1``           RW      sub-ADC 4 to 7                 0
``0x048``     ``TRIM2``           RW      sub-ADC 8 to 11                0
``0x04C``     ``TRIM3``           RW      sub-ADC 12 to 15               0
``0x050``     ``SAT_COUNT``       RO      [31:0] full-scale samples      0
``0x054``     ``LOS_LEVEL``       RW      [5:0] magnitude                8
``0x058``     ``LOS_WINDOW``      RW      [15:0] words, 1 to 65535       64
``0x05C``     ``LOS_ON``          RW      [23:0] samples                 LANES x 4
``0x060``     ``LOS_OFF``         RW      [23:0] samples                 LANES x 16
``0x064``     ``CAL_WORDS``       RW      [23:0] words                   2048
``0x068``     ``CAL_SHIFT``       RW      [3:0] 0 to 14                  14
``0x06C``     ``CAL_AMPL``        RO      see 5.2                        0
``0x100+4i``  ``SHADOW_Ci``       RW      [8:0] signed c_i, i = 0 to 14  128 (i = P), 0
``0x140``     ``SHADOW_H1``       RW      [10:0] signed 4 x h1 (DFE)     0
``0x144``     ``SHADOW_T0``       RW      [9:0] signed T0                -200
``0x148``     ``SHADOW_T1``       RW      [9:0] signed T1                0
``0x14C``     ``SHADOW_T2``       RW      [9:0] signed T2                200
``0x150``     ``MAIN_POS``        RW      [2:0] P, 1 to 4                2
``0x154``     ``GATE_THRESH``     RW      [7:0] magnitude                2
``0x158``     ``GATE_CTRL``       RW      [0] EN                         1
``0x15C``     ``THRESH_INIT0``    RW      [9:0] signed                   -200
``0x160``     ``THRESH_INIT1``    RW      [9:0] signed                   0
``0x164``     ``THRESH_INIT2``    RW      [9:0] signed                   200
``0x180+4i``  ``ACTIVE_Ci``       RO      [8:0] signed c_i, i = 0 to 14  128 (i = P), 0
``0x1C0``     ``ACTIVE_H1``       RO      [10:0] signed 4 x h1 (DFE)     0
``0x1C4``     ``ACTIVE_T0``       RO      [9:0] signed T0                -200
``0x1C8``     ``ACTIVE_T1``       RO      [9:0] signed T1                0
``0x1CC``     ``ACTIVE_T2``       RO      [9:0] signed T2                200
``0x1D0``     ``ACTIVE_GATED``    RO      [14:0] flag of tap i at bit i  0
``0x1D4``     ``SHADOW_GATED``    RO      [14:0] flag of tap i at bit i  0
``0x1D8``     ``COMMIT_COUNT``    RO      [31:0] applied commits         0
``0x200``     ``ADAPT_CTRL``      RW      see 5.2                        ``0xF0``
``0x204``     ``STEP_ACQ``        RW      see 5.2                        ``0x8872``
``0x208``     ``STEP_TRK``        RW      see 5.2                        ``0x6651``
``0x20C``     ``COMMIT_INTVL``    RW      [15:0] updates per commit      4
``0x210+4s``  ``LEVEL_INITs``     RW      [9:0] signed L_s, s = 0 to 3   -300, -100,
                                                                         100, 300
``0x220+4s``  ``LEVELs``          RO      [9:0] signed L_s, s = 0 to 3   LEVEL_INITs
``0x230``     ``GATE_PERIOD``     RW      [15:0] commits                 256
``0x234``     ``GATE_LENGTH``     RW      [15:0] updates                 256
``0x238``     ``UPDATE_COUNT``    RO      [31:0] applied updates         0
``0x23C``     ``ADAPT_STATUS``    RO      see 5.2                        0
``0x280``     ``TIMING_CTRL``     RW      see 5.2                        0
``0x284``     ``TIMING_GAIN``     RW      see 5.2                        ``0xE3C2``
``0x288``     ``PHASE_STEP``      RW      [3:0] code steps per update    1
``0x28C``     ``PHASE_CODE``      RW      [6:0] phase code               64
``0x290``     ``TIMING_STATUS``   W1C     see 5.2                        0
``0x294``     ``TIMING_INTEG``    RO      [31:0] signed integral I       0
``0x298``     ``TIMING_BIAS``     RW      [11:0] signed detector bias B  see 8.1
``0x300``     ``MON_CTRL``        RW      [0] EN                         0
``0x304``     ``MON_WINDOW``      RW      [19:0] words, 1 to 2^20 - 1    4096
``0x308+8s``  ``ERRPOWs_LO``      RO      [31:0] error power, level s    0
``0x30C+8s``  ``ERRPOWs_HI``      RO      [15:0] error power, level s    0
``0x328+4s``  ``ERRCNTs``         RO      [19:0] samples, level s        0
``0x338``     ``MON_COUNT``       RO      [31:0] completed windows       0
``0x340``     ``PRBS_CTRL``       RW      [0] EN                         0
``0x344``     ``PRBS_STATUS``     RO      [0] LOCK                       0
``0x348``     ``PRBS_ERR_LO``     RO      [31:0] error count             0
``0x34C``     ``PRBS_ERR_HI``     RO      [31:0] error count snapshot    0
``0x380``     ``SEQ_CTRL``        RW      see 5.2                        0
``0x384``     ``SEQ_STATE``       RO      see 5.2                        0
``0x388``     ``SEQ_LEN_OFFSET``  RW      [23:0] words                   256
``0x38C``     ``SEQ_LEN_TIMING``  RW      [23:0] words                   256
``0x390``     ``SEQ_LEN_FFE``     RW      [23:0] words                   8192
``0x394``     ``SEQ_LEN_DFE``     RW      [23:0] words (DFE only)        2048
``0x400+4b``  ``HISTb``           RO      [15:0] bin b, b = 0 to 63      0
============  ==================  ======  =============================  ==============

The reset values of the sets follow ``MAIN_POS`` and ``THRESH_INIT0`` to
``THRESH_INIT2`` at the cold start. ``SHADOW_H1`` and ``ACTIVE_H1`` hold four
times h1 (1/4 z LSB) and read sign-extended. In release 1.0 the field held
h1 in whole z LSB in bits [8:0]. It has grown to 11 bits at the same
addresses, and ``CONFIG.VERSION_MINOR`` reads 1 for this format, so software
that wrote h1 in whole LSB must now write four times the value. In
``TRIMj``, byte k holds the trim of sub-ADC 4j + k in bits [6:0] (bits
[8k+6:8k] of the register), and bit 7 of every byte reads 0. The trims are
not sign-extended.
``CMD`` and the datapath-owned writes are refused during the datapath reset
(section 3.2).

5.2 Fields
----------

The fields of ``CONFIG``, ``CMD``, ``IRQ_STATUS`` and ``STATUS`` are given in
the following table. ``CONFIG`` reads ``0x0101A000`` in ``lq_eq_ffe`` and
``0x0101A001`` in ``lq_eq_dfe`` at 160 lanes.

=================  =======  ===============  ========================================
Register           Bits     Field            Meaning
=================  =======  ===============  ========================================
``CONFIG``         0        DFE              1 in ``lq_eq_dfe``
``CONFIG``         15:8     LANES            lane count
``CONFIG``         23:16    VERSION_MINOR    1
``CONFIG``         31:24    VERSION_MAJOR    1
``CMD``            0        COMMIT           request a software commit
``CMD``            1        SAT_CLEAR        clear ``SAT_COUNT``
``CMD``            2        CAL_START        start offset calibration
``CMD``            3        GATE_CLEAR       clear the shadow gate flags
``CMD``            4        PRBS_CLEAR       clear the PRBS error count
``CMD``            5        SEQ_START        start bring-up at OFFSET
``IRQ_STATUS``     0        LOS_SET          ``los`` rose at a window end
``IRQ_STATUS``     1        LOS_CLEAR        ``los`` fell at a window end
``IRQ_STATUS``     2        SAT              a valid word had a full-scale sample
``IRQ_STATUS``     3        CAL_DONE         calibration finished
``IRQ_STATUS``     4        PHASE_RAIL       phase code held at a rail
``IRQ_STATUS``     5        SEQ_DONE         sequencer entered TRACK
``IRQ_STATUS``     6        PRBS_ERR         PRBS errors were counted
``STATUS``         0        LOS              state of ``los``
``STATUS``         1        CAL_BUSY         calibration runs
``STATUS``         2        DP_RESET         datapath reset active
``STATUS``         3        PENDING          a commit is pending
``STATUS``         5:4      TAG              tag of the active set
``STATUS``         6        ADAPT_RUN        adaptation runs (section 7.1)
``STATUS``         7        TIMING_RUN       timing recovery runs (section 8.1)
``ADAPT_CTRL``     0        RUN              run adaptation
``ADAPT_CTRL``     1        TRACK            tracking cadence (0: acquisition)
``ADAPT_CTRL``     2        FREEZE           hold adaptation
``ADAPT_CTRL``     4        FFE              adapt the FFE taps
``ADAPT_CTRL``     5        H1               adapt h1 (no effect in ``lq_eq_ffe``)
``ADAPT_CTRL``     6        LEVEL            adapt levels and thresholds
``ADAPT_CTRL``     7        SEED             seed levels and thresholds from
                                             ``CAL_AMPL`` (section 7.7)
``STEP_ACQ``       3:0      FFE              step s_c, acquisition
``STEP_ACQ``       7:4      H1               step s_h, acquisition
``STEP_ACQ``       11:8     LEVEL            step s_l, acquisition
``STEP_ACQ``       15:12    THRESH           step s_t, acquisition
``STEP_TRK``       15:0     as STEP_ACQ      steps in tracking
``ADAPT_STATUS``   0        ACQ_DONE         acquisition commit made (section 7.5)
``ADAPT_STATUS``   1        RELEASE          gated taps released (section 7.5)
``TIMING_CTRL``    0        RUN              run timing recovery
``TIMING_CTRL``    1        HOLD             hold the loop
``TIMING_GAIN``    3:0      KP_ACQ           proportional shift, acquisition
``TIMING_GAIN``    7:4      KI_ACQ           integral shift, acquisition
``TIMING_GAIN``    11:8     KP_TRK           proportional shift, tracking
``TIMING_GAIN``    15:12    KI_TRK           integral shift, tracking
``TIMING_STATUS``  0        RAIL_LOW         code held at 0 (sticky)
``TIMING_STATUS``  1        RAIL_HIGH        code held at 127 (sticky)
``CAL_AMPL``       8:0      AMPL             mean magnitude of the trimmed
                                             samples x 4 (section 6.5)
``CAL_AMPL``       16       VALID            ``AMPL`` holds an estimate
``SEQ_CTRL``       0        EN               sequencer drives the modes
``SEQ_CTRL``       1        AUTO             start after every datapath reset
``SEQ_STATE``      2:0      STEP             0 IDLE, 1 OFFSET, 2 TIMING, 3 FFE,
                                             4 DFE, 5 TRACK
``SEQ_STATE``      11:8     DONE             completed steps, bit 8 OFFSET to
                                             bit 11 DFE
``SEQ_STATE``      16       FROZEN           held by loss of signal
=================  =======  ===============  ========================================

``irq`` is 1 while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is 1.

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

``GATE_CTRL.EN`` is 1 after reset, so that tracking gates small taps by
default. A software commit therefore gates too, and its flags stay set for
later commits. Software that applies a set exactly as written clears
``GATE_CTRL.EN`` first.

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
included in every read whose access cycle is t + 4 or later. The ``SAT``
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
``LOS_WINDOW``. For the word on the port in cycle t, ``LOS_WINDOW`` is taken
as held in cycle t + 2, so a value written below the running count in access
cycle c ends the window with the first valid word on the port in cycle c - 1
or later. A write of ``LOS_LEVEL`` in access cycle c
applies to words on the port from cycle c + 2 on, and words on the port from
c - 4 to c + 1 may be judged with either value. ``LOS_ON`` and ``LOS_OFF``
are taken as held in cycle t + 3, where t is the port cycle of the window's
last word. A write in access cycle c therefore applies to every window whose
last word is on the port in cycle c - 2 or later, and the earlier windows use
the previous value.

6.5 Offset calibration and trims
--------------------------------

``CMD.CAL_START`` is refused while calibration is busy or the datapath is in
reset. Otherwise ``STATUS.CAL_BUSY`` rises and the engine runs for
``CAL_WORDS`` valid words, starting from the current trims. With c the start
cycle (the access cycle of ``CMD.CAL_START``, or the sequencer's start
cycle), ``CAL_BUSY`` reads 1 from cycle c + 1, and the words of the run are
the first ``CAL_WORDS`` valid words on the port from cycle c - 3 on. If the
last of them is on the port in cycle t, ``CAL_BUSY`` reads 0 from cycle
t + 5. ``CAL_WORDS`` and ``CAL_SHIFT`` are taken as held in the start cycle,
so a write during a run applies to the next run. The engine estimates the
mean of each sub-ADC, because the median of PAM4 traffic can lie anywhere
between the two inner levels. For sub-ADC k it clears a signed
accumulator a_k and a sample count n_k at the start, and adds every trimmed
sample x of that sub-ADC to a_k and one to n_k. At the end of each valid word
after which n_k is 2^CAL_SHIFT or more, trim k changes by d_k, saturating at
-64 and 63, and a_k and n_k are cleared. d_k is 0 when
4 x abs(a_k) < 3 x 2^CAL_SHIFT, and floor((a_k + 2^(CAL_SHIFT - 1)) /
2^CAL_SHIFT) otherwise. When the word after which the block closes is on
the port in cycle t, the new trim applies to every word on the port from
cycle t + 4 on, and ``TRIMj`` reads the new trim from cycle t + 5. The dead
band of 3/4 LSB keeps the trim of a sub-ADC without offset at 0 in the
presence of estimation noise, and a residual offset below 3/4 LSB is left
alone. The samples of a word arrive together, so a
block can hold up to ceil(LANES / 16) - 1 samples more than 2^CAL_SHIFT,
which makes a correction slightly larger than the mean without stopping
convergence. Samples of the words on the port in cycles t + 1 to t + 3 were
trimmed with the old trim and belong to the next block. At the end
``CAL_BUSY`` falls, and ``CAL_DONE`` reads 1 from the second cycle in which
``CAL_BUSY`` reads 0. With ``CAL_WORDS`` of 0 the engine ends at once.
``CAL_BUSY`` reads 1 in cycle c + 1 only, and the run changes no trim and
writes no ``CAL_AMPL``.

The rms error of one block mean is the rms of the samples divided by
2^(CAL_SHIFT / 2), about 0.3 LSB for PAM4 traffic at full swing with the
reset value of 14. At 160 lanes (10 samples per sub-ADC per word) a block of
2^14 samples takes about 1,640 words, so a run of the reset ``CAL_WORDS``
makes one correction per sub-ADC. At 20 lanes it makes none. One
correction removes an offset only while the clipped samples do not bias the
mean, so an offset of the order of the inner PAM4 level leaves a residual
that a second run removes. A ``CAL_SHIFT`` below 4 at 160 lanes gives blocks
of fewer than 16 samples per sub-ADC whose correction can exceed twice the
offset, and the trims then oscillate, so values of 4 and above are used.

The engine also measures the signal amplitude for the seed of section 7.7.
In every word of the run it adds abs(x) of the trimmed samples of
lanes 0 to 15 (abs(-64) is 64) to an amplitude sum, which is cleared at the
start of the run. After every 1,024th word of the run, ``CAL_AMPL``
takes AMPL = floor((sum + 2^11) / 2^12), which is four times the mean
magnitude, with ``VALID`` at 1, and the sum is cleared. A run of fewer than
1,024 words leaves ``CAL_AMPL`` unchanged. When that word is on the port in cycle t,
the new value reads from cycle t + 5. ``CAL_AMPL`` is cleared by the
datapath reset only.

A write to ``TRIMj`` sets four trims at once. A write in access cycle c
applies to every word on the port in cycle c or later, which is the same
alignment as a commit.

6.6 Interrupts
--------------

Each bit of ``IRQ_STATUS`` is set by its event and cleared by writing 1 to
it. Writing 0 has no effect. The soft datapath reset does not clear
``IRQ_STATUS``. ``irq`` is formed without a register from ``IRQ_STATUS`` and
``IRQ_ENABLE``, so it follows them in the same cycle.

7. Adaptation
=============

7.1 Running and update words
----------------------------

Adaptation and timing recovery share one selection of update words. The
controls in the following table decide it. With ``SEQ_CTRL.EN`` at 1 the
sequencer supplies the run, cadence and group values of section 10.1, and
each group enable is the sequencer's value AND the ``ADAPT_CTRL`` bit. With
``SEQ_CTRL.EN`` at 0 they come from ``ADAPT_CTRL`` and ``TIMING_CTRL``.

================  ===========================================  ======================================
Control           Software mode                                Meaning
================  ===========================================  ======================================
run_a             ``ADAPT_CTRL.RUN``                           adaptation runs (``STATUS.ADAPT_RUN``)
run_t             ``TIMING_CTRL.RUN``                          timing runs (``STATUS.TIMING_RUN``)
track             ``ADAPT_CTRL.TRACK``                         tracking cadence and steps
en_c, en_h, en_l  ``ADAPT_CTRL`` FFE, H1 and LEVEL             group enables
halt_a            run_a = 0, ``ADAPT_CTRL.FREEZE`` or ``los``  adaptation halted
halt_t            run_t = 0, ``TIMING_CTRL.HOLD`` or ``los``   timing halted
================  ===========================================  ======================================

Let k be the index of a valid word since the datapath reset (the first word
is k = 0) and t the cycle in which it is on the ADC port. The word is
selected in cycle t + 2 with the controls held in that cycle. It carries an
adaptation token if halt_a is 0 and a timing token if halt_t is 0, provided
that track is 0 or k mod 64 is 0. A word with at least one token is an
update word. Its selected lanes are n_j = r + j x LANES / 10 for j = 0 to 9,
where r is the rotation, and r advances by one (modulo LANES / 10) after
every update word. r is 0 after a datapath reset.

In the rest of this section D is 4 in ``lq_eq_ffe`` and 7 in ``lq_eq_dfe``.
A token is discarded if its halt control is 1 in any cycle from t + 2 to
t + D + 2, so loss of signal, ``FREEZE``, ``HOLD`` and stopping act on every
word in flight at once. The mode of a token (acquisition or tracking) is
track in cycle t + 2.

7.2 Errors
----------

For a selected lane n the window is w[i] = x[n + 14 - i], i = 0 to 14, taken
from the extended vector of its word (section 2.3), so w[P] is the sample of
the symbol decided in output lane n. y_n is the corrected sample of the
decision stage (y_n = z_n in ``lq_eq_ffe``, y_n = z_n - ceil(h1 x A[a_(n-1)])
in ``lq_eq_dfe`` with the h1 of the word's set, which is
floor(z_n - h1 x A[a_(n-1)])), a_n its level and a_(n-1) the
level of lane n - 1, which for lane 0 is the last level of the previous
valid word (0 after a datapath reset).

The error is e_n = y_n - L[a_n], with the levels L as held in cycle t + D.
sgn(v) is +1 for v >= 0 and -1 otherwise.

The adaptation parameters are held in 22-bit signed accumulators. The value
of a W-bit parameter is R_W(acc) = sat_W(floor((acc + 2^(F - 1)) / 2^F))
with F = 22 - W, which is W = 9 and F = 13 for the FFE taps, W = 11 and
F = 11 for h1 (``SHADOW_H1``, in 1/4 z LSB) and W = 10 and F = 12 for the
thresholds and levels. One z LSB of h1 is 2^13 in its accumulator.
``LEVELs`` reads R_10 of the level accumulator s.

7.3 Updates
-----------

An adaptation token that is not discarded is applied at the end of cycle
t + D + 2, so the accumulators hold the new values from cycle t + D + 3. It
uses the sums of the following table over the ten selected lanes and the
steps of its mode (``STEP_ACQ`` or ``STEP_TRK``). Step values, group enables,
the latched main position P and ``SHADOW_GATED`` are taken as held in cycle
t + D + 2, and L and the thresholds T_j = R_10(acc_T[j]) as held in cycle
t + D. Every addition saturates to 22 bits, exactly computed first.

=================  ===============================================  ============================
Accumulator        Update                                           Condition
=================  ===============================================  ============================
tap i              acc -= (sum of sgn(e_n) x w_n[i]) x 2^s_c        en_c, i not P, tap i not
                                                                    gated in ``SHADOW_GATED``
h1                 acc += (sum of sgn(e_n) x A[a_(n-1)]) x 2^s_h    en_h, ``lq_eq_dfe`` only
level s            acc += (sum of sgn(e_n) over a_n = s) x 2^s_l    en_l
threshold j        acc += sgn(m_j - T_j) x 2^s_t, with              en_l
                   m_j = floor((L_j + L_(j+1)) / 2)
=================  ===============================================  ============================

Each applied token increments ``UPDATE_COUNT``, whatever its group enables.
The main tap P is never updated, so the main cursor stays where the cold
start or software put it.

7.4 Commits
-----------

An interval counter counts the applied tokens. It is cleared at the cold
start and in every cycle in which run_a is 0, and it holds while adaptation
is halted. When an applied token brings it to ``COMMIT_INTVL`` or above it
returns to 0, and for that token:

1. In cycle t + D + 3, unless halt_a is 1 in that cycle, adaptation writes
   the shadow set: ``SHADOW_Ci`` = R_9(acc_c[i]) for every tap,
   ``SHADOW_H1`` = R_11(acc_h) and ``SHADOW_Tj`` = R_10(acc_T[j]), from the
   accumulators held in that cycle. The shadow set holds them from cycle
   t + D + 4.
2. In cycle t + D + 4, unless halt_a is 1 in that cycle, adaptation requests
   a commit. The request is accepted if no commit is pending or the pending
   commit is applied at the end of that cycle (its word is in the input
   register), and it is dropped otherwise. An
   accepted request is handled as a software commit accepted in cycle
   t + D + 4 (section 6.2), with the gate enable G of section 7.5 in place of
   ``GATE_CTRL.EN``.

A ``COMMIT_INTVL`` of 0 disables adaptation commits and holds the counter at
zero. An adaptation commit and a pending one may meet in one cycle, so
commits can be applied to consecutive words.

7.5 Tap gating in tracking
--------------------------

``ADAPT_STATUS.ACQ_DONE`` is 0 after the cold start and reads 1 from the
cycle after the first accepted adaptation commit whose token had the
acquisition mode. The gate enable of an adaptation commit is
G = ``GATE_CTRL.EN`` AND track AND ``ACQ_DONE`` AND NOT ``RELEASE``, all as
held in the cycle of the request.

Gated taps are released from time to time, so that a tap whose best value
grows with a drifting channel is restored. A release counter counts the
accepted adaptation commits with G = 1 and stops at 65535. When a commit
brings it to ``GATE_PERIOD`` or above, the counter returns to 0, the commit is evaluated as usual,
and then the shadow gate flags are cleared as by ``GATE_CLEAR`` written with
the commit. ``RELEASE`` reads 1 from the cycle after that commit. While it is
1 the released taps adapt, and commits apply them ungated. It falls in the
cycle after the applied token that makes the number of tokens applied
since ``RELEASE`` rose equal to ``GATE_LENGTH`` or above (a length of 0
acts as 1), so the next commit evaluates every tap again. A ``GATE_PERIOD``
of 0 disables releases, and the counter goes on counting.
The release counter and ``RELEASE`` are cleared at the cold start.

In ``lq_eq_dfe`` an adaptation commit never gates tap P + 1, whatever its
magnitude and its shadow gate flag, and clears that flag. A software commit
evaluates the tap by the rules of section 6.2.

7.6 Cold start and software writes
----------------------------------

In the first cycle after a datapath reset the accumulators take the cold
start: tap P = 128 x 2^13, other taps and h1 at 0, threshold j =
``THRESH_INITj`` x 2^12 and level s = ``LEVEL_INITs`` x 2^12, with the
values held in that cycle. ``LEVELs`` reads 0 during the reset and in that
cycle, and the cold values from the next.

A software write of ``SHADOW_Ci``, ``SHADOW_H1`` or ``SHADOW_Tj`` that is
accepted also loads the matching accumulator with the written value x 2^F.
Adaptation therefore continues from a set that software wrote, and its next
commit does not return to the previous set. A write in the first cycle
after the reset wins over the cold load of its own accumulator.

7.7 Seed from the measured amplitude
------------------------------------

The levels and thresholds can be seeded from the amplitude of the signal, so
that bring-up needs no knowledge of the swing. The seed is made at the end of
the first cycle after a calibration run (the first cycle in which
``CAL_BUSY`` reads 0) when all of the following hold in that cycle: the run wrote ``CAL_AMPL`` at
least once, ``ADAPT_CTRL.SEED`` is 1 and run_a is 0. With A the last
``CAL_AMPL.AMPL`` that the run wrote, the level accumulators take sat10(-3A),
sat10(-A), A and sat10(3A), and the threshold accumulators sat10(-2A), 0 and
sat10(2A), each times 2^12, where sat10 saturates to -512 and 511. These are
the PAM4 levels of a signal whose mean magnitude is A / 4 LSB, taken through
the unity main tap (z = 8 x). ``LEVELs`` reads the seeded values from the
next cycle.

The seed writes neither the shadow nor the active set. The decision stage
keeps its thresholds until adaptation commits the seeded ones, which happens
``COMMIT_INTVL`` tokens after adaptation starts. A software write of
``SHADOW_Tj`` in the cycle of the seed wins for its own accumulator. In the
sequencer's OFFSET step run_a is 0, so every bring-up seeds the levels when
its calibration runs for at least 1,024 words. The seed follows the swing
down to the signal at which ``los`` stays 1 with the reset ``LOS_LEVEL`` and
``LOS_OFF`` (an outer level near 8 LSB, about 13 dB below the nominal
swing). A run made while the input is dark seeds levels near 0, and the
next bring-up seeds them again.

8. Timing recovery
==================

8.1 Detector
------------

Timing recovery uses the timing tokens of section 7.1. For the ten selected
lanes of a token it forms the Mueller-Muller output

ted = B_e + sum over j of (w_j[P] x A[a_(n_j - 1)] - w_j[P + 1] x A[a_(n_j)])

on the trimmed samples and the final levels, never on the equalized
samples, computed exactly. The bias is B_e = floor(B x M / 128) while the
bias acts and 0 otherwise, where B is ``TIMING_BIAS`` and M is
``CAL_AMPL.AMPL``, or 128 while ``CAL_AMPL.VALID`` is 0, all as held in cycle
t + D + 1. The sum grows with the signal swing, and scaling the bias by the
measured amplitude keeps the shift of the lock point in codes independent of
the swing.

With ``SEQ_CTRL.EN`` at 0 the bias acts in every cycle. With ``SEQ_CTRL.EN``
at 1 it acts in the DFE and TRACK steps, and in a cycle of the FFE step in
which the word count of the step (section 10.1) is at least floor(L / 2) in
``lq_eq_ffe`` and floor(L / 8) in ``lq_eq_dfe``, where L is ``SEQ_LEN_FFE`` as
held in that cycle. A word on the port in cycle t is counted in cycle t + 1
and takes part in this comparison from cycle t + 2 on. In the earlier steps
and in the FFE step below that count, also after a restart on loss of signal,
the bias acts only in a cycle in which it points toward code 64: B > 0 with
``phase_code`` below 64, or B < 0 with ``phase_code`` above 64, with
``phase_code`` as held in cycle t + D + 1. The detector is decision directed
and pulls in only a few codes while the eye is still unequalized, and a bias
that points away from the cold code can then carry the loop past that range to
a rail. Where the detector pulls in, the equalizer first opens the eye at the
unbiased lock point, sooner in ``lq_eq_dfe`` because h1 adapts from the start
of the FFE step, and the bias then moves the lock point by one to three codes.

With B at 0 the lock point is where the first pre-cursor and post-cursor of
the channel are equal, which no FFE or DFE tap changes, so the loop does not
drift against adaptation. Near the lock point the mean of the sum falls as
the code rises, and a bias moves the lock point to where that mean is -B_e.
A negative B therefore moves the code lower (earlier sampling), by about
B_e divided by the detector gain per code (25 to 66 per code, a code being
1/32 UI). The reset value of ``TIMING_BIAS`` is the build parameter
``TIMING_BIAS_RESET`` of each top, chosen on the four channels of the
`Channel model <channel.rst>`__ document so that each variant locks where
its equalizer does well on them. On other channels the lock point can lie a
few codes from the best phase of the equalizer, and software then writes
``TIMING_BIAS`` for its channel. The shipped values are given in the
following table.

=============  =====================
Top            ``TIMING_BIAS_RESET``
=============  =====================
``lq_eq_ffe``  60
``lq_eq_dfe``  -75
=============  =====================

8.2 Loop
--------

The loop keeps a 19-bit unsigned phase accumulator PA, whose top 7 bits are
``phase_code``, and a 32-bit signed integral I of the detector output. A
token that is not discarded updates them at the end of cycle t + D + 2 with
the gains of its mode and ``PHASE_STEP`` (S) as held in that cycle:

1. I' = sat32(I + ted).
2. d is the raw d = (ted >>> KP) + (I' >>> KI), limited to -S x 2^12 to
   +S x 2^12.
3. If PA + d < 0, PA becomes 0 and ``RAIL_LOW`` is set. If PA + d > 2^19 - 1,
   PA becomes 2^19 - 1 and ``RAIL_HIGH`` is set. Otherwise PA becomes
   PA + d.
4. I becomes I', except that it keeps its value when ted points beyond a
   limit met in this update: ted < 0 with the raw d below -S x 2^12 or PA
   held at 0, and ted > 0 with the raw d above +S x 2^12 or PA held at
   2^19 - 1.

Shifts are arithmetic and round toward minus infinity. The integral is kept
unshifted, so its rounding does not accumulate. The reset gains (KP 2 and KI
12 in acquisition, KP 3 and KI 14 in tracking) are estimated to give a
damping of 0.6 to 1 for detector gains of 800 to 2,100 per UI and up to 8
cycles of PHY delay. A KI below about 2 KP + 8 makes the loop ring. ``phase_code``
changes in cycle t + D + 3, and by at most S per update. A higher code
samples later. A rail bit of ``TIMING_STATUS`` reads 1 from cycle t + D + 3
and stays until software writes 1 to it. The ``PHASE_RAIL`` interrupt is set
for every update that holds PA at a rail, whether or not the bit was already
1, and reads 1 from cycle t + D + 4.

8.3 Cold start
--------------

After a datapath reset PA = 64 x 2^12, I = 0 and both rail bits are 0, so
``phase_code`` is 64 during the reset and after it.

8.4 Hold and code writes
------------------------

``PHASE_CODE`` reads the code. A write is accepted while run_t is 0 or
``TIMING_CTRL.HOLD`` is 1, and it sets PA to the written code x 2^12 and I
to 0 at the end of the access cycle. At that point every timing token in
flight has been discarded. ``TIMING_INTEG`` reads I.

9. Monitor
==========

9.1 Error power and histogram
-----------------------------

Valid word k supplies its monitor lane m = k mod LANES. With y_m, a_m and
the levels defined as in section 7.2, the error is e = y_m - L[a_m]. While
``MON_CTRL.EN`` is 1 in cycle t + D, the word adds e^2 to the error power of
level a_m, one to the count of level a_m, and one to histogram bin
b = (sat10(y_m) >>> 4) + 32, which saturates at 65535. It also counts toward
the window.

The window ends with the first word at which its word count is at least
``MON_WINDOW``.
That word is included, and then the error powers, counts and bins are copied
to ``ERRPOWs``, ``ERRCNTs`` and ``HISTb``, the running values are cleared and
``MON_COUNT`` increments. The copied values are read from cycle t + D + 3,
where t is the port cycle of the window's last word, so software reads a
consistent set. ``MON_WINDOW`` is compared as held in cycle t + D. While
``MON_CTRL.EN`` is 0 the running values and the window count are cleared and
the copies keep their values. A cycle with ``EN`` at 0 clears every word taken
before it, including those still in the pipeline. ``ERRPOWs_HI`` holds bits
[47:32] of the 48-bit error power. A window whose last word was taken with
``EN`` at 1 is copied even if ``EN`` falls before the copy. The copies change
at every window end, so software that reads them across a window end reads
``MON_COUNT`` before and after and repeats the reads if it changed. The SNR of level s over a window is
10 log10(S^2 / (ERRPOWs / ERRCNTs)), where S is the distance between
adjacent levels in z LSBs.

9.2 PRBS31 checker
------------------

The checker reads the output bits in the order they are sent: for each valid
output word, lanes 0 to LANES - 1, and bit 2n + 1 before bit 2n. For bit b_m
it forms the check c_m = b_m XOR b_(m-28) XOR b_(m-31), where the earlier
bits may come from earlier output words and are 0 after a datapath reset.
E is the number of checks of an output word that are 1. A single line bit
error is therefore counted three times.

``PRBS_STATUS.LOCK`` rises after 4 consecutive words with E = 0 and falls
after a word with E >= LANES / 2. A word's E is added to the 64-bit saturating
error count when ``LOCK`` was 1 before the word, so the word that breaks lock
is counted. For a word on the output port in cycle u, ``LOCK`` and the count
change in cycle u + 4, and ``PRBS_ERR`` is set for a counted word with E > 0
and reads 1 from cycle u + 5. ``PRBS_CTRL.EN`` is taken as held in cycle u, so
a word on the output port while ``EN`` is 0 is neither counted nor counted
toward lock. ``LOCK`` reads 0 in every cycle in which ``EN`` is 0, and in each
such cycle the lock and the run of error-free words start again. A word that
left the port while ``EN`` was 0 is skipped when it reaches the checker, so it
does not start the run again either. A word that left the port with ``EN`` at
1 is skipped as well if ``EN`` is 0 in cycle u + 3. The bit history advances
with every output word whatever ``EN`` is, and the ``PRBS_ERR_HI`` copy is
cleared by the datapath reset.

A read of ``PRBS_ERR_LO`` returns bits [31:0] of the count and copies bits
[63:32] to ``PRBS_ERR_HI``, which returns that copy. ``CMD.PRBS_CLEAR`` in
access cycle c sets the count to 0. Words on the output port up to cycle
c - 4 are cleared, and words from cycle c - 3 on are counted.

10. Sequencer
=============

10.1 Steps
----------

With ``SEQ_CTRL.EN`` at 1 the sequencer drives the controls of section 7.1
as the following table gives them, in every cycle from the state held in
that cycle. In ``lq_eq_ffe`` the DFE step is skipped. h1 adapts from the FFE
step on, so that h1 and not the first post-cursor tap takes the first
post-cursor of the channel. The timing bias acts in full from part-way
through the FFE step on (section 8.1).

=========  =====  =====  =====  ==============  ===================================
Step       run_a  run_t  track  Groups          Ends
=========  =====  =====  =====  ==============  ===================================
IDLE       0      0      0      none            never
OFFSET     0      0      0      none            its calibration has ended and
                                                ``SEQ_LEN_OFFSET`` words counted
TIMING     1      1      0      LEVEL           ``SEQ_LEN_TIMING`` words counted
FFE        1      1      0      FFE, H1, LEVEL  ``SEQ_LEN_FFE`` words counted
DFE        1      1      0      FFE, H1, LEVEL  ``SEQ_LEN_DFE`` words counted
TRACK      1      1      1      FFE, H1, LEVEL  never
=========  =====  =====  =====  ==============  ===================================

A step counts the valid words seen at the input register, so a word on the
port in cycle t is counted in cycle t + 1. A step entered in cycle s (the
first cycle in which ``SEQ_STATE`` shows it) counts the words on the port
from cycle s - 1 on. When the word that completes a step's count is on the
port in cycle t, the next step is entered in cycle t + 2, and a length of 0
ends the step in its first cycle. On entering OFFSET, and in every later
cycle of the step until it succeeds, the sequencer starts calibration if
``STATUS.CAL_BUSY`` is 0, exactly as a ``CMD.CAL_START`` in that cycle. The
step ends in the first cycle after that start in which ``CAL_BUSY`` is 0 and
the count is complete, and the next step is entered in the cycle after. A
completed step sets its ``DONE`` bit from the cycle in which the next step is
entered. Entering TRACK sets the ``SEQ_DONE`` interrupt, which reads 1 from
the cycle after. The lengths are compared with the count in every cycle, so a
length written at or below the count of the running step ends it in the
cycle after the access, OFFSET once its calibration has also ended.

10.2 Loss of signal
-------------------

If ``los`` is 1 in cycle x while the step is not IDLE, ``SEQ_STATE.FROZEN``
reads 1 from cycle x + 1 and the word count holds. Adaptation and timing
are halted by ``los`` itself (section 7.1). In the first later cycle y with
``los`` at 0, the sequencer leaves the freeze and enters the restart step in
cycle y + 1, with a new word count. The restart step is OFFSET if its
``DONE`` bit is 0, and TIMING otherwise. The committed coefficients, levels
and phase are kept. In a cycle with ``los`` at 1 the step neither counts,
starts calibration nor ends, so the freeze wins over a step that would end
in that cycle. A start by ``SEQ_START`` or ``AUTO`` while ``los`` is 1
enters OFFSET frozen, which is the normal case after a reset because
``los`` is 1 until the first window with signal.

10.3 Start and reset
--------------------

``CMD.SEQ_START`` is refused while ``SEQ_CTRL.EN`` is 0 or the datapath is in
reset. Accepted in access cycle c, it clears the ``DONE`` bits and enters
OFFSET in cycle c + 1. If ``SEQ_CTRL.EN`` and ``SEQ_CTRL.AUTO`` are 1 in the
first cycle after a datapath reset, the sequencer starts in the same way in
that cycle. Writing 0 to ``SEQ_CTRL.EN`` returns it to IDLE in the next cycle
and keeps the ``DONE`` bits. The datapath reset puts it in IDLE with the
``DONE`` bits at 0, so a soft reset in tracking reruns bring-up from cold
when ``AUTO`` is set, and tap gating waits for a new acquisition commit
(section 7.5).

11. Requests that meet
======================

The following table gives the outcome wherever two requests meet on one
register or resource. A model can be written from it together with sections
2 to 6.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Shadow write or ``CMD.COMMIT`` while adaptation runs
     - Refused with ``pslverr`` while ``STATUS.ADAPT_RUN`` is 1, even while
       adaptation is halted, so adaptation and software never race on the
       shadow set.
   * - Shadow write while a commit is pending
     - Refused with ``pslverr``, so the pending set is exactly the shadow set
       at acceptance. Writes are accepted again from the first cycle in which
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
   * - Adaptation commit request in the cycle ``los`` rises
     - Dropped (section 7.4), and the active set stays at the last committed
       set. A commit already pending is applied as usual.
   * - Adaptation commit request while a commit is pending
     - Accepted if the pending commit is applied in the same cycle, dropped
       otherwise.
   * - ``CMD.GATE_CLEAR`` while adaptation runs
     - Accepted. The shadow gate flags are cleared and the next adaptation
       commit evaluates every tap again.
   * - ``PHASE_CODE`` write while timing recovery runs and is not held
     - Refused with ``pslverr``.
   * - ``TIMING_STATUS`` write of 1 in the cycle a rail is reached again
     - The set wins, and the bit reads 1.
   * - ``CMD.SEQ_START`` while the sequencer runs or is frozen
     - Accepted. The ``DONE`` bits are cleared and OFFSET is entered in the
       next cycle, frozen again if ``los`` is 1.
   * - ``CMD.PRBS_CLEAR`` against counting
     - As in section 9.2: words on the output port up to cycle c - 4 are
       cleared, later words counted.
   * - Read of ``PRBS_ERR_HI`` without a read of ``PRBS_ERR_LO`` before it
     - Returns the copy of the last ``PRBS_ERR_LO`` read (0 after reset).
   * - ``MON_WINDOW`` written below the running word count
     - The window ends with the next word that the monitor takes.
   * - ``CMD.GATE_CLEAR`` in the cycle an adaptation commit is accepted
     - The commit is evaluated with the flags held before, then the clear
       wins, so the shadow gate flags read 0.
   * - ``LOS_ON`` or ``LOS_OFF`` write under traffic
     - Windows whose last word is on the port from cycle c - 2 on, where c
       is the access cycle, use the new value, and earlier windows the old
       one (section 6.4).
   * - Seed and ``SHADOW_Tj`` write in one cycle
     - The write wins for its own accumulator, and the seed loads the others
       (section 7.7).
   * - ``CMD.CAL_START`` while adaptation runs
     - Accepted. The run corrects the trims and writes ``CAL_AMPL``, and it
       makes no seed when run_a is 1 in the first cycle after it (section
       7.7).
   * - ``TIMING_BIAS`` write while timing recovery runs
     - Accepted. Tokens updated from cycle c + 2 on use the new value.
   * - ``COMMIT_COUNT``, ``UPDATE_COUNT`` or ``MON_COUNT`` at ``0xFFFFFFFF``
     - The next increment wraps to 0, so the set tag keeps following the
       commits.
