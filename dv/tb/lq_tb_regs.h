// ============================================================================
// lq_tb_regs.h : register map of the control units for tests
// ============================================================================
#pragma once

#include <cstdint>

#include "lq_model.h"

namespace regs {

// ----------------------------------------------------------------------------
// Addresses
// ----------------------------------------------------------------------------
// clang-format off
constexpr uint32_t kAdaptCtrl     = 0x200;
constexpr uint32_t kStepAcq       = 0x204;
constexpr uint32_t kStepTrk       = 0x208;
constexpr uint32_t kCommitIntvl   = 0x20C;
constexpr uint32_t kLevelInit0    = 0x210;
constexpr uint32_t kLevel0        = 0x220;
constexpr uint32_t kGatePeriod    = 0x230;
constexpr uint32_t kGateLength    = 0x234;
constexpr uint32_t kUpdateCount   = 0x238;
constexpr uint32_t kAdaptStatus   = 0x23C;

constexpr uint32_t kTimingCtrl    = 0x280;
constexpr uint32_t kTimingGain    = 0x284;
constexpr uint32_t kPhaseStep     = 0x288;
constexpr uint32_t kPhaseCode     = 0x28C;
constexpr uint32_t kTimingStatus  = 0x290;
constexpr uint32_t kTimingInteg   = 0x294;
constexpr uint32_t kTimingBias    = 0x298;

constexpr uint32_t kMonCtrl       = 0x300;
constexpr uint32_t kMonWindow     = 0x304;
constexpr uint32_t kErrPow0Lo     = 0x308;  // level s at + 8s, HI at + 4
constexpr uint32_t kErrCnt0       = 0x328;
constexpr uint32_t kMonCount      = 0x338;
constexpr uint32_t kPrbsCtrl      = 0x340;
constexpr uint32_t kPrbsStatus    = 0x344;
constexpr uint32_t kPrbsErrLo     = 0x348;
constexpr uint32_t kPrbsErrHi     = 0x34C;

constexpr uint32_t kSeqCtrl       = 0x380;
constexpr uint32_t kSeqState      = 0x384;
constexpr uint32_t kSeqLenOffset  = 0x388;
constexpr uint32_t kSeqLenTiming  = 0x38C;
constexpr uint32_t kSeqLenFfe     = 0x390;
constexpr uint32_t kSeqLenDfe     = 0x394;

constexpr uint32_t kHist0         = 0x400;
constexpr int      kHistBins      = 64;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
constexpr uint32_t kCmdPrbsClear  = 1u << 4;
constexpr uint32_t kCmdSeqStart   = 1u << 5;
constexpr uint32_t kCmdMask       = 0x3F;

constexpr int      kIrqPhaseRail  = 4;
constexpr int      kIrqSeqDone    = 5;
constexpr int      kIrqPrbsErr    = 6;
constexpr uint32_t kIrqMask       = 0x7F;

constexpr uint32_t kStatusAdaptRun  = 1u << 6;
constexpr uint32_t kStatusTimingRun = 1u << 7;

constexpr uint32_t kAdaptRun      = 1u << 0;
constexpr uint32_t kAdaptTrack    = 1u << 1;
constexpr uint32_t kAdaptFreeze   = 1u << 2;
constexpr uint32_t kAdaptFfe      = 1u << 4;
constexpr uint32_t kAdaptH1       = 1u << 5;
constexpr uint32_t kAdaptLevel    = 1u << 6;
constexpr uint32_t kAdaptSeed     = 1u << 7;
constexpr uint32_t kAdaptGroups   = kAdaptFfe | kAdaptH1 | kAdaptLevel;

constexpr uint32_t kAcqDone       = 1u << 0;
constexpr uint32_t kRelease       = 1u << 1;

constexpr uint32_t kTimingRun     = 1u << 0;
constexpr uint32_t kTimingHold    = 1u << 1;
constexpr uint32_t kRailLow       = 1u << 0;
constexpr uint32_t kRailHigh      = 1u << 1;

constexpr uint32_t kSeqEn         = 1u << 0;
constexpr uint32_t kSeqAuto       = 1u << 1;

enum SeqStep : int { kIdle = 0, kOffset = 1, kTiming = 2, kFfe = 3, kDfe = 4, kTrack = 5 };
constexpr int      kSeqDoneLsb    = 8;
constexpr uint32_t kSeqFrozen     = 1u << 16;

// Step fields, one 4-bit shift per group
inline uint32_t steps(int ffe, int h1, int level, int thresh) {
  return (ffe & 15) | (h1 & 15) << 4 | (level & 15) << 8 | (thresh & 15) << 12;
}

// Timing gains, one 4-bit shift per path and mode
inline uint32_t gains(int kp_acq, int ki_acq, int kp_trk, int ki_trk) {
  return (kp_acq & 15) | (ki_acq & 15) << 4 | (kp_trk & 15) << 8 | (ki_trk & 15) << 12;
}

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
// Taken from the model, where the tuned values are kept once
constexpr uint32_t kAdaptCtrlReset   = lq::kAdaptCtrlReset;
constexpr uint32_t kStepAcqReset     = lq::kStepAcqReset;
constexpr uint32_t kStepTrkReset     = lq::kStepTrkReset;
constexpr uint32_t kCommitIntvlReset = lq::kCommitIntvlReset;
constexpr const int* kLevelInitReset = lq::kLevelInitReset;
constexpr uint32_t kGatePeriodReset  = lq::kGatePeriodReset;
constexpr uint32_t kGateLengthReset  = lq::kGateLengthReset;
constexpr uint32_t kTimingGainReset  = lq::kTimingGainReset;
constexpr uint32_t kPhaseStepReset   = lq::kPhaseStepReset;
constexpr uint32_t kMonWindowReset   = lq::kMonWindowReset;
constexpr const uint32_t* kSeqLenReset = lq::kSeqLenReset;  // OFFSET, TIMING, FFE, DFE
// clang-format on

}  // namespace regs
