// ============================================================================
// tic_measure.h : sine SNDR and equalized PAM4 SNR of the PHY
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

#include "tic_phy.h"

namespace tic {

constexpr int     kSndrPoints    = 1 << 17;
constexpr int64_t kSerialSymbols = 32768 + 65536 + (1 << 20) + 64;

// SNDR of a record by a Blackman-Harris windowed FFT, DC left out
double sndr_db(const std::vector<double>& record);

struct Figure {
  double db = 0.0;   // SNDR of a sine, equalized SNR of PAM4
  double ser = 0.0;  // PAM4 only
};

// The PHY with every code set held fixed, all on one waveform and one noise
// draw, so that the figures differ by the codes alone
std::vector<Figure> measure(const Stimulus& stimulus, const Mismatch& mismatch, const std::vector<Codes>& sets,
                            uint64_t seed);

// Mismatch-free samples at the nominal instants, unquantized
Figure measure_ideal(const Stimulus& stimulus, uint64_t seed);

// Expected SNDR of the mismatch-free sine from its quantization and noise
double sine_sndr_theory(const Stimulus& stimulus);

}  // namespace tic
