===============================
 Lorca-EQ measured performance
===============================

1. Bench
========

The targets of the block are measured on the complete Verilated top in the C++
harness, with the channel model of `Channel model <channel.rst>`__ as the PHY.
The ``phase_code`` of the block is fed back to the PHY in every cycle, so
timing recovery runs in closed loop through the PHY delay of four words.
Every run starts from cold and is brought up by the sequencer. Each channel
and variant runs at the noise level and main position P given for it in
``dv/tests/cases/noise_levels.txt``, with the fixed channel seed 201 plus the
channel index. The channel has no sub-ADC offsets.

The serial equalizer of `Channel model <channel.rst>`__, section 3, runs on the
same transmitted symbols and the same noise, sampled at its own best phase
code from the same file. It keeps its own schedule of training, acquisition
and measurement step, so it adapts during every window in which it is
measured.

The programs are in ``dv/perf``. The make targets of the following table run
the four channels for both variants, ``PERF_JOBS`` jobs at a time (2 by
default), and end with ``N passed, N failed``.

==============  =====  ===================================================
Target          LANES  Measures
==============  =====  ===================================================
``converge``    160    convergence target (section 3)
``converge20``  20     convergence target at the reduced size, for CI
``curve``       160    SNR against symbols from cold (section 4)
``curve20``     20     the same at the reduced size
``toggles``     160    toggle target (section 5)
``toggles20``   20     toggle target at the reduced size, for CI
==============  =====  ===================================================

The 160-lane builds take several GiB and about a quarter of an hour each.
``perf_build`` and ``perf_build20`` build without running.

2. Bring-up settings
====================

Before the cold start the runs write the registers of the following table.
Every other register keeps its reset value. The cold start is made by writing
``SEQ_CTRL`` with ``EN`` and ``AUTO`` and then pulsing ``CTRL.DP_RESET``, and
the first word after the release is symbol 0.

=====================  ==============  ========  ==============================================
Register               Value           Reset     Reason
=====================  ==============  ========  ==============================================
``MAIN_POS``           P of the file   2         main position of the serial equalizer
``STEP_ACQ``           ``0x8873``      same
``STEP_TRK``           ``0x6651``      same
``COMMIT_INTVL``       4               16        the errors come from the committed set, so a
                                                 long interval delays the gradient and adds
                                                 misadjustment
``TIMING_GAIN``        ``0xE3C2``      same
``PHASE_STEP``         1               same
``CAL_WORDS``          2048            same
``CAL_SHIFT``          14              12        a correction has an rms error of 0.6 LSB at
                                                 12 and 0.2 LSB at 14, and a trim of 1 on a
                                                 channel without offset costs up to 0.4 dB
``SEQ_LEN_OFFSET``     256             same
``SEQ_LEN_TIMING``     0               2048      the loop acquires during the next step, and
                                                 2^21 symbols are only 13,107 words at 160
                                                 lanes
``SEQ_LEN_FFE``        10240 (FFE),    4096      see below
                       0 (DFE)
``SEQ_LEN_DFE``        10240           2048      see below
``GATE_THRESH``        2               4         taps of magnitude 2 to 3 are needed at 2 km
                                                 and 3 km
``GATE_CTRL``          ``EN`` = 1      0         gating in tracking
``GATE_PERIOD``        256             64        keeps 1,024 updates between releases with
                                                 the shorter commit interval
``LEVEL_INITs``        -300, -100,     -384,     the AGC of the channel places the outer
                       100, 300        -128,     level near 300 z LSB
                                       128, 384
``THRESH_INITj``       -200, 0, 200    -256, 0,  midpoints of the levels above
                                       256
=====================  ==============  ========  ==============================================

In ``lq_eq_dfe`` the FFE step is skipped. When the FFE adapts alone first,
the tap after the main tap takes the first post-cursor, and the DFE step then
moves it to h1 only slowly, because both cancel the same cursor and differ
only in the noise that the tap enhances. With h1 adapting from the start, h1
takes the cursor. At 160 lanes the calibration of the OFFSET step, the
equalizer step and the start of TRACK all fit in the 13,107 words of 2^21
symbols.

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
``converge20`` (LANES = 20). SNR is in dB, the ratio is block SER over serial
SER, and the gated taps are those at the freeze. Every run
matched the datapath model in every word and ended with both rail bits at 0,
and the phase code stayed at 63 or 64 in every window.

=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ======
Channel  Variant        Target          Block dB  Serial dB  Block SER  Serial SER  Ratio  Gated  Result
=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ======
b2b      ``lq_eq_ffe``  ``converge``    18.44     18.60      1.36e-4    9.82e-5     1.38   10     pass
500m     ``lq_eq_ffe``  ``converge``    18.56     18.73      1.12e-4    8.65e-5     1.29   10     pass
2km      ``lq_eq_ffe``  ``converge``    18.52     18.61      1.23e-4    1.07e-4     1.14   8      pass
3km      ``lq_eq_ffe``  ``converge``    18.10     18.78      2.75e-4    9.11e-5     3.02   7      FAIL
b2b      ``lq_eq_dfe``  ``converge``    18.39     18.59      1.52e-4    9.78e-5     1.56   11     pass
500m     ``lq_eq_dfe``  ``converge``    18.55     18.73      1.20e-4    8.27e-5     1.45   11     pass
2km      ``lq_eq_dfe``  ``converge``    18.46     18.72      1.53e-4    9.99e-5     1.53   9      pass
3km      ``lq_eq_dfe``  ``converge``    18.44     19.12      2.34e-4    1.05e-4     2.22   11     FAIL
b2b      ``lq_eq_ffe``  ``converge20``  18.40     18.60      1.50e-4    9.82e-5     1.53   12     pass
500m     ``lq_eq_ffe``  ``converge20``  18.66     18.73      9.75e-5    8.66e-5     1.13   10     pass
2km      ``lq_eq_ffe``  ``converge20``  18.44     18.61      1.39e-4    1.07e-4     1.29   8      pass
3km      ``lq_eq_ffe``  ``converge20``  18.46     18.78      1.56e-4    9.11e-5     1.71   6      pass
b2b      ``lq_eq_dfe``  ``converge20``  18.39     18.59      1.51e-4    9.78e-5     1.54   12     pass
500m     ``lq_eq_dfe``  ``converge20``  18.60     18.73      1.15e-4    8.27e-5     1.39   11     pass
2km      ``lq_eq_dfe``  ``converge20``  18.42     18.72      1.60e-4    9.99e-5     1.60   11     pass
3km      ``lq_eq_dfe``  ``converge20``  18.69     19.12      1.49e-4    1.05e-4     1.42   11     pass
=======  =============  ==============  ========  =========  =========  ==========  =====  =====  ======

Six of the eight runs at 160 lanes meet the target. At 3 km the FFE misses
because the calibration of the OFFSET step set two trims to 1 on a channel
without offset (section 6). With ``CAL_WORDS`` at 0 the same run gives
18.51 dB and an SER of 1.41e-4 against a limit of 1.82e-4, which passes. The
DFE misses at 3 km in every setting tried, with a best SNR of 18.52 dB
against the limit of 18.62 dB at a ``STEP_ACQ`` of ``0x8872``. Part of its
margin goes to the lock point of timing recovery (section 6), and against
the serial equalizer at code 64 (18.94 dB) the run is within 0.5 dB.

At 20 lanes the budget of 2^21 symbols is 104,857 words, so TRACK runs for
most of it, and the calibration of 2048 words completes no block, so the
trims stay at 0. Every run meets the target.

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
numbers of symbols from cold in the header.

=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
Channel  Variant        Equalizer  2^14   2^15   2^16   2^17   2^18   2^19   2^20   2^21
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
b2b      ``lq_eq_ffe``  block      13.40  13.40  13.40  13.40  13.40  18.39  18.39  18.56
                        serial     18.54  18.57  18.61  18.62  18.63  18.63  18.63  18.63
500m     ``lq_eq_ffe``  block      12.55  12.55  12.55  12.55  12.55  18.57  18.55  18.57
                        serial     18.70  18.64  18.69  18.71  18.71  18.71  18.71  18.71
2km      ``lq_eq_ffe``  block      11.21  11.21  11.21  11.21  11.21  18.44  18.45  18.53
                        serial     18.63  18.60  18.63  18.63  18.64  18.63  18.63  18.63
3km      ``lq_eq_ffe``  block      11.16  11.16  11.16  11.16  11.16  12.61  18.27  18.19
                        serial     18.81  18.80  18.81  18.81  18.81  18.81  18.82  18.81
b2b      ``lq_eq_dfe``  block      13.35  13.35  13.35  13.35  13.35  18.24  18.29  18.31
                        serial     18.47  18.56  18.58  18.61  18.61  18.61  18.61  18.61
500m     ``lq_eq_dfe``  block      12.51  12.51  12.51  12.51  12.51  18.42  17.88  18.58
                        serial     18.70  18.61  18.69  18.72  18.72  18.72  18.72  18.72
2km      ``lq_eq_dfe``  block      11.20  11.20  11.20  11.20  11.20  18.28  18.46  18.58
                        serial     18.74  18.71  18.74  18.74  18.75  18.75  18.75  18.74
3km      ``lq_eq_dfe``  block      11.15  11.15  11.15  11.15  11.15  17.98  18.66  18.56
                        serial     19.13  19.11  19.16  19.15  19.16  19.16  19.16  19.14
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====

The OFFSET step takes the first 2048 words, which are 2^18.3 symbols at 160
lanes, and the equalizer stays at its cold start through them. About 1,200
words into the equalizer step (2^19 symbols) most runs are within 0.3 dB of
their final SNR, and the 3 km FFE is there by 2^20 symbols. The serial
equalizer, which trains on known symbols and updates on every symbol, is
within 0.15 dB of its final SNR at 2^14 symbols. A frozen set is evaluated
at one phase code, so a point can fall below its neighbours (500m DFE at
2^20) when the code at the checkpoint differs from the codes the set was
adapted at.

The following table gives the same for ``curve20`` (LANES = 20), where a
word is eight times fewer symbols.

=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
Channel  Variant        Equalizer  2^14   2^15   2^16   2^17   2^18   2^19   2^20   2^21
=======  =============  =========  =====  =====  =====  =====  =====  =====  =====  =====
b2b      ``lq_eq_ffe``  block      13.40  13.40  18.42  18.49  18.40  18.48  18.48  18.46
                        serial     18.54  18.57  18.61  18.62  18.63  18.63  18.63  18.63
500m     ``lq_eq_ffe``  block      12.55  12.55  18.59  18.55  18.58  18.66  18.66  18.66
                        serial     18.70  18.64  18.69  18.71  18.71  18.71  18.71  18.71
2km      ``lq_eq_ffe``  block      11.21  11.21  18.49  18.37  18.49  18.51  18.51  18.55
                        serial     18.63  18.60  18.63  18.63  18.64  18.63  18.63  18.63
3km      ``lq_eq_ffe``  block      11.16  11.16  12.61  18.21  18.64  18.59  18.60  18.64
                        serial     18.81  18.80  18.81  18.81  18.81  18.81  18.82  18.81
b2b      ``lq_eq_dfe``  block      13.35  13.35  18.33  18.22  18.41  18.44  18.37  18.44
                        serial     18.47  18.56  18.58  18.61  18.61  18.61  18.61  18.61
500m     ``lq_eq_dfe``  block      12.51  12.51  18.38  18.32  18.57  18.59  18.55  18.61
                        serial     18.70  18.61  18.69  18.72  18.72  18.72  18.72  18.72
2km      ``lq_eq_dfe``  block      11.20  11.20  18.47  18.24  18.53  18.52  18.52  18.46
                        serial     18.74  18.71  18.74  18.74  18.75  18.75  18.75  18.74
3km      ``lq_eq_dfe``  block      11.15  11.15  17.66  18.51  18.51  18.81  18.72  18.81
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
* tracking with the ``GATE_THRESH`` of section 2 (the converged state),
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
acquisition. The runs count 8,113 flip-flop bits in ``lq_eq_ffe`` and 11,325
in ``lq_eq_dfe`` at 160 lanes, and 4,755 and 7,958 at 20 lanes. In every
run the number of gated taps was the same at the start and the end of the
replay.

=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======
Channel  Variant        Target         Acquisition  Tracking  Gated  Ratio  Four gated  Ratio  Result
=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======
b2b      ``lq_eq_ffe``  ``toggles``    10.042       5.388     10     0.536  5.392       0.537  pass
500m     ``lq_eq_ffe``  ``toggles``    10.034       5.389     10     0.537  5.393       0.537  pass
2km      ``lq_eq_ffe``  ``toggles``    10.032       5.388     8      0.537  5.392       0.537  pass
3km      ``lq_eq_ffe``  ``toggles``    10.003       5.378     7      0.538  5.379       0.538  pass
b2b      ``lq_eq_dfe``  ``toggles``    10.160       5.389     11     0.530  5.390       0.531  pass
500m     ``lq_eq_dfe``  ``toggles``    10.161       5.391     11     0.531  5.393       0.531  pass
2km      ``lq_eq_dfe``  ``toggles``    10.148       5.393     9      0.531  5.392       0.531  pass
3km      ``lq_eq_dfe``  ``toggles``    10.139       5.390     11     0.532  5.393       0.532  pass
b2b      ``lq_eq_ffe``  ``toggles20``  44.566       8.088     12     0.181  8.115       0.182  pass
500m     ``lq_eq_ffe``  ``toggles20``  44.615       8.087     10     0.181  8.111       0.182  pass
2km      ``lq_eq_ffe``  ``toggles20``  44.515       8.100     8      0.182  8.123       0.182  pass
3km      ``lq_eq_ffe``  ``toggles20``  44.355       8.114     6      0.183  8.128       0.183  pass
b2b      ``lq_eq_dfe``  ``toggles20``  45.480       8.111     12     0.178  8.136       0.179  pass
500m     ``lq_eq_dfe``  ``toggles20``  45.424       8.103     11     0.178  8.133       0.179  pass
2km      ``lq_eq_dfe``  ``toggles20``  45.500       8.110     11     0.178  8.141       0.179  pass
3km      ``lq_eq_dfe``  ``toggles20``  45.415       8.116     11     0.179  8.143       0.179  pass
=======  =============  =============  ===========  ========  =====  =====  ==========  =====  ======

Every case meets the limit. At 160 lanes ``lq_ffe`` toggles about 5.4 times
per symbol in acquisition and 5.3 in tracking, because its z registers and
history follow the data whatever the taps. ``lq_adapt`` falls from about 4.7
to 0.08, so the ratio is about 0.53. At 20 lanes the adaptation unit is
eight times larger per symbol, and the ratio is about 0.18.

6. Observations
===============

The following points came out of the runs and bear on the settings of
section 2.

* **Calibration on a channel without offset.** One block of 2^14 samples
  estimates the mean of a sub-ADC with an rms error of about 0.2 LSB, and a
  trim moves by the rounded estimate. Some sub-ADCs therefore end with a
  trim of 1 (two of sixteen in the 3 km runs at 160 lanes). The FFE at 3 km
  amplifies that fixed pattern and loses about 0.4 dB. At a
  ``CAL_SHIFT`` of 12 the error is twice as large.
* **Lock point.** The detector locks where the first pre-cursor and
  post-cursor are equal, at code 63 to 64 on every channel. The serial DFE
  does best at code 59 at 3 km and gives 18.94 dB at code 64, so 0.19 dB of
  the 0.5 dB margin goes to the lock point in that case.
* **h1 against the first post-cursor tap.** Both cancel the same cursor.
  When the FFE adapts first, the tap takes it, and with the reset step
  lengths h1 ends at 2 to 4 z LSB where the serial equalizer has 12 to 40. The runs of ``lq_eq_dfe`` therefore skip
  the FFE step.
* **Commit interval.** The errors are taken from the committed set, so
  adaptation sees its own updates only after a commit. At a
  ``COMMIT_INTVL`` of 16 the 2 km DFE lost 0.27 dB against an interval of 4
  in otherwise equal runs at 20 lanes.
* **Release period.** ``GATE_PERIOD`` counts commits and ``GATE_LENGTH``
  counts updates, so a shorter commit interval lengthens the share of time
  with the taps released. With an interval of 4 the reset values release the
  taps for half of the time in tracking, and a period of 256 for a fifth.
* **Initial levels.** The channel places the outer level near 300 z LSB.
  With the reset levels and thresholds the 3 km runs at 20 lanes, with the
  word budget of 160 lanes, ended 0.2 dB (FFE) and 0.5 dB (DFE) lower than
  with the values of section 2.
