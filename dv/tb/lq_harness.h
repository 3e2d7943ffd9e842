// ============================================================================
// lq_harness.h : clock, reset, ADC and APB driver for the top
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
#ifdef LQ_COVERAGE
#include <unistd.h>

#include <cstdlib>

#include "verilated_cov.h"
#endif

// ----------------------------------------------------------------------------
// Port snapshot of one cycle
// ----------------------------------------------------------------------------
// Inputs as driven and outputs as seen before the rising edge that ends the
// cycle. Registered outputs therefore show the value of this cycle.
struct LqPortCycle {
  uint64_t cycle;
  bool rst_n;
  bool adc_valid;
  const std::vector<int>* adc_samples;
  bool psel;
  bool penable;
  bool pwrite;
  uint32_t paddr;
  uint32_t pwdata;
  bool pready;
  bool pslverr;
  uint32_t prdata;
  bool dec_valid;
  const std::vector<uint8_t>* dec_levels;
  int phase_code;
  bool los;
  bool irq;
};

// Gray pair (bit 2n+1, bit 2n) to level index
inline uint8_t lq_gray_to_level(unsigned gray) {
  static const uint8_t table[4] = {0, 1, 3, 2};
  return table[gray & 3];
}

inline unsigned lq_level_to_gray(unsigned level) {
  static const uint8_t table[4] = {0, 1, 3, 2};
  return table[level & 3];
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
template <class Top>
class LqHarness {
 public:
  using AdcSource = std::function<bool(std::vector<int>& samples)>;
  using DecSink = std::function<void(const std::vector<uint8_t>& levels)>;
  using Monitor = std::function<void(const LqPortCycle& port)>;

  // seed: random initial state (+verilator+rand+reset+2, +verilator+seed+N)
  LqHarness(int lanes, bool dfe, uint32_t seed) : lanes_(lanes), dfe_(dfe) {
    context_ = std::make_unique<VerilatedContext>();
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed == 0 ? 1 : seed);
    const char* argv[] = {"lq_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, argv);
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    top_ = std::make_unique<Top>(context_.get(), "top");
    samples_.assign(lanes_, 0);
    levels_.assign(lanes_, 0);
    adc_words_.assign((sizeof(top_->adc_data) + 3) / 4, 0);
    dec_words_.assign((sizeof(top_->dec_data) + 3) / 4, 0);
    if (adc_words_.size() * 32 < static_cast<size_t>(lanes_) * 7 ||
        dec_words_.size() * 32 < static_cast<size_t>(lanes_) * 2)
      throw std::runtime_error("LqHarness: lane count does not match the top");
    top_->clk = 0;
    top_->rst_n = 1;
    top_->adc_valid = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->eval();
    power_on();
  }

  ~LqHarness() {
    top_->final();
#ifdef LQ_COVERAGE
    // One file per harness, because every test runs in a process of its own
    static int written = 0;
    if (const char* folder = std::getenv("LQ_COVERAGE_DIR")) {
      std::string path = std::string(folder) + "/" + std::to_string(getpid()) + "_" +
                         std::to_string(written++) + ".dat";
      context_->coveragep()->write(path.c_str());
    }
#endif
  }

  // Hooks, each optional
  void set_source(AdcSource source) { source_ = std::move(source); }
  void set_sink(DecSink sink) { sink_ = std::move(sink); }
  void set_monitor(Monitor monitor) { monitor_ = std::move(monitor); }

  // Power-on reset ahead of cycle 0. Flops on the synchronized resets may
  // start at 0 and see no reset edge, so one clock edge with rst_n low loads
  // them. Assertions are off for that edge only, because they would sample
  // the random power-up state.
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

  // Hard reset: rst_n low for the given cycles, then released. The harness
  // does not wait for the synchronizer, because the next APB access waits on
  // pready anyway.
  void hard_reset(int cycles) {
    hold_reset(cycles);
    while (reset_left_ > 0) step();
  }

  // Hard reset in the background: rst_n low for the next cycles steps
  void hold_reset(int cycles) { reset_left_ = cycles; }

  // One clock
  void step() {
    bool rst_n = reset_left_ <= 0;
    if (reset_left_ > 0) --reset_left_;
    top_->rst_n = rst_n;

    // ADC word
    bool valid = false;
    if (source_) {
      valid = source_(samples_);
      if (static_cast<int>(samples_.size()) != lanes_)
        throw std::runtime_error("LqHarness: ADC source returned a wrong lane count");
    }
    top_->adc_valid = valid;
    if (valid) {
      std::fill(adc_words_.begin(), adc_words_.end(), 0u);
      for (int n = 0; n < lanes_; ++n) {
        uint32_t code = static_cast<uint32_t>(samples_[n]) & 0x7F;
        int bit = 7 * n;
        adc_words_[bit / 32] |= code << (bit % 32);
        if (bit % 32 > 25) adc_words_[bit / 32 + 1] |= code >> (32 - bit % 32);
      }
      std::memcpy(&top_->adc_data, adc_words_.data(), sizeof(top_->adc_data));
    }

    // APB
    top_->psel = apb_psel_;
    top_->penable = apb_penable_;
    top_->pwrite = apb_pwrite_;
    top_->paddr = apb_paddr_;
    top_->pwdata = apb_pwdata_;

    // Low phase, then sample
    top_->clk = 0;
    top_->eval();
    pready_ = top_->pready;
    pslverr_ = top_->pslverr;
    prdata_ = top_->prdata;
    dec_valid_ = top_->dec_valid;
    los_ = top_->los;
    irq_ = top_->irq;
    phase_code_ = top_->phase_code;
    if (dec_valid_) {
      std::memcpy(dec_words_.data(), &top_->dec_data, sizeof(top_->dec_data));
      for (int n = 0; n < lanes_; ++n) {
        unsigned gray = (dec_words_[(2 * n) / 32] >> ((2 * n) % 32)) & 3;
        levels_[n] = lq_gray_to_level(gray);
      }
    }
    if (apb_psel_ && apb_penable_ && pready_) last_access_cycle_ = cycle_;

    if (monitor_) {
      LqPortCycle port{cycle_,      rst_n,        valid,      &samples_,   apb_psel_, apb_penable_,
                       apb_pwrite_, apb_paddr_,   apb_pwdata_, pready_,    pslverr_,  prdata_,
                       dec_valid_,  &levels_,     phase_code_, los_,       irq_};
      monitor_(port);
    }
    if (dec_valid_ && sink_) sink_(levels_);

    // Rising edge
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    context_->timeInc(1);
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // APB write: setup, then access until pready. Returns pslverr.
  bool apb_write(uint32_t addr, uint32_t data) {
    apb_transfer(true, addr, data);
    return pslverr_;
  }

  // APB read: setup, then access until pready
  uint32_t apb_read(uint32_t addr, bool* err = nullptr) {
    apb_transfer(false, addr, 0);
    if (err) *err = pslverr_;
    return prdata_;
  }

  // Accessors. cycle() is the number of the next cycle to be driven, the
  // others hold the values seen in the last stepped cycle.
  uint64_t cycle() const { return cycle_; }
  uint64_t last_access_cycle() const { return last_access_cycle_; }
  int phase_code() const { return phase_code_; }
  bool los() const { return los_; }
  bool irq() const { return irq_; }
  bool dec_valid() const { return dec_valid_; }
  const std::vector<uint8_t>& dec_levels() const { return levels_; }
  int lanes() const { return lanes_; }
  bool dfe() const { return dfe_; }

  // Assertion failures reported by the bound checkers
  int assertion_errors() const { return context_->errorCount(); }

  Top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }

  // Longest wait on pready before an access is given up as hung
  static constexpr int kReadyTimeout = 100000;

 private:
  void apb_transfer(bool write, uint32_t addr, uint32_t data) {
    apb_psel_ = true;
    apb_penable_ = false;
    apb_pwrite_ = write;
    apb_paddr_ = addr & 0xFFF;
    apb_pwdata_ = write ? data : 0;
    step();

    apb_penable_ = true;
    int waited = 0;
    for (;;) {
      step();
      if (pready_) break;
      if (++waited > kReadyTimeout) throw std::runtime_error("LqHarness: pready never rose");
    }
    apb_psel_ = false;
    apb_penable_ = false;
    apb_pwrite_ = false;
  }

  int lanes_;
  bool dfe_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;

  AdcSource source_;
  DecSink sink_;
  Monitor monitor_;

  std::vector<int> samples_;
  std::vector<uint8_t> levels_;
  std::vector<uint32_t> adc_words_;
  std::vector<uint32_t> dec_words_;

  int reset_left_ = 0;
  uint64_t cycle_ = 0;
  uint64_t last_access_cycle_ = 0;

  bool apb_psel_ = false;
  bool apb_penable_ = false;
  bool apb_pwrite_ = false;
  uint32_t apb_paddr_ = 0;
  uint32_t apb_pwdata_ = 0;

  bool pready_ = false;
  bool pslverr_ = false;
  uint32_t prdata_ = 0;
  bool dec_valid_ = false;
  bool los_ = false;
  bool irq_ = false;
  int phase_code_ = 0;
};
