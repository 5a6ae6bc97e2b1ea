#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <complex>
#include <random>
#include <vector>

#include "Vpzl_demap.h"
#include "demap_ref.h"
#include "verilated.h"

namespace {

#ifndef DEMAP_CARRIERS
#define DEMAP_CARRIERS 8
#endif

constexpr int kCarriers = DEMAP_CARRIERS;
constexpr int kRunScale = kCarriers / 8;
constexpr int kLatency = 52;
constexpr int kSpacing = 2 * kCarriers;
constexpr uint32_t kEstReset = 0x00004088;
constexpr uint32_t kScaleReset = 0x00000200;
constexpr double kNominal = 8192.0;

constexpr double kPi = 3.14159265358979323846;

// EN 302 307-1 clause 5.4, indexed by the label read as a binary number with b0 first
const int kPsk8Angle[8] = {1, 0, 4, 5, 2, 7, 3, 6};                                  // units of 45 degrees
const int kApskAngle[16] = {3, -3, 9, -9, 1, -1, 11, -11, 5, -5, 7, -7, 3, -3, 9, -9};  // units of 15 degrees

struct Ring {
  double gamma = 0.0;
  double inner = 0.0;
  double outer = 0.0;
  double ka = 1.0;
  uint64_t constants = 0;
};

Ring ring_of(double gamma) {
  Ring ring;
  ring.gamma = gamma;
  ring.inner = 2.0 / std::sqrt(1.0 + 3.0 * gamma * gamma);
  ring.outer = gamma * ring.inner;
  ring.ka = (4.0 * std::pow(ring.inner, 4) + 12.0 * std::pow(ring.outer, 4)) / 16.0;
  auto q214 = [](double value) { return static_cast<uint64_t>(std::lround(value * 16384.0)) & 0xFFFF; };
  ring.constants = q214(ring.inner) | (q214(ring.outer) << 16) | (q214(1.0 / (2.0 - ring.ka)) << 32);
  return ring;
}

int bits_of(int mod) { return mod == 0 ? 1 : (mod == 1 ? 2 : (mod == 2 ? 3 : 4)); }

// label with bit i of the hard field as b_i, constellation of unit energy for 16-APSK radii inner and outer
std::complex<double> point_of(int mod, int hard, double inner, double outer) {
  int count = bits_of(mod);
  int index = 0;
  for (int bit = 0; bit < count; ++bit) index = (index << 1) | ((hard >> bit) & 1);
  if (mod == 0) return {index ? -1.0 : 1.0, 0.0};
  if (mod == 1) return std::polar(1.0, kPi / 4 + kPi / 2 * std::vector<int>{0, 3, 1, 2}[index]);
  if (mod == 2) return std::polar(1.0, kPi / 4 * kPsk8Angle[index]);
  return std::polar(index >= 12 ? inner : outer, kPi / 12 * kApskAngle[index]);
}

struct Expected {
  uint64_t due;
  int slot;
  bool apply;
  bool tlock;
  bool clock;
  demap_ref::Output out;
  uint32_t esn0;
  int bits;
  bool float_valid;
  double float_esn0;
  double float_signal;
  double float_noise;
  int16_t z_i;
  int16_t z_q;
  uint32_t llr_scale;
  demap_ref::DemapRef::Carrier scale_state;
};

struct Signal {
  double amplitude = kNominal;
  double noise = 0.0;
  int mod = 1;
  bool raw = false;
  Ring ring = ring_of(2.7);
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), ref_(kCarriers) {
    top_ = new Vpzl_demap;
    for (int slot = 0; slot < kCarriers; ++slot) {
      shadow_cfg_[slot] = 0x22;
      shadow_apsk_[slot] = 0;
      last_token_[slot] = -1000;
      last_apply_[slot] = -1000;
      locked_until_[slot] = 0;
    }
    est_ = kEstReset;
    scale_ = kScaleReset;
    top_->clk = 0;
    top_->rst_n = 1;
    drive();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    edge();
    top_->rst_n = 1;
    for (int cycle = 0; cycle < 3; ++cycle) edge();
  }

  ~Bench() {
    top_->final();
    delete top_;
  }

  void drive() {
    top_->cpr_valid = 0;
    top_->ctx_direct_apply = 0;
    for (int slot = 0; slot < kCarriers; ++slot) top_->ctx_shadow_cfg[slot] = shadow_cfg_[slot];
    for (int word = 0; word < (48 * kCarriers) / 32; ++word) top_->ctx_shadow_apsk[word] = 0;
    for (int slot = 0; slot < kCarriers; ++slot) {
      for (int bit = 0; bit < 48; ++bit) {
        if ((shadow_apsk_[slot] >> bit) & 1) {
          int position = 48 * slot + bit;
          top_->ctx_shadow_apsk[position / 32] |= 1u << (position % 32);
        }
      }
    }
    top_->ctx_est = est_;
    top_->ctx_llr_scale = scale_;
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

  int symbol(int slot, int16_t* z_i, int16_t* z_q) {
    Signal& signal = signals_[slot];
    if (signal.raw) {
      *z_i = static_cast<int16_t>(rng_() & 0xFFFF);
      *z_q = static_cast<int16_t>(rng_() & 0xFFFF);
      return 0;
    }
    std::normal_distribution<double> gauss(0.0, signal.noise);
    int bits = static_cast<int>(rng_() % (1u << bits_of(signal.mod)));
    std::complex<double> point = signal.amplitude * point_of(signal.mod, bits, signal.ring.inner, signal.ring.outer);
    *z_i = quantize(point.real() + gauss(rng_));
    *z_q = quantize(point.imag() + gauss(rng_));
    return bits;
  }

  void randomize_shadow(int slot) {
    static const int kMods[] = {0, 1, 1, 1, 2, 3};
    int mod = kMods[rng_() % 6];
    shadow_cfg_[slot] = 1u | (static_cast<uint32_t>(mod) << 1) | (rng_() & 0xF8);
    uint32_t choice = rng_() % 4;
    if (choice == 0) {
      shadow_apsk_[slot] = (static_cast<uint64_t>(rng_()) << 16) ^ rng_();
    } else if (choice == 1) {
      signals_[slot].ring = ring_of(1.0 + 7.0 * (rng_() % 1000) / 1000.0);
      shadow_apsk_[slot] = signals_[slot].ring.constants;
    }
    signals_[slot].mod = mod;
  }

  void step(bool random_config) {
    drive();
    int slot = static_cast<int>(cycle_ % kCarriers);
    if (random_config && (rng_() % 5000) == 0) {
      uint32_t choice = rng_() % 3;
      est_ = choice == 0 ? kEstReset : ((rng_() % 16) | ((rng_() % 16) << 4) | ((rng_() % 2048) << 8));
      scale_ = (rng_() % 2) ? kScaleReset : (rng_() & 0xFFFF);
      top_->ctx_est = est_;
      top_->ctx_llr_scale = scale_;
    }

    int direct = -1;
    if (random_config && (rng_() % 3000) == 0) {
      int candidate = static_cast<int>(rng_() % kCarriers);
      if (static_cast<int64_t>(cycle_) - last_token_[candidate] > kLatency + 1 && candidate != slot &&
          static_cast<int64_t>(cycle_) >= locked_until_[candidate]) {
        randomize_shadow(candidate);
        drive();
        direct = candidate;
        // the commit stays pending while the unit writes the owed rows, so the shadows hold for 2N cycles
        locked_until_[candidate] = static_cast<int64_t>(cycle_) + 2 * kCarriers + 1;
        top_->ctx_direct_apply = 1u << candidate;
        needs_first_[candidate] = (rng_() % 2) == 0;
      }
    }

    bool send = enabled_[slot] && cycle_ >= quiet_until_ &&
                static_cast<int64_t>(cycle_) - last_token_[slot] >= kSpacing && (rng_() % 8) != 0;
    int bits = 0;
    if (send) {
      int16_t z_i = 0;
      int16_t z_q = 0;
      bits = symbol(slot, &z_i, &z_q);
      // the shadow of a carrier is locked while its marked token is in the unit
      bool apply = random_config && (rng_() % 300) == 0 &&
                   static_cast<int64_t>(cycle_) - last_apply_[slot] > kLatency + 1 &&
                   static_cast<int64_t>(cycle_) >= locked_until_[slot];
      if (apply) {
        last_apply_[slot] = static_cast<int64_t>(cycle_);
        randomize_shadow(slot);
        drive();
      }
      bool first = needs_first_[slot] || (random_config && (rng_() % 5000) == 0);
      needs_first_[slot] = false;
      top_->cpr_valid = 1;
      top_->cpr_slot = slot;
      top_->cpr_first = first;
      top_->cpr_apply = apply;
      top_->cpr_i = static_cast<uint16_t>(z_i);
      top_->cpr_q = static_cast<uint16_t>(z_q);
      top_->cpr_tlock = rng_() & 1;
      top_->cpr_clock = rng_() & 1;
      last_token_[slot] = static_cast<int64_t>(cycle_);
    }
    top_->eval();

    // token of the previous cycle is in d0 now and reads the shadows
    if (pending_valid_) {
      Expected expected;
      expected.due = cycle_ - 1 + kLatency;
      expected.slot = pending_slot_;
      expected.apply = pending_apply_;
      expected.tlock = pending_tlock_;
      expected.clock = pending_clock_;
      expected.bits = pending_bits_;
      expected.out = ref_.process(pending_slot_, pending_i_, pending_q_, pending_first_, pending_apply_,
                                  shadow_cfg_[pending_slot_], shadow_apsk_[pending_slot_], pending_est_, pending_scale_);
      expected.esn0 = ref_.carrier(pending_slot_).esn0;
      if (!top_->dmp_applied_valid != !pending_apply_ || (pending_apply_ && top_->dmp_applied_slot != pending_slot_)) {
        fail("apply report");
      }
      if (ref_.last_use()) ++estimates_used_;
      expected.float_valid = float_update(pending_slot_, pending_i_, pending_q_, pending_first_);
      expected.float_esn0 = float_esn0_[pending_slot_];
      expected.float_signal = float_signal_[pending_slot_];
      expected.float_noise = float_noise_[pending_slot_];
      expected.z_i = pending_i_;
      expected.z_q = pending_q_;
      expected.llr_scale = pending_scale_;
      expected.scale_state = ref_.carrier(pending_slot_);
      queue_.push_back(expected);
    }
    if (direct >= 0) ref_.direct_apply(direct, shadow_cfg_[direct], shadow_apsk_[direct]);
    check_output();

    pending_valid_ = send;
    if (send) {
      pending_slot_ = slot;
      pending_first_ = top_->cpr_first;
      pending_apply_ = top_->cpr_apply;
      pending_tlock_ = top_->cpr_tlock;
      pending_clock_ = top_->cpr_clock;
      pending_i_ = static_cast<int16_t>(top_->cpr_i);
      pending_q_ = static_cast<int16_t>(top_->cpr_q);
      pending_est_ = est_;
      pending_scale_ = scale_;
      pending_bits_ = bits;
    }
    edge();
  }

  uint32_t esn0_readback(int slot) { return (top_->dmp_esn0[slot / 2] >> (16 * (slot % 2))) & 0xFFFF; }

  void check_output() {
    if (!queue_.empty() && queue_.front().due == cycle_) {
      Expected expected = queue_.front();
      queue_.pop_front();
      ++checked_;
      if (!top_->dmp_valid) fail("missing token");
      if (top_->dmp_slot != expected.slot || top_->dmp_apply != expected.apply || top_->dmp_tlock != expected.tlock ||
          top_->dmp_clock != expected.clock) {
        fail("token fields");
      }
      if (top_->dmp_llr != expected.out.llr || top_->dmp_hard != expected.out.hard || top_->dmp_mod != expected.out.mod) {
        std::printf("slot %d llr 0x%06x hard %x mod %d, expected 0x%06x %x %d\n", expected.slot, top_->dmp_llr,
                    top_->dmp_hard, top_->dmp_mod, expected.out.llr, expected.out.hard, expected.out.mod);
        fail("demapped symbol");
      }
      if (esn0_readback(expected.slot) != expected.esn0) {
        std::printf("slot %d esn0 %u expected %u\n", expected.slot, esn0_readback(expected.slot), expected.esn0);
        fail("Es/N0 readback");
      }
      if (compare_float_ && expected.float_valid) {
        double readback_db = 10.0 * std::log10(esn0_readback(expected.slot) / 256.0);
        double float_db = 10.0 * std::log10(expected.float_esn0);
        ++float_compared_;
        // N is resolved to one part in m >= 2^13, and p2 is floored to an integer. The
        // rounding noise of the averages, about sqrt(2^8 / 24) LSB of 2^-8 p2 (M2) and
        // 2^-4 p2^2 (M4), is held to a 3-sigma radicand term of 16 sqrt(2^8 / 24) p2^2.
        // That covers M2 up to about half of A_NOM, and above that M2 is small next to
        // the resolution of m. The readback and the reciprocal each floor by up to one
        // Q8.8 step.
        double ratio = expected.float_esn0;
        double signal_p2 = expected.float_signal / 16384.0;
        double noise_p2 = expected.float_noise / 16384.0;
        double m4_noise = 3.0 * 16.0 * std::sqrt(256.0 / 24.0) / (2.0 * signal_p2 * noise_p2);
        // The 16-APSK radicand is (2 - k_a) of the PSK one, so its relative errors grow by 1 / (2 - k_a).
        double ka_gain = 1.0 / (2.0 - float_ka_[expected.slot]);
        double tolerance_db = 10.0 * std::log10(1.0 + ka_gain * (3.0 * (1.0 + ratio) / 8192.0 + m4_noise + 1.0 / signal_p2) +
                                                2.0 / (256.0 * ratio));
        if (std::fabs(readback_db - float_db) > tolerance_db) {
          std::printf("slot %d readback %.3f dB, floating-point estimate %.3f dB\n", expected.slot, readback_db, float_db);
          ++float_mismatches_;
        }
      }
      check_float_llr(expected);
      ++decided_;
      if (static_cast<int>(expected.out.hard) != expected.bits) ++hard_errors_;
    } else if (top_->dmp_valid) {
      fail("unexpected token");
    }
  }

  // Max-log LLR in double precision over every point, with the scale that the symbol used (G, H, a, j) and
  // the radii of its constants. The design rounds each projection to half an LSB, rounds the difference
  // to one LSB and truncates K SCALE and F, so the bound is half an LLR step, plus the per-LSB LLR gain
  // times the difference error (1 LSB for 8-PSK, 2 + 2 rho + A 2^-13 LSB for 16-APSK), plus 2^-12 of the
  // value and one LSB of K SCALE >> 14.
  void check_float_llr(const Expected& expected) {
    const auto& state = expected.scale_state;
    int mod = static_cast<int>(state.mod);
    double scale = (expected.llr_scale & 0xFFFF) / 256.0;
    double gain = std::ldexp(static_cast<double>(state.hold_gain), static_cast<int>(state.hold_exp) - 33);
    double amplitude = std::ldexp(static_cast<double>(state.hold_amp), 1 - static_cast<int>(state.hold_pairs));
    double inner = (state.apsk & 0xFFFF) / 16384.0;
    double outer = ((state.apsk >> 16) & 0xFFFF) / 16384.0;
    if (mod <= 1) amplitude = 1.0;
    double noise = amplitude / gain;
    if (gain == 0.0) return;
    std::complex<double> z(expected.z_i, expected.z_q);
    int count = bits_of(mod);
    double error_lsb = mod <= 1 ? 0.0 : (mod == 2 ? 1.0 : 2.0 + 2.0 * std::max(inner, outer) + amplitude / 8192.0);
    const double constants[4] = {65536.0, 46341.0, 32768.0, 32768.0};
    double product = constants[mod] * (expected.llr_scale & 0xFFFF) / 16384.0;
    double truncation = product > 0.0 ? 1.0 / product : 0.0;
    for (int bit = 0; bit < count; ++bit) {
      double best[2] = {1e300, 1e300};
      for (int label = 0; label < (1 << count); ++label) {
        double distance = std::norm(z - amplitude * point_of(mod, label, inner, outer));
        int value = (label >> bit) & 1;
        best[value] = std::min(best[value], distance);
      }
      double natural = (best[1] - best[0]) / noise;
      double steps = natural * scale;
      double per_lsb = 2.0 * gain * scale;
      double tolerance = 0.5 + per_lsb * error_lsb + std::fabs(steps) * (std::ldexp(1.0, -12) + truncation) + 1e-6;
      double clamped = std::min(std::max(steps, -32.0), 31.0);
      int raw = static_cast<int>((expected.out.llr >> (6 * bit)) & 0x3F);
      int hardware = raw >= 32 ? raw - 64 : raw;
      ++float_llr_compared_[mod][bit];
      if (std::fabs(hardware - clamped) > tolerance) {
        ++float_llr_mismatches_;
        if (float_llr_mismatches_ <= 10) {
          std::printf("slot %d mod %d bit %d z (%d, %d): LLR %d, floating-point max-log %.3f, tolerance %.3f\n",
                      expected.slot, mod, bit, expected.z_i, expected.z_q, hardware, steps, tolerance);
        }
      }
      int hard = static_cast<int>((expected.out.hard >> bit) & 1);
      if (std::fabs(natural) > 2.0 * gain * error_lsb + 1e-9 && hard != (natural < 0.0 ? 1 : 0)) {
        ++float_hard_mismatches_;
        if (float_hard_mismatches_ <= 10) {
          std::printf("slot %d mod %d bit %d z (%d, %d): hard %d, floating-point LLR %.3f\n", expected.slot, mod, bit,
                      expected.z_i, expected.z_q, hard, natural);
        }
      }
      if (std::fabs(steps) > tolerance + 1.0) ++float_llr_decisive_[mod][bit];
    }
  }

 public:
  uint64_t float_llr_mismatches() const { return float_llr_mismatches_; }
  uint64_t float_hard_mismatches() const { return float_hard_mismatches_; }

  int float_llr_report() const {
    int failures = 0;
    for (int mod = 0; mod < 4; ++mod) {
      for (int bit = 0; bit < bits_of(mod); ++bit) {
        if (float_llr_compared_[mod][bit] == 0 || float_llr_decisive_[mod][bit] == 0) {
          std::printf("floating-point LLR: MOD %d bit %d not covered\n", mod, bit);
          ++failures;
        }
      }
    }
    std::printf("floating-point LLR: %llu outside the bound, %llu hard decisions against it\n",
                static_cast<unsigned long long>(float_llr_mismatches_),
                static_cast<unsigned long long>(float_hard_mismatches_));
    if (float_llr_mismatches_ != 0 || float_hard_mismatches_ != 0) ++failures;
    return failures;
  }

  void fail(const char* what) {
    std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what);
    std::exit(1);
  }

  void enable(int slot, const Signal& signal) {
    signals_[slot] = signal;
    enabled_[slot] = true;
    needs_first_[slot] = true;
    shadow_cfg_[slot] = 1u | (static_cast<uint32_t>(signal.mod) << 1);
    shadow_apsk_[slot] = signal.ring.constants;
    float_ka_[slot] = signal.mod == 3 ? signal.ring.ka : 1.0;
  }

  void direct_apply_all() {
    drive();
    top_->ctx_direct_apply = static_cast<uint32_t>((uint64_t(1) << kCarriers) - 1);
    top_->eval();
    for (int slot = 0; slot < kCarriers; ++slot) ref_.direct_apply(slot, shadow_cfg_[slot], shadow_apsk_[slot]);
    check_output();
    edge();
  }

  void drain() {
    quiet_until_ = cycle_ + 2 * kLatency;
    for (int cycle = 0; cycle < 2 * kLatency; ++cycle) step(false);
  }

  uint64_t checked() const { return checked_; }
  uint64_t estimates_used() const { return estimates_used_; }
  uint64_t hard_errors() const { return hard_errors_; }
  uint64_t decided() const { return decided_; }

 private:
  std::mt19937 rng_;
  demap_ref::DemapRef ref_;
  Vpzl_demap* top_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t checked_ = 0;
  uint64_t estimates_used_ = 0;
  uint64_t hard_errors_ = 0;
  uint64_t decided_ = 0;
  uint64_t quiet_until_ = 0;
  uint64_t float_compared_ = 0;
  uint64_t float_mismatches_ = 0;
  uint64_t float_llr_compared_[4][4] = {};
  uint64_t float_llr_decisive_[4][4] = {};
  uint64_t float_llr_mismatches_ = 0;
  uint64_t float_hard_mismatches_ = 0;
  bool compare_float_ = false;
  uint32_t shadow_cfg_[kCarriers];
  uint64_t shadow_apsk_[kCarriers];
  uint32_t est_;
  uint32_t scale_;
  int64_t last_token_[kCarriers];
  int64_t last_apply_[kCarriers];
  int64_t locked_until_[kCarriers];
  bool enabled_[kCarriers] = {};
  bool needs_first_[kCarriers] = {};
  Signal signals_[kCarriers];
  std::deque<Expected> queue_;
  bool pending_valid_ = false;
  int pending_slot_ = 0;
  bool pending_first_ = false;
  bool pending_apply_ = false;
  bool pending_tlock_ = false;
  bool pending_clock_ = false;
  int16_t pending_i_ = 0;
  int16_t pending_q_ = 0;
  uint32_t pending_est_ = 0;
  uint32_t pending_scale_ = 0;
  int pending_bits_ = 0;
  double float_m2_[kCarriers] = {};
  double float_m4_[kCarriers] = {};
  uint64_t float_count_[kCarriers] = {};
  double float_esn0_[kCarriers] = {};
  double float_signal_[kCarriers] = {};
  double float_noise_[kCarriers] = {};
  double float_ka_[kCarriers] = {};

  // floating-point M2M4 on the same symbols, as the readback sees it (averages through the previous symbol)
  bool float_update(int slot, int16_t z_i, int16_t z_q, bool first) {
    if (first) float_count_[slot] = 0;
    bool valid = float_count_[slot] >= 64;
    if (valid) {
      double m2 = float_m2_[slot];
      double radicand = std::max(2.0 * m2 * m2 - float_m4_[slot], 0.0) / (2.0 - float_ka_[slot]);
      double signal = std::sqrt(radicand);
      double noise = std::max(m2 - signal, m2 / 256.0);
      float_esn0_[slot] = signal / noise;
      float_signal_[slot] = signal;
      float_noise_[slot] = noise;
    }
    double power = double(z_i) * z_i + double(z_q) * z_q;
    int weight = 0;
    while (weight < 8 && (1ull << weight) < float_count_[slot] + 1) ++weight;
    double alpha = std::ldexp(1.0, -weight);
    float_m2_[slot] += alpha * (power - float_m2_[slot]);
    float_m4_[slot] += alpha * (power * power - float_m4_[slot]);
    ++float_count_[slot];
    return valid;
  }

 public:
  double float_esn0(int slot) const { return float_esn0_[slot]; }
  uint32_t readback(int slot) { return esn0_readback(slot); }
  void compare_float() { compare_float_ = true; }
  uint64_t float_compared() const { return float_compared_; }
  uint64_t float_mismatches() const { return float_mismatches_; }
};

struct Setup {
  int mod;
  double esn0_db;
  double level;
  double gamma;
};

// The Es/N0 readback must converge to the true value, independent of the reference. On 16-APSK the ring
// pattern of the symbols in the averaging window adds noise to M4, which biases the mean estimate at high
// Es/N0 in the floating-point M2M4 as well, so 16-APSK is held to the floating-point mean instead.
int run_estimator(const char* name, uint32_t seed, const Setup (&setups)[8], double hard_limit, bool check_level) {
  Bench bench(seed);
  for (int slot = 0; slot < kCarriers; ++slot) {
    const Setup& setup = setups[slot % 8];
    Signal signal;
    signal.mod = setup.mod;
    signal.amplitude = kNominal * setup.level;
    signal.noise = signal.amplitude * std::pow(10.0, -setup.esn0_db / 20.0) / std::sqrt(2.0);
    signal.ring = ring_of(setup.gamma);
    bench.enable(slot, signal);
  }
  if (check_level) bench.compare_float();
  bench.direct_apply_all();
  int failures = 0;
  double average_db[kCarriers] = {};
  double float_db[kCarriers] = {};
  int samples = 0;
  for (int cycle = 0; cycle < 400000 * kRunScale; ++cycle) {
    bench.step(false);
    if (cycle >= 20000 * kRunScale && cycle % 997 == 0) {
      ++samples;
      for (int slot = 0; slot < kCarriers; ++slot) {
        average_db[slot] += 10.0 * std::log10(bench.readback(slot) / 256.0);
        float_db[slot] += 10.0 * std::log10(bench.float_esn0(slot));
      }
    }
  }
  bench.drain();
  for (int slot = 0; slot < kCarriers; ++slot) {
    const Setup& setup = setups[slot % 8];
    average_db[slot] /= samples;
    float_db[slot] /= samples;
    std::printf("%s slot %d MOD %d ring %.2f Es/N0 %.1f dB, mean estimate %.2f dB, floating point %.2f dB\n", name,
                slot, setup.mod, setup.gamma, setup.esn0_db, average_db[slot], float_db[slot]);
    if (!check_level) continue;
    if (setup.mod == 3 ? std::fabs(average_db[slot] - float_db[slot]) > 0.2 : std::fabs(average_db[slot] - setup.esn0_db) > 0.5) {
      ++failures;
    }
  }
  std::printf("%s: readback against floating point on %llu tokens, %llu outside the resolution bound\n", name,
              static_cast<unsigned long long>(bench.float_compared()),
              static_cast<unsigned long long>(bench.float_mismatches()));
  if (check_level && (bench.float_mismatches() != 0 || bench.float_compared() == 0)) ++failures;
  std::printf("%s: floating-point LLR, %llu outside the bound, %llu hard decisions against it\n", name,
              static_cast<unsigned long long>(bench.float_llr_mismatches()),
              static_cast<unsigned long long>(bench.float_hard_mismatches()));
  if (bench.float_llr_mismatches() != 0 || bench.float_hard_mismatches() != 0) ++failures;
  double hard_rate = static_cast<double>(bench.hard_errors()) / std::max<uint64_t>(bench.decided(), 1);
  std::printf("%s: %llu tokens checked, %llu hard errors in %llu decisions\n", name,
              static_cast<unsigned long long>(bench.checked()), static_cast<unsigned long long>(bench.hard_errors()),
              static_cast<unsigned long long>(bench.decided()));
  if (hard_rate > hard_limit) {
    std::printf("%s: hard error rate %.2e above %.2e\n", name, hard_rate, hard_limit);
    ++failures;
  }
  return failures;
}

// noiseless-grade symbols on every modulation and ring ratio decide without error
int run_hard() {
  const Setup setups[8] = {{0, 35.0, 1.0, 2.7},  {1, 35.0, 1.0, 2.7},  {2, 35.0, 1.0, 2.7},  {3, 35.0, 1.0, 2.0},
                           {3, 35.0, 1.0, 2.57}, {3, 35.0, 1.0, 3.15}, {3, 35.0, 1.0, 5.0},  {3, 35.0, 1.0, 7.0}};
  return run_estimator("hard", 5, setups, 0.0, false);
}

int run_random(uint32_t seed) {
  Bench bench(seed);
  std::mt19937 rng(seed * 13 + 3);
  for (int slot = 0; slot < kCarriers; ++slot) {
    Signal signal;
    signal.mod = static_cast<int>(rng() % 4);
    signal.amplitude = kNominal * (0.05 + 3.0 * (rng() % 1000) / 1000.0);
    signal.noise = signal.amplitude * (rng() % 1000) / 1000.0;
    signal.raw = (slot % 8 == 7);
    signal.ring = ring_of(1.0 + 7.0 * (rng() % 1000) / 1000.0);
    bench.enable(slot, signal);
  }
  bench.direct_apply_all();
  for (int cycle = 0; cycle < 300000 * kRunScale; ++cycle) bench.step(true);
  bench.drain();
  std::printf("random: %llu tokens checked, %llu used the estimate\n", static_cast<unsigned long long>(bench.checked()),
              static_cast<unsigned long long>(bench.estimates_used()));
  return (bench.estimates_used() == 0 ? 1 : 0) + bench.float_llr_report();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const Setup psk[8] = {{1, 3.0, 1.0, 2.7},  {1, 6.0, 1.0, 2.7}, {1, 10.0, 1.0, 2.7},  {1, 15.0, 1.0, 2.7},
                        {1, 3.0, 0.5, 2.7},  {0, 8.0, 2.0, 2.7}, {1, 12.0, 0.25, 2.7}, {1, 20.0, 1.0, 2.7}};
  const Setup points[8] = {{2, 6.0, 1.0, 2.7},   {2, 12.0, 0.5, 2.7},  {2, 18.0, 1.5, 2.7},  {3, 10.0, 1.0, 2.57},
                           {3, 14.0, 1.0, 3.15}, {3, 18.0, 0.5, 2.85}, {3, 12.0, 1.5, 5.0},  {3, 20.0, 1.0, 7.5}};
  int failures = run_estimator("estimator", 11, psk, 1.0, true);
  failures += run_estimator("points", 12, points, 1.0, true);
  failures += run_hard();
  failures += run_random(21);
  failures += run_random(22);
  if (failures != 0) {
    std::printf("FAIL: %d checks\n", failures);
    return 1;
  }
  std::printf("PASS unit-demap\n");
  return 0;
}
