// ============================================================================
// lq_sd_harness.h : clock, resets, stream and APB driver for lq_sd
// ============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"

// ----------------------------------------------------------------------------
// Port snapshot of one cycle
// ----------------------------------------------------------------------------
// Inputs as driven and outputs as seen before the rising edge that ends the
// cycle, so registered outputs show the value held in this cycle.
struct SdPortCycle {
  uint64_t cycle;
  bool rst_n;
  bool in_valid;
  const std::vector<int>* samples;
  bool hold;
  bool psel;
  bool penable;
  bool pwrite;
  uint32_t paddr;
  uint32_t pwdata;
  bool pready;
  bool pslverr;
  uint32_t prdata;
  bool dec_valid;
  const std::vector<uint8_t>* symbols;  // Gray pair of every lane, bit 2n+1 in bit 1
};

// Gray pair to level index and back
inline int sd_gray_to_level(unsigned gray) {
  static const int table[4] = {0, 1, 3, 2};
  return table[gray & 3];
}

inline unsigned sd_level_to_gray(int level) {
  static const unsigned table[4] = {0, 1, 3, 2};
  return table[level & 3];
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
template <class Top>
class SdHarness {
 public:
  // The source fills the samples, sets hold and returns in_valid
  using Source = std::function<bool(std::vector<int>& samples, bool& hold)>;
  using Monitor = std::function<void(const SdPortCycle& port)>;

  // Random initial state from +verilator+rand+reset+2 and the seed
  SdHarness(int lanes, uint32_t seed) : lanes_(lanes) {
    context_ = std::make_unique<VerilatedContext>();
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed == 0 ? 1 : seed);
    const char* argv[] = {"lq_sd_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, argv);
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    top_ = std::make_unique<Top>(context_.get(), "top");
    samples_.assign(lanes_, 0);
    symbols_.assign(lanes_, 0);
    in_words_.assign((sizeof(top_->in_data) + 3) / 4, 0);
    dec_words_.assign((sizeof(top_->dec_data) + 3) / 4, 0);
    if (in_words_.size() * 32 < static_cast<size_t>(lanes_) * 8 ||
        dec_words_.size() * 32 < static_cast<size_t>(lanes_) * 2)
      throw std::runtime_error("SdHarness: lane count does not match the top");
    top_->clk = 0;
    top_->rst_n = 1;
    top_->in_valid = 0;
    top_->hold = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->eval();
    power_on();
  }

  ~SdHarness() { top_->final(); }

  void set_source(Source source) { source_ = std::move(source); }
  void set_monitor(Monitor monitor) { monitor_ = std::move(monitor); }

  // One edge with rst_n low ahead of cycle 0. Flops behind the synchronizer
  // may power up without a reset edge, so this edge loads them. Assertions
  // are off for it because they would sample the random power-up state.
  void power_on() {
    context_->assertOn(false);
    top_->rst_n = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    context_->assertOn(true);
  }

  // rst_n low for the next cycles steps, driven between edges
  void hold_reset(int cycles) { reset_left_ = cycles; }

  void hard_reset(int cycles) {
    hold_reset(cycles);
    while (reset_left_ > 0) step();
  }

  // One clock cycle
  void step() {
    if (cycle_limit_ && cycle_ >= cycle_limit_)
      throw std::runtime_error("watchdog: cycle limit " + std::to_string(cycle_limit_) +
                               " reached");
    bool rst_n = reset_left_ <= 0;
    if (reset_left_ > 0) --reset_left_;
    top_->rst_n = rst_n;

    // Stream
    bool valid = false;
    bool hold = false;
    if (source_) {
      valid = source_(samples_, hold);
      if (static_cast<int>(samples_.size()) != lanes_)
        throw std::runtime_error("SdHarness: source returned a wrong lane count");
    }
    top_->in_valid = valid;
    top_->hold = hold;
    if (valid) {
      std::fill(in_words_.begin(), in_words_.end(), 0u);
      for (int n = 0; n < lanes_; ++n)
        in_words_[n / 4] |= (static_cast<uint32_t>(samples_[n]) & 0xFF) << (8 * (n % 4));
      std::memcpy(&top_->in_data, in_words_.data(), sizeof(top_->in_data));
    } else if (scramble_idle_) {
      // Idle words carry junk, which the block must ignore
      for (uint32_t& word : in_words_) word = idle_junk();
      std::memcpy(&top_->in_data, in_words_.data(), sizeof(top_->in_data));
    }

    // APB
    top_->psel = apb_psel_;
    top_->penable = apb_penable_;
    top_->pwrite = apb_pwrite_;
    top_->paddr = apb_paddr_;
    top_->pwdata = apb_pwdata_;

    // Low phase, then sample the outputs
    top_->clk = 0;
    top_->eval();
    pready_ = top_->pready;
    pslverr_ = top_->pslverr;
    prdata_ = top_->prdata;
    dec_valid_ = top_->dec_valid;
    std::memcpy(dec_words_.data(), &top_->dec_data, sizeof(top_->dec_data));
    for (int n = 0; n < lanes_; ++n)
      symbols_[n] = static_cast<uint8_t>((dec_words_[(2 * n) / 32] >> ((2 * n) % 32)) & 3);
    access_ = apb_psel_ && apb_penable_ && pready_;
    if (access_) last_access_cycle_ = cycle_;

    if (monitor_) {
      SdPortCycle port{cycle_,       rst_n,        valid,       &samples_,  hold,
                       apb_psel_,    apb_penable_, apb_pwrite_, apb_paddr_, apb_pwdata_,
                       pready_,      pslverr_,     prdata_,     dec_valid_, &symbols_};
      monitor_(port);
    }

    // Rising edge
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    context_->timeInc(1);
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // Blocking transfers: setup, then access until pready. Return pslverr.
  bool apb_write(uint32_t addr, uint32_t data) {
    apb_transfer(true, addr, data);
    return pslverr_;
  }

  uint32_t apb_read(uint32_t addr, bool* err = nullptr) {
    apb_transfer(false, addr, 0);
    if (err) *err = pslverr_;
    return prdata_;
  }

  // Split transfers, so a test can place the access cycle exactly. setup()
  // drives the setup phase for the next step and access() the access phase
  // until pready, both without stepping.
  void apb_setup(bool write, uint32_t addr, uint32_t data) {
    apb_psel_ = true;
    apb_penable_ = false;
    apb_pwrite_ = write;
    apb_paddr_ = addr & 0xFFF;
    apb_pwdata_ = write ? data : 0;
  }
  void apb_access() { apb_penable_ = true; }
  void apb_idle() {
    apb_psel_ = false;
    apb_penable_ = false;
    apb_pwrite_ = false;
  }

  // Accessors. cycle() is the next cycle to be driven, the others hold the
  // values seen in the last stepped cycle.
  uint64_t cycle() const { return cycle_; }
  uint64_t last_access_cycle() const { return last_access_cycle_; }
  bool access() const { return access_; }
  bool pready() const { return pready_; }
  bool pslverr() const { return pslverr_; }
  uint32_t prdata() const { return prdata_; }
  bool dec_valid() const { return dec_valid_; }
  const std::vector<uint8_t>& symbols() const { return symbols_; }
  int lanes() const { return lanes_; }

  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }
  void set_scramble_idle(bool on) { scramble_idle_ = on; }

  int assertion_errors() const { return context_->errorCount(); }
  Top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }

  static constexpr int kReadyTimeout = 100000;

 private:
  void apb_transfer(bool write, uint32_t addr, uint32_t data) {
    apb_setup(write, addr, data);
    step();
    apb_access();
    int waited = 0;
    for (;;) {
      step();
      if (pready_) break;
      if (++waited > kReadyTimeout) throw std::runtime_error("SdHarness: pready never rose");
    }
    apb_idle();
  }

  uint32_t idle_junk() {
    junk_ ^= junk_ << 13;
    junk_ ^= junk_ >> 17;
    junk_ ^= junk_ << 5;
    return junk_;
  }

  int lanes_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  Source source_;
  Monitor monitor_;

  std::vector<int> samples_;
  std::vector<uint8_t> symbols_;
  std::vector<uint32_t> in_words_;
  std::vector<uint32_t> dec_words_;

  int reset_left_ = 0;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = 0;
  uint64_t last_access_cycle_ = 0;
  bool scramble_idle_ = true;
  uint32_t junk_ = 0x2545F491u;

  bool apb_psel_ = false;
  bool apb_penable_ = false;
  bool apb_pwrite_ = false;
  uint32_t apb_paddr_ = 0;
  uint32_t apb_pwdata_ = 0;

  bool access_ = false;
  bool pready_ = false;
  bool pslverr_ = false;
  uint32_t prdata_ = 0;
  bool dec_valid_ = false;
};
