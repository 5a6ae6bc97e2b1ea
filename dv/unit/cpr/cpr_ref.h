#ifndef CPR_REF_H
#define CPR_REF_H

#include <cmath>
#include <cstdint>
#include <vector>

// carrier loop reference, written from doc/datapath/cpr.rst
class CprRef {
 public:
  struct Output {
    int16_t z_i;
    int16_t z_q;
    bool clock;
  };

  struct Carrier {
    uint32_t phase = 0;
    uint32_t freq = 0;
    int32_t metric = 0;
    bool lock = false;
    uint32_t mod = 1;
    uint32_t cloop = 0;
    uint32_t cacq = 0;
  };

  CprRef(int num_carriers, uint32_t cloop_reset, uint32_t cacq_reset) : carriers_(num_carriers) {
    for (auto& carrier : carriers_) {
      carrier.cloop = cloop_reset;
      carrier.cacq = cacq_reset;
    }
    for (int index = 0; index < 1024; ++index) {
      table_[index] = static_cast<int>(std::floor(32767.0 * std::sin(2.0 * M_PI * (index + 0.5) / 4096.0) + 0.5));
    }
  }

  void load(int slot, uint32_t cfg, uint32_t cloop, uint32_t cacq) {
    carriers_[slot].mod = (cfg >> 1) & 3;
    carriers_[slot].cloop = cloop;
    carriers_[slot].cacq = cacq;
  }

  const Carrier& carrier(int slot) const { return carriers_[slot]; }

  static int16_t sat16(int64_t value) {
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return static_cast<int16_t>(value);
  }

  Output process(int slot, int16_t x_i, int16_t x_q, bool first, uint32_t clock_reg) {
    Carrier& state = carriers_[slot];
    if (first) {
      state.phase = 0;
      state.freq = 0;
      state.metric = 0;
      state.lock = false;
    }

    // derotation
    uint32_t index = state.phase >> 20;
    uint32_t quadrant = index >> 10;
    uint32_t offset = index & 1023;
    int64_t sine = 0;
    int64_t cosine = 0;
    switch (quadrant) {
      case 0: sine = table_[offset]; cosine = table_[1023 - offset]; break;
      case 1: sine = table_[1023 - offset]; cosine = -table_[offset]; break;
      case 2: sine = -table_[offset]; cosine = -table_[1023 - offset]; break;
      default: sine = -table_[1023 - offset]; cosine = table_[offset]; break;
    }
    int64_t sum_i = x_i * cosine + x_q * sine;
    int64_t sum_q = x_q * cosine - x_i * sine;
    Output out;
    out.z_i = sat16((sum_i + 16384) >> 15);
    out.z_q = sat16((sum_q + 16384) >> 15);

    // detector
    int64_t sign_i = out.z_i < 0 ? -1 : 1;
    int64_t sign_q = out.z_q < 0 ? -1 : 1;
    int64_t error = 0;
    if (state.mod == 1) {
      error = out.z_q * sign_i - out.z_i * sign_q;
    } else if (state.mod == 0) {
      error = out.z_q * sign_i;
    }

    // loop filter
    int64_t kp_mant = state.cloop & 0xFF;
    int kp_shift = (state.cloop >> 8) & 0x1F;
    int64_t ki_mant = (state.cloop >> 16) & 0xFF;
    int ki_shift = (state.cloop >> 24) & 0x1F;
    uint32_t term_p = static_cast<uint32_t>((error * kp_mant * 256) >> kp_shift);
    uint32_t term_i = static_cast<uint32_t>((error * ki_mant * 256) >> ki_shift);
    state.freq += term_i;
    state.phase += term_p + state.freq;

    // lock
    int64_t abs_i = std::abs(static_cast<int64_t>(out.z_i));
    int64_t abs_q = std::abs(static_cast<int64_t>(out.z_q));
    bool vote = false;
    if (state.mod == 1) {
      vote = 128 * std::min(abs_i, abs_q) >= 53 * std::max(abs_i, abs_q);
    } else if (state.mod == 0) {
      vote = abs_i >= abs_q;
    }
    int average = (clock_reg >> 16) & 0xF;
    int32_t on_level = static_cast<int32_t>(clock_reg & 0xFF) * 256;
    int32_t off_level = static_cast<int32_t>((clock_reg >> 8) & 0xFF) * 256;
    state.metric = state.metric - (state.metric >> average) + ((vote ? 65536 : -65536) >> average);
    state.lock = state.lock ? state.metric >= off_level : state.metric >= on_level;
    out.clock = state.lock;
    return out;
  }

 private:
  std::vector<Carrier> carriers_;
  int table_[1024];
};

#endif
