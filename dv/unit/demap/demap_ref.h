#ifndef DEMAP_REF_H
#define DEMAP_REF_H

#include <algorithm>
#include <cstdint>
#include <vector>

// demapper reference, written from doc/datapath/demap.rst
namespace demap_ref {

inline uint64_t isqrt(uint64_t value) {
  uint64_t root = 0;
  uint64_t bit = 1ull << 62;
  while (bit > value) bit >>= 2;
  while (bit != 0) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

inline int bitlen(uint64_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

inline uint64_t recip(uint64_t divisor) { return ((1ull << 31) - 1) / divisor; }

struct Output {
  uint32_t llr;
  uint32_t hard;
  uint32_t mod;
};

class DemapRef {
 public:
  struct Carrier {
    uint64_t m2 = 0;
    uint64_t m4 = 0;
    uint32_t count = 0;
    uint32_t hold_gain = 0;
    uint32_t hold_exp = 0;
    uint32_t esn0 = 0;
    uint32_t hold_amp = 0;
    uint32_t hold_pairs = 0;
    uint32_t mod = 1;
    uint64_t apsk = 0;
  };

  explicit DemapRef(int num_carriers) : carriers_(num_carriers) {}

  const Carrier& carrier(int slot) const { return carriers_[slot]; }

  void direct_apply(int slot, uint32_t cfg, uint64_t apsk) {
    Carrier& state = carriers_[slot];
    uint32_t mod = (cfg >> 1) & 3;
    if (mod != state.mod || apsk != state.apsk) state.count = 0;
    state.mod = mod;
    state.apsk = apsk;
  }

  static uint32_t sat6(int64_t value) {
    if (value > 31) value = 31;
    if (value < -32) value = -32;
    return static_cast<uint32_t>(value) & 0x3F;
  }

  Output process(int slot, int16_t z_i, int16_t z_q, bool first, bool apply, uint32_t shadow_cfg,
                 uint64_t shadow_apsk, uint32_t est, uint32_t llr_scale) {
    Carrier& state = carriers_[slot];
    uint32_t shadow_mod = (shadow_cfg >> 1) & 3;
    bool restart = first || (apply && (shadow_mod != state.mod || shadow_apsk != state.apsk));
    if (apply) {
      state.mod = shadow_mod;
      state.apsk = shadow_apsk;
    }
    uint32_t shift = est & 0xF;
    uint32_t floor_shift = (est >> 4) & 0xF;
    uint64_t m2_min = (est >> 8) & 0xFFFF;

    // averages as read, then the update
    uint64_t n = restart ? 0 : state.count;
    uint64_t m2 = state.m2;
    uint64_t m4 = state.m4;
    uint64_t energy = static_cast<uint64_t>(int64_t(z_i) * z_i + int64_t(z_q) * z_q);
    uint64_t p2 = std::min<uint64_t>(energy >> 14, (1u << 17) - 1);
    uint64_t p4 = p2 * p2;
    int weight = std::min<int>(bitlen(n), shift);
    auto rounded_step = [weight](int64_t difference) {
      return weight == 0 ? difference : (difference + (int64_t(1) << (weight - 1))) >> weight;
    };
    state.m2 = static_cast<uint64_t>(int64_t(m2) + rounded_step(int64_t(256 * p2) - int64_t(m2)));
    state.m4 = static_cast<uint64_t>(int64_t(m4) + rounded_step(int64_t(16 * p4) - int64_t(m4)));
    state.count = static_cast<uint32_t>(std::min<uint64_t>(n + 1, 32767));

    // scale
    int j = 13;
    while (j > 0 && (static_cast<unsigned __int128>(m2) << (2 * j)) >= (static_cast<unsigned __int128>(1) << 26)) --j;
    uint64_t mantissa = static_cast<uint64_t>((static_cast<unsigned __int128>(m2) << (2 * j)) >> 11);
    unsigned __int128 x_wide = (static_cast<unsigned __int128>(m4) << (4 * j)) >> 10;
    uint64_t x = x_wide > ((1u << 31) - 1) ? ((1u << 31) - 1) : static_cast<uint64_t>(x_wide);
    int64_t radicand_signed = int64_t(2 * mantissa * mantissa) - int64_t(x);
    uint64_t radicand_psk = radicand_signed < 0 ? 0 : static_cast<uint64_t>(radicand_signed);
    uint64_t ka_factor = state.mod == 3 ? ((state.apsk >> 32) & 0xFFFF) : 16384;
    uint64_t radicand = std::min<uint64_t>((radicand_psk * ka_factor) >> 14, 0xFFFFFFFFull);
    uint64_t signal = isqrt(radicand);
    int64_t noise_floor = std::max<int64_t>(mantissa >> floor_shift, 1);
    int64_t noise = std::max<int64_t>(int64_t(mantissa) - int64_t(signal), noise_floor);
    int exponent = 1;
    while ((noise << exponent) < (1 << 15)) ++exponent;
    uint64_t reciprocal = recip(static_cast<uint64_t>(noise) << exponent);
    uint64_t amplitude = isqrt(signal << 15);
    uint32_t gain = static_cast<uint32_t>((amplitude * reciprocal) >> 14);
    uint32_t gain_exp = static_cast<uint32_t>(j + exponent);
    uint32_t esn0 = static_cast<uint32_t>(std::min<uint64_t>((signal * reciprocal) >> (23 - exponent), 65535));
    bool use = n >= 64 && m2 >= 256 * m2_min;
    last_use_ = use;

    if (first) {
      state.hold_gain = 163840;
      state.hold_exp = 6;
      state.esn0 = 2560;
      state.hold_amp = 16384;
      state.hold_pairs = 2;
    }
    if (use) {
      state.hold_gain = gain;
      state.hold_exp = gain_exp;
      state.esn0 = esn0;
      state.hold_amp = static_cast<uint32_t>(amplitude);
      state.hold_pairs = static_cast<uint32_t>(j);
    }

    // llrs
    uint64_t constant = state.mod == 0 ? 65536 : (state.mod == 1 ? 46341 : 32768);
    uint64_t scale = llr_scale & 0xFFFF;
    uint64_t factor = ((constant * scale) >> 14) * state.hold_gain;
    int excess = std::max(bitlen(factor) - 18, 0);
    int64_t factor_mantissa = static_cast<int64_t>(factor >> excess);
    int total_shift = 41 - excess - static_cast<int>(state.hold_exp);
    auto llr_of = [&](int64_t component) -> uint32_t {
      int64_t product = component * factor_mantissa;
      int64_t value;
      if (total_shift <= 0) {
        value = product * (int64_t(1) << -total_shift);
      } else {
        value = (product + (int64_t(1) << (total_shift - 1))) >> total_shift;
      }
      return sat6(value);
    };
    Output out;
    out.mod = state.mod;
    if (state.mod == 0) {
      out.llr = llr_of(z_i);
      out.hard = z_i < 0 ? 1 : 0;
    } else if (state.mod == 1) {
      out.llr = llr_of(z_i) | (llr_of(z_q) << 6);
      out.hard = (z_i < 0 ? 1 : 0) | (z_q < 0 ? 2 : 0);
    } else {
      Points points = state.mod == 2 ? psk8(z_i, z_q) : apsk16(z_i, z_q, state.apsk, state.hold_amp, state.hold_pairs);
      int bits = state.mod == 2 ? 3 : 4;
      out.llr = 0;
      out.hard = 0;
      for (int bit = 0; bit < bits; ++bit) {
        out.llr |= llr_of(points.coef[bit]) << (6 * bit);
        out.hard |= (points.delta[bit] < 0 ? 1u : 0u) << bit;
      }
    }
    last_coef_ = state.mod >= 2 ? last_points_ : Points{};
    return out;
  }

  // differences D_b in quarter LSB and the coefficients c_b
  struct Points {
    int64_t delta[4] = {0, 0, 0, 0};
    int64_t coef[4] = {0, 0, 0, 0};
  };

  static constexpr int64_t kCos45 = 46341;
  static constexpr int64_t kCos15 = 63303;
  static constexpr int64_t kSin15 = 16962;

  // floor division by 2^shift of a signed value
  static int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

  static int64_t rnd(int64_t delta) {
    int64_t rounded = floor_shift(delta + 2, 2);
    return std::min<int64_t>(std::max<int64_t>(rounded, -(int64_t(1) << 17)), (int64_t(1) << 17) - 1);
  }

  static int64_t max4(int64_t a, int64_t b, int64_t c, int64_t d) { return std::max(std::max(a, b), std::max(c, d)); }

  Points finish(Points points, int bits) {
    for (int bit = 0; bit < bits; ++bit) points.coef[bit] = rnd(points.delta[bit]);
    last_points_ = points;
    return points;
  }

  Points psk8(int64_t z_i, int64_t z_q) {
    int64_t i = 4 * z_i;
    int64_t q = 4 * z_q;
    int64_t u = floor_shift((z_i + z_q) * kCos45, 14);
    int64_t v = floor_shift((z_q - z_i) * kCos45, 14);
    Points points;
    points.delta[0] = max4(i, u, -i, -u) - max4(q, v, -q, -v);
    points.delta[1] = max4(i, u, q, -v) - max4(v, -i, -u, -q);
    points.delta[2] = max4(u, q, v, -i) - max4(i, -u, -q, -v);
    return finish(points, 3);
  }

  Points apsk16(int64_t z_i, int64_t z_q, uint64_t apsk, uint32_t amp, uint32_t pairs) {
    int64_t x = z_i < 0 ? -z_i : z_i;
    int64_t y = z_q < 0 ? -z_q : z_q;
    int64_t r1 = static_cast<int64_t>(apsk & 0xFFFF);
    int64_t r2 = static_cast<int64_t>((apsk >> 16) & 0xFFFF);
    int64_t pa[3] = {floor_shift((x + y) * kCos45, 15), floor_shift(x * kCos15 + y * kSin15, 15),
                     floor_shift(x * kSin15 + y * kCos15, 15)};
    int64_t pb[3] = {floor_shift((y - x) * kCos45, 15), floor_shift(y * kSin15 - x * kCos15, 15),
                     floor_shift(y * kCos15 - x * kSin15, 15)};
    int64_t pg[3] = {floor_shift((x - y) * kCos45, 15), floor_shift(x * kCos15 - y * kSin15, 15),
                     floor_shift(x * kSin15 - y * kCos15, 15)};
    int64_t square1 = (r1 * r1) >> 14;
    int64_t square2 = (r2 * r2) >> 14;
    int64_t term1 = (int64_t(amp) * square1) >> (12 + pairs);
    int64_t term2 = (int64_t(amp) * square2) >> (12 + pairs);
    const int projection[4] = {0, 1, 2, 0};
    int64_t alpha[4];
    int64_t beta[4];
    int64_t gamma[4];
    for (int k = 0; k < 4; ++k) {
      int64_t radius = k == 3 ? r1 : r2;
      int64_t term = k == 3 ? term1 : term2;
      int n = projection[k];
      alpha[k] = floor_shift(radius * pa[n], 13) - term;
      beta[k] = floor_shift(radius * pb[n], 13) - term;
      gamma[k] = floor_shift(radius * pg[n], 13) - term;
    }
    int64_t best_alpha = max4(alpha[0], alpha[1], alpha[2], alpha[3]);
    int64_t best_beta = max4(beta[0], beta[1], beta[2], beta[3]);
    int64_t best_gamma = max4(gamma[0], gamma[1], gamma[2], gamma[3]);
    Points points;
    points.delta[0] = std::max(alpha[0], alpha[1]) - std::max(alpha[2], alpha[3]);
    points.delta[1] = std::max(alpha[0], alpha[2]) - std::max(alpha[1], alpha[3]);
    points.delta[2] = (z_i < 0 ? -1 : 1) * (best_alpha - best_beta);
    points.delta[3] = (z_q < 0 ? -1 : 1) * (best_alpha - best_gamma);
    return finish(points, 4);
  }

  const Points& last_points() const { return last_coef_; }

  bool last_use() const { return last_use_; }

 private:
  std::vector<Carrier> carriers_;
  bool last_use_ = false;
  Points last_points_;
  Points last_coef_;
};

}  // namespace demap_ref

#endif
