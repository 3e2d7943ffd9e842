// ============================================================================
// lq_tic_harness.h : clock, resets, stream and APB driver for lq_tic
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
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
struct TicPortCycle {
  uint64_t cycle;
  bool rst_n;
  bool adc_valid;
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
  bool irq;
  const std::array<std::vector<int>, 3>* trims;  // offset, gain, skew
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
template <class Top>
class TicHarness {
 public:
  // The source fills the samples, sets hold and returns adc_valid
  using Source = std::function<bool(std::vector<int>& samples, bool& hold)>;
  using Monitor = std::function<void(const TicPortCycle& port)>;

  // Random initial state from +verilator+rand+reset+2 and the seed
  TicHarness(int lanes, int subadcs, uint32_t seed) : lanes_(lanes), subadcs_(subadcs) {
    context_ = std::make_unique<VerilatedContext>();
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed == 0 ? 1 : seed);
    const char* argv[] = {"lq_tic_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, argv);
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    top_ = std::make_unique<Top>(context_.get(), "top");
    samples_.assign(lanes_, 0);
    for (auto& trim : trims_) trim.assign(subadcs_, 0);
    data_words_.assign((sizeof(top_->adc_data) + 3) / 4, 0);
    trim_words_.assign((sizeof(top_->trim_offset) + 3) / 4, 0);
    if (data_words_.size() * 32 < static_cast<size_t>(lanes_) * 7 ||
        trim_words_.size() * 32 < static_cast<size_t>(subadcs_) * 7)
      throw std::runtime_error("TicHarness: size does not match the top");
    top_->clk = 0;
    top_->rst_n = 1;
    top_->adc_valid = 0;
    top_->hold = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->eval();
    power_on();
  }

  ~TicHarness() { top_->final(); }

  void set_source(Source source) { source_ = std::move(source); }
  void set_monitor(Monitor monitor) { monitor_ = std::move(monitor); }

  // One edge with rst_n low ahead of cycle 0, with assertions off because
  // they would sample the random power-up state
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

  // rst_n low for the next cycles steps
  void hold_reset(int cycles) { reset_left_ = cycles; }

  void hard_reset(int cycles) {
    hold_reset(cycles);
    while (reset_left_ > 0) step();
  }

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
    if (source_) valid = source_(samples_, hold);
    top_->adc_valid = valid;
    top_->hold = hold;
    std::fill(data_words_.begin(), data_words_.end(), 0u);
    if (valid) {
      for (int n = 0; n < lanes_; ++n) put_bits(data_words_, 7 * n, 7, static_cast<uint32_t>(samples_[n]));
    } else {
      // Idle words carry junk, which the block must ignore
      for (uint32_t& word : data_words_) word = idle_junk();
    }
    std::memcpy(&top_->adc_data, data_words_.data(), sizeof(top_->adc_data));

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
    irq_ = top_->irq;
    read_trim(&top_->trim_offset, sizeof(top_->trim_offset), trims_[0]);
    read_trim(&top_->trim_gain, sizeof(top_->trim_gain), trims_[1]);
    read_trim(&top_->trim_skew, sizeof(top_->trim_skew), trims_[2]);
    access_ = apb_psel_ && apb_penable_ && pready_;
    if (access_) last_access_cycle_ = cycle_;

    if (monitor_) {
      TicPortCycle port{cycle_,     rst_n,      valid,       &samples_, hold,   apb_psel_,
                        apb_penable_, apb_pwrite_, apb_paddr_, apb_pwdata_, pready_, pslverr_,
                        prdata_,    irq_,       &trims_};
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

  // Split transfers, so a test can place the access cycle exactly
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

  // cycle() is the next cycle to be driven, the others hold the values seen
  // in the last stepped cycle
  uint64_t cycle() const { return cycle_; }
  uint64_t last_access_cycle() const { return last_access_cycle_; }
  bool access() const { return access_; }
  bool pready() const { return pready_; }
  bool pslverr() const { return pslverr_; }
  uint32_t prdata() const { return prdata_; }
  bool irq() const { return irq_; }
  const std::array<std::vector<int>, 3>& trims() const { return trims_; }

  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }
  int assertion_errors() const { return context_->errorCount(); }
  Top& top() { return *top_; }

  static constexpr int kReadyTimeout = 1000;

 private:
  void apb_transfer(bool write, uint32_t addr, uint32_t data) {
    apb_setup(write, addr, data);
    step();
    apb_access();
    int waited = 0;
    for (;;) {
      step();
      if (pready_) break;
      if (++waited > kReadyTimeout) throw std::runtime_error("TicHarness: pready never rose");
    }
    apb_idle();
  }

  static void put_bits(std::vector<uint32_t>& words, int lsb, int width, uint32_t value) {
    for (int b = 0; b < width; ++b) {
      const int bit = lsb + b;
      if ((value >> b) & 1) words[bit / 32] |= 1u << (bit % 32);
    }
  }

  void read_trim(const void* port, size_t bytes, std::vector<int>& codes) {
    std::fill(trim_words_.begin(), trim_words_.end(), 0u);
    std::memcpy(trim_words_.data(), port, bytes);
    for (int k = 0; k < subadcs_; ++k) {
      uint32_t value = 0;
      for (int b = 0; b < 7; ++b) {
        const int bit = 7 * k + b;
        value |= ((trim_words_[bit / 32] >> (bit % 32)) & 1u) << b;
      }
      codes[k] = static_cast<int>(value) - ((value & 0x40) ? 128 : 0);
    }
  }

  uint32_t idle_junk() {
    junk_ ^= junk_ << 13;
    junk_ ^= junk_ >> 17;
    junk_ ^= junk_ << 5;
    return junk_;
  }

  int lanes_;
  int subadcs_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  Source source_;
  Monitor monitor_;

  std::vector<int> samples_;
  std::array<std::vector<int>, 3> trims_;
  std::vector<uint32_t> data_words_;
  std::vector<uint32_t> trim_words_;

  int reset_left_ = 0;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = 0;
  uint64_t last_access_cycle_ = 0;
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
  bool irq_ = false;
};
