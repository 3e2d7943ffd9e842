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
machine a 160-lane build took 10 to 12 minutes on one core with a peak of
2.8 GB, and a 20-lane build about 2 minutes. One convergence job took 70 s
at 160 lanes and about 95 s at 20 lanes, where the measurement window is
eight times as many words. With two jobs at a time ``converge`` and
``swing`` each took about 4 minutes and ``toggles`` and ``curve`` under
2 minutes, and at 20 lanes ``converge20`` took 4 minutes, ``swing20`` 2, and
``toggles20`` and ``curve20`` about 1 each.

2. Bring-up
===========

Every run leaves all registers at their reset values except ``MAIN_POS``,
which it writes with P of its channel. It then writes ``SEQ_CTRL`` with
``EN`` and ``AUTO`` and pulses ``CTRL.DP_RESET``, and the first word after
the release is symbol 0. The sequencer calibrates the offsets, seeds the
levels and thresholds from ``CAL_AMPL``, and runs its TIMING, FFE, DFE and
TRACK steps with the reset step lengths. The reset values themselves are
given in `Lorca-EQ interface <interface.rst>`__, sections 5.1 and 8.1.

The following table gives the words of each step from the cold start, read
from ``SEQ_STATE`` during traced runs. The steps take the same words at both
sizes, and 2^21 symbols are 13,107 words at 160 lanes and 104,858 words at
20 lanes.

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
``MAIN_POS``. The ``lq_eq_ffe`` rows of ``converge`` and the ``lq_eq_dfe``
rows of ``converge20`` were measured on version 1.1, with the h1 offsets in
the coefficient set, and gave the same figures as on the RTL before that
change. The other rows come from the RTL before it (`Known issues
<known_issues.rst>`__, section 1). SNR is in dB, the ratio is block SER over serial SER, and the
gated taps and the phase code are those at the freeze. Every run matched the
datapath model in every word and ended with both rail bits at 0.

=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ====  ======
Channel  Variant        Target          Block dB  Serial dB  Block SER  Serial SER  Ratio  Gated  Code  Result
=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ====  ======
b2b      ``lq_eq_ffe``  ``converge``    18.40     18.60      1.39e-4    9.82e-5     1.41   11     66    pass
500m     ``lq_eq_ffe``  ``converge``    18.49     18.73      1.31e-4    8.65e-5     1.51   10     66    pass
2km      ``lq_eq_ffe``  ``converge``    18.32     18.61      1.71e-4    1.07e-4     1.59   9      65    pass
3km      ``lq_eq_ffe``  ``converge``    18.54     18.78      1.28e-4    9.11e-5     1.40   7      65    pass
b2b      ``lq_eq_dfe``  ``converge``    18.48     18.59      1.23e-4    9.78e-5     1.26   12     62    pass
500m     ``lq_eq_dfe``  ``converge``    18.55     18.73      1.13e-4    8.27e-5     1.37   11     61    pass
2km      ``lq_eq_dfe``  ``converge``    18.58     18.72      1.31e-4    9.99e-5     1.31   10     62    pass
3km      ``lq_eq_dfe``  ``converge``    18.83     19.12      1.55e-4    1.05e-4     1.47   9      62    pass
b2b      ``lq_eq_ffe``  ``converge20``  18.37     18.60      1.54e-4    9.82e-5     1.57   11     66    pass
500m     ``lq_eq_ffe``  ``converge20``  18.47     18.73      1.43e-4    8.66e-5     1.65   11     66    pass
2km      ``lq_eq_ffe``  ``converge20``  18.34     18.61      1.79e-4    1.07e-4     1.67   9      66    pass
3km      ``lq_eq_ffe``  ``converge20``  18.61     18.78      1.29e-4    9.11e-5     1.41   7      65    pass
b2b      ``lq_eq_dfe``  ``converge20``  18.44     18.59      1.39e-4    9.78e-5     1.42   12     62    pass
500m     ``lq_eq_dfe``  ``converge20``  18.53     18.73      1.19e-4    8.27e-5     1.44   12     61    pass
2km      ``lq_eq_dfe``  ``converge20``  18.55     18.72      1.33e-4    9.99e-5     1.34   11     62    pass
3km      ``lq_eq_dfe``  ``converge20``  18.83     19.12      1.39e-4    1.05e-4     1.31   9      62    pass
=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ====  ======

Every run meets the target at both sizes. The FFE runs repeat the figures of
release 1.0, because the change of h1 and of the gating of c(P+1) touches
only ``lq_eq_dfe``. The closest run at 160 lanes is
the 2 km FFE, 0.21 dB above the SNR limit with an SER ratio of 1.59. The FFE
locks at code 65 or 66 and the DFE at 61 or 62, as the reset
``TIMING_BIAS`` of each top places them (section 6.1). At 160 lanes the set
at the freeze comes from the acquisition steps, because TRACK starts only
2,547 words (``lq_eq_ffe``) or 499 words (``lq_eq_dfe``) before the freeze
and updates on one word in 64. At 20 lanes TRACK takes most of the budget.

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
0 dB run, which differs from ``converge20`` only in its seed, and it takes
about two minutes on two cores, so it is meant to run in CI beside
``converge20``. The following table gives the results of ``swing``
(LANES = 160) and ``swing20`` (LANES = 20), with the columns of section 3.2.
As in section 3.2, the ``lq_eq_ffe`` rows of ``swing`` and the ``lq_eq_dfe``
rows of ``swing20`` come from version 1.1 and the others from the RTL before
the offset change.
Every run matched the datapath model in every word and ended with both rail
bits at 0.

=======  =============  ===========  ========  =========  =========  ==========  =====  =====  ====  ======
Case     Variant        Target       Block dB  Serial dB  Block SER  Serial SER  Ratio  Gated  Code  Result
=======  =============  ===========  ========  =========  =========  ==========  =====  =====  ====  ======
offsets  ``lq_eq_ffe``  ``swing``    18.25     18.61      1.95e-4    1.07e-4     1.81   9      65    pass
0 dB     ``lq_eq_ffe``  ``swing``    18.29     18.55      1.82e-4    1.25e-4     1.45   9      65    pass
-6 dB    ``lq_eq_ffe``  ``swing``    18.17     18.39      2.53e-4    1.63e-4     1.55   9      66    pass
-10 dB   ``lq_eq_ffe``  ``swing``    17.87     18.10      3.66e-4    2.44e-4     1.50   9      66    pass
offsets  ``lq_eq_dfe``  ``swing``    18.55     18.72      1.41e-4    9.99e-5     1.41   10     62    pass
0 dB     ``lq_eq_dfe``  ``swing``    18.37     18.67      1.90e-4    1.24e-4     1.53   9      62    pass
-6 dB    ``lq_eq_dfe``  ``swing``    18.33     18.54      2.30e-4    1.37e-4     1.68   10     62    pass
-10 dB   ``lq_eq_dfe``  ``swing``    17.94     18.29      3.84e-4    2.08e-4     1.85   11     62    pass
-6 dB    ``lq_eq_ffe``  ``swing20``  18.19     18.39      2.26e-4    1.63e-4     1.39   9      65    pass
-10 dB   ``lq_eq_ffe``  ``swing20``  17.95     18.10      3.11e-4    2.44e-4     1.28   9      65    pass
-6 dB    ``lq_eq_dfe``  ``swing20``  18.43     18.54      1.88e-4    1.37e-4     1.37   11     62    pass
-10 dB   ``lq_eq_dfe``  ``swing20``  18.18     18.29      2.72e-4    2.08e-4     1.31   11     61    pass
=======  =============  ===========  ========  =========  =========  ==========  =====  =====  ====  ======

Both offset runs ended with every trim equal to the offset of its sub-ADC,
except sub-ADC 3 (offset -1 LSB), whose trim stayed at 0 because its block
mean lay inside the dead band of 3/4 LSB. Every case meets the target. The
closest is the DFE at -10 dB and 160 lanes, 0.15 dB above the SNR limit with
an SER ratio of 1.85 (section 6.4). On the unquantized samples the serial equalizer gives
18.60 dB (FFE) and 18.71 to 18.72 dB (DFE) at every swing, so the ADC
resolution costs the reference 0.5 dB and 0.4 dB at -10 dB.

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
numbers of symbols from cold in the header. The ``lq_eq_ffe`` rows were
measured on version 1.1 and equal those of release 1.0. The ``lq_eq_dfe``
rows are those of release 1.0, whose h1 had no fractional bits, because the
160-lane ``lq_eq_dfe`` build was not made on version 1.1 (`Known issues
<known_issues.rst>`__, section 1).

=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
Channel  Variant        Equalizer  2^14   2^15   2^16   2^17   2^18   2^19   2^20   2^21
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
b2b      ``lq_eq_ffe``  block      13.40  13.40  13.40  13.40  13.40  18.23  18.32  18.44
                        serial     18.54  18.57  18.61  18.62  18.63  18.63  18.63  18.63
500m     ``lq_eq_ffe``  block      12.55  12.55  12.55  12.55  12.55  18.51  18.51  18.51
                        serial     18.70  18.64  18.69  18.71  18.71  18.71  18.71  18.71
2km      ``lq_eq_ffe``  block      11.21  11.21  11.21  11.21  11.21  17.36  18.24  18.34
                        serial     18.63  18.60  18.63  18.63  18.64  18.63  18.63  18.63
3km      ``lq_eq_ffe``  block      11.16  11.16  11.16  11.16  11.16  11.16  18.17  18.61
                        serial     18.81  18.80  18.81  18.81  18.81  18.81  18.82  18.81
b2b      ``lq_eq_dfe``  block      13.35  13.35  13.35  13.35  13.35  18.33  18.26  18.50
                        serial     18.47  18.56  18.58  18.61  18.61  18.61  18.61  18.61
500m     ``lq_eq_dfe``  block      12.51  12.51  12.51  12.51  12.51  18.57  18.57  18.47
                        serial     18.70  18.61  18.69  18.72  18.72  18.72  18.72  18.72
2km      ``lq_eq_dfe``  block      11.20  11.20  11.20  11.20  11.20  18.42  18.49  18.60
                        serial     18.74  18.71  18.74  18.74  18.75  18.75  18.75  18.74
3km      ``lq_eq_dfe``  block      11.15  11.15  11.15  11.15  11.15  16.43  18.82  18.89
                        serial     19.13  19.11  19.16  19.15  19.16  19.16  19.16  19.14
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====

The OFFSET step takes the first 2,112 words, which are 2^18.4 symbols at 160
lanes, and the equalizer stays at its cold start through them. By 2^20
symbols (4,186 words into the FFE step) every run except the 3 km FFE and
the b2b DFE is within 0.2 dB of its value at 2^21, and those two are 0.44 dB
and 0.24 dB below it.
The serial equalizer, which trains on known symbols and updates on every
symbol, is within 0.15 dB of its final SNR at 2^14 symbols. A frozen set is
evaluated at one phase code, so a point can fall below its neighbours when
the code at the checkpoint differs from the codes at which the set was
adapted.

The following table gives the same for ``curve20`` (LANES = 20), where a
word is eight times fewer symbols. The ``lq_eq_dfe`` rows were measured on
version 1.1, and the ``lq_eq_ffe`` rows are those of release 1.0.

=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
Channel  Variant        Equalizer  2^14   2^15   2^16   2^17   2^18   2^19   2^20   2^21
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
b2b      ``lq_eq_ffe``  block      13.40  13.40  18.29  18.46  18.46  18.46  18.17  18.42
                        serial     18.54  18.57  18.61  18.62  18.63  18.63  18.63  18.63
500m     ``lq_eq_ffe``  block      12.55  12.55  18.50  18.50  18.55  18.54  18.39  18.48
                        serial     18.70  18.64  18.69  18.71  18.71  18.71  18.71  18.71
2km      ``lq_eq_ffe``  block      11.21  11.21  17.24  18.16  18.32  18.43  18.48  18.21
                        serial     18.63  18.60  18.63  18.63  18.64  18.63  18.63  18.63
3km      ``lq_eq_ffe``  block      11.16  11.16  11.39  18.57  18.55  18.55  18.56  18.64
                        serial     18.81  18.80  18.81  18.81  18.81  18.81  18.82  18.81
b2b      ``lq_eq_dfe``  block      13.35  13.35  18.44  17.83  18.40  18.50  18.50  18.55
                        serial     18.47  18.56  18.58  18.61  18.61  18.61  18.61  18.61
500m     ``lq_eq_dfe``  block      12.51  12.51  17.78  18.56  18.61  18.60  18.60  18.51
                        serial     18.70  18.61  18.69  18.72  18.72  18.72  18.72  18.72
2km      ``lq_eq_dfe``  block      11.20  11.20  18.52  18.24  18.63  18.58  18.57  18.61
                        serial     18.74  18.71  18.74  18.74  18.75  18.75  18.75  18.74
3km      ``lq_eq_dfe``  block      11.15  11.15  16.93  18.86  18.89  18.93  18.86  18.91
                        serial     19.13  19.11  19.16  19.15  19.16  19.16  19.16  19.14
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====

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
acquisition. The ``lq_eq_ffe`` rows of ``toggles`` and the ``lq_eq_dfe`` rows
of ``toggles20`` were measured on version 1.1, and count 8,163 and 8,008
flip-flop bits. The offset field of the set register at F1 adds 48 bits,
which stay at zero in ``lq_eq_ffe``, so its figures equal those before the
change. The ``lq_eq_dfe`` rows of ``toggles`` come from the RTL before the
offset change (11,327 bits), and the ``lq_eq_ffe`` rows of ``toggles20`` from
release 1.0 (4,755 bits). In every run the number of gated taps was the
same at the start and the end of the replay.

=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======
Channel  Variant        Target         Acquisition  Tracking  Gated  Ratio  Four gated  Ratio  Result
=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======
b2b      ``lq_eq_ffe``  ``toggles``    9.995        5.388     11     0.539  5.391       0.539  pass
500m     ``lq_eq_ffe``  ``toggles``    9.994        5.388     10     0.539  5.391       0.539  pass
2km      ``lq_eq_ffe``  ``toggles``    9.992        5.389     9      0.539  5.391       0.540  pass
3km      ``lq_eq_ffe``  ``toggles``    9.974        5.384     7      0.540  5.386       0.540  pass
b2b      ``lq_eq_dfe``  ``toggles``    10.119       5.389     12     0.533  5.394       0.533  pass
500m     ``lq_eq_dfe``  ``toggles``    10.129       5.391     11     0.532  5.394       0.533  pass
2km      ``lq_eq_dfe``  ``toggles``    10.115       5.393     10     0.533  5.395       0.533  pass
3km      ``lq_eq_dfe``  ``toggles``    10.092       5.389     9      0.534  5.392       0.534  pass
b2b      ``lq_eq_ffe``  ``toggles20``  44.504       8.071     11     0.181  8.100       0.182  pass
500m     ``lq_eq_ffe``  ``toggles20``  44.528       8.098     11     0.182  8.131       0.183  pass
2km      ``lq_eq_ffe``  ``toggles20``  44.382       8.091     9      0.182  8.118       0.183  pass
3km      ``lq_eq_ffe``  ``toggles20``  44.334       8.102     7      0.183  8.115       0.183  pass
b2b      ``lq_eq_dfe``  ``toggles20``  45.415       8.094     12     0.178  8.141       0.179  pass
500m     ``lq_eq_dfe``  ``toggles20``  45.527       8.108     12     0.178  8.137       0.179  pass
2km      ``lq_eq_dfe``  ``toggles20``  45.458       8.110     11     0.178  8.137       0.179  pass
3km      ``lq_eq_dfe``  ``toggles20``  45.254       8.118     9      0.179  8.143       0.180  pass
=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======

Every case meets the limit. At 160 lanes ``lq_ffe`` toggles about 5.4 times
per symbol in acquisition and 5.3 in tracking, because its z registers and
history follow the data whatever the taps. ``lq_adapt`` falls from about 4.7
to 0.08, so the ratio is 0.53 to 0.54. At 20 lanes the adaptation unit toggles
about 37 times per symbol in acquisition and 0.66 in tracking, and the ratio
is about 0.18.

6. Observations
===============

6.1 Lock point and timing bias
------------------------------

With no bias the detector locks where the first pre-cursor and post-cursor
are equal, at code 63 or 64 on every channel. The serial DFE does best at
codes 59 to 63, and the FFE of the block loses on the 3 km channel at code
63 (18.13 dB and an SER ratio of 2.79 at 160 lanes) although the serial FFE
differs by only 0.03 dB between codes 63 and 64. The following table gives
the code at the freeze and the block SNR against ``TIMING_BIAS``, from
20-lane convergence runs with the bias written before the cold start,
``STEP_ACQ`` at ``0x8873`` and a window of 2^20 symbols (2^22 at a bias of
0).

=============  ====  ========  ======  =========  =======  ========  ======  ========  ======
Variant        Bias  b2b code  b2b dB  500m code  500m dB  2km code  2km dB  3km code  3km dB
=============  ====  ========  ======  =========  =======  ========  ======  ========  ======
``lq_eq_ffe``  0     64        18.45   64         18.66    64        18.35   63        18.34
``lq_eq_ffe``  30    65        18.44   65         18.65    65        18.41   64        18.43
``lq_eq_ffe``  60    66        18.38   66         18.45    66        18.38   65        18.62
``lq_eq_ffe``  90    67        18.30   67         18.35    67        18.24   65        18.38
``lq_eq_dfe``  0     64        18.40   64         18.62    64        18.46   64        18.56
``lq_eq_dfe``  -50   63        18.43   62         18.54    62        18.45   63        18.63
``lq_eq_dfe``  -100  61        18.39   61         18.59    61        18.48   62        18.71
``lq_eq_dfe``  -150  59        18.19   59         18.39    60        18.43   60        18.87
=============  ====  ========  ======  =========  =======  ========  ======  ========  ======

One step of 30 moves the FFE by about one code, and one of 50 moves the DFE
by one to two codes. A bias of 90 (FFE) or -150 (DFE) costs the short
channels more than it gains at 3 km. The reset values are 60 (FFE) and -75
(DFE). With -50 the DFE locked at code 63 on the 2 km channel at 160 lanes,
and the offset run of section 3.3 missed with an SER 2.14 times the serial
SER. With -75 it locks at 62, and the ratio of that run is 1.43.
Together with the ``STEP_ACQ`` of section 6.2 the reset values moved the
3 km runs at 160 lanes from 18.13 dB to 18.54 dB (FFE) and from 18.73 dB to
18.85 dB (DFE).

A bias also acts where the loop runs far from the pulse peak. With the reset
bias of 60, the top-level test ``timing_rail`` of ``lq_eq_ffe``, which moves
the lock point four codes beyond the low rail by a PHY phase offset, saw the
code stay between 3 and 16 instead of holding at 0, and in
``timing_los_hold`` the code ended at 84 against a best code of 64. The rail
and hold tests therefore clear ``TIMING_BIAS``.

6.2 Acquisition step
--------------------

At 160 lanes the set at the freeze carries the jitter of the acquisition
steps. With the FFE step of ``STEP_ACQ`` at 3 the 2 km DFE froze at
18.33 dB, and at 2 at 18.54 dB, in otherwise equal runs. The 3 km FFE at
code 63 was 18.13 dB and 18.18 dB with the same two steps, so that loss
comes from the lock point and not from the step. The reset ``STEP_ACQ`` is
``0x8872``.

6.3 Calibration and seed
------------------------

At 160 lanes every trim stayed at 0 on the channels without offset, where
the calibration without a dead band had set two trims to 1 on the 3 km
channel. At 2 km ``CAL_AMPL`` read 98, which seeds the levels at -294,
-98, 98 and 294 z LSB. The FFE then shrinks the eye to about -253, -85, 85
and 253 z LSB within the first 1,200 words of the FFE step.

6.4 DFE at small swing
----------------------

At -10 dB h1 is about 8 z LSB on the 2 km channel. In release 1.0 h1 was
held in whole z LSB, so one step was about 12 % of its value, and tracking
could gate c(P+1), the FFE tap after the main tap. h1 now has two fractional
bits, and adaptation commits of ``lq_eq_dfe`` no longer gate c(P+1). The
following table gives the first post-cursor terms at the freeze of the
-10 dB DFE runs, whose SNR limit is 17.79 dB and SER limit 4.16e-4. The rows
with a release 1.0 setting were measured before the change, the ``swing``
row with reset values on the RTL before the h1 offsets moved into the
coefficient set, and the ``swing20`` row on version 1.1. The runs
other than ``swing`` and ``swing20`` wrote the values in the Settings column
before the cold start.

==============  =====  =============================================  =====  ======  =====  ========  =========  ======
Target          LANES  Settings                                       h1     c(P+1)  Gated  Block dB  Block SER  Result
==============  =====  =============================================  =====  ======  =====  ========  =========  ======
``swing``       160    reset values                                   8.50   -1      11     17.94     3.84e-4    pass
``swing20``     20     reset values                                   9.25   0       11     18.18     2.72e-4    pass
``swing`` case  160    three fractional bits in h1                    8.38   -1      11     17.94     3.83e-4    pass
``swing`` case  160    c(P+1) gated as in release 1.0                 8.50   0       12     17.82     4.39e-4    FAIL
``swing``       160    release 1.0                                    8      0       12     17.40     6.92e-4    FAIL
``swing20``     20     release 1.0                                    9      0       12     18.17     2.70e-4    pass
``swing`` case  160    release 1.0, ``TIMING_BIAS`` -50               7      0       12     17.08                FAIL
``swing`` case  160    release 1.0, ``TIMING_BIAS`` -50, ``0x8862``   7      -2      10     17.49                FAIL
``swing`` case  160    release 1.0, ``TIMING_BIAS`` -50, ``0x8852``   8      -3      9      18.18                pass
==============  =====  =============================================  =====  ======  =====  ========  =========  ======

The values 0x8862 and 0x8852 are written to ``STEP_ACQ``. The fractional
bits raise the SNR above the limit, and keeping c(P+1) brings the SER ratio
from 2.11 to 1.85. A third fractional bit changes neither, so h1 keeps two.
In release 1.0 the runs that passed ended with h1 at 9, or at 8 with c(P+1)
at -3. At 160 lanes TRACK starts 499 words before the freeze and updates on
one word in 64, so h1 has little time to take over the share of a tap that
tracking gates, while at 20 lanes it has most of the budget. An h1 step of 5
let c(P+1) keep part of the first post-cursor at nominal swing as well (-8
to -14 against -3 or -4, with h1 lower by 4 to 5), and at a bias of -50 the
2 km and 3 km DFE convergence runs at 160 lanes then missed (18.23 dB with
an SER ratio of 2.21, and 18.46 dB against a limit of 18.62 dB). The reset
value therefore keeps the h1 step at 7.

7. Layout at reduced size
=========================

Both variants are placed and routed whole at 20 lanes (``make pnr``), from one
set of layout settings (``syn/pnr/config.mk``) and the constraints of the
shipped block (``syn/lq_eq.sdc``). The netlist is synthesized for the ASAP7 RVT
cells at the slow corner and taken through the OpenROAD flow scripts to a
routed and filled layout. The core is filled to 50 %, and the die is square
(165.2 um for ``lq_eq_ffe`` and 175.3 um for ``lq_eq_dfe``). The tools behind
each step are given in ``tools/README.rst``.

7.1 Constraints
---------------

The clock is 3012 ps (332.03 MHz), with an uncertainty of 60 ps for setup and
20 ps for hold. Every input but ``clk`` and every output has a maximum delay of
753 ps (a quarter of the period) and a minimum delay of 20 ps. ``rst_n`` is not
timed at the port, because it is released through the reset synchronizers.
Timing is signed off after extraction at the slow (WC, ASAP7 SS libraries)
and the fast corner (BC, ASAP7 FF libraries).

7.2 Results
-----------

A layout passes when every net is routed, the router reports no DRC
violation and no setup or hold slack is negative at either corner. The
following table gives the results of ``make pnr`` on version 1.1, with the
flow that cuts the first equivalence step at the reset synchronizers. The
target ended with 12 passed, 0 failed. Slacks are in ps. Cells are
logic cells, without fill and tap cells, and the cells after synthesis leave
out the two reset synchronizers, which are synthesized alone.

=========================  ===============  ===============
Figure                     ``lq_eq_ffe``    ``lq_eq_dfe``
=========================  ===============  ===============
Cells after synthesis      87,965           100,265
Registers                  7,732            10,005
Cells after routing        102,424          114,286
Cell area (um2)            14,139.1         15,773.6
Setup slack, WC            287.8            304.2
Hold slack, WC             48.2             45.1
Setup slack, BC            889.2            894.8
Hold slack, BC             11.5             9.2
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
cuts both designs at the two reset synchronizers, whose outputs it takes as
free inputs, and the synchronizer is proved on its own register by register
(`Known issues <known_issues.rst>`__, section 3). The second proves the
routed netlist equal to the synthesized one register by register. The first
step took about four minutes for each variant at 20 lanes on an unloaded
machine, in the run before version 1.1.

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
``lq_eq_ffe``  432,492    16,303     63,241.2     41 ps
``lq_eq_dfe``  491,550    24,445     71,432.9     13 ps
=============  =========  =========  ===========  ==============

The h1 offsets now travel with the coefficient set from ``lq_coef`` to the
DFE, in place of h1 and a second rounding in ``lq_dfe``. Against the RTL
before that change, ``lq_eq_dfe`` has 273 more cells, 178 more registers and
72 um2 more area. The offsets take 48 bits where h1 took 11, in the pending
and active sets, in the set register at F1 and in the three DFE stages that
carry them. ``lq_eq_ffe`` carries the field as zeros, which synthesis
removes.

Synthesis spends the clock's spare time on area, so the small margin does not
mark a slow path. In both variants the latest path runs from a registered
copy of the recoded coefficient set (``ffe_copy_one_i2`` in ``lq_eq_ffe``,
``ffe_copy_enable_i2`` in ``lq_eq_dfe``) to ``ffe_z_f1``, away from the DFE
and the offsets.
