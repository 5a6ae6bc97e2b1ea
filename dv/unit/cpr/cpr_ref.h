#ifndef CPR_REF_H
#define CPR_REF_H

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

// carrier loop reference, written from doc/datapath/cpr.rst
class CprRef {
 public:
  static constexpr int kKpBoost = 2;
  static constexpr int kKiBoost = 4;
  static constexpr int kInnerShift = 3;
  static constexpr int kTrackShift = 2;
  static constexpr int64_t kWeakPower = 1048576;

  struct Output {
    int16_t z_i;
    int16_t z_q;
    bool clock;
  };

  struct Carrier {
    uint32_t phase = 0;
    uint32_t freq = 0;
    int64_t metric = 0;
    bool lock = false;
    bool acq = false;
    int64_t count = 0;
    int64_t prev_i = 0;
    int64_t prev_q = 0;
    int64_t w_i = 0;
    int64_t w_q = 0;
    uint32_t mod = 1;
    uint32_t cloop = 0;
    uint32_t cacq = 0;
    int64_t ring_sum = 0;
  };

  CprRef(int num_carriers, uint32_t cloop_reset, uint32_t cacq_reset, uint64_t apsk_reset)
      : carriers_(num_carriers) {
    for (auto& carrier : carriers_) {
      carrier.cloop = cloop_reset;
      carrier.cacq = cacq_reset;
      carrier.ring_sum = ring_sum(apsk_reset);
    }
    for (int index = 0; index < 1024; ++index) {
      table_[index] = static_cast<int>(std::floor(32767.0 * std::sin(2.0 * M_PI * (index + 0.5) / 4096.0) + 0.5));
    }
  }

  // R1 in APSK[15:0], R2 in APSK[31:16]
  static int64_t ring_sum(uint64_t apsk) { return static_cast<int64_t>(apsk & 0xFFFF) + ((apsk >> 16) & 0xFFFF); }

  void load(int slot, uint32_t cfg, uint32_t cloop, uint32_t cacq, uint64_t apsk) {
    carriers_[slot].mod = (cfg >> 1) & 3;
    carriers_[slot].cloop = cloop;
    carriers_[slot].cacq = cacq;
    carriers_[slot].ring_sum = ring_sum(apsk);
  }

  const Carrier& carrier(int slot) const { return carriers_[slot]; }
  uint64_t saturated() const { return saturated_; }

  static int64_t sat(int64_t value, int width) {
    const int64_t high = (int64_t{1} << (width - 1)) - 1;
    const int64_t low = -(int64_t{1} << (width - 1));
    return std::min(std::max(value, low), high);
  }

  // arithmetic shift right, rounding towards minus infinity
  static int64_t floor_shift(int64_t value, int shift) {
    if (shift >= 63) return value < 0 ? -1 : 0;
    return value >> shift;
  }

  static uint32_t wrap32(int64_t value) { return static_cast<uint32_t>(static_cast<uint64_t>(value)); }

  static uint32_t loop_term(int64_t error, int64_t mantissa, int shift, int offset) {
    return wrap32(floor_shift(error * mantissa * (int64_t{1} << offset), shift));
  }

  // differential product against the nearest point of the modulation's sector grid
  static int64_t fold(int mod, int64_t w_i, int64_t w_q) {
    const int64_t sign_i = w_i < 0 ? -1 : 1;
    const int64_t sign_q = w_q < 0 ? -1 : 1;
    const int64_t abs_i = sign_i * w_i;
    const int64_t abs_q = sign_q * w_q;
    const int64_t high = std::max(abs_i, abs_q);
    const int64_t low = std::min(abs_i, abs_q);
    const bool i_dominant = abs_i >= abs_q;
    auto sector = [&](int64_t k) { return 256 * low >= k * high; };
    int64_t c = i_dominant || mod == 0 ? 16384 : 0;
    int64_t s = i_dominant || mod == 0 ? 0 : 16384;
    if (mod == 2 && sector(106)) {
      c = 11585;
      s = 11585;
    } else if (mod == 3 && sector(69)) {
      c = i_dominant ? 14189 : 8192;
      s = i_dominant ? 8192 : 14189;
    }
    return sat(floor_shift(sign_i * sign_q * (abs_q * c - abs_i * s), 14), 18);
  }

  Output process(int slot, int16_t x_i, int16_t x_q, bool first, uint32_t clock_reg) {
    Carrier& state = carriers_[slot];
    const uint32_t fll_mant = state.cacq & 0xFF;
    const int fll_shift = (state.cacq >> 8) & 0x1F;
    const int dwell = (state.cacq >> 16) & 0xF;
    const int loss = (state.cacq >> 20) & 0xF;
    if (first) {
      state.phase = 0;
      state.freq = 0;
      state.metric = 0;
      state.lock = false;
      state.acq = true;
      state.count = 0;
      state.prev_i = 0;
      state.prev_q = 0;
      state.w_i = 0;
      state.w_q = 0;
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
    out.z_i = static_cast<int16_t>(sat(floor_shift(sum_i + 16384, 15), 16));
    out.z_q = static_cast<int16_t>(sat(floor_shift(sum_q + 16384, 15), 16));

    // folded symbol and sector tests
    const int64_t sign_i = out.z_i < 0 ? -1 : 1;
    const int64_t sign_q = out.z_q < 0 ? -1 : 1;
    const int64_t abs_i = std::abs(static_cast<int64_t>(out.z_i));
    const int64_t abs_q = std::abs(static_cast<int64_t>(out.z_q));
    const int64_t high = std::max(abs_i, abs_q);
    const int64_t low = std::min(abs_i, abs_q);
    const bool i_dominant = abs_i >= abs_q;
    auto sector = [&](int64_t k) { return 256 * low >= k * high; };
    const int64_t power = static_cast<int64_t>(out.z_i) * out.z_i + static_cast<int64_t>(out.z_q) * out.z_q;
    const bool outer = 16 * power >= state.ring_sum * state.ring_sum;

    // decision magnitudes and vote
    int64_t c = 0;
    int64_t s = 0;
    bool vote = false;
    bool detect = true;
    const bool weak = power < kWeakPower;
    switch (state.mod) {
      case 0:
        c = 16384;
        s = 0;
        vote = i_dominant;
        break;
      case 1:
        c = 16384;
        s = 16384;
        vote = sector(106);
        break;
      case 2:
        if (sector(106)) {
          c = 11585;
          s = 11585;
        } else if (i_dominant) {
          c = 16384;
        } else {
          s = 16384;
        }
        vote = !sector(51) || sector(171);
        break;
      default:
        if (!outer) {
          c = 11585;
          s = 11585;
          vote = sector(106);
          detect = false;
        } else {
          if (sector(148)) {
            c = 11585;
            s = 11585;
          } else if (i_dominant) {
            c = 15826;
            s = 4240;
          } else {
            c = 4240;
            s = 15826;
          }
          vote = (sector(34) && !sector(106)) || sector(196);
        }
        break;
    }

    if (weak) vote = false;

    // stripped symbol and phase error
    const int64_t strip_i = floor_shift(abs_i * c + abs_q * s, 14);
    const int64_t strip_q = floor_shift(sign_i * sign_q * (abs_q * c - abs_i * s), 14);
    const int64_t inner = strip_q * (int64_t{1} << (state.acq ? kInnerShift : kTrackShift));
    if (!weak && !detect && inner != sat(inner, 18)) ++saturated_;
    const int64_t error = weak ? 0 : (detect ? strip_q : sat(inner, 18));
    const bool fd_use = detect && !weak;
    const int64_t y_i = fd_use ? strip_i : 0;
    const int64_t y_q = fd_use ? strip_q : 0;

    // differential product for the next symbol, detector on the stored one
    const int64_t w_i_next = sat(floor_shift(y_i * state.prev_i, 16) + floor_shift(y_q * state.prev_q, 16), 18);
    const int64_t w_q_next = sat(floor_shift(y_q * state.prev_i, 16) - floor_shift(y_i * state.prev_q, 16), 18);
    const int64_t fd = fold(state.mod, state.w_i, state.w_q);
    uint32_t freq_start = state.freq;
    if (state.acq && !state.lock) {
      const int64_t limit = int64_t{1} << 27;
      const int64_t sum = static_cast<int32_t>(state.freq) + floor_shift(fd * fll_mant * 4096, fll_shift);
      freq_start = wrap32(std::min(std::max(sum, -limit), limit - 1));
    }

    // loop filter
    int64_t kp_mant = state.cloop & 0xFF;
    int kp_shift = (state.cloop >> 8) & 0x1F;
    int64_t ki_mant = (state.cloop >> 16) & 0xFF;
    int ki_shift = (state.cloop >> 24) & 0x1F;
    if (state.acq) {
      // wide while unlocked, half the boost once locked
      const int halve = state.lock ? 1 : 0;
      kp_shift = std::max(kp_shift - (kKpBoost >> halve), 0);
      ki_shift = std::max(ki_shift - (kKiBoost >> halve), 0);
    }
    uint32_t term_p = loop_term(error, kp_mant, kp_shift, 8);
    uint32_t term_i = loop_term(error, ki_mant, ki_shift, 8);
    state.freq = freq_start + term_i;
    state.phase += term_p + state.freq;

    // lock
    int average = (clock_reg >> 16) & 0xF;
    int64_t on_level = static_cast<int64_t>(clock_reg & 0xFF) * 256;
    int64_t off_level = static_cast<int64_t>((clock_reg >> 8) & 0xFF) * 256;
    state.metric = state.metric - floor_shift(state.metric, average) +
                   floor_shift(vote ? 65536 : -65536, average);
    state.lock = state.lock ? state.metric >= off_level : state.metric >= on_level;

    // acquisition
    if (fll_mant == 0) {
      state.acq = false;
      state.count = 0;
    } else if (state.acq) {
      state.count = state.lock ? state.count + 1 : 0;
      if (state.count == (int64_t{1} << dwell)) {
        state.acq = false;
        state.count = 0;
      }
    } else {
      state.count = state.lock ? 0 : state.count + 1;
      if (state.count == (int64_t{1} << loss)) {
        state.acq = true;
        state.count = 0;
      }
    }

    state.prev_i = y_i;
    state.prev_q = y_q;
    state.w_i = w_i_next;
    state.w_q = w_q_next;
    out.clock = state.lock && !state.acq;
    return out;
  }

 private:
  uint64_t saturated_ = 0;
  std::vector<Carrier> carriers_;
  int table_[1024];
};

#endif
