#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <vector>

#include "Vpzl_ted.h"
#include "Vpzl_ted___024root.h"
#include "verilated.h"
#include "ted_ref.h"

#ifndef NUM_CARRIERS
#define NUM_CARRIERS 8
#endif

namespace {

const int kCarriers = NUM_CARRIERS;
const int kCorrLatency = 30;
const int kSymbolLatency = 12;
const int kAppliedLatency = 1;
const int kNormLatency = 22;
const int kCorrSteps = (48 + NUM_CARRIERS - 1) / NUM_CARRIERS;
const int kDrainCycles = 192;
const uint32_t kTloopReset = 0x8FC3058F;
const uint32_t kTpullReset = 0x00418937;
const uint32_t kStepReset = 0x80000000;
const uint32_t kTlockReset = 0x000A807A;
const uint32_t kCfgReset = 0x00000022;
const uint32_t kRhoMinReset = 0x00000400;
const uint64_t kCycles = 400000;

struct ExpectedCorr {
  int slot;
  uint32_t value;
  int target;
};

struct ExpectedNorm {
  int slot;
  int mode;
  int i;
  int q;
  int norm_i;
  int norm_q;
};

struct ExpectedSymbol {
  int slot;
  bool first;
  bool apply;
  int i;
  int q;
  bool lock;
};

struct Token {
  bool valid = false;
  int slot = 0;
  bool first = false;
  bool apply = false;
  bool ontime = false;
  int scnt = 0;
  int i = 0;
  int q = 0;
};

enum DataStyle { kSignal, kUniform, kExtreme, kSmall, kClampEdge, kLogMagnitude, kHalfOff, kStyles };

struct Stimulus {
  bool running = false;
  bool first_due = false;
  bool first_on_mid = false;
  bool next_ontime = true;
  bool stop_after_symbol = false;
  uint64_t resume_cycle = 0;
  uint64_t last_token_cycle = 0;
  int scnt = 0;
  double strobe_rate = 0.5;
  int style = kSignal;
};

struct Coverage {
  long symbols = 0;
  long firsts = 0;
  long first_on_mid = 0;
  long applies = 0;
  long direct_applies = 0;
  long u_saturated = 0;
  long prop_saturated = 0;
  long inc_saturated = 0;
  long corr_saturated = 0;
  long integ_clipped = 0;
  long lock_rises = 0;
  long lock_falls = 0;
  long locked_symbols = 0;
  long hop_starts = 0;
  long hop_symbols = 0;
  long hop_windows_locked = 0;
  long hop_disabled = 0;
  long mode_symbols[3] = {0, 0, 0};
  long mode_field3 = 0;
  long zero_normalized[3] = {0, 0, 0};
  long smallest_normalized[3] = {0, 0, 0};
  long full_scale_normalized[3] = {0, 0, 0};
  long clamped = 0;
  long recip_saturated = 0;
  long rho_zero = 0;
  long mode_changes_by_apply = 0;
  long mode_changes_by_direct = 0;
  long mixed_neighbours = 0;
};

std::mt19937_64 rng(12345);

uint64_t random_bits(int bits) { return bits >= 64 ? rng() : rng() & ((1ull << bits) - 1); }
int random_range(int low, int high) { return low + (int)(rng() % (uint64_t)(high - low + 1)); }
bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability; }

int clamp16(long value) { return value > 32767 ? 32767 : (value < -32768 ? -32768 : (int)value); }

uint32_t random_tloop() {
  if (chance(0.4)) return (uint32_t)random_bits(32);
  uint32_t kp_mant = random_range(1, 255);
  uint32_t kp_shift = random_range(0, 14);
  uint32_t ki_mant = random_range(1, 255);
  uint32_t ki_shift = random_range(4, 31);
  uint32_t reserved = chance(0.3) ? ((uint32_t)random_bits(32) & 0x6000E000u) : 0;
  uint32_t hop_en = chance(0.7) ? 0x80000000u : 0;
  return hop_en | reserved | (ki_shift << 24) | (ki_mant << 16) | (kp_shift << 8) | kp_mant;
}

uint32_t random_tpull() {
  double pick = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  if (pick < 0.15) return 0;
  if (pick < 0.45) return (uint32_t)random_range(1, 4000);
  if (pick < 0.6) return 0xFFFFFF;
  return (uint32_t)random_bits(24);
}

uint32_t random_step() {
  double pick = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  if (pick < 0.2) return kStepReset;
  if (pick < 0.35) return 0x46666666;
  if (pick < 0.45) return chance(0.5) ? 0xFFFFFFFFu : 0xFFBFFFFFu;
  if (pick < 0.55) return chance(0.5) ? 0x40000000u : 0x403FFFFFu;
  return 0x40000000u + (uint32_t)(random_bits(32) % 0xC0000000u);
}

uint32_t random_cfg() {
  uint32_t field = (uint32_t)random_range(0, 3);
  return ((uint32_t)random_bits(8) & ~0x18u) | (field << 3);
}

uint32_t random_rho_min() {
  double pick = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  if (pick < 0.15) return 0;
  if (pick < 0.25) return 1;
  if (pick < 0.5) return 0x400;
  if (pick < 0.6) return 0xFFFF;
  // the upper half is ignored by the detector
  return (uint32_t)random_bits(chance(0.2) ? 32 : 16);
}

uint32_t random_tlock() {
  static const int kAverages[] = {0, 1, 2, 3, 4, 5, 6, 8, 15};
  uint32_t avg = kAverages[random_range(0, 8)];
  uint32_t on = (uint32_t)random_range(0, 255);
  uint32_t off = chance(0.8) ? (uint32_t)random_range((int)on, 255) : (uint32_t)random_range(0, 255);
  uint32_t reserved = chance(0.2) ? ((uint32_t)random_bits(32) & 0xFFF00000u) : 0;
  return reserved | (avg << 16) | (off << 8) | on;
}

void random_sample(int style, bool ontime, int& i, int& q) {
  switch (style) {
    case kSignal: {
      std::normal_distribution<double> noise(0.0, 900.0);
      if (ontime) {
        i = clamp16(lround((chance(0.5) ? 5793.0 : -5793.0) + noise(rng)));
        q = clamp16(lround((chance(0.5) ? 5793.0 : -5793.0) + noise(rng)));
      } else {
        i = clamp16(lround(noise(rng) * 2.5));
        q = clamp16(lround(noise(rng) * 2.5));
      }
      break;
    }
    // timing half a symbol off, the mid interpolants carry the symbols
    case kHalfOff: {
      std::normal_distribution<double> noise(0.0, 900.0);
      if (!ontime) {
        i = clamp16(lround((chance(0.5) ? 5793.0 : -5793.0) + noise(rng)));
        q = clamp16(lround((chance(0.5) ? 5793.0 : -5793.0) + noise(rng)));
      } else {
        i = clamp16(lround(noise(rng) * 2.5));
        q = clamp16(lround(noise(rng) * 2.5));
      }
      break;
    }
    case kUniform:
      i = (int)(int16_t)random_bits(16);
      q = (int)(int16_t)random_bits(16);
      break;
    case kSmall:
      i = random_range(-3, 3);
      q = random_range(-3, 3);
      break;
    case kClampEdge: {
      double magnitude = std::uniform_real_distribution<double>(1500.0, 2600.0)(rng);
      double phase = std::uniform_real_distribution<double>(-M_PI, M_PI)(rng);
      i = clamp16(lround(magnitude * cos(phase)));
      q = clamp16(lround(magnitude * sin(phase)));
      break;
    }
    case kLogMagnitude: {
      double magnitude = exp(std::uniform_real_distribution<double>(0.0, log(46341.0))(rng));
      double phase = std::uniform_real_distribution<double>(-M_PI, M_PI)(rng);
      i = clamp16(lround(magnitude * cos(phase)));
      q = clamp16(lround(magnitude * sin(phase)));
      break;
    }
    default: {
      static const int kValues[] = {-32768, -32767, 32767, 0, 1, -1};
      i = kValues[random_range(0, 5)];
      q = kValues[random_range(0, 5)];
      break;
    }
  }
}

template <typename T>
void set_field(T& word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t& target = word[position / 32];
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      target |= mask;
    } else {
      target &= ~mask;
    }
  }
}

template <typename T>
void set_field_narrow(T& port, int lsb, int width, uint64_t value) {
  uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  port = (T)(((uint64_t)port & ~mask) | ((value << lsb) & mask));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc > 1) rng.seed(strtoull(argv[1], nullptr, 0));

  Vpzl_ted* dut = new Vpzl_ted;
  ted_ref::Model model(kCarriers, kTloopReset, kTpullReset, kStepReset);
  ted_ref::LockConfig lock_config;
  Coverage coverage;

  std::vector<Stimulus> stimulus(kCarriers);
  std::vector<uint32_t> shadow_tloop(kCarriers, kTloopReset);
  std::vector<uint32_t> shadow_tpull(kCarriers, kTpullReset);
  std::vector<uint32_t> shadow_cfg(kCarriers, kCfgReset);
  std::vector<uint32_t> shadow_step(kCarriers, kStepReset);
  std::map<uint64_t, ExpectedNorm> expected_norm;
  uint32_t rho_min = kRhoMinReset;
  int last_mode = -1;
  std::vector<bool> lock_visible(kCarriers, false);
  std::map<uint64_t, ExpectedCorr> expected_corr;
  std::map<uint64_t, ExpectedSymbol> expected_symbol;
  std::map<uint64_t, int> expected_applied;
  std::multimap<uint64_t, std::pair<int, bool>> lock_updates;
  uint32_t tlock = kTlockReset;
  Token previous;
  long errors = 0;

  // the token decision of each cycle is drawn one cycle early, for itp_pre_valid
  std::vector<uint64_t> apply_inside_until(kCarriers, 0);
  auto draw_token = [&](uint64_t at) {
    const Stimulus& next = stimulus[at % kCarriers];
    bool direct = !next.running && at >= next.resume_cycle && at >= next.last_token_cycle + kDrainCycles;
    return !direct && next.running && at >= next.resume_cycle && chance(next.strobe_rate);
  };
  bool token_drawn = false;

  auto report = [&](uint64_t cycle, const char* what) {
    if (errors < 20) printf("cycle %llu: %s\n", (unsigned long long)cycle, what);
    ++errors;
  };

  for (int carrier = 0; carrier < kCarriers; ++carrier) {
    stimulus[carrier].resume_cycle = 50 + random_range(0, 200);
  }

  // reset
  dut->clk = 0;
  dut->rst_n = 0;
  dut->itp_valid = 0;
  dut->ctx_direct_apply = 0;
  for (int carrier = 0; carrier < kCarriers; ++carrier) {
    set_field(dut->ctx_shadow_cfg, carrier * 32, 32, shadow_cfg[carrier]);
    set_field(dut->ctx_shadow_tloop, carrier * 32, 32, shadow_tloop[carrier]);
    set_field(dut->ctx_shadow_tpull, carrier * 24, 24, shadow_tpull[carrier]);
    set_field(dut->ctx_shadow_step, carrier * 32, 32, shadow_step[carrier]);
  }
  dut->ctx_tlock = tlock;
  dut->ctx_rho_min = rho_min;
  dut->eval();
  for (int cycle = 0; cycle < 4; ++cycle) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  for (uint64_t cycle = 0; cycle < kCycles; ++cycle) {
    int slot = (int)(cycle % kCarriers);
    Stimulus& stim = stimulus[slot];
    Token token;
    uint64_t direct_mask = 0;

    // global lock register changes at any time
    if (chance(1.0 / 3000)) tlock = random_tlock();
    if (chance(1.0 / 500)) rho_min = random_rho_min();

    // shadow writes of carriers without an apply in flight, the commit rules refuse the others
    int written = random_range(0, kCarriers - 1);
    if (chance(1.0 / 200) && cycle >= apply_inside_until[written]) {
      int carrier = written;
      shadow_tloop[carrier] = random_tloop();
      shadow_tpull[carrier] = random_tpull();
      if (chance(0.5)) shadow_cfg[carrier] = random_cfg();
      if (chance(0.5)) shadow_step[carrier] = random_step();
    }

    // restart of an idle carrier with a direct apply
    if (!stim.running && cycle >= stim.resume_cycle && cycle >= stim.last_token_cycle + kDrainCycles) {
      if (chance(0.7)) {
        shadow_tloop[slot] = random_tloop();
        shadow_tpull[slot] = random_tpull();
        shadow_cfg[slot] = random_cfg();
        shadow_step[slot] = random_step();
      }
      direct_mask |= 1ull << slot;
      // the commit stays pending while the owed row may still be loaded
      apply_inside_until[slot] = cycle + 2 * kCarriers + 1;
      stim.running = true;
      stim.first_due = true;
      stim.first_on_mid = chance(0.15);
      stim.next_ontime = !stim.first_on_mid;
      stim.strobe_rate = std::uniform_real_distribution<double>(0.25, 1.0)(rng);
      stim.style = chance(0.4) ? kSignal : (chance(0.3) ? kHalfOff : random_range(0, kStyles - 1));
      stim.resume_cycle = cycle + kCarriers;
    } else if (token_drawn) {
      token.valid = true;
      token.slot = slot;
      token.ontime = stim.next_ontime;
      token.first = stim.first_due;
      token.scnt = stim.scnt;
      // a further commit waits until the marked symbol has left, as pending does
      if (token.ontime && !token.first && cycle >= apply_inside_until[slot] && chance(1.0 / 40)) {
        shadow_tloop[slot] = random_tloop();
        shadow_tpull[slot] = random_tpull();
        if (chance(0.7)) shadow_cfg[slot] = random_cfg();
        if (chance(0.5)) shadow_step[slot] = random_step();
        token.apply = true;
        apply_inside_until[slot] = cycle + kCorrLatency;
      }
      if (chance(0.002)) stim.style = random_range(0, kStyles - 1);
      random_sample(stim.style, token.ontime, token.i, token.q);
      stim.first_due = false;
      stim.next_ontime = !stim.next_ontime;
      stim.last_token_cycle = cycle;
      if (token.ontime && chance(1.0 / 3000)) {
        stim.running = false;
        stim.resume_cycle = cycle + kDrainCycles + random_range(0, 300);
      }
    }
    stim.scnt = (stim.scnt + 1) & 0xff;

    // drive cycle inputs
    token_drawn = draw_token(cycle + 1);
    dut->itp_pre_valid = token_drawn;
    dut->itp_pre_slot = (cycle + 1) % kCarriers;
    dut->itp_valid = token.valid;
    dut->itp_slot = token.slot;
    dut->itp_first = token.first;
    dut->itp_apply = token.apply;
    dut->itp_ontime = token.ontime;
    dut->itp_scnt = token.scnt;
    dut->itp_i = (uint16_t)token.i;
    dut->itp_q = (uint16_t)token.q;
    for (int carrier = 0; carrier < kCarriers; ++carrier) {
      set_field(dut->ctx_shadow_tloop, carrier * 32, 32, shadow_tloop[carrier]);
      set_field(dut->ctx_shadow_tpull, carrier * 24, 24, shadow_tpull[carrier]);
      set_field(dut->ctx_shadow_cfg, carrier * 32, 32, shadow_cfg[carrier]);
      set_field(dut->ctx_shadow_step, carrier * 32, 32, shadow_step[carrier]);
    }
    set_field_narrow(dut->ctx_direct_apply, 0, kCarriers, direct_mask);
    dut->ctx_tlock = tlock;
    dut->ctx_rho_min = rho_min;
    dut->eval();

    // the previous token enters with this cycle's registers
    if (previous.valid) {
      if (!previous.ontime) {
        model.mid(previous.slot, previous.first, previous.i, previous.q);
        if (previous.first) ++coverage.first_on_mid;
      } else {
        lock_config.load(tlock);
        int mode_before = model.carrier(previous.slot).mode;
        ted_ref::Symbol symbol =
            model.ontime(previous.slot, previous.first, previous.apply, previous.i, previous.q,
                         shadow_tloop[previous.slot], shadow_tpull[previous.slot], shadow_cfg[previous.slot],
                         shadow_step[previous.slot], rho_min, lock_config);
        uint64_t entry = cycle - 1;
        expected_norm[entry + kNormLatency] = {previous.slot, symbol.mode, previous.i, previous.q,
                                               symbol.norm_i, symbol.norm_q};
        if (previous.apply && symbol.mode != mode_before) ++coverage.mode_changes_by_apply;
        if (last_mode >= 0 && last_mode != symbol.mode) ++coverage.mixed_neighbours;
        last_mode = symbol.mode;
        ++coverage.mode_symbols[symbol.mode];
        if (symbol.mode == ted_ref::kModePlus1 && ((shadow_cfg[previous.slot] >> 3) & 3) == 3 &&
            previous.apply) {
          ++coverage.mode_field3;
        }
        bool zero_in = previous.i == 0 && previous.q == 0;
        bool smallest_in = !zero_in && std::abs(previous.i) <= 1 && std::abs(previous.q) <= 1;
        bool full_in = previous.i == -32768 || previous.q == -32768 || previous.i == 32767 || previous.q == 32767;
        coverage.zero_normalized[symbol.mode] += zero_in;
        coverage.smallest_normalized[symbol.mode] += smallest_in;
        coverage.full_scale_normalized[symbol.mode] += full_in;
        if (symbol.mode == ted_ref::kModeMinus1 && !zero_in) {
          int64_t power = (int64_t)previous.i * previous.i + (int64_t)previous.q * previous.q;
          coverage.clamped += power < (int64_t)(rho_min & 0xffff) << 12;
          coverage.recip_saturated += std::abs(symbol.norm_i) == 32767 || symbol.norm_i == -32768 ||
                                      std::abs(symbol.norm_q) == 32767 || symbol.norm_q == -32768;
          coverage.rho_zero += (rho_min & 0xffff) == 0;
        }
        expected_corr[entry + kCorrLatency] = {previous.slot, (uint32_t)(int32_t)symbol.corr,
                                               (previous.scnt + kCorrSteps) & 0xff};
        expected_symbol[entry + kSymbolLatency] = {previous.slot, symbol.first, previous.apply,
                                                   previous.i, previous.q, symbol.lock};
        if (previous.apply) {
          expected_applied[entry + kAppliedLatency] = previous.slot;
          ++coverage.applies;
        }
        lock_updates.insert({entry + kSymbolLatency, {previous.slot, symbol.lock}});
        ++coverage.symbols;
        coverage.firsts += symbol.first;
        coverage.u_saturated += symbol.u_saturated;
        coverage.prop_saturated += symbol.prop_saturated;
        coverage.inc_saturated += symbol.inc_saturated;
        coverage.corr_saturated += symbol.corr_saturated;
        coverage.integ_clipped += symbol.integ_clipped;
        coverage.locked_symbols += symbol.lock;
        coverage.hop_starts += symbol.hop_start;
        coverage.hop_symbols += symbol.hop;
        coverage.hop_windows_locked += symbol.hop_window_locked;
        coverage.hop_disabled += symbol.hop_disabled;
      }
    }
    for (int carrier = 0; carrier < kCarriers; ++carrier) {
      if ((direct_mask >> carrier) & 1) {
        if (model.carrier(carrier).mode != ted_ref::mode_of(shadow_cfg[carrier])) ++coverage.mode_changes_by_direct;
        model.direct_apply(carrier, shadow_tloop[carrier], shadow_tpull[carrier], shadow_cfg[carrier],
                           shadow_step[carrier]);
        lock_updates.insert({cycle + 1, {carrier, false}});
        ++coverage.direct_applies;
      }
    }
    previous = token;

    // lock readback
    for (auto range = lock_updates.equal_range(cycle); range.first != range.second; ++range.first) {
      int carrier = range.first->second.first;
      bool value = range.first->second.second;
      if (value && !lock_visible[carrier]) ++coverage.lock_rises;
      if (!value && lock_visible[carrier]) ++coverage.lock_falls;
      lock_visible[carrier] = value;
    }
    lock_updates.erase(cycle);
    for (int carrier = 0; carrier < kCarriers; ++carrier) {
      bool rtl = ((uint64_t)dut->ted_lock >> carrier) & 1;
      if (rtl != lock_visible[carrier]) {
        char text[96];
        snprintf(text, sizeof text, "ted_lock[%d] is %d, expected %d", carrier, rtl, (int)lock_visible[carrier]);
        report(cycle, text);
      }
    }

    // apply report
    auto applied = expected_applied.find(cycle);
    if (applied != expected_applied.end()) {
      if (!dut->ted_applied_valid || dut->ted_applied_slot != applied->second) report(cycle, "apply report missing");
      expected_applied.erase(applied);
    } else if (dut->ted_applied_valid) {
      report(cycle, "unexpected apply report");
    }

    // correction
    auto corr = expected_corr.find(cycle);
    if (corr != expected_corr.end()) {
      const ExpectedCorr& want = corr->second;
      if (!dut->ted_corr_valid) {
        report(cycle, "correction missing");
      } else if (dut->ted_corr_slot != want.slot || dut->ted_corr_value != want.value ||
                 dut->ted_corr_target != want.target) {
        char text[160];
        snprintf(text, sizeof text, "correction slot %d value %08x target %d, expected slot %d value %08x target %d",
                 dut->ted_corr_slot, dut->ted_corr_value, dut->ted_corr_target, want.slot, want.value, want.target);
        report(cycle, text);
      }
      expected_corr.erase(corr);
    } else if (dut->ted_corr_valid) {
      report(cycle, "unexpected correction");
    }

    // normalizer output
    auto norm = expected_norm.find(cycle);
    uint32_t norm_rtl = dut->rootp->pzl_ted__DOT__norm_s21;
    if (norm != expected_norm.end()) {
      const ExpectedNorm& want = norm->second;
      int rtl_i = (int16_t)(norm_rtl >> 16);
      int rtl_q = (int16_t)(norm_rtl & 0xffff);
      if (!dut->rootp->pzl_ted__DOT__valid_s21 || rtl_i != want.norm_i || rtl_q != want.norm_q) {
        char text[200];
        snprintf(text, sizeof text, "n(x) of slot %d mode %d x (%d, %d) is (%d, %d), expected (%d, %d)", want.slot,
                 want.mode, want.i, want.q, rtl_i, rtl_q, want.norm_i, want.norm_q);
        report(cycle, text);
      }
      expected_norm.erase(norm);
    }

    // symbol token
    auto symbol = expected_symbol.find(cycle);
    if (symbol != expected_symbol.end()) {
      const ExpectedSymbol& want = symbol->second;
      if (!dut->ted_valid) {
        report(cycle, "symbol token missing");
      } else if (dut->ted_slot != want.slot || dut->ted_first != want.first || dut->ted_apply != want.apply ||
                 (int16_t)dut->ted_i != want.i || (int16_t)dut->ted_q != want.q || dut->ted_tlock != want.lock) {
        char text[200];
        snprintf(text, sizeof text,
                 "symbol slot %d first %d apply %d i %d q %d lock %d, expected %d %d %d %d %d %d",
                 dut->ted_slot, dut->ted_first, dut->ted_apply, (int16_t)dut->ted_i, (int16_t)dut->ted_q,
                 dut->ted_tlock, want.slot, want.first, want.apply, want.i, want.q, want.lock);
        report(cycle, text);
      }
      expected_symbol.erase(symbol);
    } else if (dut->ted_valid) {
      report(cycle, "unexpected symbol token");
    }

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }

  dut->final();
  delete dut;

  printf("symbols %ld, first %ld (on mid %ld), applies %ld, direct applies %ld\n", coverage.symbols,
         coverage.firsts, coverage.first_on_mid, coverage.applies, coverage.direct_applies);
  printf("saturated u %ld, prop %ld, inc %ld, corr %ld, integrator clipped %ld\n", coverage.u_saturated,
         coverage.prop_saturated, coverage.inc_saturated, coverage.corr_saturated, coverage.integ_clipped);
  printf("hops %ld, hop symbols %ld, windows ended in lock %ld, hops held by HOP_EN 0 %ld\n", coverage.hop_starts,
         coverage.hop_symbols, coverage.hop_windows_locked, coverage.hop_disabled);
  printf("lock rises %ld, falls %ld, locked symbols %ld\n", coverage.lock_rises, coverage.lock_falls,
         coverage.locked_symbols);
  printf("symbols under mu = 1, 0, -1: %ld %ld %ld, field value 3 applied %ld, mixed neighbours %ld\n",
         coverage.mode_symbols[0], coverage.mode_symbols[1], coverage.mode_symbols[2], coverage.mode_field3,
         coverage.mixed_neighbours);
  printf("mode changes by apply %ld, by direct apply %ld\n", coverage.mode_changes_by_apply,
         coverage.mode_changes_by_direct);
  printf("zero, smallest, full-scale inputs under mu = 0: %ld %ld %ld, mu = -1: %ld %ld %ld\n",
         coverage.zero_normalized[1], coverage.smallest_normalized[1], coverage.full_scale_normalized[1],
         coverage.zero_normalized[2], coverage.smallest_normalized[2], coverage.full_scale_normalized[2]);
  printf("mu = -1 clamped %ld, saturated %ld, with RHO_MIN 0 %ld\n", coverage.clamped, coverage.recip_saturated,
         coverage.rho_zero);

  // every case must have been reached for the run to count
  const long required[] = {coverage.first_on_mid,   coverage.applies,        coverage.direct_applies,
                           coverage.u_saturated,    coverage.prop_saturated, coverage.inc_saturated,
                           coverage.corr_saturated, coverage.integ_clipped,  coverage.lock_rises,
                           coverage.lock_falls,     coverage.hop_starts,     coverage.hop_windows_locked,
                           coverage.hop_disabled,
                           coverage.mode_symbols[0], coverage.mode_symbols[1], coverage.mode_symbols[2],
                           coverage.mode_field3, coverage.mixed_neighbours, coverage.mode_changes_by_apply,
                           coverage.mode_changes_by_direct,
                           coverage.zero_normalized[1], coverage.smallest_normalized[1],
                           coverage.full_scale_normalized[1], coverage.zero_normalized[2],
                           coverage.smallest_normalized[2], coverage.full_scale_normalized[2],
                           coverage.clamped, coverage.recip_saturated, coverage.rho_zero};
  for (long count : required) {
    if (count == 0) {
      printf("a required case was not reached\n");
      ++errors;
      break;
    }
  }
  if (errors) {
    printf("unit-ted FAILED, %ld errors\n", errors);
    return 1;
  }
  printf("unit-ted PASSED, %d carriers\n", kCarriers);
  return 0;
}
