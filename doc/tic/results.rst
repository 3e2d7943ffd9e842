============================
 Lorca-TIC measured results
============================

1. Bench
========

The targets are measured on the Verilated ``lq_tic`` in closed loop with a
PHY model of the 16-way interleaved ADC, from codes 0 and with every
register at its reset value. The engine's only register access is a write of
``INT_ENABLE.TRACK``, so that ``irq`` marks the entry of TRACK. The programs
are in ``dv/tic/phy`` and ``dv/tic/targets``, and each target ends with
``N passed, N failed``.

1.1 PHY model
-------------

Sample s of the stream comes from sub-ADC k = s mod 16. The sub-ADC takes the
stimulus at its own instant, which is the nominal instant delayed by its skew
mismatch and by its skew code times LSB_T. It multiplies the value by
(1 + gain mismatch) x (1 + code x LSB_G), adds its offset mismatch and its
offset code times LSB_O, adds its own noise, and rounds to a 7-bit code
saturated to -64 and +63. The codes of the trim ports in cycle c reach the
samples of the word in cycle c + 48. The model's constants are given in the
following table.

=====================  ====================================================
Quantity               Value
=====================  ====================================================
LSB_O                  1/8 ADC LSB
LSB_G                  0.125 %
LSB_T                  50 fs
Offset mismatch        uniform within +-6 ADC LSB
Gain mismatch          uniform within +-6 %
Skew mismatch          uniform within +-1.5 ps
Mismatch seeds         1 to 4, each drawing all three mismatches of the 16
                       sub-ADCs
PHY delay              48 cycles
Sample rate            53.125 GS/s, LANES samples per 332.03 MHz cycle
=====================  ====================================================

The stimuli are listed in the following table. The channels are the
equalizer's channel model at the noise level, main position P and phase code
that ``dv/tests/cases/noise_levels.txt`` gives for ``lq_eq_dfe``, where the
serial equalizer reaches a symbol error rate of 1e-4. The channel is
evaluated on its 32 times oversampled grid and interpolated linearly between
the two points around each instant, and its thermal noise is the only noise.
The sines are evaluated exactly at each instant. Their frequencies are moved
from 0.11 and 0.41 fs by sqrt(2) and sqrt(3) x 1e-4 fs, so that the phases of
every sub-ADC spread evenly, and each sub-ADC adds its own Gaussian noise of
0.5 LSB rms.

=========  ===================================  ===========================
Stimulus   Signal                               Noise
=========  ===================================  ===========================
sine011    sine at 0.1101414 fs, -1 dBFS        0.5 LSB rms per sub-ADC
sine041    sine at 0.4098268 fs, -1 dBFS        0.5 LSB rms per sub-ADC
b2b        channel b2b, phase code 63, P 2      3.5725 LSB thermal
2km        channel 2km, phase code 62, P 4      2.6523 LSB thermal
=========  ===================================  ===========================

Full scale is taken as an amplitude of 64 LSB, so the sines have an
amplitude of 57.0 LSB.

1.2 Figures and best codes
--------------------------

A set of codes is judged by the PHY model alone, with the codes held fixed.
The SNDR of a sine is taken from 2^17 consecutive samples by a
double-precision FFT with a 4-term Blackman-Harris window, with the signal
in the 11 bins around the peak and the bins below 4 left out. The equalized
SNR of a channel is that of the double-precision serial LMS equalizer of the
equalizer's testbench (DFE, main position P), trained and adapted over its
first 98,304 symbols and measured over the next 2^20. Every set of one
comparison is measured on the same waveform and the same noise draw.

The best codes of a seed are computed from its true mismatch. The gain and
skew codes are taken against the mean gain and the mean delay of the 16
sub-ADCs, which the engine leaves alone:

- offset code = round(-offset / LSB_O),
- gain code = round(-(g_k / mean(g) - 1) / LSB_G), to first order,
- skew code = round(-(d_k - mean(d)) / LSB_T),

each limited to -63 to +63. Because the gain code is of first order, the
engine can settle a code or two away from it and still do as well.

1.3 Targets
-----------

The make targets are listed in the following table. Each runs one job per
stimulus, ``TIC_TGT_JOBS`` at a time (3 by default), and only
``tic_acquire32`` is part of continuous integration.

==================  =====  ===================================================
Target              LANES  Measures
==================  =====  ===================================================
``tic_theory``      none   PHY model at codes 0 and at the best codes
                           (section 2)
``tic_acquire``     160    acquisition, 4 stimuli x 4 seeds (section 3)
``tic_acquire32``   32     acquisition on both sines, seed 1 (section 3)
``tic_track``       160    acquisition and tracking, 4 stimuli x 4 seeds
                           (section 4)
``tic_toggles``     160    tracking toggles against acquisition, seed 1
                           (section 5)
``tic_with_eq``     80     engine and ``lq_eq_dfe`` on one stream (section 6)
==================  =====  ===================================================

2. Theory check
===============

``make tic_theory`` measures the PHY model without the engine, at codes 0,
at the best codes of every seed and without mismatch. It checks the FFT
against the quantization and noise of the mismatch-free sine (limit
+-0.2 dB), the serial equalizer on the mismatch-free ADC codes against the
SNR of the operating point (limit +-0.3 dB), and that the best codes come
within 0.5 dB of the mismatch-free figure. It passed with 20 checks. The
figures in dB are given in the following table, where a range covers seeds 1
to 4.

=========  ===========  ===========  ==============  ======================
Stimulus   Codes 0      Best codes   No mismatch     Reference
=========  ===========  ===========  ==============  ======================
sine011    18.60-20.53  36.76-36.81  36.87           36.88 from
                                                     quantization and noise
sine041    15.56-18.21  36.67-36.76  36.89           36.88 from
                                                     quantization and noise
b2b        14.50-15.69  18.57        18.57           18.59 at the operating
                                                     point
2km        12.76-14.52  18.67-18.68  18.68           18.72 at the operating
                                                     point
=========  ===========  ===========  ==============  ======================

At 0.41 fs the best codes stay 0.13 to 0.22 dB below the mismatch-free sine,
which is the rounding of the skew codes and the first-order gain codes. On
the channels the residual of the best codes costs at most 0.01 dB.

3. Acquisition
==============

``make tic_acquire`` runs the engine at LANES = 160 on every stimulus with
mismatch seeds 1 to 4, the four seeds of one stimulus in step on one
waveform. After 2^26 samples the codes on the trim ports are read, and the
PHY model measures them against the best codes of the seed (section 1.2). A
run passes when the engine is in TRACK and its figure is at most 0.5 dB
(sines) or 0.2 dB (channels) below that of the best codes. The sequencer
entered TRACK after 82,417 words (13,186,720 samples) in every run. The
figures in dB are given in the following table, as engine, best codes and
difference.

=========  ====================  ====================  ====================  ====================
Stimulus   Seed 1                Seed 2                Seed 3                Seed 4
=========  ====================  ====================  ====================  ====================
sine011    36.81, 36.80, +0.01   36.79, 36.81, -0.02   36.78, 36.76, +0.02   36.79, 36.78, +0.01
sine041    36.73, 36.76, -0.03   36.72, 36.74, -0.01   36.51, 36.67, -0.16   36.66, 36.69, -0.03
b2b        18.54, 18.57, -0.03   18.54, 18.57, -0.03   18.51, 18.57, -0.06   18.53, 18.57, -0.03
2km        18.65, 18.68, -0.03   18.64, 18.67, -0.03   18.61, 18.68, -0.07   18.64, 18.68, -0.04
=========  ====================  ====================  ====================  ====================

All 16 runs meet the target. The closest is seed 3 on the sine at 0.41 fs,
0.34 dB inside its limit. On the sine at 0.11 fs the engine matches or beats
the best codes, whose gain codes are of first order only.

``make tic_acquire32`` runs the same acquisition at LANES = 32 (16 sub-ADCs,
2 samples of each per word) on both sines with seed 1, against the same
limits, and is part of continuous integration. It passed both runs, with
36.79 dB against 36.80 dB (-0.01 dB) at 0.11 fs and 36.43 dB against
36.76 dB (-0.33 dB) at 0.41 fs, after TRACK was entered at 2,637,344
samples.

4. Tracking
===========

``make tic_track`` repeats the runs of section 3 and streams a further 2^26
samples, all in TRACK, before it reads the codes a second time. A run passes
when the engine is still in TRACK and the second set of codes meets the limit
of section 3. The acquisition figures of these runs equal those of section 3.
The tracking figures in dB are given in the following table, as engine, best
codes and difference.

=========  ====================  ====================  ====================  ====================
Stimulus   Seed 1                Seed 2                Seed 3                Seed 4
=========  ====================  ====================  ====================  ====================
sine011    36.80, 36.80, +0.00   36.82, 36.81, +0.01   36.75, 36.76, -0.01   36.79, 36.78, +0.01
sine041    36.49, 36.76, -0.27   36.68, 36.74, -0.06   36.65, 36.67, -0.02   36.72, 36.69, +0.03
b2b        18.53, 18.57, -0.04   18.53, 18.57, -0.04   18.51, 18.57, -0.05   18.53, 18.57, -0.04
2km        18.63, 18.68, -0.05   18.64, 18.67, -0.04   18.60, 18.68, -0.08   18.63, 18.68, -0.05
=========  ====================  ====================  ====================  ====================

All 32 checks pass, the 16 acquisitions and the 16 tracking runs, and every
engine stayed in TRACK. The closest is seed 1 on the sine at 0.41 fs, 0.27 dB
below its best codes after 2^27 samples. On the channels the engine loses
0.04 to 0.08 dB against the best codes, inside the 0.2 dB limit.

5. Tracking power
=================

``make tic_toggles`` counts the toggles of every flip-flop bit of
``lq_tic_stats``, ``lq_tic_estimate`` and ``lq_tic_loop`` (10,715 bits at
160 lanes, listed by synthesis with ``dv/perf/list_flops.py``) in every
cycle, with the toggle counter of the equalizer's benches. Acquisition is
counted from the first word to the entry of TRACK and tracking over the next
2^26 samples, each per sample, on every stimulus with seed 1. The limit on the
ratio is 5 %. The results are given in the following table.

=========  ===========================  ========================  =======  ======
Stimulus   Acquisition, per sample      Tracking, per sample      Ratio    Result
=========  ===========================  ========================  =======  ======
sine011    8.276                        0.268                     3.24 %   pass
sine041    8.449                        0.292                     3.46 %   pass
b2b        7.632                        0.271                     3.55 %   pass
2km        7.518                        0.267                     3.55 %   pass
=========  ===========================  ========================  =======  ======

The statistics make 99 % of the toggles in both modes. In TRACK a window
holds one sampled word in 64 and lasts 8,336 words, against 272 words in
acquisition, so every unit drops to about the ratio of the two window
lengths (3.3 %).

6. Use with the equalizer
=========================

``make tic_with_eq`` runs ``lq_tic`` and ``lq_eq_dfe``, both at LANES = 80,
on one ADC stream of the 2 km channel with mismatch seed 1. The equalizer's
timing loop moves the common sampling phase of the PHY, four words after its
``phase_code``. The engine runs from reset to TRACK while the equalizer is
idle. The equalizer is then brought up by its sequencer as in its own
convergence runs, with ``MAIN_POS`` at P and ``CAL_WORDS`` at 1,024. A
calibration run of 1,024 words gives a sub-ADC 5,120 samples, fewer than the
2^14 of one calibration block, so it changes no trim and only measures the
amplitude that seeds the levels. After 2^21 symbols adaptation is frozen and
the block is measured over 2^22 symbols as in the equalizer's convergence
target, against the serial equalizer on the mismatch-free, unquantized
samples of the same symbols at its own phase code. The engine keeps tracking
throughout.

The run is given in the following table.

==========================================  ==================  ========================  ======
Check                                       Value               Limit                     Result
==========================================  ==================  ========================  ======
Engine reaches TRACK                        after 6,593,360     2^28 samples              pass
                                            samples
Equalizer trims after its bring-up          all 0               all 0                     pass
Block SNR                                   18.31 dB            serial 18.72 dB - 0.5 dB  pass
Block SER                                   2.017e-4 (846)      2 x 1.025e-4 (430)        pass
Decisions against the datapath model        52,429 of 52,429    every word                pass
                                            words
Engine in TRACK at the end                  yes                 TRACK                     pass
==========================================  ==================  ========================  ======

The block's error rate is 1.97 times the serial equalizer's, 1.6 % inside
the limit, while a ratio of two error counts of this size has a spread of
about 6 %. At the end of the run the engine's offset codes lay up to 5 codes
and its gain codes up to 9 codes from the best codes, because a window of 128
words at 80 lanes holds only 640 samples of each sub-ADC. The run was not
made at 160 lanes, where a window holds twice the samples.

7. Register reset values
========================

The reset values of ``WINDOW`` (7) and ``PHASE_WINDOWS.SKEW`` (255) are set
for tracking within the 2^26 samples of the targets. In TRACK a window holds
2^7 sampled words, one in every 64, and lasts 8,336 words (section 5), so
about 40 tracking windows follow the entry of TRACK before 2^26 samples at
160 lanes. With a ``WINDOW`` of 10 each tracking window would last eight
times as long, and only a few would follow. The skew loop settles slowest,
because the slow spatial modes of the skew error see a small part of the
loop's signal, and 255 skew windows leave room for skews of 30 codes at half
a code per window. The shorter windows cost a higher tracking toggle ratio
(section 5) and more estimation noise on random traffic (section 6).

Note that the code hysteresis of tracking lets a skew code rest up to one
code from its accumulator, which limits how close the tracked codes come to
the best codes on the sine at 0.41 fs at any register setting.

8. Synthesis
============

``make synth`` synthesizes ``lq_tic`` at LANES = 160 and SUBADCS = 16 for
ASAP7 at the slow corner with ``syn/lq_tic.sdc`` (3,011 ps). The figures are
given in the following table. The slack is the synthesis estimate of the
layout, because the block is not laid out.

==============================  =================================
Figure                          Value
==============================  =================================
Cells                           59,705
Flip-flops                      11,235
Area                            9,108 um2
Clock                           met with 21 ps to spare
Latest path                     sequencer's first-cycle flag of a
                                window to a skew loop slot
==============================  =================================

The cell count is above the 40,000 cells up to which the whole block is laid
out at the shipped size, so its layout size is 32 lanes.
