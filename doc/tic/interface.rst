=======================
 Lorca-TIC interface
=======================

1. Ports
========

The ports of ``lq_tic`` are listed in the following table. All inputs are
sampled and all outputs change on the rising edge of ``clk``, except the
asynchronous assertion of ``rst_n``. LANES is 160 and SUBADCS is 16 in the
shipped block.

===================  =====  ==============  =======================================
Port                 Dir    Width           Function
===================  =====  ==============  =======================================
``clk``              in     1               clock, 332.03 MHz
``rst_n``            in     1               asynchronous reset, active low
``adc_valid``        in     1               ``adc_data`` holds a word
``adc_data``         in     LANES x 7       samples, lane n at [7n+6:7n]
``hold``             in     1               stops calibration updates
``trim_offset``      out    SUBADCS x 7     offset codes, sub-ADC k at [7k+6:7k]
``trim_gain``        out    SUBADCS x 7     gain codes, sub-ADC k at [7k+6:7k]
``trim_skew``        out    SUBADCS x 7     skew codes, sub-ADC k at [7k+6:7k]
``irq``              out    1               interrupt, active high
``paddr``            in     12              APB byte address
``psel``             in     1               APB select
``penable``          in     1               APB enable
``pwrite``           in     1               APB write
``pwdata``           in     32              APB write data
``prdata``           out    32              APB read data
``pready``           out    1               APB ready
``pslverr``          out    1               APB error
===================  =====  ==============  =======================================

The block has two parameters, given in the following table. An illegal
combination stops elaboration with the name ``lq_error_illegal_tic_size``.

=============  =======  ======================================================
Parameter      Shipped  Rule
=============  =======  ======================================================
``LANES``      160      a multiple of ``SUBADCS``, with LANES / SUBADCS from
                        1 to 256
``SUBADCS``    16       2, 4, 8 or 16
=============  =======  ======================================================

Two further sizes are built: 32 lanes with 16 sub-ADCs for layout and the
per-landing checks, and 8 lanes with 4 sub-ADCs for proofs. In this document
N = LANES / SUBADCS (samples of one sub-ADC in a word), Q = log2(SUBADCS),
G = floor(log2(N)) and T_U = 4 x SUBADCS + 16 (the update latency, 80 in the
shipped block).

Cycles are counted on ``clk``. An action "in cycle c" is sampled at the
rising edge that ends cycle c, and a register written in cycle c holds its
new value from cycle c + 1.

2. Sample stream and trims
==========================

2.1 Words
---------

A word is accepted in every cycle in which ``adc_valid`` is 1 and the engine
is out of reset (section 7). Samples are 7-bit two's complement codes, -64 to
+63, lane 0 is the earliest sample of a word, and -64 and +63 are full
scale. Lane n comes from sub-ADC n mod SUBADCS, so every sub-ADC has N lanes
of every word. The stream has no backpressure and the engine never changes
it. The engine passes no sample on, so it adds no latency to the receive path.

The estimators assume random DC-balanced traffic whose statistics do not
repeat with a period of SUBADCS samples, or a sine whose phases spread evenly
over every sub-ADC. A sine at a frequency that is a simple fraction of the
sample rate, or a periodic test pattern, biases the gain and skew zeros.

2.2 Trim codes
--------------

Every sub-ADC k has three 7-bit two's complement codes, -63 to +63, on the
buses ``trim_offset``, ``trim_gain`` and ``trim_skew``. Their meaning at the
PHY is given in the following table, where LSB_O, LSB_G and LSB_T are
properties of the PHY that the engine does not use.

==========  ===================================================================
Trim        Effect of code c on sub-ADC k
==========  ===================================================================
offset      adds c x LSB_O to the sub-ADC's offset
gain        multiplies the sub-ADC's gain by (1 + c x LSB_G)
skew        delays the sub-ADC's sampling instant by c x LSB_T
==========  ===================================================================

The codes come from registers, are 0 after ``rst_n`` and never take the value
-64. They change only in the cycle after an update (section 5.4) and after an
accepted code write (section 6.3). The engine waits ``SETTLE`` valid words
after every update before it samples again (section 4.3), and it expects
every code change to reach the samples within ``SETTLE`` - 1 cycles (63 at the
reset value), because lane 0 of the first sampled word is paired with the
last sample of the word before it.

3. Statistics
=============

3.1 Sampled words
-----------------

A word accepted in cycle t is eligible when a word was also accepted in cycle
t - 1 and ``hold`` is 0 in cycle t. The first word after either reset is
therefore never eligible. An eligible word is sampled when the window state
(section 4.1) is COLLECT and ``CTRL.RUN`` is 1 in cycle t, and either the
window is not decimated or
its decimation count is ``DECIMATE`` - 1, with ``DECIMATE`` as latched for the
window. The decimation count is 0 at the start of every window, advances by
one with every eligible word that is not sampled and returns to 0 with every
sampled word. A window is decimated when it is a tracking window (section
4.2).

For lane n of a sampled word, x is the sample of the lane and x_prev the
sample before it in time: lane n - 1 of the same word, or for lane 0 lane
LANES - 1 of the word accepted in cycle t - 1.

3.2 Window sums
---------------

A window holds 2^WL sampled words, with WL the value of ``WINDOW`` latched at
its start. For every sub-ADC k it forms four exact sums over the lanes of
that sub-ADC in its sampled words:

- S1[k], the sum of x (signed),
- S2[k], the sum of abs(x),
- S3[k], the sum of abs(x - x_prev), the statistic of the sub-ADC pair
  k - 1 and k (sub-ADC -1 is SUBADCS - 1),
- FS[k], the number of samples at -64 or +63.

No sum is ever truncated or wrapped. When the last sampled word of a window
has been accepted in cycle t, the four sums of every sub-ADC are copied to the
snapshot, which reads the new values from cycle t + 5, and ``SNAPSHOTS``
reads one more from the same cycle. The snapshot holds its values until the next
window's snapshot replaces them or a reset clears them. The sums of a
discarded window (section 4.3) are dropped and never reach the snapshot.

3.3 Normalized means
--------------------

Estimation works on means scaled by 2^8, taken with shifts. With WL the
window's latched ``WINDOW`` and floor division throughout,

  m1[k] = floor(S1[k] x 2^8 / 2^(WL + G)),
  m2[k] = floor(S2[k] x 2^8 / 2^(WL + G)),
  m3[k] = floor(S3[k] x 2^8 / 2^(WL + G)),
  mean2 = floor((m2[0] + ... + m2[SUBADCS-1]) / SUBADCS),
  mean3 = floor((m3[0] + ... + m3[SUBADCS-1]) / SUBADCS).

Because N / 2^G lies from 1 to 2, each mean is the true mean per sample times
256 x N / 2^G (1.25 in the shipped block). m1 fits 16 bits signed, m2 and
mean2 15 bits and m3 and mean3 16 bits unsigned.

4. Windows and sequencer
========================

4.1 Window state
----------------

The window state is one of IDLE, SETTLE, COLLECT and ESTIMATE, and it moves
as follows, with each condition taken in cycle c and the new state holding
from cycle c + 1. The first row that applies decides.

==========================================  ===================================
Condition in cycle c                         State from cycle c + 1
==========================================  ===================================
``CTRL.RUN`` is 0                            IDLE
``hold`` is 1                                SETTLE, count 0
IDLE                                         SETTLE, count 0
SETTLE, count + a >= ``SETTLE``              COLLECT, window started
SETTLE otherwise                             SETTLE, count + a
COLLECT, the window's last word sampled      ESTIMATE, timer 1
COLLECT otherwise                            COLLECT
ESTIMATE, timer = T_U                        SETTLE, count 0
ESTIMATE otherwise                           ESTIMATE, timer + 1
==========================================  ===================================

Here a is 1 when a word is accepted in cycle c and 0 otherwise, the settle
count saturates at 255, and ``SETTLE`` is the register as held in cycle c.
The timer makes the ESTIMATE state last cycles t + 1 to t + T_U for a window
whose last word was sampled in cycle t. A reset of either kind sets the state
to IDLE, and the first cycle out of reset follows the table.

The first cycle in COLLECT is the first cycle of the window. ``WINDOW``,
``DECIMATE``, the window's kind and its set of loops (section 4.2) are
latched as held in that cycle and apply to the whole window and to its
update.

4.2 Phases
----------

With ``CTRL.MANUAL`` at 0 the sequencer runs the phases of the following
table in order. Each phase lasts for its number of counted windows, a counted
window being one whose update is applied (section 5.4). A phase with 0
windows is skipped, and TRACK lasts until ``RUN`` is cleared.

========  ==========================  ===========================================
Phase     Loops                       Windows
========  ==========================  ===========================================
OFFSET    offset                      ``PHASE_WINDOWS.OFFSET``
GAIN      offset and gain             ``PHASE_WINDOWS.GAIN``
SKEW      offset, gain and skew       ``PHASE_WINDOWS.SKEW``
TRACK     offset, gain and skew       without end
========  ==========================  ===========================================

Windows of TRACK are tracking windows. They are decimated, take the tracking
steps and keep the code hysteresis of section 5.4. Windows of the other phases
are acquisition windows. The phase is a register that changes together with
the window state. When the state leaves IDLE, the phase becomes the first
phase with a non-zero window count, or TRACK, with a phase count of 0, and
when the state becomes IDLE, the phase becomes IDLE. The update that
completes a phase moves it to the next phase with a non-zero window count,
or TRACK, from cycle t + T_U + 1. ``INT_STATUS.TRACK`` is set from the cycle
in which TRACK is entered.

With ``CTRL.MANUAL`` at 1 the phases are not used, and the phase reads MANUAL
while the state is not IDLE. The loops are those whose
bits ``CTRL.LOOP_OFFSET``, ``LOOP_GAIN`` and ``LOOP_SKEW`` are 1, and every
window is a tracking window when ``CTRL.MANUAL_TRACK`` is 1 and an acquisition
window otherwise. ``STATUS.PHASE`` reads the codes of the following table.

=====  ========
Code   Phase
=====  ========
0      IDLE (``RUN`` is 0)
1      OFFSET
2      GAIN
3      SKEW
4      TRACK
5      MANUAL
=====  ========

4.3 Discarded windows and cancelled updates
-------------------------------------------

A word accepted with ``hold`` at 1 is never sampled. If ``hold`` is 1 or
``RUN`` is 0 in any cycle of COLLECT, the window is discarded, and if either
is so in any cycle from t + 1 to t + T_U - 1 of ESTIMATE, the update is
cancelled: no loop accumulator, code, phase count, lock, ``UPDATES`` or
status bit changes because of that window. The snapshot of a window whose
last word was sampled is taken whether or not its update is cancelled. A new window then starts after ``hold`` has fallen and ``SETTLE``
words have been accepted with ``hold`` at 0, as the table of section 4.1
gives. A valid gap inside a window does not discard it. The word after the
gap is not eligible, and the window goes on with the next eligible word.

4.4 Low-signal windows
----------------------

A window with mean2 < 16 x ``LOS_LEVEL`` is a low-signal window. Its update is
not applied: no accumulator or code changes, the window does not count for
the phase, ``STATUS.LOW_SIGNAL`` reads 1 and ``INT_STATUS.LOW_SIGNAL`` is set,
each from cycle t + T_U + 1. Every window that is neither cancelled nor
low-signal clears ``STATUS.LOW_SIGNAL`` in the same cycle. Clearing ``RUN``
leaves ``STATUS.LOW_SIGNAL`` as it is, and either reset clears it.

4.5 Lock
--------

A lock count of 8 bits, saturating at 255, is updated by every applied
update. It advances by one when no code of an enabled loop moved by more than
one, and returns to 0 otherwise. ``STATUS.LOCK`` reads 1 while the count is
at least ``LOCK_WINDOWS``, and ``INT_STATUS.LOCK`` is set when ``LOCK`` rises.
The count is 0 after either reset and returns to 0 whenever the window state
becomes IDLE.

5. Estimation and loops
=======================

The arithmetic of this section is exact. Every quantity is an integer, a
shift right is a floor division, and the widths given never overflow.

5.1 Errors
----------

At the end of a window the engine forms for every sub-ADC k

  eO[k] = -m1[k],
  eG[k] = mean2 - m2[k],
  P[k] = 2 x m3[k] x mean2 - mean3 x (m2[k] + m2[k-1]),
  eT[k] = P[k+1] - P[k],

with indices modulo SUBADCS. Each error is a target minus a measured value, so
that adding it to its loop moves the trim toward the target. P is the pair
statistic normalized to first order for the gains of its two sub-ADCs. eT[k]
is negative when sub-ADC k samples late and 0 when it sits midway between its
neighbours, whatever the common delay.

5.2 Loop updates
----------------

Every loop accumulator is 19 bits signed, with the code in 1/4096 code units
(12 fraction bits), and is held within -258,048 to +258,048 (codes -63 and
+63). For the steps sO, sG and sT, the acquisition or tracking fields of
``STEP_ACQ`` and ``STEP_TRK`` according to the window's kind, the update of
sub-ADC k is

  uO[k] = sat(floor(eO[k] x 2^12 / 2^sO)),
  vG[k] = sat(floor(eG[k] x 2^12 / 2^sG)),
  uG[k] = 2^Q x floor(vG[k] / 2^Q),
  uT[k] = sgn(eT[k]) x 2^(12 - sT),

where sat limits to -2^20 to 2^20 - 1 and sgn is +1, 0 or -1. The common
parts cG = (uG[0] + ... + uG[SUBADCS-1]) / 2^Q and cT likewise are exact,
because every uG and uT is a multiple of 2^Q. The new accumulators are

  aO[k] = lim(aO[k] + uO[k]),
  aG[k] = lim(aG[k] + uG[k] - cG),
  aT[k] = lim(aT[k] + uT[k] - cT),

where lim limits to -258,048 to +258,048. A loop that is not enabled for the
window keeps its accumulators and codes. Without a limit, an update leaves
the sum of the gain accumulators and the sum of the skew accumulators
unchanged.

5.3 Rails
---------

An accumulator of an enabled loop at -258,048 or +258,048 after an applied
update is at a rail.
``INT_STATUS.RAIL_OFFSET``, ``RAIL_GAIN`` or ``RAIL_SKEW`` is set for the
trim of any such accumulator, from cycle t + T_U + 1. A code write that loads
a rail value sets no rail bit.

5.4 Codes
---------

After the accumulators of an applied update, every enabled code c moves
toward the rounded accumulator

  r = floor((a + 2^11) / 2^12),

which lies from -63 to +63. The new code is c + min(max(r - c, -M), M), where
M is ``MAX_STEP`` for offset and gain and 1 for skew. In a tracking window a
code moves only when abs(a - c x 2^12) >= 2^12, that is when the accumulator
has passed half a code beyond the point where it would round to the next
code, and holds otherwise.

An update of a window whose last word was sampled in cycle t is applied in
cycle t + T_U - 1 unless it is cancelled (section 4.3) or the window is a
low-signal window (section 4.4). The new codes appear on the trim ports and
in ``CODE_*`` from cycle t + T_U + 1, together with ``UPDATES``, the phase,
the lock, ``STATUS.LOW_SIGNAL`` and every interrupt status bit that the update
sets. ``UPDATES`` advances by one for every applied update, whatever loops are
enabled.

6. Software control
===================

6.1 Running and stopping
------------------------

``CTRL.RUN`` is 1 after ``rst_n``, so the engine calibrates from reset with
the register reset values. Clearing ``RUN`` stops the loops at once: the
window in progress is discarded and an update in ESTIMATE is cancelled.
Setting ``RUN`` again restarts the sequencer at its first phase with a settle
count of 0 and keeps the codes and accumulators.

6.2 Settings while running
--------------------------

While ``RUN`` is 1, writes to ``CODE_*``, ``STEP_ACQ``, ``STEP_TRK``,
``MAX_STEP``, ``SETTLE``, ``LOS_LEVEL``, ``LOCK_WINDOWS`` and
``PHASE_WINDOWS`` are refused with ``pslverr``, and so is a write to ``CTRL``
that changes ``MANUAL``, ``LOOP_OFFSET``, ``LOOP_GAIN``, ``LOOP_SKEW`` or
``MANUAL_TRACK``.
``WINDOW`` and ``DECIMATE`` can be written at any time, and a write applies
from the next window that starts after it (section 4.1).

6.3 Code writes
---------------

A write to ``CODE_OFFSETk``, ``CODE_GAINk`` or ``CODE_SKEWk`` accepted in
access cycle c sets the code to the written value and its accumulator to the
value x 4096, at the end of cycle c. The trim port shows the new code from
cycle c + 1. A write of -64, in bits [6:0], is refused with ``pslverr``.

7. Resets
=========

The block has two resets, and each can be applied alone. Their reach is given
in the following table.

==============================  ==================  ===========================
Part                            ``rst_n``           ``CTRL.SOFT_RESET``
==============================  ==================  ===========================
Register file, interrupts       reset               kept
APB port                        ``pready`` = 0      operates
Codes, accumulators             reset to 0          kept
Statistics, snapshot            reset               reset
Estimation, loop update         reset               reset
Sequencer, window state,        reset               reset
counts, lock
==============================  ==================  ===========================

``rst_n`` asserts asynchronously and is released through a two-flop
synchronizer, so the block leaves reset at the second rising edge of ``clk``
after ``rst_n`` rises. If ``rst_n`` rises too close to an edge for the first
flip-flop to take it, the release can come one edge later. In either case the
register file and the engine leave reset on the same edge.

Writing 1 to ``CTRL.SOFT_RESET`` in cycle c places the engine in reset from
cycle c + 1. Writing 0 in cycle c releases it at the end of cycle c + 2, so
the engine is out of reset from cycle c + 3. ``STATUS.SOFT_RESET`` reads 1
while the engine is in soft reset, from cycle c + 1 to cycle c + 2 of the
release.

While either reset is active no word is accepted and ``hold`` is ignored. An
update in flight when the soft reset asserts is cancelled. After the release
the window state is IDLE, the sequencer, counts, lock and decimation count
are 0, the snapshot and the window sums are 0, and no word counts as accepted
in the cycle before the release, so the first word is not eligible. While the
engine is in soft reset the snapshot, ``SNAPSHOTS``, ``UPDATES`` and the
status fields of the engine read 0, and ``CODE_*`` read the kept codes. Code
writes are accepted during the soft reset under the rule of section 6.2. The
first cycle after either release is an ordinary cycle for the stream and for
APB.

8. APB3 port
============

8.1 Transfers
-------------

The port is an APB3 slave with a 12-bit byte address and 32-bit data, clocked
by ``clk``. Outside reset ``pready`` is 1, so every transfer takes a setup
cycle and one access cycle. The access cycle is the cycle with ``psel``,
``penable`` and ``pready`` all at 1. ``prdata`` and ``pslverr`` are valid in
that cycle, and both are 0 in every other cycle. A read returns the register
value in the access cycle, and a write takes effect at the end of it.
Registers are word aligned, and an address with either of its two low bits
set is unmapped. Reads return signed fields sign-extended to 32 bits and
unsigned fields zero-extended. Reserved bits read 0 and are ignored on write.

No value of the map is wider than 32 bits. The statistics are read from the
window snapshot. After a window whose update is not cancelled, the snapshot
stays constant for at least T_U + 16 cycles. After a cancelled update the
next window can start sooner, and ``SNAPSHOTS`` tells software whether a new
snapshot arrived between two reads.

8.2 Errors
----------

``pslverr`` is 1 in the access cycle, and the access has no effect, for each
of the following:

- an unmapped address, including the ``CODE_*`` and ``STAT_*`` entries of k
  at or above SUBADCS,
- a write to a read-only register,
- a write refused while ``RUN`` is 1 (section 6.2),
- a write of -64 to a code,
- a write of ``WINDOW`` outside 4 to 16, of ``DECIMATE`` of 0, of
  ``STEP_ACQ`` or ``STEP_TRK`` with a skew field above 8, of ``MAX_STEP`` of
  0, or of ``LOCK_WINDOWS`` of 0, each in its field's bits.

An errored read returns 0.

8.3 Ready during reset
----------------------

``pready`` is 0 from the assertion of ``rst_n`` until the synchronized reset
releases. A transfer started in that time waits, and its access cycle is the
first cycle after the release. During the soft reset ``pready`` stays 1.

8.4 Interrupts
--------------

``INT_STATUS`` bits are set by the events of sections 4 and 5 and cleared by
writing 1 to them. A hardware set and a clear of the same bit in one cycle
leave the bit set. ``irq`` is 1 in every cycle in which ``INT_STATUS`` AND
``INT_ENABLE``, as held in that cycle, is not 0.

9. Register map
===============

9.1 Map
-------

The registers are listed in the following table. Every address not listed is
unmapped. RW registers read back what was written in their fields, RO
registers refuse writes, and W1C bits clear where 1 is written.

======  ====================  ====  ==========================================
Offset  Register              Type  Contents
======  ====================  ====  ==========================================
0x000   ``ID``                RO    0x4C51_5443
0x004   ``VERSION``           RO    minor [7:0] = 0, major [15:8] = 1
0x008   ``CONFIG``            RO    SUBADCS [7:0], LANES [31:16]
0x00C   ``CTRL``              RW    ``SOFT_RESET`` [0], ``RUN`` [1],
                                    ``MANUAL`` [2], ``LOOP_OFFSET`` [4],
                                    ``LOOP_GAIN`` [5], ``LOOP_SKEW`` [6],
                                    ``MANUAL_TRACK`` [7]
0x010   ``STATUS``            RO    ``SOFT_RESET`` [0], ``LOCK`` [1],
                                    ``LOW_SIGNAL`` [2], window state [5:4]
                                    (0 IDLE, 1 SETTLE, 2 COLLECT,
                                    3 ESTIMATE), ``PHASE`` [10:8]
0x014   ``INT_STATUS``        W1C   ``TRACK`` [0], ``LOCK`` [1],
                                    ``LOW_SIGNAL`` [2], ``RAIL_OFFSET`` [3],
                                    ``RAIL_GAIN`` [4], ``RAIL_SKEW`` [5]
0x018   ``INT_ENABLE``        RW    enables, bits as ``INT_STATUS``
0x020   ``WINDOW``            RW    log2 of sampled words per window [4:0]
0x024   ``DECIMATE``          RW    tracking decimation [9:0]
0x028   ``SETTLE``            RW    valid words after an update [7:0]
0x02C   ``PHASE_WINDOWS``     RW    ``OFFSET`` [7:0], ``GAIN`` [15:8],
                                    ``SKEW`` [23:16]
0x030   ``STEP_ACQ``          RW    ``OFFSET`` [3:0], ``GAIN`` [7:4],
                                    ``SKEW`` [11:8]
0x034   ``STEP_TRK``          RW    as ``STEP_ACQ``
0x038   ``MAX_STEP``          RW    codes per update [5:0]
0x03C   ``LOS_LEVEL``         RW    low-signal level [9:0]
0x040   ``LOCK_WINDOWS``      RW    updates for lock [7:0]
0x044   ``SNAPSHOTS``         RO    snapshots taken [31:0], wrapping
0x048   ``UPDATES``           RO    updates applied [31:0], wrapping
0x100   ``CODE_OFFSETk``      RW    offset code of sub-ADC k at 0x100 + 4k,
                                    signed [6:0]
0x140   ``CODE_GAINk``        RW    gain code at 0x140 + 4k, signed [6:0]
0x180   ``CODE_SKEWk``        RW    skew code at 0x180 + 4k, signed [6:0]
0x200   ``STAT_S1k``          RO    snapshot S1[k] at 0x200 + 4k, signed
0x240   ``STAT_S2k``          RO    snapshot S2[k] at 0x240 + 4k
0x280   ``STAT_S3k``          RO    snapshot S3[k] at 0x280 + 4k
0x2C0   ``STAT_FSk``          RO    snapshot FS[k] at 0x2C0 + 4k
======  ====================  ====  ==========================================

9.2 Reset values
----------------

The reset values of the writable fields are given in the following table.
The register file takes them at ``rst_n`` only.

==========================  =========  =======================================
Field                       Reset      Note
==========================  =========  =======================================
``CTRL.SOFT_RESET``         0
``CTRL.RUN``                1          calibrates from reset
``CTRL.MANUAL``             0          sequencer phases
``CTRL.LOOP_*``             0
``CTRL.MANUAL_TRACK``       0
``INT_ENABLE``              0
``WINDOW``                  7          128 sampled words
``DECIMATE``                64
``SETTLE``                  64
``PHASE_WINDOWS.OFFSET``    16
``PHASE_WINDOWS.GAIN``      32
``PHASE_WINDOWS.SKEW``      255
``STEP_ACQ``                O 6, G 5,  loop gains near 0.6, 0.5 and half a
                            T 1        skew code per window
``STEP_TRK``                O 8, G 7,
                            T 4
``MAX_STEP``                8
``LOS_LEVEL``               64         mean2 below 1,024
``LOCK_WINDOWS``            4
==========================  =========  =======================================

10. Requests that meet
======================

The following table gives the outcome wherever two requests meet on one
register or resource. A model can be written from it together with sections
2 to 9.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Code write while ``RUN`` is 1
     - Refused with ``pslverr``. The loops alone move the codes while they
       run.
   * - Code write and an applied update in one cycle
     - Cannot meet, because the update needs ``RUN`` at 1 and the write
       needs it at 0 in the same cycle.
   * - ``RUN`` cleared in the cycle an update is applied
     - ``RUN`` holds 0 only from the next cycle, so the update is applied
       and its codes appear. A code write from that next cycle on is
       accepted.
   * - ``WINDOW`` or ``DECIMATE`` written during a window
     - The window keeps its latched values. The write applies from the
       next window, also when it is accepted in the window's first cycle.
   * - ``hold`` rising in the cycle of a window's last word
     - The word is not sampled and the window is discarded.
   * - ``hold`` at 1 during ESTIMATE
     - The update is cancelled, up to cycle t + T_U - 1. In cycle t + T_U
       the codes are already decided and still appear.
   * - Soft reset written during a window or an update
     - The window is discarded and the update cancelled. Codes and
       accumulators keep their values.
   * - Soft reset written in cycle t + T_U - 1, so that it asserts in the
       cycle the codes of an applied update would move
     - The accumulators keep the values the update gave them in cycle
       t + T_U - 1, and no code, count, status or interrupt bit of that
       update changes.
   * - ``RUN`` cleared in cycle t + T_U - 1, and the update completes a
       phase or reaches the lock count
     - The codes, accumulators, ``UPDATES``, rail bits and ``LOW_SIGNAL`` of
       the update appear from cycle t + T_U + 1. The phase and the lock count
       go to IDLE and 0 with the window state, and no ``TRACK`` or ``LOCK``
       bit is set.
   * - ``RUN`` cleared in cycle t + T_U - 1 and a code write right after
     - Cannot meet. The next access cycle comes two cycles later at the
       earliest, after the codes of the update have moved, and the write
       then replaces the code and its accumulator (the value x 4096).
   * - Hardware set and a W1C clear of one ``INT_STATUS`` bit in one cycle
     - The bit stays set.
   * - ``CTRL`` write that clears ``RUN`` and changes ``MANUAL`` or a loop
       bit while ``RUN`` is 1
     - Refused as a whole. Software clears ``RUN`` first, then changes the
       mode.
   * - Valid gap inside a window, or on the word after its last word
     - The word after the gap is not eligible and the window goes on. A gap
       after the last word changes nothing.
   * - Low-signal window between normal windows
     - No update, not counted for the phase, ``LOW_SIGNAL`` set. The next
       window starts after ``SETTLE`` words.

11. Use with the equalizer
==========================

The engine and Lorca-EQ watch the same ADC bus, and both can remove sub-ADC
offsets, the engine by the PHY's analog trims and the equalizer by its
digital trims. Offset has one owner. When the engine's offset loop is used,
the engine runs to TRACK before the equalizer's bring-up starts, and the
equalizer's offset calibration is left out of its bring-up with its trims at
0. If the equalizer learned its trims first, the engine would then null the
analog offsets and the equalizer would subtract a stale offset from a
zero-mean stream.
