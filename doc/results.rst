===============================
 Lorca-EQ measured performance
===============================

1. Bench
========

The targets of the block are measured on the complete Verilated top in the C++
harness, with the channel model of `Channel model <channel.rst>`__ as the PHY.
The ``phase_code`` of the block is fed back to the PHY in every cycle, so
timing recovery runs in closed loop through the PHY delay of four words.
Every run starts from cold, with every register at its reset value, and is
brought up by the sequencer (section 2). Each channel and variant runs at the
noise level and main position P given for it in
``dv/tests/cases/noise_levels.txt``, with the fixed channel seed 201 plus the
channel index. The channel has no sub-ADC offsets except in the offset runs
of section 3.3.

The serial equalizer of `Channel model <channel.rst>`__, section 3, runs on the
same transmitted symbols and the same noise, sampled at its own best phase
code from the same file. It keeps its own schedule of training, acquisition
and measurement step, so it adapts during every window in which it is
measured.

The programs are in ``dv/perf``. The make targets of the following table run
both variants, ``PERF_JOBS`` jobs at a time (2 by default), and end with
``N passed, N failed``.

==============  =====  =====================================================
Target          LANES  Measures
==============  =====  =====================================================
``converge``    160    convergence target on the four channels (section 3)
``converge20``  20     the same at the reduced size, for CI
``swing``       160    convergence target with sub-ADC offsets and at
                       reduced swing (section 3.3)
``swing20``     20     the reduced swings at the reduced size, for CI
``curve``       160    SNR against symbols from cold (section 4)
``curve20``     20     the same at the reduced size
``toggles``     160    toggle target (section 5)
``toggles20``   20     toggle target at the reduced size, for CI
==============  =====  =====================================================

``perf_build`` and ``perf_build20`` build without running. On the project
machine, which has eight cores and was running other jobs at the time,
``converge``, ``swing``, ``toggles`` and ``curve`` took 7 min 31 s in all with
``PERF_JOBS=4``. That time includes the two 160-lane builds, which took 2 to 3
minutes each with four compile jobs. Of the runs themselves, ``swing`` took
about 1.5 minutes and ``toggles`` and ``curve`` under one minute each. In
continuous integration, with eight jobs at a time and other targets running
beside them, ``converge20`` took 150 s including the 20-lane builds,
``swing20`` 102 s and ``toggles20`` 43 s. ``curve20``, run outside CI with
``PERF_JOBS=4``, took 89 s including its builds.

2. Bring-up
===========

Every run leaves all registers at their reset values except ``MAIN_POS``,
which it writes with P of its channel. It then writes ``SEQ_CTRL`` with
``EN`` and ``AUTO`` and pulses ``CTRL.DP_RESET``, and the first word after
the release is symbol 0. The sequencer calibrates the offsets, seeds the
levels and thresholds from ``CAL_AMPL``, and runs its TIMING, FFE, DFE and
TRACK steps with the reset step lengths. The reset values themselves are
given in `Lorca-EQ interface <interface.rst>`__, sections 5.1 and 8.1.

The following table gives the words of each step from the cold start at the
reset step lengths. The steps take the same words at both sizes, and 2^21
symbols are 13,107 words at 160 lanes and 104,858 words at 20 lanes. The
step that ``curve`` and ``curve20`` read at each of their checkpoints
(section 4) agrees with the table, and every run of section 3 is in TRACK at
the freeze.

======  ==================  ==============================  ==============================
Step    Length              Words from cold, ``lq_eq_ffe``  Words from cold, ``lq_eq_dfe``
======  ==================  ==============================  ==============================
OFFSET  ``CAL_WORDS`` run   0 to 2,112                      0 to 2,112
TIMING  ``SEQ_LEN_TIMING``  2,112 to 2,368                  2,112 to 2,368
FFE     ``SEQ_LEN_FFE``     2,368 to 10,560                 2,368 to 10,560
DFE     ``SEQ_LEN_DFE``     skipped                         10,560 to 12,608
TRACK   until the freeze    from 10,560                     from 12,608
======  ==================  ==============================  ==============================

The OFFSET step ends with its calibration run, which at 160 lanes makes one
correction per sub-ADC and two amplitude measurements. At 20 lanes the run
completes no calibration block, so the trims stay at 0, but it measures the
amplitude and seeds the levels in the same way.

3. Convergence
==============

3.1 Measurement
---------------

A run streams 2^21 symbols from the cold start and then sets
``ADAPT_CTRL.FREEZE``, while timing recovery goes on in tracking. A commit
pending at the freeze is applied to the next word, and then the committed
set and the trims are read over APB. The measurement window is the 2^22
symbols that follow, after two words for the datapath model to settle.

The symbol error rate (SER) compares the decisions on ``dec_data`` with the
transmitted symbols. Output lane n of word W decides input sample
LANES x W + n - P, and a phase code more than half a UI from 64 samples a
neighbouring symbol, so the run aligns by the whole symbols of the phase code
at the freeze and reports the shift. The window holds about 420 errors at SER
1e-4, so the ratio of two error counts near the limit has a standard
deviation of about 6 %.

The SNR is 10 log10 of the power of the four conditional level means (the
mean of y over the symbols decided at each level, taken around their average)
divided by the mean squared distance of y from the mean of its decided level.
For the block, y is the y_hat of the transaction-level datapath, run on the
same ADC words with the frozen set and trims. Its decisions must equal those
of the block in every word of the window. For the serial equalizer, y is its
output over the same symbols.

A run passes when the SNR of the block is at most 0.5 dB below that of the
serial equalizer, its SER is at most twice the serial SER, the datapath
model matches in every word, and both rail bits of ``TIMING_STATUS`` read 0
at the end of the window.

3.2 Results
-----------

The following table gives the results of ``converge`` (LANES = 160) and
``converge20`` (LANES = 20) with every register at reset except
``MAIN_POS``. SNR is in dB, the ratio is block SER over serial SER, and the
gated taps and the phase code are those at the freeze. Every run matched the
datapath model in every word, ended with both rail bits at 0 and needed no
symbol shift. Both targets ended with 8 passed, 0 failed.

=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ====  ======
Channel  Variant        Target          Block dB  Serial dB  Block SER  Serial SER  Ratio  Gated  Code  Result
=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ====  ======
b2b      ``lq_eq_ffe``  ``converge``    18.39     18.60      1.48e-4    9.82e-5     1.51   11     66    pass
500m     ``lq_eq_ffe``  ``converge``    18.53     18.73      1.21e-4    8.65e-5     1.40   10     66    pass
2km      ``lq_eq_ffe``  ``converge``    18.29     18.61      1.82e-4    1.08e-4     1.69   9      65    pass
3km      ``lq_eq_ffe``  ``converge``    18.58     18.78      1.24e-4    9.11e-5     1.36   6      65    pass
b2b      ``lq_eq_dfe``  ``converge``    18.48     18.59      1.22e-4    9.78e-5     1.24   12     62    pass
500m     ``lq_eq_dfe``  ``converge``    18.50     18.73      1.22e-4    8.27e-5     1.47   11     61    pass
2km      ``lq_eq_dfe``  ``converge``    18.53     18.72      1.43e-4    9.99e-5     1.43   11     62    pass
3km      ``lq_eq_dfe``  ``converge``    18.88     19.12      1.55e-4    1.05e-4     1.47   9      62    pass
b2b      ``lq_eq_ffe``  ``converge20``  18.37     18.60      1.54e-4    9.82e-5     1.56   11     66    pass
500m     ``lq_eq_ffe``  ``converge20``  18.51     18.73      1.29e-4    8.66e-5     1.49   11     66    pass
2km      ``lq_eq_ffe``  ``converge20``  18.32     18.61      1.84e-4    1.08e-4     1.71   9      66    pass
3km      ``lq_eq_ffe``  ``converge20``  18.61     18.78      1.19e-4    9.11e-5     1.31   7      65    pass
b2b      ``lq_eq_dfe``  ``converge20``  18.44     18.59      1.39e-4    9.78e-5     1.42   12     62    pass
500m     ``lq_eq_dfe``  ``converge20``  18.53     18.73      1.18e-4    8.27e-5     1.43   12     61    pass
2km      ``lq_eq_dfe``  ``converge20``  18.48     18.72      1.47e-4    9.99e-5     1.47   11     62    pass
3km      ``lq_eq_dfe``  ``converge20``  18.83     19.12      1.38e-4    1.05e-4     1.31   9      62    pass
=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ====  ======

Every run meets the target at both sizes. The closest run at 160 lanes is the
2 km FFE, 0.18 dB above the SNR limit of 18.11 dB with an SER ratio of 1.69.
At 20 lanes the 2 km FFE and the 3 km DFE are both 0.21 dB above their SNR
limits, and the 2 km FFE has the highest SER ratio, 1.71. The FFE locks at
code 65 or 66 and the DFE at 61 or 62, as the reset ``TIMING_BIAS`` of each
top places them (section 6.1). At 160 lanes the set at the freeze comes from
the acquisition steps, because TRACK starts only 2,547 words (``lq_eq_ffe``)
or 499 words (``lq_eq_dfe``) before the freeze and updates on one word in 64.
At 20 lanes TRACK takes most of the budget.

3.3 Sub-ADC offsets and reduced swing
-------------------------------------

``swing`` and ``swing20`` run the measurement of section 3.1 on the 2 km
channel in two further conditions. In the offset runs the 16 sub-ADCs add the
fixed offsets -4, 3, 1, -1, -3, 4, 2, 0, -2, -4, 3, 1, -1, -3, 4 and 2 LSB
(sub-ADC 0 first) to their samples, and the serial equalizer takes its
samples without them. In the swing runs the signal and the thermal noise are
scaled together by 0, -6 or -10 dB against the channel's nominal swing, so
the SNR is kept. There the serial equalizer takes the ADC codes of its own
samples, rounded and saturated as the block's are, so that both equalizers
see the same ADC resolution. The swing runs use the channel seed 501 plus the
channel index, so the 0 dB run is a second draw of the 2 km run of section
3.2.

The offset runs are made at 160 lanes only, because at 20 lanes the reset
``CAL_WORDS`` completes no calibration block. ``swing20`` leaves out the
0 dB run, which differs from ``converge20`` only in its seed, so that it is
short enough to run in CI beside ``converge20``. The following table gives
the results of ``swing`` (LANES = 160) and ``swing20`` (LANES = 20), with the
columns of section 3.2. Every run matched the datapath model in every word
and ended with both rail bits at 0. ``swing`` ended with 8 passed, 0 failed
and ``swing20`` with 4 passed, 0 failed.

=======  =============  ===========  ========  =========  =========  ==========  =====  =====  ====  ======
Case     Variant        Target       Block dB  Serial dB  Block SER  Serial SER  Ratio  Gated  Code  Result
=======  =============  ===========  ========  =========  =========  ==========  =====  =====  ====  ======
offsets  ``lq_eq_ffe``  ``swing``    18.29     18.61      1.87e-4    1.08e-4     1.74   9      65    pass
0 dB     ``lq_eq_ffe``  ``swing``    18.29     18.55      1.82e-4    1.25e-4     1.46   9      65    pass
-6 dB    ``lq_eq_ffe``  ``swing``    18.13     18.39      2.55e-4    1.63e-4     1.57   9      66    pass
-10 dB   ``lq_eq_ffe``  ``swing``    17.96     18.10      3.15e-4    2.44e-4     1.29   9      66    pass
offsets  ``lq_eq_dfe``  ``swing``    18.50     18.72      1.53e-4    9.99e-5     1.53   11     62    pass
0 dB     ``lq_eq_dfe``  ``swing``    18.37     18.67      1.91e-4    1.24e-4     1.54   9      62    pass
-6 dB    ``lq_eq_dfe``  ``swing``    18.33     18.54      2.29e-4    1.37e-4     1.67   10     62    pass
-10 dB   ``lq_eq_dfe``  ``swing``    17.94     18.29      3.84e-4    2.08e-4     1.85   11     62    pass
-6 dB    ``lq_eq_ffe``  ``swing20``  18.20     18.39      2.20e-4    1.63e-4     1.35   9      65    pass
-10 dB   ``lq_eq_ffe``  ``swing20``  17.76     18.10      4.07e-4    2.44e-4     1.67   9      65    pass
-6 dB    ``lq_eq_dfe``  ``swing20``  18.43     18.54      1.87e-4    1.37e-4     1.36   11     62    pass
-10 dB   ``lq_eq_dfe``  ``swing20``  18.15     18.29      2.93e-4    2.08e-4     1.41   11     61    pass
=======  =============  ===========  ========  =========  =========  ==========  =====  =====  ====  ======

Both offset runs ended with every trim equal to the offset of its sub-ADC,
except sub-ADC 3 (offset -1 LSB), whose trim stayed at 0 because its block
mean lay inside the dead band of 3/4 LSB. Every case meets the target. The
closest at 160 lanes is the DFE at -10 dB, 0.15 dB above the SNR limit of
17.79 dB with an SER ratio of 1.85 (section 6.4). The closest at 20 lanes is
the FFE at -10 dB, 0.16 dB above the limit of 17.60 dB with an SER ratio of
1.67. On the unquantized samples the serial equalizer gives 18.60 dB (FFE)
and 18.71 to 18.72 dB (DFE) at every swing, so the ADC resolution costs the
reference 0.5 dB and 0.4 dB at -10 dB.

4. Convergence curve
====================

A curve run streams from the cold start and, at 2^14, 2^15, ... 2^21 symbols,
pauses the stream for a moment and reads the set that the next word will
use (the pending set if a commit is pending), the trims and the phase code.
The pause changes nothing in the block, because the history, the carry and
every count advance only on valid words. The serial equalizer runs from cold
on the same symbols, and its state is taken after the same numbers of
symbols. Each state is then evaluated with its coefficients frozen on a
separate segment of 2^16 symbols of the same channel (seed 301 plus the
channel index), the block's through the transaction-level datapath at its
phase code and the serial equalizer at its own phase. The SNR is defined as
in section 3.1.

The curve measures the cost that Efinger and Speidel, "A Parallel Equalizer
for High-Speed Electronic Dispersion Compensation", section "Verification of
the Parallel Equalizer Architecture", give for the parallel form, an
adaptation slower by the degree of parallelism. In the block an update word
adapts on ten of its lanes, so acquisition updates one symbol in
LANES / 10 and tracking one in 64 x LANES / 10. The serial equalizer updates
on every symbol, and it trains on the transmitted symbols for its first
32,768.

The following table gives the SNR in dB of ``curve`` (LANES = 160) at the
numbers of symbols from cold in the header. The target ended with 8 passed,
0 failed.

=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
Channel  Variant        Equalizer  2^14   2^15   2^16   2^17   2^18   2^19   2^20   2^21
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
b2b      ``lq_eq_ffe``  block      13.40  13.40  13.40  13.40  13.40  18.43  18.38  18.46
                        serial     18.54  18.57  18.61  18.62  18.63  18.63  18.63  18.63
500m     ``lq_eq_ffe``  block      12.55  12.55  12.55  12.55  12.55  18.62  18.55  18.54
                        serial     18.70  18.64  18.69  18.71  18.71  18.71  18.71  18.71
2km      ``lq_eq_ffe``  block      11.21  11.21  11.21  11.21  11.21  17.25  18.48  18.34
                        serial     18.63  18.60  18.63  18.63  18.64  18.63  18.63  18.63
3km      ``lq_eq_ffe``  block      11.16  11.16  11.16  11.16  11.16  11.20  18.66  18.63
                        serial     18.81  18.80  18.81  18.81  18.81  18.81  18.82  18.81
b2b      ``lq_eq_dfe``  block      13.35  13.35  13.35  13.35  13.35  18.45  18.26  18.53
                        serial     18.47  18.56  18.58  18.61  18.61  18.61  18.61  18.61
500m     ``lq_eq_dfe``  block      12.51  12.51  12.51  12.51  12.51  18.59  18.64  18.49
                        serial     18.70  18.61  18.69  18.72  18.72  18.72  18.72  18.72
2km      ``lq_eq_dfe``  block      11.20  11.20  11.20  11.20  11.20  18.38  18.51  18.54
                        serial     18.74  18.71  18.74  18.74  18.75  18.75  18.75  18.74
3km      ``lq_eq_dfe``  block      11.15  11.15  11.15  11.15  11.15  14.33  18.88  18.84
                        serial     19.13  19.11  19.16  19.15  19.16  19.16  19.16  19.14
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====

The OFFSET step takes the first 2,112 words, which are 2^18.4 symbols at 160
lanes, and the equalizer stays at its cold start through them. At 2^19 symbols
(909 words into the FFE step) the 3 km runs of both variants and the 2 km FFE
are still opening the eye. By 2^20 symbols (4,186 words into the FFE step)
every run except the b2b DFE is within 0.2 dB of its value at 2^21, and the
b2b DFE is 0.27 dB below it. The serial equalizer, which trains on known
symbols and updates on every symbol, is within 0.15 dB of its final SNR at
2^14 symbols. A frozen set is evaluated at one phase code, so a point can fall
below its neighbours when the code at the checkpoint differs from the codes at
which the set was adapted.

The following table gives the same for ``curve20`` (LANES = 20), where a
word is eight times fewer symbols. The target ended with 8 passed, 0 failed.

=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
Channel  Variant        Equalizer  2^14   2^15   2^16   2^17   2^18   2^19   2^20   2^21
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
b2b      ``lq_eq_ffe``  block      13.40  13.40  18.49  18.52  18.46  18.42  18.17  18.42
                        serial     18.54  18.57  18.61  18.62  18.63  18.63  18.63  18.63
500m     ``lq_eq_ffe``  block      12.55  12.55  18.62  18.51  18.50  18.55  18.49  18.49
                        serial     18.70  18.64  18.69  18.71  18.71  18.71  18.71  18.71
2km      ``lq_eq_ffe``  block      11.21  11.21  17.63  18.41  18.34  18.33  18.48  18.21
                        serial     18.63  18.60  18.63  18.63  18.64  18.63  18.63  18.63
3km      ``lq_eq_ffe``  block      11.16  11.16  11.40  18.51  18.55  18.61  18.56  18.64
                        serial     18.81  18.80  18.81  18.81  18.81  18.81  18.82  18.81
b2b      ``lq_eq_dfe``  block      13.35  13.35  18.50  17.95  18.41  18.50  18.50  18.53
                        serial     18.47  18.56  18.58  18.61  18.61  18.61  18.61  18.61
500m     ``lq_eq_dfe``  block      12.51  12.51  18.47  18.56  18.62  18.62  18.60  18.51
                        serial     18.70  18.61  18.69  18.72  18.72  18.72  18.72  18.72
2km      ``lq_eq_dfe``  block      11.20  11.20  18.42  18.36  18.63  18.58  18.57  18.61
                        serial     18.74  18.71  18.74  18.74  18.75  18.75  18.75  18.74
3km      ``lq_eq_dfe``  block      11.15  11.15  14.66  18.13  18.88  18.93  18.75  18.94
                        serial     19.13  19.11  19.16  19.15  19.16  19.16  19.16  19.14
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====

At 2^18 symbols both variants are in TRACK, and every run is within 0.13 dB of
its value at 2^21. The b2b FFE falls to 18.17 dB at 2^20, where its phase code
is 67 against 66 at the checkpoints on either side.

5. Register toggles
===================

5.1 Measurement
---------------

The flip-flops of ``lq_ffe`` and ``lq_adapt``, with every unit below them,
are listed by synthesis (``dv/perf/list_flops.py``): the design is elaborated
at the lane count of the build, and every bit of every flip-flop of those
instances is written with its instance path. The build makes those
variables readable in the Verilated model, the run finds every one of them
by name, and a bit that cannot be found stops the run as a failure. In every
cycle of a counted replay the harness compares each bit with the previous
cycle and counts the changes. Toggles per symbol are the count divided by
LANES times the replayed words.

Each run brings the block up as in section 3, freezes adaptation and holds
the timing loop at 2^21 symbols, and reads the set, levels, thresholds,
trims and phase code. It then records 256 + 4096 ADC words at that phase and
replays them once for each case. Before each replay the datapath is reset
with ``LEVEL_INITs`` and ``THRESH_INITj`` set to the converged levels and
thresholds, and the trims, phase code and set are written back. The first
240 words run adaptation with every group disabled, which makes the
acquisition commit that tracking needs before it may gate and moves nothing,
and eight more apply that commit.
Two software commits follow, eight words apart, the second applied to the
first counted word. Then adaptation runs with every group in the mode of the
case, the timing loop is held, and the 4096 words are counted. The cases are:

* acquisition, with ``GATE_CTRL.EN`` at 0, so no tap is gated,
* tracking with the reset ``GATE_THRESH`` (the converged state),
* tracking with exactly the four smallest taps gated. The first commit
  writes those taps as 0 and every other zero tap as 1, with a
  ``GATE_THRESH`` of 1, so that only the four are flagged. The second
  restores the converged set with a ``GATE_THRESH`` of 0, so the sticky
  flags alone gate from then on.

The limit of 60 % applies to a tracking case with at least four taps gated
from the start to the end of the replay.

5.2 Results
-----------

The following table gives the toggles per symbol of ``toggles`` (LANES = 160)
and ``toggles20`` (LANES = 20), and the ratio of each tracking case to
acquisition. The ``lq_eq_ffe`` and ``lq_eq_dfe`` builds count 8,163 and
11,375 flip-flop bits at 160 lanes and 4,805 and 8,008 at 20 lanes. In every
run the number of gated taps was the same at the start and the end of the
replay. Both targets ended with 8 passed, 0 failed.

=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======
Channel  Variant        Target         Acquisition  Tracking  Gated  Ratio  Four gated  Ratio  Result
=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======
b2b      ``lq_eq_ffe``  ``toggles``    9.994        5.387     11     0.539  5.388       0.539  pass
500m     ``lq_eq_ffe``  ``toggles``    9.988        5.390     10     0.540  5.394       0.540  pass
2km      ``lq_eq_ffe``  ``toggles``    9.990        5.388     9      0.539  5.392       0.540  pass
3km      ``lq_eq_ffe``  ``toggles``    9.977        5.386     6      0.540  5.384       0.540  pass
b2b      ``lq_eq_dfe``  ``toggles``    10.121       5.389     12     0.532  5.394       0.533  pass
500m     ``lq_eq_dfe``  ``toggles``    10.137       5.388     11     0.532  5.395       0.532  pass
2km      ``lq_eq_dfe``  ``toggles``    10.119       5.395     11     0.533  5.394       0.533  pass
3km      ``lq_eq_dfe``  ``toggles``    10.099       5.387     9      0.533  5.392       0.534  pass
b2b      ``lq_eq_ffe``  ``toggles20``  44.504       8.071     11     0.181  8.100       0.182  pass
500m     ``lq_eq_ffe``  ``toggles20``  44.517       8.100     11     0.182  8.125       0.183  pass
2km      ``lq_eq_ffe``  ``toggles20``  44.374       8.098     9      0.182  8.116       0.183  pass
3km      ``lq_eq_ffe``  ``toggles20``  44.334       8.102     7      0.183  8.115       0.183  pass
b2b      ``lq_eq_dfe``  ``toggles20``  45.432       8.094     12     0.178  8.130       0.179  pass
500m     ``lq_eq_dfe``  ``toggles20``  45.509       8.108     12     0.178  8.139       0.179  pass
2km      ``lq_eq_dfe``  ``toggles20``  45.438       8.113     11     0.179  8.138       0.179  pass
3km      ``lq_eq_dfe``  ``toggles20``  45.256       8.118     9      0.179  8.134       0.180  pass
=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======

Every case meets the limit. At 160 lanes ``lq_ffe`` toggles about 5.4 times
per symbol in acquisition and 5.3 in tracking, because its z registers and
history follow the data whatever the taps. ``lq_adapt`` falls from about 4.6
(``lq_eq_ffe``) or 4.7 (``lq_eq_dfe``) to about 0.08, so the ratio is 0.53 to
0.54. At 20 lanes the adaptation unit toggles about 37 times per symbol in
acquisition and 0.64 to 0.67 in tracking, and the ratio is about 0.18.

6. Observations
===============

6.1 Lock point and timing bias
------------------------------

With no bias the detector locks where the first pre-cursor and post-cursor
are equal, at code 63 or 64 on every channel. The serial FFE does best at
code 64 and the serial DFE at codes 59 to 63, and ``TIMING_BIAS`` moves the
lock point of the block toward the phase at which its own equalizer does
well. The bias acts in full from half of the FFE step in ``lq_eq_ffe`` and
from an eighth of it in ``lq_eq_dfe``, whose h1 opens the eye sooner, and
before that only while it points toward code 64. The detector pulls in only a
few codes while the eye is unequalized, and a bias that pointed away from
code 64 from the TIMING step on could carry the loop to a rail on a channel
whose lock point lies about 10 codes from 64.

The bias was swept in 20-lane convergence runs that write the bias and
``STEP_ACQ`` before the cold start, with the following command for
``lq_eq_ffe`` and with ``PERF_VARIANTS=dfe`` for ``lq_eq_dfe``.

::

   make converge20 PERF_VARIANTS=ffe \
     PERF_ARGS="timing_bias=B step_acq=0x8873 --measure 1048576"

The window is 2^20 symbols, except at a bias of 0, where the command leaves
out ``--measure`` and runs both variants (``PERF_VARIANTS="ffe dfe"``) with
the window of 2^22 symbols. ``0x8873`` differs from the reset ``STEP_ACQ``
only in the FFE field (section 6.2). The following table gives the code at
the freeze and the block SNR against ``TIMING_BIAS``.

=============  ====  ========  ======  =========  =======  ========  ======  ========  ======
Variant        Bias  b2b code  b2b dB  500m code  500m dB  2km code  2km dB  3km code  3km dB
=============  ====  ========  ======  =========  =======  ========  ======  ========  ======
``lq_eq_ffe``  0     64        18.45   64         18.66    64        18.35   63        18.34
``lq_eq_ffe``  30    65        18.44   65         18.64    65        18.41   64        18.43
``lq_eq_ffe``  60    66        18.38   66         18.49    66        18.38   65        18.62
``lq_eq_ffe``  90    67        18.30   67         18.39    67        18.24   65        18.42
``lq_eq_dfe``  0     64        18.41   64         18.63    64        18.46   64        18.61
``lq_eq_dfe``  -50   63        18.43   62         18.54    62        18.44   63        18.63
``lq_eq_dfe``  -100  61        18.39   61         18.58    61        18.50   62        18.75
``lq_eq_dfe``  -150  59        18.19   59         18.39    60        18.46   60        18.91
=============  ====  ========  ======  =========  =======  ========  ======  ========  ======

One step of 30 moves the FFE by about one code, and one step of 50 moves the
DFE by one to two codes. With no bias both 3 km runs miss the target, the FFE
at code 63 with an SER 2.33 times the serial SER and the DFE 0.01 dB below its
SNR limit of 18.62 dB. In ``lq_eq_ffe`` a bias of 60 gives the best 3 km run,
0.28 dB above the unbiased one, and costs the shorter channels at most 0.17
dB. A bias of 90 is worse than 60 on every channel, and its 500 m run missed
the SER limit. In ``lq_eq_dfe`` the 3 km run gains with every step of the
bias, but at -150 the b2b and 500 m runs missed the SER limit, and at -50 the
3 km run was only 0.01 dB above its SNR limit. The reset values are 60
(``lq_eq_ffe``) and -75 (``lq_eq_dfe``), with which the runs of section 3.2
lock at code 65 or 66 and at 61 or 62. A window of 2^20 symbols holds a
quarter of the errors of the window of section 3.1, so the SER ratios of these
runs are about twice as uncertain, and the table gives the SNR alone.

A bias also acts where the loop runs far from the pulse peak, and with the
reset bias of ``lq_eq_ffe`` the loop pulls in from only a few codes above its
lock point. The top-level tests ``timing_rail`` and ``timing_los_hold``, which
start the loop several codes from its lock point and check it against the
unbiased best code, therefore clear ``TIMING_BIAS``.

6.2 Acquisition step
--------------------

At 160 lanes the set at the freeze comes from the acquisition steps
(section 3.2), so it carries the jitter of the acquisition updates. The reset
``STEP_ACQ`` is ``0x8872``, which takes the FFE step one power of two below
that of the ``0x8873`` of section 6.1 to keep that jitter small.

6.3 Calibration and seed
------------------------

At 160 lanes every trim stayed at 0 on the channels without offset. The
sequencer seeds the levels and thresholds from ``CAL_AMPL``, and the FFE then
shrinks the eye. On the 2 km channel ``lq_eq_ffe`` froze at 160 lanes with
levels of -252, -85, 85 and 253 z LSB.

6.4 DFE at small swing
----------------------

At -10 dB h1 is only about 9 z LSB on the 2 km channel. h1 therefore has two
fractional bits, and adaptation commits of ``lq_eq_dfe`` never gate c(P+1),
the FFE tap after the main tap, so that the tap can take the part of the
first post-cursor that the small h1 leaves (`Lorca-EQ design <design.rst>`__,
sections 4.4 and 5.1). The following table gives the first post-cursor terms
at the freeze of the -10 dB DFE runs, whose SNR limit is 17.79 dB and SER
limit 4.16e-4.

==============  =====  =============================================  =====  ======  =====  ========  =========  ======
Target          LANES  Settings                                       h1     c(P+1)  Gated  Block dB  Block SER  Result
==============  =====  =============================================  =====  ======  =====  ========  =========  ======
``swing``       160    reset values                                   8.50   -1      11     17.94     3.84e-4    pass
``swing20``     20     reset values                                   9.25   -1      11     18.15     2.93e-4    pass
==============  =====  =============================================  =====  ======  =====  ========  =========  ======

At 160 lanes TRACK starts 499 words before the freeze and updates on one word
in 64, so h1 at the freeze is that of the acquisition steps, while at 20
lanes TRACK has most of the budget.

7. Layout at reduced size
=========================

Both variants are placed and routed whole at 20 lanes (``make pnr``), from one
set of layout settings (``syn/pnr/config.mk``) and the constraints of the
shipped block (``syn/lq_eq.sdc``). The netlist is synthesized for the ASAP7 RVT
cells at the slow corner and taken through the OpenROAD flow scripts to a
routed and filled layout. The core is filled to 50 %, and the die is square
(164.9 um for ``lq_eq_ffe`` and 175.2 um for ``lq_eq_dfe``). The tools behind
each step are given in `Lorca tool flow <../tools/README.rst>`__.

7.1 Constraints
---------------

The clock is 3011 ps (332.1 MHz, above the required 332.03 MHz), with an
uncertainty of 60 ps for setup and 20 ps for hold. Every input but ``clk``
and every output has a maximum delay of 752.75 ps (a quarter of the period)
and a minimum delay of 20 ps. ``rst_n`` is not timed at the port, because it
is released through the reset synchronizer. Timing is signed off after
extraction at the slow (WC, ASAP7 SS libraries) and the fast corner (BC,
ASAP7 FF libraries).

7.2 Results
-----------

A layout passes when every net is routed, the router reports no DRC
violation and no setup or hold slack is negative at either corner. The
following table gives the results of ``make pnr``, which ended with 12
passed, 0 failed after 14 minutes for both variants, with four cores for
each layout. Slacks are in ps. Cells are logic cells, without fill and tap
cells, and the cells after synthesis leave out the reset synchronizer, which
is synthesized alone.

=========================  ===============  ===============
Figure                     ``lq_eq_ffe``    ``lq_eq_dfe``
=========================  ===============  ===============
Cells after synthesis      87,379           99,782
Registers                  7,732            10,005
Cells after routing        100,949          115,681
Cell area (um2)            13,966.2         15,923.6
Setup slack, WC            310.9            170.0
Hold slack, WC             52.9             43.7
Setup slack, BC            903.5            849.9
Hold slack, BC             12.9             9.3
Router DRC violations      0                0
Unrouted nets              0                0
Synchronizer alone         proved           proved
RTL to synthesized         proved           proved
Synthesized to routed      proved           proved
Netlist reset from X       pass             pass
Netlist test               pass             pass
=========================  ===============  ===============

The routed netlist is checked against the RTL in two steps by the
equivalence tool, both with its rule against pulses on clock and clear nets.
The first proves that the synthesized netlist can replace the RTL. After a
reset held for eight clocks, every run of the netlist, from any power-up
state, gives the outputs that the RTL gives from some power-up state of its
registers without reset. Registers are free to be merged or removed, and the
netlist must agree whatever value an x of the RTL reference holds. This step
cuts both designs at the reset synchronizer, whose two outputs it takes as
free inputs, and the synchronizer is proved on its own register by register
(`Known issues <known_issues.rst>`__, section 3). The second proves the
routed netlist equal to the synthesized one register by register. The first
step took 45 s for ``lq_eq_ffe`` and 47 s for ``lq_eq_dfe`` at 20 lanes, on
the loaded machine.

The netlist test is ``traffic_random`` of the top-level harness, run on the
synthesized netlist against the model. In the reset test every flop starts
unknown, and ``dec_valid``, ``irq``, ``los``, ``phase_code``, ``pready``,
``pslverr`` and ``prdata`` (idle bus) are known for 64 cycles after reset is
released.

7.3 Full-size synthesis
-----------------------

The full-size block (160 lanes) is synthesized and timed at the slow corner
(``make synth``), with the results in the following table. The slacks are
synthesis estimates, because the full-size block is not laid out.

=============  =========  =========  ===========  ==============
Variant        Cells      Registers  Area (um2)   Setup slack
=============  =========  =========  ===========  ==============
``lq_eq_ffe``  432,576    16,303     63,266.8     9 ps
``lq_eq_dfe``  491,649    24,445     71,464.2     21 ps
=============  =========  =========  ===========  ==============

Synthesis spends the clock's spare time on area, so the small margin does not
mark a slow path. By the estimate of synthesis, a build for speed would leave
some 962 ps (``lq_eq_ffe``) and 948 ps (``lq_eq_dfe``) to spare. In
``lq_eq_ffe`` the latest path runs from a registered copy of the recoded
coefficient set (``ffe_copy_enable_i2``) to ``ffe_z_f1``, and in
``lq_eq_dfe`` from the APB write data (``pwdata``) to the amplitude
accumulator of the calibration (``ampl_acc``). Both lie away from the DFE and
the h1 offsets.
