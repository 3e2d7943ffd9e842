// ============================================================================
// tb_reset_sync.cpp : lq_reset_sync unit testbench
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"
#include "verilated_vpi.h"

namespace {

// Ports of the block under test: every other variable under the top and its
// instances is a flop (the synchronizer has no internal nets)
const std::set<std::string> kPorts = {"clk", "arst_n", "srst", "srst_next", "rst_n", "soft_rst_n"};
const char* const kPhase[] = {"clk high", "clk falling", "clk low"};

struct Flop {
  std::string name;  // below the top module
  vpiHandle handle;
  int reset_value;
};

class Bench {
 public:
  Vdut top;
  std::vector<Flop> flops;
  std::string err;              // first mismatch against the reference
  int rst_rise = -1, soft_rise = -1;  // edges, counted from the release
  long k = 0;                         // rising edges since the case began

  Bench() {
    top.clk = 0, top.srst = 0, top.srst_next = 0, top.arst_n = 0;
    top.eval();
    find(nullptr, 0);
    for (Flop& f : flops) {  // the value each flop holds in reset
      s_vpi_value v;
      v.format = vpiIntVal;
      vpi_get_value(f.handle, &v);
      f.reset_value = v.value.integer;
    }
    pin(true);
    settle();
  }

  // One flop is listed by its name below the top, e.g. u_x.sync_meta
  void find(vpiHandle scope, int depth) {
    vpiHandle mods = vpi_iterate(vpiModule, scope);
    while (vpiHandle m = mods ? vpi_scan(mods) : nullptr) {
      vpiHandle regs = vpi_iterate(vpiReg, m);
      while (vpiHandle r = regs ? vpi_scan(regs) : nullptr) {
        std::string full = vpi_get_str(vpiFullName, r);
        std::string local = full.substr(full.rfind('.') + 1);
        if (kPorts.count(local)) continue;
        if (vpi_get(vpiSize, r) > 32) { std::printf("flop %s wider than 32 bits\n", full.c_str()); std::exit(1); }
        std::size_t cut = full.find('.', full.find('.') + 1);  // drop TOP.<top module>.
        flops.push_back({full.substr(cut + 1), r, 0});
      }
      find(m, depth + 1);
    }
  }

  std::string names(uint64_t mask) const {
    std::string s = "{";
    for (std::size_t i = 0; i < flops.size(); ++i)
      if (mask >> i & 1) s += (s.size() > 1 ? ", " : "") + flops[i].name;
    return s + "}";
  }

  // --------------------------------------------------------------------------
  // Stimulus. Cycle k follows rising edge k; r[0] is srst in this cycle and
  // r[1], r[2] its values one and two cycles before; rnext is srst_next.
  // --------------------------------------------------------------------------
  bool arst = false;
  int edge = 0;       // rising edges since arst_n rose
  uint64_t late = 0;  // flops that take this release one edge late
  bool r[3] = {false, false, false}, rnext = false;
  bool exp_rst = false, exp_soft = false;

  // arst_n, optionally in the same evaluation as the falling clock edge. The
  // pin reset clears the register file, so the software reset bit is 0 after it.
  void pin(bool level, uint64_t late_mask = 0, bool with_fall = false) {
    if (with_fall) top.clk = 0;
    top.arst_n = level, arst = level, edge = 0, late = level ? late_mask : 0;
    rst_rise = soft_rise = -1;
    if (!level) exp_rst = exp_soft = false;
    top.eval();
    check(level ? "arst_n rose" : "arst_n fell");
    if (!level) {
      r[0] = r[1] = r[2] = rnext = false;
      top.srst = 0, top.srst_next = 0;
      top.eval();
      check("register file cleared");
    }
  }

  void rise() {
    top.clk = 1;
    top.eval();
    if (arst) ++edge;
    ++k;
    if (arst && edge == 1 && late) {  // these flops missed the edge
      for (std::size_t i = 0; i < flops.size(); ++i) {
        if (!(late >> i & 1)) continue;
        s_vpi_value v;
        v.format = vpiIntVal;
        v.value.integer = flops[i].reset_value;
        vpi_put_value(flops[i].handle, &v, nullptr, vpiNoDelay);
      }
      top.eval();
    }
    r[2] = r[1], r[1] = r[0], r[0] = rnext;
    // rst_n: second edge after the release, or the third when the flop that
    // decides it was late, which a generic bench cannot name
    if (!arst || edge < 2) exp_rst = false;
    else if (edge == 2 && late) exp_rst = top.rst_n;
    else exp_rst = true;
    // soft_rst_n: 0 from the cycle after srst_next rises (r[0]), and released
    // two edges after srst falls, so also 0 while r[1] or r[2] is 1
    exp_soft = exp_rst && !r[0] && !r[1] && !r[2];
    if (arst && top.rst_n && rst_rise < 0) rst_rise = edge;
    if (arst && top.soft_rst_n && soft_rise < 0) soft_rise = edge;
    check("rising edge");
  }

  // srst_next for this cycle; the register file takes writes only out of reset
  void sw(bool next) {
    rnext = next && top.rst_n;
    top.srst = r[0], top.srst_next = rnext;
    top.eval();
    check("srst/srst_next set");
  }

  void fall() {
    top.clk = 0;
    top.eval();
    check("falling edge");
  }

  void cycle(bool next = false) { rise(), sw(next), fall(); }

  // A cycle in which arst_n changes at the given phase
  void cycle_pin(int phase, bool level, uint64_t late_mask = 0, bool next = false) {
    rise(), sw(next);
    if (phase == 0) pin(level, late_mask), fall();
    if (phase == 1) pin(level, late_mask, true);
    if (phase == 2) fall(), pin(level, late_mask);
  }

  void settle() {
    for (int i = 0; i < 6; ++i) cycle();
  }

  void begin() { settle(), err.clear(), k = 0; }

  void check(const char* step) {
    if (!err.empty() || (top.rst_n == exp_rst && top.soft_rst_n == exp_soft)) return;
    char buf[200];
    std::snprintf(buf, sizeof buf, "cycle %ld, %s (edge %d since arst_n rose): rst_n=%d soft_rst_n=%d, expected %d %d",
                  k, step, edge, top.rst_n, top.soft_rst_n, exp_rst, exp_soft);
    err = buf;
  }
};

int passed = 0, failed = 0;

void report(bool ok, const std::string& name, const std::string& detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
  (ok ? passed : failed)++;
}

// ----------------------------------------------------------------------------
// 1. Late release of every subset of flops, at three phases of arst_n, with
//    the software reset quiet, active before the pin reset, or written 1 in
//    the first cycle out of reset
// ----------------------------------------------------------------------------
void late_release(Bench& b, uint64_t mask) {
  const char* const kSw[] = {"srst 0", "srst 1 before the pin reset", "srst_next 1 after the release"};
  std::string fail;
  std::set<int> edges;
  for (int phase = 0; phase < 3 && fail.empty(); ++phase) {
    for (int sw = 0; sw < 3 && fail.empty(); ++sw) {
      b.begin();
      if (sw == 1) b.cycle(true), b.cycle(true);
      b.cycle_pin(0, false, 0, sw == 1);
      b.cycle(), b.cycle();
      b.cycle_pin(phase, true, mask);
      bool written = false;
      for (int i = 0; i < 8; ++i) {
        b.rise();
        b.sw(sw == 2 && !written && b.top.rst_n);
        written |= b.rnext;
        b.fall();
      }
      char buf[300];
      const bool bound = mask ? (b.rst_rise == 2 || b.rst_rise == 3) : b.rst_rise == 2;
      if (b.rst_rise != b.soft_rise || !bound)
        std::snprintf(buf, sizeof buf, "arst_n rose at %s, %s: rst_n rose on edge %d, soft_rst_n on edge %d (expected the same edge, %s)",
                      kPhase[phase], kSw[sw], b.rst_rise, b.soft_rise, mask ? "2 or 3" : "2");
      else if (!b.err.empty())
        std::snprintf(buf, sizeof buf, "arst_n rose at %s, %s: %s", kPhase[phase], kSw[sw], b.err.c_str());
      else
        buf[0] = 0, edges.insert(b.rst_rise);
      fail = buf;
    }
  }
  std::string ok = "both rose on edge";
  for (int e : edges) ok += " " + std::to_string(e);
  report(fail.empty(), "late release " + b.names(mask), fail.empty() ? ok + " in 9 runs" : fail);
}

// ----------------------------------------------------------------------------
// 2. The pin reset asserts both outputs at once, without a clock edge
// ----------------------------------------------------------------------------
void pin_assert(Bench& b, const std::string& name, const std::vector<int>& before) {
  std::string fail;
  for (int phase = 0; phase < 3 && fail.empty(); ++phase) {
    b.begin();
    for (int next : before) {
      if (next < 0) b.cycle_pin(0, false), b.cycle_pin(2, true);  // a release under way
      else b.cycle(next != 0);
    }
    b.cycle_pin(phase, false);
    const bool low = !b.top.rst_n && !b.top.soft_rst_n;
    b.cycle(), b.cycle(), b.cycle_pin(2, true), b.settle();
    if (!low) fail = std::string("outputs not 0 right after arst_n fell at ") + kPhase[phase];
    else if (!b.err.empty()) fail = std::string("arst_n fell at ") + kPhase[phase] + ": " + b.err;
  }
  report(fail.empty(), "pin reset " + name, fail.empty() ? "both outputs fell with arst_n" : fail);
}

// ----------------------------------------------------------------------------
// 3. Software reset alone: srst_next per cycle from cycle c
// ----------------------------------------------------------------------------
void soft_reset(Bench& b, const std::string& name, const std::string& pattern) {
  b.begin();
  for (char c : pattern) b.cycle(c == '1');
  for (int i = 0; i < 5; ++i) b.cycle();
  const bool ok = b.err.empty() && b.top.rst_n && b.top.soft_rst_n;
  report(ok, "software reset " + name, "srst_next " + pattern + " from cycle 1" + (ok ? "" : ": " + b.err));
}

// ----------------------------------------------------------------------------
// 4. Random pin pulses, late subsets and software resets against the reference
// ----------------------------------------------------------------------------
void random_run(Bench& b, unsigned seed) {
  std::mt19937 rng(seed);
  auto pick = [&](unsigned n) { return static_cast<unsigned>(rng() % n); };
  const uint64_t all = b.flops.size() >= 64 ? ~0ull : (1ull << b.flops.size()) - 1;
  b.begin();
  long pulses = 0, writes = 0, cycles = 200000;
  bool soft = false;
  int hold = -1;  // cycles left with arst_n low
  for (long k = 0; k < cycles && b.err.empty(); ++k) {
    if (pick(4) == 0) soft = !soft;
    if (hold < 0 && pick(160) == 0) {  // a pulse between two edges
      b.rise(), b.sw(soft), b.pin(false), b.fall(), b.pin(true, pick(2) ? (rng() & all) : 0), ++pulses;
    } else if (hold < 0 && pick(40) == 0) {
      b.cycle_pin(pick(3), false, 0, soft), hold = static_cast<int>(pick(4)), ++pulses;
    } else if (hold == 0) {
      b.cycle_pin(pick(3), true, pick(2) ? (rng() & all) : 0, soft), hold = -1;
    } else {
      b.cycle(soft), hold -= hold > 0;
    }
    writes += b.rnext;
  }
  char buf[200];
  std::snprintf(buf, sizeof buf, "seed %u, %ld cycles, %ld pin pulses, %ld cycles with srst_next 1", seed, cycles, pulses, writes);
  report(b.err.empty(), "random", b.err.empty() ? buf : std::string(buf) + ": " + b.err);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  const unsigned seed = arg && *arg ? static_cast<unsigned>(std::atoi(arg + 6)) : 1;
  Bench b;
  report(!b.flops.empty(), "flops", std::to_string(b.flops.size()) + " found through VPI " + b.names(~0ull));
  const std::size_t n = b.flops.size();
  for (uint64_t mask = 0; n && mask < (n <= 10 ? 1ull << n : 0); ++mask) late_release(b, mask);
  for (std::size_t i = 0; n > 10 && i < n; ++i)  // singles and pairs only
    for (std::size_t j = i; j < n; ++j) late_release(b, (1ull << i) | (1ull << j));
  pin_assert(b, "mid-operation", {});
  pin_assert(b, "during a software reset", {1, 1, 1});
  pin_assert(b, "while a software reset releases", {1, 1, 0});
  pin_assert(b, "while it is being released", {-1});
  soft_reset(b, "long pulse", "11110");
  soft_reset(b, "one-cycle pulse", "10");
  soft_reset(b, "back-to-back, gap 1", "1010");
  soft_reset(b, "back-to-back, gap 2", "10010");
  soft_reset(b, "back-to-back, gap 3", "100010");
  soft_reset(b, "one-cycle pulses", "1010101");
  random_run(b, seed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
