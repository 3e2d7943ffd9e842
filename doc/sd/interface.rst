======================
 Lorca-SD interface
======================

1. Ports
========

The ports of ``lq_sd`` are listed in the following table. All inputs are
sampled and all outputs change on the rising edge of ``clk``, except the
asynchronous assertion of ``rst_n``. LANES is 320 in the shipped block.

===============  =====  ===========  ==========================================
Port             Dir    Width        Function
===============  =====  ===========  ==========================================
``clk``          in     1            clock, 332.03 MHz
``rst_n``        in     1            asynchronous reset, active low
``in_valid``     in     1            ``in_data`` holds a word
``in_data``      in     LANES x 8    samples, lane n at [8n+7:8n]
``hold``         in     1            freezes adaptation
``dec_valid``    out    1            ``dec_data`` holds a word
``dec_data``     out    LANES x 2    Gray symbols, lane n at [2n+1:2n]
``paddr``        in     12           APB byte address
``psel``         in     1            APB select
``penable``      in     1            APB enable
``pwrite``       in     1            APB write
``pwdata``       in     32           APB write data
``prdata``       out    32           APB read data
``pready``       out    1            APB ready
``pslverr``      out    1            APB error
===============  =====  ===========  ==========================================

The block has three parameters, given in the following table. An illegal
combination stops elaboration.

===============  =======  =====================================================
Parameter        Shipped  Rule
===============  =======  =====================================================
``LANES``        320      a multiple of ``BLOCK``, at most 4,096
``BLOCK``        32       a power of two from 4 to 64
``ADAPT_LANES``  10       divides ``LANES``, from 1 to 16
===============  =======  =====================================================

Two further sizes are built: 32 lanes with BLOCK 32 and ADAPT_LANES 8 for
layout and the per-landing checks, and 8 lanes with BLOCK 4 and ADAPT_LANES 8
for proofs. In this document H = BLOCK / 2 (the half-block), K = LANES /
BLOCK (blocks per word), S = LANES / ADAPT_LANES (the lane stride) and L =
6 + log2(H) (the latency, 10 in the shipped block).

Cycles are counted on ``clk``. An action "in cycle c" is sampled at the
rising edge that ends cycle c, and a register written in cycle c holds its
new value from cycle c + 1.

2. Sample stream
================

2.1 Words and latency
---------------------

A word is accepted in every cycle in which ``in_valid`` is 1 and the datapath
is out of reset. Lane 0 is the earliest sample. Samples are 8-bit two's
complement values equalized to the 1+D target. The stream has no
backpressure, and a word can be accepted in every cycle.

A word accepted in cycle t gives exactly one output word, with ``dec_valid``
at 1, in cycle t + L. Output words leave in the order of the input words, and
``dec_valid`` is 0 in every other cycle, so the pattern of gaps in
``in_valid`` reappears on ``dec_valid`` delayed by L. ``dec_data`` keeps its
last value while ``dec_valid`` is 0, and is 0 after either reset.

2.2 Symbol alignment
--------------------

Valid words are counted from W = 0 after a datapath reset, and the input
sample of stream index LANES x W + n is lane n of input word W. Output lane n
of output word W is the decision on the input sample of stream index LANES x
W + n - H. The last H samples of an input word are therefore decided in the
next output word. On a continuous stream this adds one cycle, so the latency
from a sample to its symbol is at most L + 1 cycles (11 in the shipped
block). Around a gap the last H decisions of a burst wait inside the block
and leave with the output of the next valid word. All state that spans words
advances only on valid words, so the output is the detection of the
concatenated valid words, whatever the gaps.

In the first output word after a datapath reset, lanes 0 to H - 1 are
decisions on the cleared carry (section 3.4) and carry no data.

3. Detection
============

The datapath is bit-exact to the definitions of this section, which a model
must follow. Every quantity is an unsigned or two's complement integer, and
no sum in this section overflows its width.

3.1 Trellis and branch metrics
------------------------------

The trellis has four states, the previous level index p (0 to 3, 0 the
lowest level). A step from state p with the current level index c has the
reference r[p][c], an 8-bit signed value held as entry i = 4p + c of a
reference set. For the sample y of stream index k, the branch metric of
transition (p, c) is

  d = y - r[p][c]  (9 bits signed),

  bm = min(floor(d^2 / 16), 127)  (7 bits unsigned),

with r taken from the active set that the input word holding y uses
(section 5). The step matrix B_k of the sample has entry B_k[p][c] = bm.

3.2 Span matrices
-----------------

A span matrix P of a run of consecutive steps holds, for each start state s
and end state e, a metric P[s][e] and a survivor. The metric is the least
sum of branch metrics over paths that start in state s before the first step
and end in state e at the last step. The survivor lists the states after
every step of the run except the last, which is e itself, earliest first.
Entry [s][e] has index 4s + e. A single step has B_k as its metrics and an
empty survivor.

Two adjacent spans A (earlier) and B combine by the min-plus product C = A x
B:

  C[s][e] = min over m of A[s][m] + B[m][e],

where the minimum takes the lowest m among equal sums. The survivor of
C[s][e] is the survivor of A[s][m], then m, then the survivor of B[m][e].

The input word is cut into 2K half-blocks h0 to h(2K-1) of H samples, h(j)
holding lanes jH to jH + H - 1. The half-block matrix of h(j) is the product
of its H step matrices in a fixed bracketing: at level 1 the steps are paired
(0, 1), (2, 3) and so on, and at each further level the products of the
level below are paired in the same way, up to level log2(H). At BLOCK 32 a
half-block matrix has 11-bit metrics and a survivor of 15 symbols.

3.3 Blocks and windows
----------------------

Output word W is decided in K blocks of BLOCK lanes. Block b covers output
lanes bBLOCK to bBLOCK + BLOCK - 1, which are the samples of half-blocks
h(2b - 1) and h(2b) of input word W. h(-1) and h(-2) are h(2K - 1) and
h(2K - 2) of the previous valid input word, and are taken from the carry of
section 3.4. Each block is decided over a window of four half-block
matrices: the warm-up X = h(2b - 2), the block's own halves Y = h(2b - 1) and
Z = h(2b), and the tail T = h(2b + 1). With ties always taken at the lowest
index, the block's decisions are found as follows:

  alpha(s) = min over s0 of X[s0][s],

  beta(e) = min over e1 of T[e][e1],

  u(m) = min over s of alpha(s) + Y[s][m], with s_u(m) the lowest s that
  reaches it,

  v(m) = min over e of Z[m][e] + beta(e), with e_v(m) the lowest e that
  reaches it,

  m* = the lowest m that minimizes u(m) + v(m).

The decisions of the block's first H lanes are the survivor of Y[s_u(m*)][m*]
followed by m*, and those of its last H lanes are the survivor of
Z[m*][e_v(m*)] followed by e_v(m*). alpha and beta have the width of a
half-block metric, u and v one bit more, and u + v two bits more.

The decided path has the least window cost, alpha(s) + Y[s][m] + Z[m][e] +
beta(e), over every start state of the warm-up and every end state of the
tail. Where two paths of the window have the same cost, the decisions can
differ from those of a serial add-compare-select recursion over the same
metrics, because tie-broken survivors are not associative. They equal the
serial decisions wherever the least cost is reached by one path only.

3.4 Carry across words
----------------------

The metrics of h(2K - 2) and the metrics and survivors of h(2K - 1) of every
valid word are carried to the next valid word, where they are h(-2) and
h(-1) of block 0. Invalid cycles leave the carry unchanged. After a datapath
reset the carry is cleared: every metric is 0 and every survivor symbol is 0.
In the first output word the first H lanes are then the survivor symbols 0 of
Y[s_u(m*)][m*], which are all 0 except the last lane, m*.

3.5 Output map
--------------

Let a(n) be the decided level index of output stream index n (section 2.2),
with a(-1) = 0 after a datapath reset. With ``CTRL.PRECODE`` at 0 the output
level is o(n) = a(n). With ``PRECODE`` at 1 it is o(n) = (a(n) + a(n - 1))
mod 4, the decoder of a 1/(1+D) mod 4 transmit precoder. a(n - 1) of lane 0
is lane LANES - 1 of the previous valid output word, whatever ``PRECODE`` was
then. The symbol of lane n is ``dec_data[2n+1:2n]`` = {o[1], o[1] XOR o[0]}
(levels 0 to 3 map to 00, 01, 11, 10), with bit 2n + 1 sent first.

An output word on the port in cycle u uses ``PRECODE`` as held in cycle u - 1,
so a write accepted in cycle c applies from the output word in cycle c + 2.

4. APB3 port
============

4.1 Transfers
-------------

The port is an APB3 slave with a 12-bit byte address and 32-bit data, clocked
by ``clk``. Outside reset ``pready`` is 1, so every transfer takes a setup
cycle and one access cycle. The access cycle is the cycle with ``psel``,
``penable`` and ``pready`` all at 1. ``prdata`` and ``pslverr`` are valid in
that cycle, and both are 0 in every other cycle. A read returns the
register value in the access cycle, and a write takes effect at the end of
it. Registers are word aligned, and an
address with either of its two low bits set is unmapped.

Reads return signed fields sign-extended to 32 bits and unsigned fields
zero-extended. Reserved bits read 0 and are ignored on write.

4.2 Errors
----------

``pslverr`` is 1 in the access cycle, and the access has no effect, for each
of the following:

- an unmapped address,
- a write to a read-only register,
- a write to ``CMD`` with a bit set outside bits 0 and 1,
- a write to ``CMD`` of which any command is refused (sections 5 and 6),
- a write of ``ADAPT`` with ``STEP_ACQ`` or ``STEP_TRK`` above 11, of
  ``REF_UNIT`` with bits [4:0] above 21, or of ``ERR_WINDOW`` with bits [4:0]
  above 24,
- a write to ``SHADOW_REFi`` while ``STATUS.BUSY`` or ``STATUS.PENDING`` is 1,
- a write to ``SHADOW_REFi``, or to ``CMD`` with any command bit, while the
  datapath is in reset.

An errored read returns 0. A write of 0 to ``CMD`` is accepted and does
nothing.

4.3 Ready during reset
----------------------

``pready`` is 0 from the assertion of ``rst_n`` until the synchronized reset
releases. A transfer started in that time waits, and its access cycle is the
first cycle after the release. During the soft datapath reset ``pready``
stays 1.

5. Resets
=========

The block has two resets, and each can be applied alone. Their reach is given
in the following table.

=========================  ==================  ================================
Part                       ``rst_n``           ``CTRL.DP_RESET``
=========================  ==================  ================================
Register file              reset               kept
APB port                   ``pready`` = 0      operates, datapath commands
                                               refused
Datapath, carry, output    reset               reset
Reference sets and         reset, grid of      reset, grid of ``REF_UNIT``
accumulators               ``REF_UNIT`` = 16
Adaptation, monitor,       reset               reset
PRBS checker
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

While either reset is active, ``dec_valid`` is 0 and ``in_valid`` and ``hold``
are ignored. A word in flight when the datapath reset asserts is discarded,
so a word accepted in cycle t gives no output if the reset is active in any
cycle from t + 1 to t + L. After the release the datapath starts as follows:

- the carry is cleared, the word count W and a(-1) are 0,
- the shadow set, the active set and the accumulators hold the grid
  (section 6.1), the set tag is 0, no commit is pending and ``COMMIT_COUNT``
  and ``UPDATE_COUNT`` are 0,
- the rotation, the tracking count, the interval count and the drain count of
  ``STATUS.BUSY`` are 0,
- the error power window, ``ERR_WINDOWS``, the PRBS checker and its copies
  are cleared.

The first cycle after the release is an ordinary cycle for the stream and for
APB. A word on the port in that cycle is accepted, and every access is
decided on the state above.

While the datapath is in reset, ``COMMIT_COUNT``, ``UPDATE_COUNT``,
``ERR_POWER_*``, ``ERR_WINDOWS``, ``PRBS_STATUS`` and ``PRBS_ERR_*`` read 0,
``STATUS`` reads only ``DP_RESET`` set, and ``SHADOW_REFi`` and
``ACTIVE_REFi`` read the grid of ``REF_UNIT`` as held in the access cycle
(section 6.1).

6. Reference sets and adaptation
================================

6.1 Sets and the grid
---------------------

The block holds a shadow set and an active set of 16 references, and 16
accumulators of 20 bits. Entry i = 4p + c of the shadow set is always bits
[19:12] of accumulator i, so ``SHADOW_REFi`` reads those bits. Every input
word takes the active set held when it is accepted, and the set carries a
2-bit tag that counts commits modulo 4.

The grid of a unit U is the set with entry r[p][c] = U x (A[c] + A[p]), A =
{-3, -1, +1, +3}. ``rst_n`` loads the grid of 16 (outer levels +-96) into the
accumulators (value in bits [19:12], lower bits 0) and into the active set.
While the datapath reset is active, the accumulators and the active set load
the grid of ``REF_UNIT`` as held in the previous cycle, once every cycle, so
the datapath leaves reset with the grid of ``REF_UNIT`` as held in the last
cycle of the reset. A write of ``REF_UNIT`` outside the datapath reset has no
effect until the next datapath reset.

6.2 Commits
-----------

A commit copies the shadow set into the active set. It is requested by
software (``CMD.COMMIT``) or by adaptation (section 6.5), and is then
pending, which ``STATUS.PENDING`` shows. A pending commit is applied to the
first valid word accepted in a cycle in which it is pending. If that cycle is
a, the word accepted in cycle a and every later word use the shadow set as
held in cycle a, and from cycle a + 1 ``ACTIVE_REFi`` reads the new set, the
tag and ``COMMIT_COUNT`` have advanced by one and ``PENDING`` reads 0. A
commit therefore applies to whole input words. Output blocks whose window
reaches into the previous word can see branch metrics of two sets, which is
the defined behaviour.

A software commit accepted in access cycle c is pending from cycle c + 1.
It is refused while ``STATUS.BUSY`` or ``STATUS.PENDING`` is 1 and while the
datapath is in reset. ``hold`` does not affect it.

6.3 Update words and lanes
--------------------------

A valid word accepted in cycle t is an update word when ``ADAPT.RUN`` is 1
and ``hold`` is 0 in cycle t, and either ``ADAPT.TRACK`` is 0 (acquisition)
or ``TRACK`` is 1 and the tracking count is 63. The tracking count is a
6-bit counter that advances, modulo 64, with every valid word accepted while
``RUN`` is 1, ``hold`` is 0 and ``TRACK`` is 1, so every 64th such word
updates. It keeps its value in every other cycle.

Adaptation and the error monitor read ADAPT_LANES lanes of every output
word, lanes k_j = R + j x S for j = 0 to ADAPT_LANES - 1, where R is the
rotation as held when input word W is accepted. R starts at 0, and advances
by one modulo S after every update word, so the next word uses the next
rotation.

6.4 Errors
----------

For output lane k of output word W, the error is

  e = y - r[a(n - 1)][a(n)]  (9 bits signed),

with n = LANES x W + k - H the stream index of the lane, y the input sample
of that index (0 for n < 0), a the raw decided level indices of section 3.5
(before the precoding decode) and r the active set that input word W used.
The set is carried with the word, so a commit while the word is in flight
does not change its error.

6.5 Updates and adaptation commits
----------------------------------

For an update word accepted in cycle t, every transition i = 4p + c gets the
gradient g_i, the sum of sgn(e) over the word's adaptation lanes with
a(n - 1) = p and a(n) = c, where sgn is +1, 0 or -1. Accumulator i becomes
acc_i + g_i x 2^STEP, saturated to -2^19 to 2^19 - 1, at the end of cycle t +
L + 2, with STEP as ``STEP_ACQ`` or ``STEP_TRK`` held in cycle t according to
the word's mode. The new shadow set reads from cycle t + L + 3, and
``UPDATE_COUNT`` reads one more from that cycle.

An interval count counts the added updates. When an update is added and the
count plus one reaches ``COMMIT_INTVL`` as held in cycle t + L + 2, or
exceeds it, the count returns to 0 and adaptation requests a commit in cycle
t + L + 3, which is pending from cycle t + L + 4. Otherwise the count
advances by one. With ``COMMIT_INTVL`` at 0 the
count keeps its value and adaptation never requests a commit.

An adaptation commit is dropped in a cycle in which ``hold`` is 1: a request
made in such a cycle is never pending, and a pending adaptation commit is
cancelled, so no word uses it. A request made while a commit is already
pending is merged with it (the applied set is the shadow set at
application), unless that commit is applied in the cycle of the request,
when the request becomes a new pending commit.

6.6 Busy and software writes
----------------------------

``STATUS.BUSY`` is 1 in every cycle in which ``ADAPT.RUN`` is 1 and in the 16
cycles after the last such cycle, which covers every update still in flight.
Cycles in which the datapath is in reset do not count, so ``BUSY`` is 0 in the
first cycle after the release unless ``RUN`` is 1.
A write to ``SHADOW_REFi`` loads accumulator i with the written value in bits
[19:12] and 0 below, at the end of the access cycle. Software writes the
shadow set and commits it while ``BUSY`` and ``PENDING`` are 0, otherwise the
access is refused with ``pslverr``. A typical sequence is: clear ``ADAPT.RUN``,
wait until ``STATUS.BUSY`` and ``STATUS.PENDING`` read 0, write the
references, write ``CMD.COMMIT`` and wait until ``PENDING`` reads 0.

7. Monitor
==========

7.1 Error power
---------------

For every valid output word the monitor adds the squares of the errors of
its adaptation lanes (section 6.4) to a 48-bit sum and counts the word,
whether or not the word is an update word. A word accepted in cycle t is
added at the end of cycle t + L + 2. When the count of the added word reaches
2^ERR_WINDOW, with ``ERR_WINDOW`` as held in cycle t + L + 2, or exceeds it,
the window ends: the sum including that word is copied to the error power
snapshot, ``ERR_WINDOWS`` advances by one (16 bits, wrapping), and the sum and
count start again from 0 with the next word. The snapshot and ``ERR_WINDOWS``
read the new values from cycle t + L + 4.

The snapshot is read as ``ERR_POWER_LO`` (bits [31:0]) and ``ERR_POWER_HI``
(bits [47:32]). A read of ``ERR_POWER_LO`` copies bits [47:32] of the
snapshot as held in the access cycle into ``ERR_POWER_HI``, which returns that
copy. The mean square error per sample is the snapshot divided by
ADAPT_LANES x 2^ERR_WINDOW.

7.2 PRBS31 checker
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
change in cycle u + 4. ``PRBS_CTRL.EN`` is taken as held in cycle u, so a word
on the output port while ``EN`` is 0 is neither counted nor counted toward
lock. ``LOCK`` reads 0 in every cycle in which ``EN`` is 0, and in each such
cycle the lock and the run of error-free words start again. A word that left
the port while ``EN`` was 0 is skipped when it reaches the checker, so it does
not start the run again either. The bit history advances with every output
word whatever ``EN`` is.

A read of ``PRBS_ERR_LO`` returns bits [31:0] of the count and copies bits
[63:32] to ``PRBS_ERR_HI``, which returns that copy. ``CMD.PRBS_CLEAR`` in
access cycle c sets the count to 0. Words on the output port up to cycle
c - 4 are cleared, and words from cycle c - 3 on are counted.

8. Register map
===============

8.1 Map
-------

The registers are listed in the following table. Every address not listed
is unmapped. RW registers read back what was written in their fields, RO
registers refuse writes and WO registers read 0.

======  ==================  ====  ============================================
Offset  Register            Type  Contents
======  ==================  ====  ============================================
0x000   ``ID``              RO    0x4C51_5344
0x004   ``VERSION``         RO    minor [7:0] = 0, major [15:8] = 1
0x008   ``CONFIG``          RO    BLOCK [7:0], ADAPT_LANES [15:8], LANES
                                  [31:16]
0x00C   ``CTRL``            RW    ``DP_RESET`` [0], ``PRECODE`` [1]
0x010   ``CMD``             WO    ``COMMIT`` [0], ``PRBS_CLEAR`` [1]
0x014   ``STATUS``          RO    ``DP_RESET`` [0], ``BUSY`` [1],
                                  ``PENDING`` [2], ``TAG`` [5:4]
0x020   ``ADAPT``           RW    ``RUN`` [0], ``TRACK`` [1], ``STEP_ACQ``
                                  [7:4], ``STEP_TRK`` [11:8]
0x024   ``COMMIT_INTVL``    RW    updates per adaptation commit [15:0]
0x028   ``REF_UNIT``        RW    grid unit [4:0], 0 to 21
0x02C   ``COMMIT_COUNT``    RO    commits applied [31:0], wrapping
0x030   ``UPDATE_COUNT``    RO    updates added [31:0], wrapping
0x040   ``SHADOW_REFi``     RW    shadow entry i at 0x040 + 4i, i = 0 to 15,
                                  signed [7:0]
0x080   ``ACTIVE_REFi``     RO    active entry i at 0x080 + 4i, signed [7:0]
0x0C0   ``ERR_WINDOW``      RW    log2 of the window in words [4:0], 0 to 24
0x0C4   ``ERR_POWER_LO``    RO    snapshot [31:0]
0x0C8   ``ERR_POWER_HI``    RO    copy of snapshot [47:32] in [15:0]
0x0CC   ``ERR_WINDOWS``     RO    windows ended [15:0], wrapping
0x0D0   ``PRBS_CTRL``       RW    ``EN`` [0]
0x0D4   ``PRBS_STATUS``     RO    ``LOCK`` [0]
0x0D8   ``PRBS_ERR_LO``     RO    error count [31:0]
0x0DC   ``PRBS_ERR_HI``     RO    copy of error count [63:32]
======  ==================  ====  ============================================

8.2 Reset values
----------------

The reset values of the writable fields are given in the following table.
The register file takes them at ``rst_n`` only.

====================  ===========  ============================================
Field                 Reset        Note
====================  ===========  ============================================
``CTRL.DP_RESET``     0
``CTRL.PRECODE``      0            plain 1+D output
``ADAPT.RUN``         1            the block adapts from reset
``ADAPT.TRACK``       0            acquisition
``ADAPT.STEP_ACQ``    7            2^7 in accumulator LSBs, 1/32 reference LSB
``ADAPT.STEP_TRK``    4            1/256 reference LSB
``COMMIT_INTVL``      16
``REF_UNIT``          16           grid levels -96 to +96
``ERR_WINDOW``        10           1,024 words
``PRBS_CTRL.EN``      0
====================  ===========  ============================================

``STATUS.TAG`` is the tag of the active set. ``STATUS.BUSY`` and
``STATUS.PENDING`` are defined in section 6. ``CMD`` bits are commands that
act in the access cycle and are never stored.

9. Requests that meet
=====================

The following table gives the outcome wherever two requests meet on one
register or resource. A model can be written from it together with sections
2 to 8.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Shadow write or ``CMD.COMMIT`` while ``STATUS.BUSY`` is 1
     - Refused with ``pslverr``, so adaptation and software never race on the
       shadow set.
   * - Shadow write or ``CMD.COMMIT`` while a commit is pending
     - Refused with ``pslverr``. The pending commit is not affected.
   * - ``CMD.COMMIT`` while ``hold`` is 1, or in the cycle ``hold`` rises
     - Accepted and applied as in section 6.2.
   * - Adaptation commit request in a cycle with ``hold`` at 1, including the
       cycle in which ``hold`` rises
     - Dropped. The active set stays at the last committed set, and the
       interval count restarts from 0 as for an applied request.
   * - ``hold`` at 1 while an adaptation commit is pending
     - The pending commit is cancelled.
   * - Adaptation commit request while a commit is pending
     - Merged into the pending commit, unless that commit is applied in the
       cycle of the request (section 6.5).
   * - Pending commit and a valid word in the same cycle
     - The word uses the new set, and so does every later word.
   * - Update words on consecutive cycles with ``COMMIT_INTVL`` at 1
     - Every update requests a commit, and commits apply to consecutive
       words.
   * - ``CMD`` write with both commands, one of them refused
     - The whole write is refused with ``pslverr``, and neither command takes
       effect.
   * - ``ADAPT`` write under traffic
     - Words accepted from cycle c + 1 on, where c is the access cycle, use
       the new ``RUN``, ``TRACK`` and steps. Updates of earlier words keep the
       step of their own cycle.
   * - ``COMMIT_INTVL`` written below the interval count
     - The next added update requests a commit.
   * - ``ERR_WINDOW`` written below the running word count
     - The window ends with the next word that the monitor adds.
   * - ``CTRL.PRECODE`` write under traffic
     - Output words from cycle c + 2 on use the new value. a(n - 1) is carried
       as the raw decision, so the first decoded symbol after the switch is
       correct.
   * - ``REF_UNIT`` write while the datapath reset is active
     - Loaded as the grid from the next cycle on. The grid at release is the
       one of the last reset cycle.
   * - ``CMD.PRBS_CLEAR`` against counting
     - As in section 7.2: words on the output port up to cycle c - 4 are
       cleared, later words counted.
   * - Read of ``ERR_POWER_HI`` or ``PRBS_ERR_HI`` without a read of the low
       word before it
     - Returns the copy of the last low-word read (0 after either reset).
   * - ``COMMIT_COUNT`` or ``UPDATE_COUNT`` at 0xFFFF_FFFF
     - The next increment wraps to 0.
   * - Datapath reset while a commit is pending
     - The commit is discarded, and the grid is loaded.
   * - ``rst_n`` while the soft datapath reset is active
     - Everything is reset, including ``CTRL.DP_RESET``, so the datapath
       leaves reset together with the register file.
   * - Any access while ``rst_n`` or its synchronized reset is asserted
     - ``pready`` is 0 and the transfer waits. It completes in the first cycle
       after the release, with every register at its reset value.
   * - Access in the first cycle after ``rst_n`` or the soft reset is released
     - Decided on the state after reset (section 5). A shadow write or a
       commit in that cycle is accepted if ``BUSY`` is 0 and acts on the grid.
   * - Access while the soft datapath reset is active
     - Completes without wait. Writes to ``SHADOW_REFi`` and ``CMD`` with a
       command bit are refused with ``pslverr``. Other registers are read and
       written as usual.
