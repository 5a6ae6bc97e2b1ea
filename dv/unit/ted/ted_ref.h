#ifndef TED_REF_H
#define TED_REF_H

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

// reference of doc/datapath/ted.rst, arithmetic in wide integers
namespace ted_ref {

typedef __int128 wide;

static inline int64_t floor_pow2(wide value, int shift) {
  wide divisor = (wide)1 << shift;
  wide quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return (int64_t)quotient;
}

static inline int64_t clip(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

static inline int64_t sat(int64_t value, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  return clip(value, -high - 1, high);
}

// normalizers of doc/datapath/ted.rst
const int kModePlus1 = 0;
const int kModeZero = 1;
const int kModeMinus1 = 2;

static inline int mode_of(uint32_t cfg) {
  int field = (cfg >> 3) & 3;
  return field == 3 ? kModePlus1 : field;
}

static inline int64_t floor_shift(int64_t value, int shift) { return floor_pow2(value, shift); }

// mu = 0: fold, fill shift, 16 vectoring iterations with the matching rotation
static inline void norm_cordic(int i, int q, int& out_i, int& out_q) {
  if (i == 0 && q == 0) {
    out_i = 0;
    out_q = 0;
    return;
  }
  const int64_t kStart = 5094007;
  bool fold = i < 0;
  int64_t a = fold ? -(int64_t)i : i;
  int64_t b = fold ? -(int64_t)q : q;
  int shift = 0;
  for (int candidate = 0; candidate <= 16; ++candidate) {
    int64_t scaled_a = a << candidate;
    int64_t scaled_b = b << candidate;
    if (scaled_a < (1 << 16) && scaled_b >= -(1 << 16) && scaled_b < (1 << 16)) shift = candidate;
  }
  int64_t x = a << (shift + 6);
  int64_t y = b << (shift + 6);
  int64_t p = fold ? -kStart : kStart;
  int64_t r = 0;
  for (int k = 0; k < 16; ++k) {
    int64_t s = y >= 0 ? 1 : -1;
    int64_t x_next = x + s * floor_shift(y, k);
    int64_t y_next = y - s * floor_shift(x, k);
    int64_t p_next = p - s * floor_shift(r, k);
    int64_t r_next = r + s * floor_shift(p, k);
    x = x_next;
    y = y_next;
    p = p_next;
    r = r_next;
  }
  out_i = (int)floor_shift(p + 512, 10);
  out_q = (int)floor_shift(r + 512, 10);
}

// mu = -1: clamp, table seed, one newton-raphson step, product and scale
static inline void norm_recip(int i, int q, uint32_t rho_min, int& out_i, int& out_q) {
  if (i == 0 && q == 0) {
    out_i = 0;
    out_q = 0;
    return;
  }
  uint64_t power = (uint64_t)((int64_t)i * i + (int64_t)q * q);
  uint64_t clamp = (uint64_t)(rho_min & 0xffff) << 12;
  uint64_t d = power > clamp ? power : clamp;
  int z = 0;
  while (((d << z) & 0x80000000ull) == 0) ++z;
  uint64_t m_full = d << z;
  int64_t j = (int64_t)(m_full >> 23) - 256;
  int64_t t = ((int64_t)1 << 27) + 513 + 2 * j;
  int64_t seed = t / (1026 + 4 * j);
  int64_t m = (int64_t)(m_full >> 14);
  int64_t c = ((int64_t)1 << 18) - floor_pow2((wide)m * seed, 17);
  int64_t r = floor_pow2((wide)seed * c, 17);
  auto scale = [&](int x) {
    wide value = ((wide)x * r) << z;
    return (int)sat(floor_pow2(value + ((wide)1 << 21), 22), 16);
  };
  out_i = scale(i);
  out_q = scale(q);
}

static inline void normalize(int mode, int i, int q, uint32_t rho_min, int& out_i, int& out_q) {
  if (mode == kModeZero) {
    norm_cordic(i, q, out_i, out_q);
  } else if (mode == kModeMinus1) {
    norm_recip(i, q, rho_min, out_i, out_q);
  } else {
    out_i = i;
    out_q = q;
  }
}

static inline int u_shift(int mode) { return mode == kModeZero ? 15 : (mode == kModeMinus1 ? 16 : 13); }

struct Gains {
  int kp_mant = 0;
  int kp_shift = 0;
  int ki_mant = 0;
  int ki_shift = 0;
  int64_t tpull = 0;
  int64_t ratio = 0;
  bool hop_en = false;

  void load(uint32_t tloop, uint32_t tpull_reg, uint32_t step) {
    kp_mant = tloop & 0xff;
    kp_shift = (tloop >> 8) & 0x1f;
    ki_mant = (tloop >> 16) & 0xff;
    ki_shift = (tloop >> 24) & 0x1f;
    hop_en = (tloop >> 31) & 1;
    tpull = tpull_reg & 0xffffff;
    ratio = ((int64_t)step + (1 << 22)) >> 23;
  }
};

struct LockConfig {
  int on = 0;
  int off = 0;
  int avg = 0;

  void load(uint32_t reg) {
    on = reg & 0xff;
    off = (reg >> 8) & 0xff;
    avg = (reg >> 16) & 0xf;
  }
};

struct Carrier {
  int mid_i = 0;
  int mid_q = 0;
  int prev_i = 0;
  int prev_q = 0;
  int64_t integ = 0;
  int64_t sp = 0;
  int64_t sa = 0;
  int64_t age = 0;
  bool lock = false;
  int64_t href = 0;
  int64_t hsum = 0;
  int64_t hdif = 0;
  int64_t hpos = 0;
  int64_t hop_left = 0;
  bool pending_first = false;
  Gains active;
  int mode = kModePlus1;
};

struct Symbol {
  bool first;
  int mode;
  int norm_i;
  int norm_q;
  int u;
  int64_t corr;
  int64_t integ;
  bool lock;
  bool u_saturated;
  bool prop_saturated;
  bool inc_saturated;
  bool corr_saturated;
  bool integ_clipped;
  bool hop_start;
  bool hop;
  bool hop_window_locked;
  bool hop_disabled;
};

class Model {
 public:
  explicit Model(int num_carriers, uint32_t tloop_reset, uint32_t tpull_reset, uint32_t step_reset)
      : carriers_(num_carriers) {
    for (Carrier& carrier : carriers_) carrier.active.load(tloop_reset, tpull_reset, step_reset);
  }

  Carrier& carrier(int index) { return carriers_[index]; }

  void direct_apply(int index, uint32_t tloop, uint32_t tpull, uint32_t cfg, uint32_t step) {
    Carrier& c = carriers_[index];
    c.active.load(tloop, tpull, step);
    c.mode = mode_of(cfg);
    c.lock = false;
    c.pending_first = false;
  }

  void mid(int index, bool first, int i, int q) {
    Carrier& c = carriers_[index];
    c.mid_i = i;
    c.mid_q = q;
    c.pending_first = first;
  }

  Symbol ontime(int index, bool first, bool apply, int i, int q, uint32_t shadow_tloop,
                uint32_t shadow_tpull, uint32_t shadow_cfg, uint32_t shadow_step, uint32_t rho_min,
                const LockConfig& lock_config) {
    Carrier& c = carriers_[index];
    Symbol out;
    bool start = first || c.pending_first;
    c.pending_first = false;
    if (apply) {
      c.active.load(shadow_tloop, shadow_tpull, shadow_step);
      c.mode = mode_of(shadow_cfg);
    }
    const Gains& g = c.active;

    int mid_i = first ? 0 : c.mid_i;
    int mid_q = first ? 0 : c.mid_q;

    // detector
    int norm_i = 0;
    int norm_q = 0;
    normalize(c.mode, i, q, rho_min, norm_i, norm_q);
    int64_t d_i = start ? 0 : (int64_t)c.prev_i - norm_i;
    int64_t d_q = start ? 0 : (int64_t)c.prev_q - norm_q;
    c.prev_i = norm_i;
    c.prev_q = norm_q;
    int shift = u_shift(c.mode);
    int64_t u_raw = floor_pow2((wide)(d_i * mid_i + d_q * mid_q) + ((wide)1 << (shift - 1)), shift);
    int64_t u = sat(u_raw, 18);

    // half-symbol hop
    bool lock_before = start ? false : c.lock;
    int64_t href = start ? 0 : c.href;
    int64_t hsum = start ? 0 : c.hsum;
    int64_t hdif = start ? 0 : c.hdif;
    int64_t hpos = start ? 0 : c.hpos;
    int64_t hop_left = start ? 0 : c.hop_left;
    int64_t vp_hop = floor_pow2((int64_t)i * i + (int64_t)q * q, 16);
    int64_t vm = floor_pow2((int64_t)mid_i * mid_i + (int64_t)mid_q * mid_q, 16);
    int64_t don = std::min<int64_t>(std::llabs(vp_hop - href), 65535);
    int64_t dmid = std::min<int64_t>(std::llabs(vm - href), 65535);
    int64_t window_sum = hsum + vp_hop;
    int64_t window_diff = hdif + don - dmid;
    c.hpos = (hpos + 1) % 256;
    bool window_end = c.hpos == 0;
    bool hop_wanted = window_end && !lock_before && href >= 8 && window_diff > href * 16;
    bool hop_start = hop_wanted && g.hop_en;
    c.href = window_end ? floor_pow2(window_sum, 8) : href;
    c.hsum = window_end ? 0 : window_sum;
    c.hdif = window_end ? 0 : window_diff;
    c.hop_left = hop_start ? 7 : std::max<int64_t>(hop_left - 1, 0);
    bool hop = hop_start || hop_left > 0;
    out.hop_start = hop_start;
    out.hop = hop;
    out.hop_window_locked = window_end && lock_before;
    out.hop_disabled = hop_wanted && !g.hop_en;

    // loop filter
    int64_t ap = u * (g.kp_mant * g.ratio);
    int64_t ai = u * (g.ki_mant * g.ratio);
    int64_t prop_raw = floor_pow2((wide)ap << 31, 30 + g.kp_shift);
    int64_t prop = sat(prop_raw, 32);
    int64_t inc_raw = floor_pow2(((wide)ai << 31) + ((wide)1 << (24 + g.ki_shift)), 25 + g.ki_shift);
    int64_t inc = sat(inc_raw, 31);
    int64_t integ = start ? 0 : c.integ;
    int64_t corr_raw = prop + floor_pow2(integ, 5) + (hop ? g.ratio << 19 : 0);
    int64_t corr = sat(corr_raw, 32);
    int64_t limit = g.tpull * 32;
    c.integ = clip(integ + inc, -limit, limit);
    out.u_saturated = u != u_raw;
    out.prop_saturated = prop != prop_raw;
    out.inc_saturated = inc != inc_raw;
    out.corr_saturated = corr != corr_raw;
    out.integ_clipped = c.integ != integ + inc;

    // lock detector
    int64_t vp = floor_pow2((int64_t)i * i + (int64_t)q * q, 16);
    int64_t sp = start ? 0 : c.sp;
    int64_t sa = start ? 0 : c.sa;
    int64_t age = start ? 0 : c.age;
    bool lock = start ? false : c.lock;
    int avg = lock_config.avg;
    int64_t mean = std::min<int64_t>(floor_pow2(sp, avg), (1 << 17) - 1);
    int64_t dev = std::min<int64_t>(std::llabs(vp - mean), 65535);
    c.sp = sp - floor_pow2(sp, avg) + vp;
    c.sa = sa - floor_pow2(sa, avg) + dev;
    c.age = age + 1 > 65535 ? 65535 : age + 1;
    bool powered = c.sp >= ((int64_t)1 << (avg + 3));
    bool rise = c.age >= (1 << avg) && powered && (wide)256 * c.sa <= (wide)lock_config.on * c.sp;
    bool fall = !powered || (wide)256 * c.sa > (wide)lock_config.off * c.sp;
    c.lock = lock ? !fall : rise;

    out.first = start;
    out.mode = c.mode;
    out.norm_i = norm_i;
    out.norm_q = norm_q;
    out.u = (int)u;
    out.corr = corr;
    out.integ = c.integ;
    out.lock = c.lock;
    return out;
  }

 private:
  std::vector<Carrier> carriers_;
};

}  // namespace ted_ref

#endif
