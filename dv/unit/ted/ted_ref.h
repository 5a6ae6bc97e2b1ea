#ifndef TED_REF_H
#define TED_REF_H

#include <cstdint>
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

struct Gains {
  int kp_mant = 0;
  int kp_shift = 0;
  int ki_mant = 0;
  int ki_shift = 0;
  int64_t tpull = 0;

  void load(uint32_t tloop, uint32_t tpull_reg) {
    kp_mant = tloop & 0xff;
    kp_shift = (tloop >> 8) & 0x1f;
    ki_mant = (tloop >> 16) & 0xff;
    ki_shift = (tloop >> 24) & 0x1f;
    tpull = tpull_reg & 0xffffff;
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
  int64_t sd = 0;
  int64_t age = 0;
  bool lock = false;
  bool pending_first = false;
  Gains active;
};

struct Symbol {
  bool first;
  int u;
  int64_t corr;
  int64_t integ;
  bool lock;
  bool u_saturated;
  bool prop_saturated;
  bool inc_saturated;
  bool corr_saturated;
  bool integ_clipped;
};

class Model {
 public:
  explicit Model(int num_carriers, uint32_t tloop_reset, uint32_t tpull_reset)
      : carriers_(num_carriers) {
    for (Carrier& carrier : carriers_) carrier.active.load(tloop_reset, tpull_reset);
  }

  Carrier& carrier(int index) { return carriers_[index]; }

  void direct_apply(int index, uint32_t tloop, uint32_t tpull) {
    Carrier& c = carriers_[index];
    c.active.load(tloop, tpull);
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
                uint32_t shadow_tpull, const LockConfig& lock_config) {
    Carrier& c = carriers_[index];
    Symbol out;
    bool start = first || c.pending_first;
    c.pending_first = false;
    if (apply) c.active.load(shadow_tloop, shadow_tpull);
    const Gains& g = c.active;

    int mid_i = first ? 0 : c.mid_i;
    int mid_q = first ? 0 : c.mid_q;

    // detector, n(x) = x
    int64_t d_i = start ? 0 : (int64_t)c.prev_i - i;
    int64_t d_q = start ? 0 : (int64_t)c.prev_q - q;
    c.prev_i = i;
    c.prev_q = q;
    int64_t u_raw = floor_pow2((wide)(d_i * mid_i + d_q * mid_q) + 4096, 13);
    int64_t u = sat(u_raw, 18);

    // loop filter
    int64_t ap = u * g.kp_mant;
    int64_t ai = u * g.ki_mant;
    int64_t prop_raw = floor_pow2((wide)ap << 31, 22 + g.kp_shift);
    int64_t prop = sat(prop_raw, 32);
    int64_t inc_raw = floor_pow2(((wide)ai << 31) + ((wide)1 << (16 + g.ki_shift)), 17 + g.ki_shift);
    int64_t inc = sat(inc_raw, 31);
    int64_t integ = start ? 0 : c.integ;
    int64_t corr_raw = prop + floor_pow2(integ, 5);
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
    int64_t vd = vp - floor_pow2((int64_t)mid_i * mid_i + (int64_t)mid_q * mid_q, 16);
    int64_t sp = start ? 0 : c.sp;
    int64_t sd = start ? 0 : c.sd;
    int64_t age = start ? 0 : c.age;
    bool lock = start ? false : c.lock;
    int avg = lock_config.avg;
    c.sp = sp - floor_pow2(sp, avg) + vp;
    c.sd = sd - floor_pow2(sd, avg) + vd;
    c.age = age + 1 > 65535 ? 65535 : age + 1;
    bool rise = c.age >= (1 << avg) && (wide)1024 * c.sd >= (wide)lock_config.on * c.sp;
    bool fall = (wide)1024 * c.sd < (wide)lock_config.off * c.sp;
    c.lock = lock ? !fall : rise;

    out.first = start;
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
