#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "Vpzl_cpr.h"
#include "cpr_ref.h"
#include "verilated.h"

namespace {

constexpr int kCarriers = 8;
constexpr int kLatency = 13;
constexpr int kSpacing = 2 * kCarriers;
constexpr uint64_t kLoadLag = 2 * kCarriers;
constexpr uint32_t kCloopReset = 0x0DA806C4;
constexpr uint32_t kCacqReset = 0x00890A80;
constexpr uint32_t kCacqBypass = 0x00890A00;
constexpr uint32_t kClockReset = 0x00083050;
constexpr uint64_t kApskReset = 0x53D6486E1967ull;
constexpr double kDefaultRatio = 2.85;
constexpr double kNominal = 8192.0;
constexpr uint64_t kReadbackDelay = 3;

struct Expected {
  uint64_t due;
  int slot;
  bool first;
  bool apply;
  bool tlock;
  CprRef::Output out;
  uint32_t freq;
  bool lock;
  bool acq;
};

struct Signal {
  double amplitude = kNominal;
  double phase = 0.0;
  double freq = 0.0;
  double noise = 0.0;
  bool raw = false;
  int mod = 1;
  double ratio = kDefaultRatio;
};

// 16-APSK radii of a ring ratio as the ring ratio unit derives them, Q2.14. The k_a word is not
// read by the carrier loop and is left at zero.
uint64_t apsk_word(double ratio) {
  const double inner = 2.0 / std::sqrt(1.0 + 3.0 * ratio * ratio);
  const uint64_t r1 = static_cast<uint64_t>(std::lround(inner * 16384.0));
  const uint64_t r2 = static_cast<uint64_t>(std::lround(inner * ratio * 16384.0));
  return r1 | (r2 << 16);
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), ref_(kCarriers, kCloopReset, kCacqReset, kApskReset) {
    top_ = new Vpzl_cpr;
    for (int slot = 0; slot < kCarriers; ++slot) {
      shadow_cfg_[slot] = 0x22;
      shadow_cloop_[slot] = kCloopReset;
      shadow_cacq_[slot] = kCacqReset;
      shadow_apsk_[slot] = kApskReset;
      last_token_[slot] = -1000;
    }
    clock_reg_ = kClockReset;
    top_->clk = 0;
    top_->rst_n = 1;
    drive_idle();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    edge();
    top_->rst_n = 1;
    top_->eval();
    for (int cycle = 0; cycle < 3; ++cycle) edge();
  }

  ~Bench() {
    top_->final();
    delete top_;
  }

  void drive_idle() {
    top_->ted_pre_valid = 0;
    top_->ted_pre_slot = 0;
    top_->ted_valid = 0;
    top_->ted_slot = 0;
    top_->ted_first = 0;
    top_->ted_apply = 0;
    top_->ted_i = 0;
    top_->ted_q = 0;
    top_->ted_tlock = 0;
    top_->ctx_direct_apply = 0;
    drive_shadows();
    top_->ctx_clock = clock_reg_;
  }

  void drive_shadows() {
    for (int slot = 0; slot < kCarriers; ++slot) {
      top_->ctx_shadow_cfg[slot] = shadow_cfg_[slot];
      top_->ctx_shadow_cloop[slot] = shadow_cloop_[slot];
      top_->ctx_shadow_cacq[slot] = shadow_cacq_[slot];
    }
    for (int word = 0; word < kCarriers * 48 / 32; ++word) top_->ctx_shadow_apsk[word] = 0;
    for (int slot = 0; slot < kCarriers; ++slot) {
      for (int bit = 0; bit < 48; ++bit) {
        const int index = slot * 48 + bit;
        if ((shadow_apsk_[slot] >> bit) & 1) top_->ctx_shadow_apsk[index / 32] |= 1u << (index % 32);
      }
    }
  }

  void edge() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  int16_t quantize(double value) {
    long rounded = std::lround(value);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return static_cast<int16_t>(rounded);
  }

  void symbol(int slot, int16_t* x_i, int16_t* x_q) {
    Signal& signal = signals_[slot];
    if (signal.raw) {
      *x_i = static_cast<int16_t>(rng_() & 0xFFFF);
      *x_q = static_cast<int16_t>(rng_() & 0xFFFF);
      return;
    }
    int order = signal.mod == 0 ? 2 : (signal.mod == 1 ? 4 : (signal.mod == 2 ? 8 : 16));
    double offset = signal.mod == 1 ? M_PI / 4 : 0.0;
    int point = static_cast<int>(rng_() % order);
    double radius = 1.0;
    double angle = offset + 2.0 * M_PI * point / order;
    if (signal.mod == 3) {
      // 4+12 APSK at unit energy
      const double ratio = signal.ratio;
      const double inner = 2.0 / std::sqrt(1.0 + 3.0 * ratio * ratio);
      if (point < 4) {
        radius = inner;
        angle = M_PI / 4 + M_PI / 2 * point;
      } else {
        radius = inner * ratio;
        angle = M_PI / 12 + M_PI / 6 * (point - 4);
      }
    }
    angle += signal.phase;
    std::normal_distribution<double> gauss(0.0, signal.noise);
    *x_i = quantize(signal.amplitude * radius * std::cos(angle) + gauss(rng_));
    *x_q = quantize(signal.amplitude * radius * std::sin(angle) + gauss(rng_));
    signal.phase += 2.0 * M_PI * signal.freq;
  }

  // one cycle: drive, let the token in s0 reach the model, check, clock
  void step(bool random_config) {
    drive_idle();
    int slot = static_cast<int>(cycle_ % kCarriers);

    if (random_config && (rng_() % 4000) == 0) {
      clock_reg_ = (rng_() & 0xFFFF) | ((rng_() % 16) << 16);
      top_->ctx_clock = clock_reg_;
    }

    // direct apply to a carrier with no token in flight. Its shadows then stay put and it takes no
    // marked apply for 2N cycles, as pzl_ctx keeps the commit pending while the units load owed rows.
    int direct = -1;
    if (random_config && (rng_() % 3000) == 0) {
      int candidate = static_cast<int>(rng_() % kCarriers);
      if (static_cast<int64_t>(cycle_) - last_token_[candidate] > kLatency + 1 && candidate != slot &&
          cycle_ >= load_window_end_[candidate]) {
        randomize_shadow(candidate);
        direct = candidate;
        load_window_end_[candidate] = cycle_ + kLoadLag + 1;
        top_->ctx_direct_apply = 1u << candidate;
        needs_first_[candidate] = (rng_() % 2) == 0;
      }
    }

    // the token of this cycle was announced one cycle ahead
    bool send = planned_send_;
    if (send) {
      int16_t x_i = 0;
      int16_t x_q = 0;
      symbol(slot, &x_i, &x_q);
      bool apply = random_config && cycle_ >= load_window_end_[slot] && (rng_() % 300) == 0;
      if (apply) randomize_shadow(slot);
      bool first = needs_first_[slot] || (random_config && (rng_() % 5000) == 0);
      needs_first_[slot] = false;
      top_->ted_valid = 1;
      top_->ted_slot = slot;
      top_->ted_first = first;
      top_->ted_apply = apply;
      top_->ted_i = static_cast<uint16_t>(x_i);
      top_->ted_q = static_cast<uint16_t>(x_q);
      top_->ted_tlock = rng_() & 1;
      last_token_[slot] = static_cast<int64_t>(cycle_);
      ++symbols_[slot];
    }
    int next_slot = static_cast<int>((cycle_ + 1) % kCarriers);
    planned_send_ = cycle_ + 1 >= quiet_until_[next_slot] && enabled_[next_slot] &&
                    static_cast<int64_t>(cycle_ + 1) - last_token_[next_slot] >= kSpacing && (rng_() % 8) != 0;
    top_->ted_pre_valid = planned_send_;
    top_->ted_pre_slot = next_slot;
    drive_shadows();
    top_->eval();

    // token of the previous cycle is in s0 now and reads the shadows
    if (pending_valid_) {
      if (pending_apply_) {
        ref_.load(pending_slot_, shadow_cfg_[pending_slot_], shadow_cloop_[pending_slot_], shadow_cacq_[pending_slot_],
                  shadow_apsk_[pending_slot_]);
      }
      Expected expected;
      expected.due = cycle_ - 1 + kLatency;
      expected.slot = pending_slot_;
      expected.first = pending_first_;
      expected.apply = pending_apply_;
      expected.tlock = pending_tlock_;
      expected.out = ref_.process(pending_slot_, pending_i_, pending_q_, pending_first_, pending_clock_);
      expected.freq = ref_.carrier(pending_slot_).freq;
      expected.lock = ref_.carrier(pending_slot_).lock && !ref_.carrier(pending_slot_).acq;
      expected.acq = ref_.carrier(pending_slot_).acq;
      queue_.push_back(expected);
      if (!top_->cpr_applied_valid != !pending_apply_ || (pending_apply_ && top_->cpr_applied_slot != pending_slot_)) {
        fail("apply report");
      }
    }
    if (direct >= 0) {
      ref_.load(direct, shadow_cfg_[direct], shadow_cloop_[direct], shadow_cacq_[direct], shadow_apsk_[direct]);
    }
    check_output();

    pending_valid_ = send;
    if (send) {
      pending_slot_ = slot;
      pending_first_ = top_->ted_first;
      pending_apply_ = top_->ted_apply;
      pending_tlock_ = top_->ted_tlock;
      pending_i_ = static_cast<int16_t>(top_->ted_i);
      pending_q_ = static_cast<int16_t>(top_->ted_q);
      pending_clock_ = clock_reg_;
    }
    edge();
  }

  void check_output() {
    check_readback();
    if (!queue_.empty() && queue_.front().due == cycle_) {
      Expected expected = queue_.front();
      queue_.pop_front();
      ++checked_;
      if (!top_->cpr_valid) fail("missing token");
      if (top_->cpr_slot != expected.slot || top_->cpr_first != expected.first || top_->cpr_apply != expected.apply ||
          top_->cpr_tlock != expected.tlock) {
        fail("token fields");
      }
      if (static_cast<int16_t>(top_->cpr_i) != expected.out.z_i || static_cast<int16_t>(top_->cpr_q) != expected.out.z_q) {
        std::printf("slot %d got (%d, %d) expected (%d, %d)\n", expected.slot, static_cast<int16_t>(top_->cpr_i),
                    static_cast<int16_t>(top_->cpr_q), expected.out.z_i, expected.out.z_q);
        fail("derotated symbol");
      }
      if (top_->cpr_clock != expected.out.clock) fail("carrier lock on the token");
      readback_.push_back(expected);
      readback_.back().due = cycle_ + kReadbackDelay;
    } else if (top_->cpr_valid) {
      fail("unexpected token");
    }
  }

  // the readback flops are written two cycles after the token leaves
  void check_readback() {
    if (readback_.empty() || readback_.front().due != cycle_) return;
    Expected expected = readback_.front();
    readback_.pop_front();
    if (top_->cpr_freq[expected.slot] != expected.freq) {
      std::printf("slot %d freq 0x%08x expected 0x%08x\n", expected.slot, top_->cpr_freq[expected.slot], expected.freq);
      fail("frequency readback");
    }
    if (((top_->cpr_lock >> expected.slot) & 1) != expected.lock) fail("lock readback");
    if (((top_->cpr_acquiring >> expected.slot) & 1) != expected.acq) fail("acquiring readback");
    if (expected.acq) ++acquiring_symbols_;
    if (expected.lock) ++locked_symbols_[expected.slot];
  }

  void randomize_shadow(int slot) {
    static const int kMods[] = {0, 1, 1, 1, 2, 3};
    int mod = kMods[rng_() % 6];
    shadow_cfg_[slot] = 1u | (static_cast<uint32_t>(mod) << 1) | (rng_() & 0xF8);
    uint32_t choice = rng_() % 3;
    if (choice == 0) {
      shadow_cloop_[slot] = kCloopReset;
    } else if (choice == 1) {
      shadow_cloop_[slot] = rng_() & 0x1FFF1FFF;
    } else {
      shadow_cloop_[slot] = (rng_() % 256) | ((4 + rng_() % 6) << 8) | ((rng_() % 256) << 16) | ((10 + rng_() % 8) << 24);
    }
    shadow_cacq_[slot] = rng_() & 0x00FF1FFF;
    signals_[slot].mod = mod;
    // a ratio between the limits of EN 302 307-1, or any pair of radii
    if (rng_() % 4 != 0) {
      signals_[slot].ratio = 2.57 + 0.58 * (rng_() % 1000) / 1000.0;
      shadow_apsk_[slot] = apsk_word(signals_[slot].ratio) | (static_cast<uint64_t>(rng_() & 0xFFFF) << 32);
    } else {
      shadow_apsk_[slot] = (static_cast<uint64_t>(rng_()) << 16) ^ rng_();
      shadow_apsk_[slot] &= 0xFFFFFFFFFFFFull;
    }
  }

  void fail(const char* what) {
    std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what);
    std::exit(1);
  }

  void enable(int slot, const Signal& signal) {
    signals_[slot] = signal;
    enabled_[slot] = true;
    needs_first_[slot] = true;
  }

  void set_shadow(int slot, uint32_t cfg, uint32_t cloop, uint32_t cacq, uint64_t apsk = apsk_word(kDefaultRatio)) {
    shadow_cfg_[slot] = cfg;
    shadow_cloop_[slot] = cloop;
    shadow_cacq_[slot] = cacq;
    shadow_apsk_[slot] = apsk;
    top_->ctx_direct_apply = 0;
  }

  void direct_apply_all() {
    drive_idle();
    top_->ctx_direct_apply = (1u << kCarriers) - 1;
    top_->eval();
    for (int slot = 0; slot < kCarriers; ++slot) {
      load_window_end_[slot] = cycle_ + kLoadLag + 1;
      ref_.load(slot, shadow_cfg_[slot], shadow_cloop_[slot], shadow_cacq_[slot], shadow_apsk_[slot]);
    }
    check_output();
    edge();
  }

  void drain() {
    for (int cycle = 0; cycle < 2 * kLatency; ++cycle) {
      for (int slot = 0; slot < kCarriers; ++slot) quiet_until_[slot] = cycle_ + 2 * kLatency;
      step(false);
    }
  }

  uint32_t freq_readback(int slot) { return top_->cpr_freq[slot]; }
  bool lock_readback(int slot) { return (top_->cpr_lock >> slot) & 1; }
  uint64_t checked() const { return checked_; }
  uint64_t symbols(int slot) const { return symbols_[slot]; }
  uint64_t acquiring_symbols() const { return acquiring_symbols_; }
  uint64_t locked_symbols(int slot) const { return locked_symbols_[slot]; }
  bool acquiring_readback(int slot) { return (top_->cpr_acquiring >> slot) & 1; }
  uint64_t cycle() const { return cycle_; }
  uint32_t model_phase(int slot) const { return ref_.carrier(slot).phase; }
  uint64_t saturated() const { return ref_.saturated(); }
  Signal& signal(int slot) { return signals_[slot]; }

 private:
  std::mt19937 rng_;
  CprRef ref_;
  Vpzl_cpr* top_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t checked_ = 0;
  uint32_t shadow_cfg_[kCarriers];
  uint32_t shadow_cloop_[kCarriers];
  uint32_t shadow_cacq_[kCarriers];
  uint64_t shadow_apsk_[kCarriers];
  uint32_t clock_reg_;
  int64_t last_token_[kCarriers];
  uint64_t quiet_until_[kCarriers] = {};
  uint64_t load_window_end_[kCarriers] = {};
  bool enabled_[kCarriers] = {};
  bool needs_first_[kCarriers] = {};
  Signal signals_[kCarriers];
  std::deque<Expected> queue_;
  std::deque<Expected> readback_;
  uint64_t acquiring_symbols_ = 0;
  uint64_t locked_symbols_[kCarriers] = {};
  uint64_t symbols_[kCarriers] = {};
  bool planned_send_ = false;
  bool pending_valid_ = false;
  int pending_slot_ = 0;
  bool pending_first_ = false;
  bool pending_apply_ = false;
  bool pending_tlock_ = false;
  int16_t pending_i_ = 0;
  int16_t pending_q_ = 0;
  uint32_t pending_clock_ = 0;
};

// QPSK and BPSK carriers with the frequency detector bypassed must lock, track and never acquire
int run_tracking(uint32_t seed) {
  Bench bench(seed);
  const double offsets[kCarriers] = {0.0, 1.0e-3, -1.5e-3, 2.5e-3, -0.5e-3, 1.2e-3, 0.3e-3, -2.0e-3};
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = (slot == 5) ? 0 : 1;
    signal.freq = offsets[slot];
    signal.phase = 0.7 * slot;
    signal.noise = kNominal * std::pow(10.0, -15.0 / 20.0) / std::sqrt(2.0);
    bench.set_shadow(slot, 0x01u | (static_cast<uint32_t>(signal.mod) << 1), kCloopReset, kCacqBypass);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 200000; ++cycle) bench.step(false);
  bench.drain();
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    double estimate = static_cast<int32_t>(bench.freq_readback(slot)) / 4294967296.0;
    bool locked = bench.lock_readback(slot);
    std::printf("tracking slot %d offset %+.5f estimate %+.6f lock %d\n", slot, offsets[slot], estimate, locked);
    if (!locked || std::fabs(estimate - offsets[slot]) > 1.0e-4) ++failures;
  }
  std::printf("tracking: %llu tokens checked against the reference\n", static_cast<unsigned long long>(bench.checked()));
  if (bench.acquiring_symbols() != 0) {
    std::printf("tracking: acquisition flag set with FLL_MANT = 0\n");
    ++failures;
  }
  return failures;
}

double noise_for(double esn0_db) { return kNominal / std::sqrt(2.0 * std::pow(10.0, esn0_db / 10.0)); }

double freq_of(uint32_t value) { return static_cast<int32_t>(value) / 4294967296.0; }

// interleaved carriers of every modulation start in acquisition and must hand over locked
int run_acquisition(uint32_t seed, uint64_t cycles) {
  Bench bench(seed);
  struct Case {
    int mod;
    double offset;
    double esn0;
  };
  const Case cases[kCarriers] = {{0, 1.0e-2, 8.0},  {1, -1.0e-2, 10.0}, {1, 7.0e-3, 8.0},   {2, 1.0e-2, 15.0},
                                 {2, -6.0e-3, 15.0}, {3, 5.0e-3, 18.0},  {3, -1.0e-2, 18.0}, {0, -6.0e-3, 6.0}};
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = cases[slot].mod;
    signal.freq = cases[slot].offset;
    signal.phase = 0.9 * slot;
    signal.noise = noise_for(cases[slot].esn0);
    bench.set_shadow(slot, 0x01u | (static_cast<uint32_t>(signal.mod) << 1), kCloopReset, kCacqReset);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  int64_t handover[kCarriers];
  for (int slot = 0; slot < kCarriers; ++slot) handover[slot] = -1;
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    bench.step(false);
    for (int slot = 0; slot < kCarriers; ++slot) {
      bool acquiring = bench.acquiring_readback(slot);
      if (!acquiring && handover[slot] < 0 && bench.symbols(slot) > 4) handover[slot] = bench.symbols(slot);
      if (acquiring) handover[slot] = -1;
    }
  }
  bench.drain();
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    double estimate = freq_of(bench.freq_readback(slot));
    bool locked = bench.lock_readback(slot);
    bool acquiring = bench.acquiring_readback(slot);
    bool pass = locked && !acquiring && std::fabs(estimate - cases[slot].offset) < 1.0e-4;
    std::printf("acquisition slot %d mod %d offset %+.4f Es/N0 %4.1f dB: estimate %+.6f lock %d acquiring %d, "
                "in tracking since symbol %lld of %llu %s\n",
                slot, cases[slot].mod, cases[slot].offset, cases[slot].esn0, estimate, locked, acquiring,
                static_cast<long long>(handover[slot]), static_cast<unsigned long long>(bench.symbols(slot)),
                pass ? "" : "FAIL");
    if (!pass) ++failures;
  }
  std::printf("acquisition: %llu tokens checked against the reference\n",
              static_cast<unsigned long long>(bench.checked()));
  return failures;
}

// lock lost on a dead input returns the carrier to acquisition, and it reacquires a new offset
int run_loss(uint32_t seed) {
  Bench bench(seed);
  const uint32_t cacq = 0x00660880;
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = slot % 4;
    signal.freq = (slot % 2 ? -1.0 : 1.0) * 2.0e-3;
    signal.noise = noise_for(signal.mod < 2 ? 10.0 : 18.0);
    bench.set_shadow(slot, 0x01u | (static_cast<uint32_t>(signal.mod) << 1), kCloopReset, cacq);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  int failures = 0;
  auto phase_check = [&](const char* name, bool want_acquiring, bool want_lock) {
    for (int slot = 0; slot < kCarriers; ++slot) {
      bool acquiring = bench.acquiring_readback(slot);
      bool locked = bench.lock_readback(slot);
      std::printf("loss %s slot %d: acquiring %d lock %d freq %+.6f target %+.6f\n", name, slot, acquiring, locked,
                  freq_of(bench.freq_readback(slot)), bench.signal(slot).freq);
      if (acquiring != want_acquiring || locked != want_lock) ++failures;
      if (!want_acquiring && std::fabs(freq_of(bench.freq_readback(slot)) - bench.signal(slot).freq) > 1.0e-4) ++failures;
    }
  };
  for (int cycle = 0; cycle < 800000; ++cycle) bench.step(false);
  phase_check("locked", false, true);
  for (int slot = 0; slot < kCarriers; ++slot) bench.signal(slot).raw = true;
  for (int cycle = 0; cycle < 40000; ++cycle) bench.step(false);
  phase_check("dead", true, false);
  for (int slot = 0; slot < kCarriers; ++slot) {
    bench.signal(slot).raw = false;
    bench.signal(slot).freq = (slot % 2 ? 1.0 : -1.0) * 4.0e-3;
  }
  for (int cycle = 0; cycle < 1600000; ++cycle) bench.step(false);
  phase_check("relocked", false, true);
  std::printf("loss: %llu tokens checked against the reference\n", static_cast<unsigned long long>(bench.checked()));
  return failures;
}

// zero and tiny inputs must never be reported locked, next to carriers that lock
int run_silent(uint32_t seed) {
  Bench bench(seed);
  const double amplitudes[kCarriers] = {0.0, 0.0, 0.0, 0.0, 600.0, 900.0, kNominal, kNominal};
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = slot % 4;
    signal.amplitude = amplitudes[slot];
    signal.freq = 1.0e-3;
    signal.noise = amplitudes[slot] == kNominal ? noise_for(18.0) : 0.0;
    bench.set_shadow(slot, 0x01u | (static_cast<uint32_t>(signal.mod) << 1), kCloopReset, slot == 3 ? kCacqBypass : kCacqReset);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 400000; ++cycle) bench.step(false);
  bench.drain();
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    bool want = amplitudes[slot] == kNominal;
    std::printf("silent slot %d mod %d amplitude %6.0f: %llu of %llu symbols reported locked\n", slot, slot % 4,
                amplitudes[slot], static_cast<unsigned long long>(bench.locked_symbols(slot)),
                static_cast<unsigned long long>(bench.symbols(slot)));
    if (want != bench.lock_readback(slot)) ++failures;
    if (!want && bench.locked_symbols(slot) != 0) ++failures;
  }
  std::printf("silent: %llu tokens checked against the reference\n", static_cast<unsigned long long>(bench.checked()));
  return failures;
}

// 16-APSK at the ring ratio limits of EN 302 307-1, at several amplitudes, must acquire and hold lock.
// The last two carriers have the extreme RING values and are checked against the reference only.
int run_ring(uint32_t seed) {
  Bench bench(seed);
  struct Case {
    double ratio;
    double amplitude;
    double offset;
    double esn0;
  };
  const Case cases[kCarriers] = {{2.57, 1.0, 5.0e-3, 18.0},  {3.15, 1.0, -5.0e-3, 18.0}, {2.57, 0.8, 2.0e-3, 18.0},
                                 {3.15, 1.25, -2.0e-3, 18.0}, {2.57, 1.0, -1.0e-3, 20.0}, {3.15, 1.0, 1.0e-3, 16.0},
                                 {2047.0 / 256.0, 1.0, 0.0, 20.0}, {1.0 / 256.0, 1.0, 0.0, 20.0}};
  const int checked_carriers = 6;
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = 3;
    signal.ratio = cases[slot].ratio;
    signal.amplitude = kNominal * cases[slot].amplitude;
    signal.freq = cases[slot].offset;
    signal.phase = 0.4 * slot;
    signal.noise = noise_for(cases[slot].esn0) * cases[slot].amplitude;
    bench.set_shadow(slot, 0x07u, kCloopReset, kCacqReset, apsk_word(cases[slot].ratio));
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 600000; ++cycle) bench.step(false);
  bench.drain();
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    const double estimate = freq_of(bench.freq_readback(slot));
    const bool locked = bench.lock_readback(slot);
    const bool pass = slot >= checked_carriers || (locked && std::fabs(estimate - cases[slot].offset) < 1.0e-4);
    std::printf("ring slot %d ratio %.3f amplitude %.2f offset %+.4f Es/N0 %4.1f dB: estimate %+.6f lock %d %s\n", slot,
                cases[slot].ratio, cases[slot].amplitude, cases[slot].offset, cases[slot].esn0, estimate, locked,
                slot >= checked_carriers ? "(reference only)" : (pass ? "" : "FAIL"));
    if (!pass) ++failures;
  }
  std::printf("ring: %llu tokens checked against the reference\n", static_cast<unsigned long long>(bench.checked()));
  return failures;
}

// 16-APSK carriers in tracking are stepped by 30 degrees, where the outer ring alone would hold them,
// and must return to a phase the whole constellation shares
int run_slip_back(uint32_t seed) {
  Bench bench(seed);
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = 3;
    signal.ratio = slot % 2 ? 3.15 : 2.57;
    signal.freq = (slot % 3 - 1) * 1.0e-3;
    signal.phase = 0.5 * slot;
    signal.noise = noise_for(slot < 4 ? 18.0 : 24.0);
    bench.set_shadow(slot, 0x07u, kCloopReset, kCacqReset, apsk_word(signal.ratio));
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 300000; ++cycle) bench.step(false);
  for (int slot = 0; slot < kCarriers; ++slot) bench.signal(slot).phase += (slot % 2 ? 1.0 : -1.0) * M_PI / 6.0;
  for (int cycle = 0; cycle < 200000; ++cycle) bench.step(false);
  bench.drain();
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    const double estimate = 2.0 * M_PI * bench.model_phase(slot) / 4294967296.0;
    const double error = std::remainder(bench.signal(slot).phase - estimate, M_PI / 2.0) * 180.0 / M_PI;
    const bool pass = bench.lock_readback(slot) && std::fabs(error) < 5.0;
    std::printf("slip back slot %d ratio %.2f: phase error %+.2f degrees mod 90, lock %d %s\n", slot,
                bench.signal(slot).ratio, error, bench.lock_readback(slot), pass ? "" : "FAIL");
    if (!pass) ++failures;
  }
  std::printf("slip back: %llu tokens checked against the reference\n",
              static_cast<unsigned long long>(bench.checked()));
  return failures;
}

// locked carriers whose input goes silent must report lock no later than the bound of the
// reset CLOCK value, 134 symbols
int run_signal_loss(uint32_t seed) {
  Bench bench(seed);
  const uint64_t bound = 134;
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = slot % 4;
    signal.freq = (slot % 2 ? 1.0 : -1.0) * 1.0e-3;
    signal.noise = noise_for(25.0);
    bench.set_shadow(slot, 0x01u | (static_cast<uint32_t>(signal.mod) << 1), kCloopReset, kCacqReset);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 300000; ++cycle) bench.step(false);
  uint64_t silent_from[kCarriers];
  int64_t dropped_after[kCarriers];
  for (int slot = 0; slot < kCarriers; ++slot) {
    bench.signal(slot).amplitude = 0.0;
    bench.signal(slot).noise = 0.0;
    silent_from[slot] = bench.symbols(slot);
    dropped_after[slot] = bench.lock_readback(slot) ? -1 : 0;
  }
  for (int cycle = 0; cycle < 20 * kSpacing * static_cast<int>(bound); ++cycle) {
    bench.step(false);
    for (int slot = 0; slot < kCarriers; ++slot) {
      if (dropped_after[slot] < 0 && !bench.lock_readback(slot)) {
        dropped_after[slot] = static_cast<int64_t>(bench.symbols(slot) - silent_from[slot]);
      }
    }
  }
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    // the readback trails the last token sent by at most one symbol
    const bool pass = dropped_after[slot] > 0 && static_cast<uint64_t>(dropped_after[slot]) <= bound + 1;
    std::printf("signal loss slot %d mod %d: lock fell %lld symbols after the input went silent %s\n", slot,
                slot % 4, static_cast<long long>(dropped_after[slot]), pass ? "" : "FAIL");
    if (!pass) ++failures;
  }
  return failures;
}

// locked 8-PSK carriers whose frequency steps must drop lock within 2 L symbols, where L is the number
// of decay steps of the metric from 1 to below OFF at the reset CLOCK value
int run_slip_fall(uint32_t seed) {
  Bench bench(seed);
  const uint32_t clock_reg = 0x00083050;
  const int average = (clock_reg >> 16) & 0xF;
  int64_t metric = 65536;
  uint64_t steps = 0;
  while (metric >= 256 * static_cast<int64_t>((clock_reg >> 8) & 0xFF)) {
    metric -= metric >> average;
    ++steps;
  }
  const uint64_t bound = 2 * steps;
  const double jumps[kCarriers] = {3.0e-3, -4.0e-3, 5.0e-3, -6.0e-3, 7.0e-3, -8.0e-3, 4.5e-3, -5.5e-3};
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = 2;
    signal.freq = (slot % 2 ? 1.0 : -1.0) * 5.0e-4;
    signal.noise = noise_for(slot < 4 ? 11.0 : 16.0);
    bench.set_shadow(slot, 0x05u, kCloopReset, kCacqReset);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 300000; ++cycle) bench.step(false);
  uint64_t step_at[kCarriers];
  int64_t dropped_after[kCarriers];
  for (int slot = 0; slot < kCarriers; ++slot) {
    bench.signal(slot).freq += jumps[slot];
    bench.signal(slot).phase += 0.4;
    step_at[slot] = bench.symbols(slot);
    dropped_after[slot] = bench.lock_readback(slot) ? -1 : 0;
  }
  for (int cycle = 0; cycle < 2 * kSpacing * static_cast<int>(bound); ++cycle) {
    bench.step(false);
    for (int slot = 0; slot < kCarriers; ++slot) {
      if (dropped_after[slot] < 0 && !bench.lock_readback(slot)) {
        dropped_after[slot] = static_cast<int64_t>(bench.symbols(slot) - step_at[slot]);
      }
    }
  }
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    const bool pass = dropped_after[slot] > 0 && static_cast<uint64_t>(dropped_after[slot]) <= bound + 1;
    std::printf("slip fall slot %d step %+.4f: lock fell %lld symbols after the step, bound %llu %s\n", slot,
                jumps[slot], static_cast<long long>(dropped_after[slot]), static_cast<unsigned long long>(bound),
                pass ? "" : "FAIL");
    if (!pass) ++failures;
  }
  return failures;
}

// radii outside the range of the ring ratio unit with strong 16-APSK inputs, so that the weighted
// inner ring error saturates, checked against the reference only
int run_large_radii(uint32_t seed) {
  Bench bench(seed);
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = 3;
    signal.amplitude = kNominal * (1.5 + 0.25 * slot);
    signal.freq = (slot % 2 ? 1.0 : -1.0) * 2.0e-3 * (1 + slot % 3);
    signal.noise = noise_for(20.0);
    const uint64_t radius = 0x8000u + 0x1000u * static_cast<uint64_t>(slot);
    bench.set_shadow(slot, 0x07u, kCloopReset, kCacqReset, radius | (radius << 16));
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 150000; ++cycle) bench.step(false);
  bench.drain();
  std::printf("large radii: %llu tokens checked against the reference, %llu inner ring errors saturated\n",
              static_cast<unsigned long long>(bench.checked()), static_cast<unsigned long long>(bench.saturated()));
  return bench.saturated() == 0 ? 1 : 0;
}

// random configuration, applies, direct applies, restarts and raw inputs
int run_random(uint32_t seed) {
  Bench bench(seed);
  std::mt19937 rng(seed * 7 + 1);
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = 1;
    signal.amplitude = kNominal * (0.25 + 1.75 * (rng() % 1000) / 1000.0);
    signal.freq = ((static_cast<int>(rng() % 2001) - 1000) / 1000.0) * 0.01;
    signal.noise = kNominal * (rng() % 100) / 200.0;
    signal.raw = (slot == 7);
    bench.enable(slot, signal);
  }
  for (int cycle = 0; cycle < 300000; ++cycle) bench.step(true);
  bench.drain();
  std::printf("random: %llu tokens checked against the reference\n", static_cast<unsigned long long>(bench.checked()));
  return 0;
}

}  // namespace

// 8-PSK at 11 dB from the frequencies of the slip case must hand over within 8,000 symbols, which rests on the
// folded frequency detector because the boundary crossings leave the plain product almost no slope
int run_low_snr(uint32_t seed) {
  Bench bench(seed);
  const double offsets[kCarriers] = {3.0e-3, -4.0e-3, 5.0e-3, -6.0e-3, 7.0e-3, -8.0e-3, 4.5e-3, -5.5e-3};
  const int64_t limit = 8000;
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = 2;
    signal.freq = offsets[slot];
    signal.phase = 0.3 * slot;
    signal.noise = noise_for(11.0);
    bench.set_shadow(slot, 0x05u, kCloopReset, kCacqReset);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  int64_t handover[kCarriers];
  for (int slot = 0; slot < kCarriers; ++slot) handover[slot] = -1;
  while (static_cast<int64_t>(bench.symbols(0)) < limit + 2000) {
    bench.step(false);
    for (int slot = 0; slot < kCarriers; ++slot) {
      if (handover[slot] < 0 && !bench.acquiring_readback(slot) && bench.symbols(slot) > 4) {
        handover[slot] = static_cast<int64_t>(bench.symbols(slot));
      }
    }
  }
  bench.drain();
  int failures = 0;
  for (int slot = 0; slot < kCarriers; ++slot) {
    const double estimate = freq_of(bench.freq_readback(slot));
    const bool pass = handover[slot] >= 0 && handover[slot] <= limit && bench.lock_readback(slot) &&
                      std::fabs(estimate - offsets[slot]) < 2.0e-4;
    std::printf("low snr slot %d offset %+.4f: handover at symbol %lld, estimate %+.6f %s\n", slot, offsets[slot],
                static_cast<long long>(handover[slot]), estimate, pass ? "" : "late");
    if (!pass) ++failures;
  }
  std::printf("low snr: %llu tokens checked against the reference\n", static_cast<unsigned long long>(bench.checked()));
  return failures;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc > 1 && std::strcmp(argv[1], "low-snr") == 0) {
    if (run_low_snr(11) != 0) {
      std::printf("missed check: 8-PSK at 11 dB does not hand over within 8,000 symbols on every carrier\n");
      return 1;
    }
    std::printf("PASS unit-cpr-low-snr\n");
    return 0;
  }
  uint64_t acquisition_cycles = 2500000;
  if (argc > 1 && argv[1][0] != '+') acquisition_cycles = std::strtoull(argv[1], nullptr, 0);
  int failures = run_tracking(1);
  failures += run_acquisition(4, acquisition_cycles);
  failures += run_loss(5);
  failures += run_silent(6);
  failures += run_ring(7);
  failures += run_slip_back(8);
  failures += run_signal_loss(9);
  failures += run_large_radii(10);
  failures += run_slip_fall(12);
  failures += run_random(2);
  failures += run_random(3);
  if (failures != 0) {
    std::printf("FAIL: %d carrier checks failed\n", failures);
    return 1;
  }
  std::printf("PASS unit-cpr\n");
  return 0;
}
