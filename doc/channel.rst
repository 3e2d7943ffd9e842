=======================================
 Lorca-EQ channel and serial reference
=======================================

1. Channel model
================

The testbench channel is a double-precision model of one 53.125 GBd IM/DD
lane, from the transmitted bits to the 7-bit ADC codes on ``adc_data``. It
also acts as the PHY, because it samples the received waveform at the phase
that the block drives on ``phase_code``. Every random source has a fixed seed,
so a run is repeated exactly. The model is in ``dv/channel/lq_channel.cpp``.

The signal passes through the following stages:

1. PRBS31 bits (x^31 + x^28 + 1) are taken in pairs, the first bit as MSB,
   and Gray mapped to the level index (00, 01, 11, 10 give 0, 1, 2, 3).
2. The transmitter drive is the level index divided by 3, filtered by a
   4th-order Bessel-Thomson low-pass (transmitter bandwidth).
3. The optical power rises linearly with the drive from P0 to P3 = ER * P0,
   with an average of 1. The field is ``sqrt(P) * exp(j * alpha / 2 * ln P)``,
   where alpha is the transient chirp.
4. Chromatic dispersion multiplies the field spectrum by
   ``exp(j * pi * D * lambda^2 * L * f^2 / c)``.
5. The photodiode gives ``|E|^2``. Relative-intensity noise (RIN) multiplies the
   detected intensity by (1 + n), where n is white over the simulation band.
6. Thermal noise is added at the receiver input. The receiver front end is a
   4th-order Bessel-Thomson low-pass.
7. AC coupling is a one-pole high-pass that starts at the channel's mean.
8. A gain fixed per channel places the largest noiseless sample at the
   nominal phase at 54 LSB, so noise has headroom before the ADC saturates.
   A swing factor can scale signal and noise together after this gain, which
   gives a smaller swing at the same SNR.
9. The waveform is sampled at the commanded phase. Per-sub-ADC offsets can be
   added (sub-ADC = stream index mod 16). The ADC rounds half up and saturates
   to -64..63.

The waveform is computed at 32 samples per symbol in frames of 2,048 symbols.
Dispersion and the receiver filter are applied in the frequency domain, and
frames overlap by 64 symbols at each end so that circular wrap-around never
reaches the kept part. The thermal noise is filtered alongside the signal,
and its level is given as its RMS value at the ADC input in LSBs, so that the
noise level does not depend on the channel's gain.

Phase code 64 is the peak of the channel's linear pulse response, which is
estimated once per channel by correlating the noiseless waveform with the
transmitted levels. One code step is 1/32 UI, so codes 0 to 127 cover two UI
either side of the peak. A code output by the block in the cycle of word w is
applied to the samples of word w + 4. Every sample of a word uses one code.

2. Channels
===========

The project uses four channels, from back-to-back to beyond the reach of the
FFE-only variant. The fibre is standard single-mode fibre at 1271 nm, the
shortest wavelength of the O-band grid, where the dispersion is taken as
-6 ps/nm/km. The parameters are the project's choice and not a measured link.
The chirp is negative so that chirp and dispersion add, which is the worse of
the two pairings. Without chirp, a few ps/nm/km over 3 km would close the eye
by less than 0.5 dB at this symbol rate.

The following table gives the parameters of the four channels.

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``b2b``
     - ``500m``
     - ``2km``
     - ``3km``
   * - Fibre length
     - 0
     - 500 m
     - 2 km
     - 3 km
   * - Dispersion D at 1271 nm
     - -6 ps/nm/km
     - -6 ps/nm/km
     - -6 ps/nm/km
     - -6 ps/nm/km
   * - Transient chirp alpha
     - -3
     - -3
     - -3
     - -3
   * - Extinction ratio
     - 5 dB
     - 5 dB
     - 5 dB
     - 5 dB
   * - Transmitter bandwidth (3 dB)
     - 25 GHz
     - 25 GHz
     - 25 GHz
     - 25 GHz
   * - Receiver bandwidth (3 dB)
     - 26.5625 GHz
     - 26.5625 GHz
     - 26.5625 GHz
     - 26.5625 GHz
   * - RIN
     - -145 dB/Hz
     - -145 dB/Hz
     - -145 dB/Hz
     - -145 dB/Hz
   * - AC coupling corner
     - 100 kHz
     - 100 kHz
     - 100 kHz
     - 100 kHz
   * - Main cursor at code 64 (LSB per unit symbol)
     - 14.4
     - 13.8
     - 12.0
     - 10.9
   * - First pre- and post-cursor (LSB per unit symbol)
     - 1.7, 1.8
     - 2.0, 2.1
     - 3.0, 2.9
     - 3.6, 3.4

The unit symbol is the distance from a level to the middle of the eye, so the
four noiseless levels of a channel without ISI sit at -3, -1, +1 and +3 times
the main cursor.

3. Serial equalizer
===================

The serial reference equalizer follows equation (1) of Efinger and Speidel,
"A Parallel Equalizer for High-Speed Electronic Dispersion Compensation",
section "Conventional Serial Equalizer Architecture", with C = 15 and D = 0
(``lq_eq_ffe``) or D = 1 (``lq_eq_dfe``). With the main tap at position P the
output for symbol k is

.. code-block:: text

   y(k) = sum over i = 0..14 of c(i) * x(k + P - i)  -  h1 * A(a(k - 1))

where x is the unquantized sample at the ADC input in LSBs, A = {-3, -1, +1,
+3} and a(k - 1) is the previous decision. It is computed in double precision
on samples before quantization, so sample and coefficient quantization are
part of the block's implementation loss.

As in the block, the main tap stays at unity and sets the scale. Every other
tap, h1 and the four levels L adapt by LMS on the error y(k) - L(a(k)), and the
thresholds are the midpoints of adjacent levels. The tap step is normalized
by 15 times the sample power. The schedule is 32,768 symbols of training on
the transmitted symbols, 65,536 decision-directed symbols, and then the
measurement with a five times smaller step, in which adaptation goes on.

The following table gives the steps (beta is the normalized step).

.. list-table::
   :header-rows: 1

   * - Phase
     - Symbols
     - beta
     - Tap step
     - h1 step
     - Level step
   * - Training
     - 32,768
     - 0.03
     - beta / (15 * power)
     - beta / 25
     - beta / 3
   * - Acquisition
     - 65,536
     - 0.01
     - beta / (15 * power)
     - beta / 25
     - beta / 3
   * - Measurement
     - 2^20
     - 0.002
     - beta / (15 * power)
     - beta / 25
     - beta / 3

The equalizer chooses its own operating point. For each main position P = 1
to 4 and each of the 32 phase codes 48 to 79 (one UI around code 64), a short
run of 16,384 training, 16,384 acquisition and 16,384 measured symbols gives
the equalized SNR, and the best pair is used for the long run.

The symbol error rate (SER) counts decisions that differ from the transmitted
symbols. The equalized SNR is the power of the four conditional level means
(each the mean of y over the symbols decided at that level) divided by the
mean squared distance of y from the mean of its decided level. The block's
SNR is defined the same way on its y_hat.

4. Noise levels
===============

``dv/channel/gen_noise_levels.cpp`` finds for each channel and variant the
thermal noise at which the serial equalizer reaches SER 1e-4. It bisects the
logarithm of the noise between 0.0625 and 16 LSB in 12 steps, each with its
own search of P and phase and a measurement over 2^20 symbols. The noise
draws are the same at every step, so the SER rises steadily with the noise.
The captured samples are stored in single precision to save memory, and the
equalizer computes in double precision. The run takes about one minute on two
cores.

``make channel_gen`` rewrites ``dv/tests/cases/noise_levels.txt``, which holds
one line per channel and variant with the noise level (LSB RMS at the ADC
input), P, the phase code, and the SER and SNR measured there. The SNR at SER
1e-4 is close to 18.8 dB on every channel, which matches Gaussian noise on a
PAM4 eye. The DFE allows 0.9 dB more noise than the FFE at 2 km and 2.1 dB
more at 3 km.

5. Fixed-coefficient runs
=========================

The runs check the block's datapath with a converged set on every channel. For
each channel and variant, the serial equalizer is trained at phase code 64
(the code that the block drives until timing recovery is built) at the
generated noise level, with P chosen by the same short runs. Its set is
quantized to the block's formats:

* c(i) = round(128 * c) saturated to 9 bits, so the main tap is 128.
* h1 = round(32 * h1) saturated to 11 bits (1/4 z LSB per unit symbol).
* T(j) = round(8 * T) saturated to 10 bits (z LSBs).

The set is written to the shadow registers and committed. If P differs from
the reset value 2, MAIN_POS is written and CTRL.DP_RESET is pulsed first, so
that the cold start takes the new position. Then 2^20 symbols of a second
seed of the same channel are streamed through the Verilated top and, word by
word, through the transaction-level model. The block's decisions are aligned
by P symbols and compared with the transmitted symbols after two words of
start-up. Output words seen while rst_n is first held low are left out and
counted apart, because from a random initial state a flop whose reset net
starts low sees no reset edge before the first clock. The block's z is not visible at the ports, so its equalized SNR is
computed from the model's y_hat for the same input words. The model is held
bit-exact to the RTL by other tests, and each run also checks that every
output word of the RTL equals the model's.

A run passes when it completes without PSLVERR or assertion errors and the
RTL's decisions equal the model's in every word. The SER and SNR are figures
for comparison, not limits. ``make channel_runs`` builds both tops at
LANES = 20 (``CHAN_LANES`` selects another size) and runs the two variants
on two cores.

The following table gives the results of ``make channels`` (which runs
``channel_runs``) at LANES = 20 with 2^20 symbols per run, on the RTL of
version 1.1. P is the main position at code 64, and every run
matched the model in every output word.

.. list-table::
   :header-rows: 1

   * - Channel
     - Variant
     - Noise (LSB)
     - P
     - Serial SER, own phase
     - Serial SNR (dB), own phase
     - Serial SER, code 64
     - Serial SNR (dB), code 64
     - Block SER
     - Block SNR (dB)
   * - b2b
     - lq_eq_ffe
     - 3.486
     - 2
     - 9.92e-5
     - 18.61
     - 9.92e-5
     - 18.61
     - 1.21e-4
     - 18.59
   * - 500m
     - lq_eq_ffe
     - 3.201
     - 3
     - 1.00e-4
     - 18.74
     - 1.00e-4
     - 18.74
     - 1.12e-4
     - 18.69
   * - 2km
     - lq_eq_ffe
     - 2.393
     - 4
     - 1.01e-4
     - 18.60
     - 1.01e-4
     - 18.60
     - 1.15e-4
     - 18.55
   * - 3km
     - lq_eq_ffe
     - 1.566
     - 4
     - 1.00e-4
     - 18.78
     - 1.00e-4
     - 18.78
     - 1.24e-4
     - 18.63
   * - b2b
     - lq_eq_dfe
     - 3.573
     - 2
     - 9.73e-5
     - 18.59
     - 1.08e-4
     - 18.58
     - 1.30e-4
     - 18.55
   * - 500m
     - lq_eq_dfe
     - 3.316
     - 3
     - 9.92e-5
     - 18.73
     - 9.63e-5
     - 18.71
     - 1.04e-4
     - 18.67
   * - 2km
     - lq_eq_dfe
     - 2.652
     - 4
     - 9.92e-5
     - 18.72
     - 1.09e-4
     - 18.66
     - 1.20e-4
     - 18.61
   * - 3km
     - lq_eq_dfe
     - 1.999
     - 4
     - 1.00e-4
     - 19.12
     - 1.32e-4
     - 18.95
     - 1.42e-4
     - 18.85

The block's SER is 8 to 24 % above the serial equalizer's at the same phase
and its SNR 0.02 to 0.15 dB lower. The difference contains ADC quantization
and clipping, coefficient and threshold rounding, the 10-bit z, frozen
coefficients against the adapting serial equalizer, and a different noise
seed, and with about 110 errors per run the SER figures carry about 10 %
of statistical spread.

6. Self-checks
==============

``make channel_check`` checks the model's parts and its expected behaviour.
It confirms the PRBS31 recurrence, the Gray map and the bit order, the FFT
against a direct DFT, ADC rounding and saturation, unit RMS of the thermal
noise, the gain, continuity across frames, the PHY delay of the phase code,
the sub-ADC offsets and the swing factor. It also confirms that the main cursor falls with fibre
length, that back-to-back at 0.5 LSB of noise gives no errors, that the serial
equalizer's SER falls with lower noise, that the FFE opens the 3 km eye and the
DFE improves on it, and that the noise levels file is complete and at SER 1e-4.
