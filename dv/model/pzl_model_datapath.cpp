#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <initializer_list>

#include "pzl_model_core.h"

namespace pzl {

// pzl_ingress

int64_t agc_scale(int64_t sample, int64_t gain) {
  const int exponent = static_cast<int>((gain >> 12) & 0xF);
  const int64_t fraction = gain & 0xFFF;
  const int shift = 20 - exponent;
  return sat(floor_shift(sample * (4096 + fraction) + (int64_t{1} << (shift - 1)), shift), kIqWidth);
}

void Model::ingress_agc(int carrier, bool first, bool real_sample, int64_t* i, int64_t* q) {
  IngressCarrier& ingress = carriers_[carrier].ingress;
  const int64_t gain = first ? kGainOne : ingress.gain;
  *i = agc_scale(*i, gain);
  *q = agc_scale(*q, gain);

  const uint32_t agc = globals_.agc;
  const int64_t reference = agc & 0x1FFF;
  const int rate = static_cast<int>((agc >> 16) & 0xF);
  const bool freeze = ((agc >> 20) & 1u) != 0;
  const int64_t level = (*i < 0 ? -*i : *i) + (*q < 0 ? -*q : *q);
  const int64_t updated = std::min<int64_t>(std::max<int64_t>(gain + floor_shift(reference - level, rate), 0), 0xFFFF);
  ingress.gain = real_sample && !freeze ? updated : gain;
}

// pzl_mf

double rrc_pulse(double time, double rolloff) {
  const double pi = std::acos(-1.0);
  if (std::fabs(time) < 1e-9) return 1.0 - rolloff + 4.0 * rolloff / pi;
  const double edge = 4.0 * rolloff * time;
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) {
    const double angle = pi / (4.0 * rolloff);
    return rolloff / std::sqrt(2.0) * ((1.0 + 2.0 / pi) * std::sin(angle) + (1.0 - 2.0 / pi) * std::cos(angle));
  }
  const double numerator = std::sin(pi * time * (1.0 - rolloff)) + edge * std::cos(pi * time * (1.0 + rolloff));
  return numerator / (pi * time * (1.0 - edge * edge));
}

std::vector<int16_t> Model::default_coefficients(int set) {
  static const double kRolloff[kNumSets] = {0.05, 0.10, 0.20, 0.35, 0.05, 0.10, 0.20, 0.35};
  static const double kSamplesPerSymbol[kNumSets] = {4.0, 4.0, 4.0, 4.0, 2.2, 2.2, 2.2, 2.2};
  double taps[kNumTaps];
  double sum = 0.0;
  for (int tap = 0; tap < kNumTaps; ++tap) {
    taps[tap] = rrc_pulse((tap - 20) / kSamplesPerSymbol[set], kRolloff[set]);
    sum += taps[tap];
  }
  std::vector<int16_t> words(kNumCoef);
  for (int word = 0; word < kNumCoef; ++word) {
    words[word] = static_cast<int16_t>(std::llround(32768.0 * taps[word] / sum));
  }
  return words;
}

void Model::mf_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  MfCarrier& mf = state.mf;
  int set = state.mf_active.set();
  if (token.apply) {
    set = state.shadow.set();
    schedule_event(now_ + 1, Stage::MfLoad, token.carrier, set);
  }
  if (token.first) {
    mf.history_i.assign(kNumTaps - 1, 0);
    mf.history_q.assign(kNumTaps - 1, 0);
  }

  mf.history_i.push_front(token.i);
  mf.history_q.push_front(token.q);
  token.i = fir(mf.history_i, coef_[set]);
  token.q = fir(mf.history_q, coef_[set]);
  mf.history_i.pop_back();
  mf.history_q.pop_back();

  token.stage = Stage::Interp;
  schedule(now_ + kMfLatency, token);
}

int64_t fir(const std::deque<int64_t>& window, const std::vector<int16_t>& coef) {
  int64_t accumulator = 0;
  for (int tap = 0; tap < kNumCoef; ++tap) {
    const int64_t folded = tap < kNumCoef - 1 ? window[tap] + window[kNumTaps - 1 - tap] : window[tap];
    accumulator += floor_shift(coef[tap] * folded, 1);
  }
  return sat(floor_shift(accumulator + (1 << 9), 10), kDataWidth);
}

// pzl_interp

int64_t farrow_sample(int64_t a, int64_t b, int64_t c, int64_t d, int64_t mu) {
  const int64_t m = std::min(floor_shift(mu + (int64_t{1} << 12), 13), (int64_t{1} << 17) - 1);
  const int64_t c3 = floor_shift(56440 * (d - a) + 163814 * (b - c) + (int64_t{1} << 16), 17);
  const int64_t c2 = floor_shift(175610 * a - 331953 * b + 159515 * c + 6291 * d + (int64_t{1} << 16), 17);
  const int64_t c1 = 2 * (c - b) - c2 - c3;
  const int64_t h2 = c2 + floor_shift(c3 * m + (int64_t{1} << 16), 17);
  const int64_t h1 = c1 + floor_shift(h2 * m + (int64_t{1} << 16), 17);
  return sat(b + floor_shift(h1 * m + (int64_t{1} << 17), 18), kDataWidth);
}

void Model::interp_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  InterpCarrier& interp = state.interp;
  if (token.first) {
    interp = InterpCarrier();
    interp.time = int64_t{2} << 30;
  }
  if (hooks_ != nullptr) hooks_->interp(token.carrier, token, &interp);

  const bool strobe = state.interp_active.enable() && interp.time < kUnitTime;
  const int64_t mu = interp.time & (kUnitTime - 1);
  const bool ontime = strobe && interp.ontime;
  const bool first = strobe && interp.first;

  // commit mark
  const bool mark = ontime && state.commit.pending && state.commit.clear_cycle == kNever &&
                    !state.commit.marked;
  if (mark) {
    state.interp_active = state.shadow;
    state.commit.marked = true;
    state.ingress.armed = true;
    state.ingress.target = (token.count + k_a_) & kCountMask;
    report(token.carrier, kReportInterp);
  }

  // correction queue
  if (!interp.queue.empty() && ((interp.queue.front().target - token.count) & 0xFF) == 0 &&
      interp.queue.front().visible <= now_) {
    interp.correction = interp.queue.front().value;
    interp.queue.pop_front();
  }

  // nco
  const int64_t sum = static_cast<int64_t>(state.interp_active.step) + interp.correction;
  const int64_t step = std::min(std::max(sum, kUnitTime), (int64_t{1} << 32) - 1);
  interp.time = interp.time < kUnitTime ? interp.time + step - kUnitTime : interp.time - kUnitTime;
  if (strobe) {
    interp.ontime = !interp.ontime;
    interp.first = false;
  }

  // farrow
  Token out = token;
  out.stage = Stage::Ted;
  out.ontime = ontime;
  out.first = first;
  out.apply = mark;
  out.i = farrow_sample(interp.past_i[0], interp.past_i[1], interp.past_i[2], token.i, mu);
  out.q = farrow_sample(interp.past_q[0], interp.past_q[1], interp.past_q[2], token.q, mu);

  interp.past_i[0] = interp.past_i[1];
  interp.past_i[1] = interp.past_i[2];
  interp.past_i[2] = token.i;
  interp.past_q[0] = interp.past_q[1];
  interp.past_q[1] = interp.past_q[2];
  interp.past_q[2] = token.q;

  if (strobe) schedule(now_ + kInterpLatency + kTedSampleDelay, out);
}

// pzl_ted

int64_t step_ratio(uint32_t step) { return (static_cast<int64_t>(step) + (int64_t{1} << 22)) >> 23; }

LoopOutput timing_loop(int64_t error, uint32_t tloop, uint32_t tpull, int64_t ratio, int64_t integrator, bool hop) {
  const int64_t kp = static_cast<int64_t>(tloop & 0xFF) * ratio;
  const int kp_shift = static_cast<int>((tloop >> 8) & 0x1F);
  const int64_t ki = static_cast<int64_t>((tloop >> 16) & 0xFF) * ratio;
  const int ki_shift = static_cast<int>((tloop >> 24) & 0x1F);
  const int64_t proportional = sat(floor_shift(error * kp, kp_shift - 1), 32);
  const int64_t scaled = error * ki;
  const int64_t increment =
      sat(ki_shift <= 6 ? scaled * (int64_t{1} << (6 - ki_shift)) : round_shift(scaled, ki_shift - 6), 31);
  const int64_t range = static_cast<int64_t>(tpull) * 32;

  LoopOutput output;
  output.correction = sat(proportional + floor_shift(integrator, 5) + (hop ? ratio << 19 : 0), 32);
  output.integrator = std::min(std::max(integrator + increment, -range), range);
  return output;
}

__extension__ typedef __int128 Signed128;

Normalized normalize_cordic(int64_t i, int64_t q) {
  Normalized result;
  if (i == 0 && q == 0) return result;

  // fold into the right half-plane and fill the range
  const int64_t a = i < 0 ? -i : i;
  const int64_t b = i < 0 ? -q : q;
  int shift = 16;
  while (shift > 0 && !((a << shift) < (1 << 16) && (b << shift) >= -(1 << 16) && (b << shift) < (1 << 16))) {
    --shift;
  }
  int64_t x = a << (shift + 6);
  int64_t y = b << (shift + 6);
  int64_t p = i < 0 ? -5094007 : 5094007;
  int64_t r = 0;

  for (int k = 0; k < 16; ++k) {
    const int64_t sign = y >= 0 ? 1 : -1;
    const int64_t next_x = x + sign * floor_shift(y, k);
    const int64_t next_y = y - sign * floor_shift(x, k);
    const int64_t next_p = p - sign * floor_shift(r, k);
    const int64_t next_r = r + sign * floor_shift(p, k);
    x = next_x;
    y = next_y;
    p = next_p;
    r = next_r;
  }

  result.i = floor_shift(p + (1 << 9), 10);
  result.q = floor_shift(r + (1 << 9), 10);
  return result;
}

Normalized normalize_reciprocal(int64_t i, int64_t q, uint32_t rho_min) {
  Normalized result;
  if (i == 0 && q == 0) return result;

  const uint64_t power = static_cast<uint64_t>(i * i + q * q);
  const uint64_t clamp = static_cast<uint64_t>(rho_min & 0xFFFFu) << 12;
  const uint64_t denominator = std::max(power, clamp);
  int zeros = 0;
  while (zeros < 31 && !((denominator << zeros) & 0x80000000ull)) ++zeros;
  const uint64_t normalized = (denominator << zeros) & 0xFFFFFFFFull;

  // table seed and one newton-raphson step
  const int64_t index = static_cast<int64_t>(normalized >> 23) - 256;
  const int64_t seed = ((int64_t{1} << 27) + 513 + 2 * index) / (1026 + 4 * index);
  const int64_t mantissa = static_cast<int64_t>(normalized >> 14);
  const int64_t correction = (int64_t{1} << 18) - ((mantissa * seed) >> 17);
  const int64_t reciprocal = (seed * correction) >> 17;

  auto rail = [&](int64_t value) {
    const Signed128 product = static_cast<Signed128>(value) * reciprocal * (Signed128{1} << zeros);
    const Signed128 rounded = (product + (Signed128{1} << 21)) >> 22;
    return static_cast<int64_t>(std::min<Signed128>(std::max<Signed128>(rounded, -32768), 32767));
  };
  result.i = rail(i);
  result.q = rail(q);
  return result;
}

void timing_lock(TedCarrier* ted, int64_t i, int64_t q, uint32_t tlock) {
  const int average = static_cast<int>((tlock >> 16) & 0xF);
  const int64_t lock_on = tlock & 0xFF;
  const int64_t lock_off = (tlock >> 8) & 0xFF;
  const int64_t power = (i * i + q * q) >> 16;
  const int64_t mean = std::min<int64_t>(ted->power >> average, (int64_t{1} << 17) - 1);
  const int64_t deviation = std::min<int64_t>(power > mean ? power - mean : mean - power, 65535);
  ted->power = ted->power - (ted->power >> average) + power;
  ted->deviation = ted->deviation - (ted->deviation >> average) + deviation;
  ted->age = std::min<int64_t>(ted->age + 1, 65535);
  const bool powered = ted->power >= (int64_t{1} << (average + 3));
  const bool rise =
      ted->age >= (int64_t{1} << average) && powered && ted->deviation <= ((lock_on * ted->power) >> 8);
  const bool fall = !powered || ted->deviation > ((lock_off * ted->power) >> 8);
  ted->lock = ted->lock ? !fall : rise;
}

// spread of the on-time against the mid power over windows of 256 symbols, with the lock before the symbol
bool half_symbol_hop(TedCarrier* ted, int64_t on_i, int64_t on_q, int64_t mid_i, int64_t mid_q, bool enable) {
  const int64_t on_power = (on_i * on_i + on_q * on_q) >> 16;
  const int64_t mid_power = (mid_i * mid_i + mid_q * mid_q) >> 16;
  const int64_t on_spread = std::min<int64_t>(std::abs(on_power - ted->hop_reference), 65535);
  const int64_t mid_spread = std::min<int64_t>(std::abs(mid_power - ted->hop_reference), 65535);
  const int64_t sum = ted->hop_sum + on_power;
  const int64_t difference = ted->hop_difference + on_spread - mid_spread;
  const bool end = ((ted->hop_position + 1) & 0xFF) == 0;
  const bool hop = end && enable && !ted->lock && ted->hop_reference >= 8 && difference > ted->hop_reference * 16;
  const bool active = hop || ted->hop_remaining > 0;

  ted->hop_position = (ted->hop_position + 1) & 0xFF;
  ted->hop_reference = end ? sum >> 8 : ted->hop_reference;
  ted->hop_sum = end ? 0 : sum;
  ted->hop_difference = end ? 0 : difference;
  ted->hop_remaining = hop ? 7 : std::max<int64_t>(ted->hop_remaining - 1, 0);
  return active;
}

void Model::ted_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  TedCarrier& ted = state.ted;
  if (token.first) {
    ted.awaiting_first = true;
    ted.first_on_mid = !token.ontime;
  }
  if (!token.ontime) {
    ted.mid_i = token.i;
    ted.mid_q = token.q;
    return;
  }

  if (token.apply) {
    state.ted_active = state.shadow;
    report(token.carrier, kReportTed);
  }
  const uint32_t tloop = state.ted_active.tloop;
  const uint32_t tpull = state.ted_active.tpull;
  const int mu = state.ted_active.mu();
  const uint32_t tlock = globals_.tlock;
  const uint32_t rho_min = globals_.rho_min;

  // first symbol
  const bool lock_before = ted.lock;
  const bool first = ted.awaiting_first;
  if (first) {
    if (!ted.first_on_mid) {
      ted.mid_i = 0;
      ted.mid_q = 0;
    }
    ted.integrator = 0;
    ted.power = 0;
    ted.deviation = 0;
    ted.age = 0;
    ted.lock = false;
    ted.hop_reference = 0;
    ted.hop_sum = 0;
    ted.hop_difference = 0;
    ted.hop_position = 0;
    ted.hop_remaining = 0;
    ted.awaiting_first = false;
  }

  // normalizer
  Normalized normalized;
  normalized.i = token.i;
  normalized.q = token.q;
  int detector_shift = 13;
  if (mu == kMuZero) {
    normalized = normalize_cordic(token.i, token.q);
    detector_shift = 15;
  } else if (mu == kMuMinus1) {
    normalized = normalize_reciprocal(token.i, token.q, rho_min);
    detector_shift = 16;
  }

  // modified gardner detector
  const int64_t delta_i = first ? 0 : ted.previous_i - normalized.i;
  const int64_t delta_q = first ? 0 : ted.previous_q - normalized.q;
  const int64_t sum = delta_i * ted.mid_i + delta_q * ted.mid_q;
  const int64_t error = sat(floor_shift(sum + (int64_t{1} << (detector_shift - 1)), detector_shift), 18);
  ted.previous_i = normalized.i;
  ted.previous_q = normalized.q;

  // half-symbol hop, before the lock update
  const bool hop = half_symbol_hop(&ted, token.i, token.q, ted.mid_i, ted.mid_q, (tloop >> 31) != 0);

  // loop filter
  const LoopOutput loop =
      timing_loop(error, tloop, tpull, step_ratio(state.ted_active.step), ted.integrator, hop);
  ted.integrator = loop.integrator;
  push_correction(token.carrier, loop.correction, (token.count + l_t_) & kCountMask,
                  now_ - kTedSampleDelay + kTedCorrLatency + 1);

  // timing lock
  timing_lock(&ted, token.i, token.q, tlock);
  if (lock_before && !ted.lock) {
    schedule_event(now_ - kTedSampleDelay + kTedSymbolLatency, Stage::TlockLoss, token.carrier);
  }

  token.first = first;
  token.tlock = ted.lock;
  token.stage = Stage::Cpr;
  schedule(now_ - kTedSampleDelay + kTedSymbolLatency, token);
}

void Model::push_correction(int carrier, int64_t value, int64_t target, int64_t visible) {
  InterpCarrier& interp = carriers_[carrier].interp;
  if (static_cast<int>(interp.queue.size()) >= kCorrQueue) return;
  Correction correction;
  correction.value = value;
  correction.target = target;
  correction.visible = visible;
  interp.queue.push_back(correction);
}

// pzl_cpr

const std::vector<int64_t>& sine_table() {
  static const std::vector<int64_t> table = [] {
    std::vector<int64_t> values(1024);
    const double pi = std::acos(-1.0);
    for (int index = 0; index < 1024; ++index) {
      values[index] = std::llround(32767.0 * std::sin(2.0 * pi * (index + 0.5) / 4096.0));
    }
    return values;
  }();
  return table;
}

void phase_sin_cos(uint32_t phase, int64_t* sine, int64_t* cosine) {
  const std::vector<int64_t>& table = sine_table();
  const int index = static_cast<int>(phase >> 20);
  const int quadrant = index >> 10;
  const int offset = index & 1023;
  const int64_t low = table[offset];
  const int64_t high = table[1023 - offset];
  switch (quadrant) {
    case 0: *sine = low; *cosine = high; break;
    case 1: *sine = high; *cosine = -low; break;
    case 2: *sine = -low; *cosine = -high; break;
    default: *sine = -high; *cosine = low; break;
  }
}

static int64_t sign_of(int64_t value) { return value < 0 ? -1 : 1; }

static uint32_t wrap32(int64_t value) { return static_cast<uint32_t>(static_cast<uint64_t>(value)); }

static int64_t loop_term(int64_t error, uint32_t mantissa, int shift) {
  return floor_shift(error * static_cast<int64_t>(mantissa) * 256, shift);
}

// folded symbol against the sector lines 256 m >= k M
Decision cpr_decide(int mod, int64_t z_i, int64_t z_q, int64_t ring_sum, bool acquiring) {
  const int64_t s_i = sign_of(z_i);
  const int64_t s_q = sign_of(z_q);
  const int64_t a_i = s_i * z_i;
  const int64_t a_q = s_q * z_q;
  const int64_t larger = std::max(a_i, a_q);
  const int64_t smaller = std::min(a_i, a_q);
  const bool h = a_i >= a_q;
  auto sector = [&](int64_t k) { return 256 * smaller >= k * larger; };
  const int64_t power = z_i * z_i + z_q * z_q;
  const bool weak = power < 1048576;
  const bool outer = 16 * power >= ring_sum * ring_sum;

  // decision point magnitudes
  int64_t c = 16384;
  int64_t s = 0;
  bool vote = h;
  if (mod == kModQpsk) {
    s = 16384;
    vote = sector(106);
  } else if (mod == kMod8psk) {
    if (sector(106)) {
      c = 11585;
      s = 11585;
    } else {
      c = h ? 16384 : 0;
      s = h ? 0 : 16384;
    }
    vote = !sector(51) || sector(171);
  } else if (mod == kMod16apsk) {
    if (!outer || sector(148)) {
      c = 11585;
      s = 11585;
    } else {
      c = h ? 15826 : 4240;
      s = h ? 4240 : 15826;
    }
    vote = outer ? (sector(34) && !sector(106)) || sector(196) : sector(106);
  }

  Decision decision;
  decision.y_i = floor_shift(a_i * c + a_q * s, 14);
  decision.y_q = floor_shift(s_i * s_q * (a_q * c - a_i * s), 14);
  decision.frequency_used = !weak && !(mod == kMod16apsk && !outer);
  if (weak) decision.error = 0;
  else if (mod == kMod16apsk && !outer) decision.error = sat((acquiring ? 8 : 4) * decision.y_q, 18);
  else decision.error = decision.y_q;
  decision.vote = vote && !weak;
  return decision;
}

Differential differential_product(int64_t y_i, int64_t y_q, int64_t prev_i, int64_t prev_q) {
  Differential w;
  w.i = sat(floor_shift(y_i * prev_i, 16) + floor_shift(y_q * prev_q, 16), 18);
  w.q = sat(floor_shift(y_q * prev_i, 16) - floor_shift(y_i * prev_q, 16), 18);
  return w;
}

// phase of w against the nearest point of the sector grid of the modulation
int64_t frequency_detector(int mod, const Differential& w) {
  const int64_t s_i = sign_of(w.i);
  const int64_t s_q = sign_of(w.q);
  const int64_t a_i = s_i * w.i;
  const int64_t a_q = s_q * w.q;
  const int64_t larger = std::max(a_i, a_q);
  const int64_t smaller = std::min(a_i, a_q);
  const bool h = a_i >= a_q;
  auto sector = [&](int64_t k) { return 256 * smaller >= k * larger; };

  int64_t c = h ? 16384 : 0;
  int64_t s = h ? 0 : 16384;
  if (mod == kModBpsk) {
    c = 16384;
    s = 0;
  } else if (mod == kMod8psk && sector(106)) {
    c = 11585;
    s = 11585;
  } else if (mod == kMod16apsk && sector(69)) {
    c = h ? 14189 : 8192;
    s = h ? 8192 : 14189;
  }
  return sat(floor_shift(s_i * s_q * (a_q * c - a_i * s), 14), 18);
}

int64_t frequency_start(int64_t freq, int64_t fd, uint32_t cacq, bool driving) {
  const int64_t current = static_cast<int32_t>(wrap32(freq));
  if (!driving) return current;
  const int64_t term = floor_shift(fd * static_cast<int64_t>(cacq & 0xFF) * 4096, static_cast<int>((cacq >> 8) & 0x1F));
  return std::min(std::max(current + term, -kFrequencyLimit), kFrequencyLimit - 1);
}

void Model::cpr_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  CprCarrier& cpr = state.cpr;
  const bool reported_before = cpr.lock && !cpr.acq;
  if (token.apply) {
    state.cpr_active = state.shadow;
    schedule_event(now_ + kApplyReportDelay, Stage::Report, token.carrier, kReportCpr);
  }
  if (token.first) {
    cpr = CprCarrier();
    cpr.acq = true;
  }
  if (hooks_ != nullptr) hooks_->cpr(token.carrier, token, &cpr);
  const uint32_t clock = globals_.clock;
  const int mod = state.cpr_active.mod();
  const uint32_t cloop = state.cpr_active.cloop;
  const uint32_t cacq = state.cpr_active.cacq;
  const uint32_t fll_mant = cacq & 0xFF;
  const int dwell = static_cast<int>((cacq >> 16) & 0xF);
  const int loss = static_cast<int>((cacq >> 20) & 0xF);
  const bool acq = cpr.acq;
  const bool lock = cpr.lock;

  // derotation
  int64_t sine = 0;
  int64_t cosine = 0;
  phase_sin_cos(static_cast<uint32_t>(cpr.phase), &sine, &cosine);
  const int64_t z_i = sat(floor_shift(token.i * cosine + token.q * sine + (1 << 14), 15), kDataWidth);
  const int64_t z_q = sat(floor_shift(token.q * cosine - token.i * sine + (1 << 14), 15), kDataWidth);

  // decisions and detectors
  const uint64_t apsk = state.cpr_active.apsk;
  const int64_t ring_sum = static_cast<int64_t>((apsk & 0xFFFF) + ((apsk >> 16) & 0xFFFF));
  const Decision decision = cpr_decide(mod, z_i, z_q, ring_sum, acq);
  Differential stored;
  stored.i = cpr.w_i;
  stored.q = cpr.w_q;
  const int64_t fd = frequency_detector(mod, stored);
  if (decision.frequency_used) {
    const Differential w = differential_product(decision.y_i, decision.y_q, cpr.prev_i, cpr.prev_q);
    cpr.w_i = w.i;
    cpr.w_q = w.q;
    cpr.prev_i = decision.y_i;
    cpr.prev_q = decision.y_q;
  } else {
    cpr.w_i = 0;
    cpr.w_q = 0;
    cpr.prev_i = 0;
    cpr.prev_q = 0;
  }

  // gain schedule
  const int kp_shift = static_cast<int>((cloop >> 8) & 0x1F);
  const int ki_shift = static_cast<int>((cloop >> 24) & 0x1F);
  int proportional_shift = kp_shift;
  int integral_shift = ki_shift;
  if (acq && !lock) {
    proportional_shift = std::max(kp_shift - 2, 0);
    integral_shift = std::max(ki_shift - 4, 0);
  } else if (acq) {
    proportional_shift = std::max(kp_shift - 1, 0);
    integral_shift = std::max(ki_shift - 2, 0);
  }

  // loop filter
  const int64_t proportional = loop_term(decision.error, cloop & 0xFF, proportional_shift);
  const int64_t integral = loop_term(decision.error, (cloop >> 16) & 0xFF, integral_shift);
  const int64_t start = frequency_start(cpr.freq, fd, cacq, acq && !lock);
  const uint32_t freq = wrap32(start + integral);
  cpr.freq = static_cast<int32_t>(freq);
  cpr.phase = wrap32(cpr.phase + proportional + static_cast<int64_t>(freq));

  // lock detector
  const int average = static_cast<int>((clock >> 16) & 0xF);
  const int64_t vote = decision.vote ? (int64_t{1} << 16) : -(int64_t{1} << 16);
  cpr.lock_metric = cpr.lock_metric - floor_shift(cpr.lock_metric, average) + floor_shift(vote, average);
  const int64_t lock_on = 256 * static_cast<int64_t>(clock & 0xFF);
  const int64_t lock_off = 256 * static_cast<int64_t>((clock >> 8) & 0xFF);
  if (!cpr.lock && cpr.lock_metric >= lock_on) cpr.lock = true;
  else if (cpr.lock && cpr.lock_metric < lock_off) cpr.lock = false;

  // acquisition and handover
  if (fll_mant == 0) {
    cpr.acq = false;
    cpr.count = 0;
  } else if (cpr.acq == cpr.lock) {
    ++cpr.count;
    if (cpr.count == (int64_t{1} << (cpr.acq ? dwell : loss))) {
      cpr.acq = !cpr.acq;
      cpr.count = 0;
    }
  } else {
    cpr.count = 0;
  }

  // only a carrier in tracking is reported locked
  const bool reported = cpr.lock && !cpr.acq;
  if (reported_before && !reported) schedule_event(now_ + kCprLatency, Stage::ClockLoss, token.carrier);

  token.i = z_i;
  token.q = z_q;
  token.clock = reported;
  token.stage = Stage::Demap;
  schedule(now_ + kCprLatency, token);
}

// pzl_demap

__extension__ typedef unsigned __int128 Wide;

int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

uint64_t isqrt(uint64_t value) {
  uint64_t root = static_cast<uint64_t>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) --root;
  while ((root + 1) * (root + 1) <= value) ++root;
  return root;
}

Scale estimate_scale(int64_t m2, int64_t m4, int floor_bits, int64_t apsk_gain) {
  int j = 13;
  while (j > 0 && (static_cast<Wide>(m2) << (2 * j)) >= (Wide{1} << 26)) --j;
  const int64_t m = static_cast<int64_t>((static_cast<Wide>(m2) << (2 * j)) >> 11);
  const Wide x_wide = (static_cast<Wide>(m4) << (4 * j)) >> 10;
  const int64_t x = x_wide > Wide{0x7FFFFFFF} ? 0x7FFFFFFF : static_cast<int64_t>(x_wide);
  const int64_t radicand_one = std::max<int64_t>(2 * m * m - x, 0);
  const int64_t radicand = std::min<int64_t>((radicand_one * apsk_gain) >> 14, 0xFFFFFFFFll);
  const int64_t signal = static_cast<int64_t>(isqrt(static_cast<uint64_t>(radicand)));
  const int64_t noise = std::max(m - signal, std::max<int64_t>(m >> floor_bits, 1));
  const int e = 16 - bit_length(static_cast<uint64_t>(noise));
  const int64_t reciprocal = 0x7FFFFFFF / (noise << e);
  const int64_t amplitude = static_cast<int64_t>(isqrt(static_cast<uint64_t>(signal) << 15));

  Scale scale;
  scale.gain = (amplitude * reciprocal) >> 14;
  scale.exponent = j + e;
  scale.esn0 = std::min<int64_t>((signal * reciprocal) >> (23 - e), 65535);
  scale.amplitude = amplitude;
  scale.pairs = j;
  return scale;
}

// pzl_ctx_ring

uint64_t ring_constants(uint32_t ring) {
  const int64_t g = ring & 0x7FF;
  const int64_t e = 65536 + 3 * g * g;

  // radii
  const int64_t root = static_cast<int64_t>(isqrt(static_cast<uint64_t>(e) << 20));
  const int64_t q1 = (int64_t{1} << 34) / root;
  const int64_t q2 = (g << 26) / root;
  const uint64_t r1 = static_cast<uint64_t>((q1 + 1) >> 1);
  const uint64_t r2 = static_cast<uint64_t>((q2 + 1) >> 1);

  // 1 / (2 - k_a) as 3 D^2 / (2 (D^2 + 4 D - 8))
  const int h = std::max(bit_length(static_cast<uint64_t>(e)) - 18, 0);
  const int64_t m = e >> h;
  const int64_t p = (m * m) >> 8;
  const int64_t b = p + m * (int64_t{1} << (10 - h)) - (int64_t{1} << (27 - 2 * h));
  const int64_t n = 3 * p;
  uint64_t inverse = 0xFFFF;
  if (b > 0 && (n >> 4) < b) {
    const int64_t q3 = (n << 14) / b;
    if (q3 < (int64_t{1} << 17) - 1) inverse = static_cast<uint64_t>((q3 + 1) >> 1);
  }
  return (inverse << 32) | (r2 << 16) | r1;
}

void update_averages(DemapCarrier* demap, int64_t i, int64_t q, int shift) {
  const int64_t p2 = std::min<int64_t>((i * i + q * q) >> 14, (1 << 17) - 1);
  const int64_t p4 = p2 * p2;
  const int weight = std::min(bit_length(static_cast<uint64_t>(demap->count)), shift);
  demap->m2 += round_shift(256 * p2 - demap->m2, weight);
  demap->m4 += round_shift(16 * p4 - demap->m4, weight);
  demap->count = std::min<int64_t>(demap->count + 1, 32767);
}

// max-log differences D_b in quarter lsb

static int64_t max_of(int64_t a, int64_t b, int64_t c, int64_t d) { return std::max(std::max(a, b), std::max(c, d)); }

void demap_metrics(int mod, int64_t z_i, int64_t z_q, uint64_t apsk, int64_t amplitude, int64_t pairs,
                   int64_t metric[4]) {
  constexpr int64_t k45 = 46341;
  constexpr int64_t c15 = 63303;
  constexpr int64_t s15 = 16962;
  for (int bit = 0; bit < 4; ++bit) metric[bit] = 0;

  if (mod == kMod8psk) {
    const int64_t i = 4 * z_i;
    const int64_t q = 4 * z_q;
    const int64_t u = floor_shift((z_i + z_q) * k45, 14);
    const int64_t v = floor_shift((z_q - z_i) * k45, 14);
    metric[0] = max_of(i, u, -i, -u) - max_of(q, v, -q, -v);
    metric[1] = max_of(i, u, q, -v) - max_of(v, -i, -u, -q);
    metric[2] = max_of(u, q, v, -i) - max_of(i, -u, -q, -v);
    return;
  }
  if (mod != kMod16apsk) return;

  const int64_t x = z_i < 0 ? -z_i : z_i;
  const int64_t y = z_q < 0 ? -z_q : z_q;
  const int64_t r1 = static_cast<int64_t>(apsk & 0xFFFF);
  const int64_t r2 = static_cast<int64_t>((apsk >> 16) & 0xFFFF);

  // projections in half lsb
  const int64_t pa[3] = {floor_shift((x + y) * k45, 15), floor_shift(x * c15 + y * s15, 15),
                         floor_shift(x * s15 + y * c15, 15)};
  const int64_t pb[3] = {floor_shift((y - x) * k45, 15), floor_shift(y * s15 - x * c15, 15),
                         floor_shift(y * c15 - x * s15, 15)};
  const int64_t pg[3] = {floor_shift((x - y) * k45, 15), floor_shift(x * c15 - y * s15, 15),
                         floor_shift(x * s15 - y * c15, 15)};

  // ring terms 2 A R^2
  const int64_t term_inner = floor_shift(amplitude * floor_shift(r1 * r1, 14), static_cast<int>(12 + pairs));
  const int64_t term_outer = floor_shift(amplitude * floor_shift(r2 * r2, 14), static_cast<int>(12 + pairs));

  const int projection[4] = {0, 1, 2, 0};
  int64_t alpha[4];
  int64_t beta[4];
  int64_t gamma[4];
  for (int k = 0; k < 4; ++k) {
    const int64_t rho = k == 3 ? r1 : r2;
    const int64_t term = k == 3 ? term_inner : term_outer;
    alpha[k] = floor_shift(rho * pa[projection[k]], 13) - term;
    beta[k] = floor_shift(rho * pb[projection[k]], 13) - term;
    gamma[k] = floor_shift(rho * pg[projection[k]], 13) - term;
  }

  const int64_t best_alpha = max_of(alpha[0], alpha[1], alpha[2], alpha[3]);
  const int64_t best_beta = max_of(beta[0], beta[1], beta[2], beta[3]);
  const int64_t best_gamma = max_of(gamma[0], gamma[1], gamma[2], gamma[3]);
  metric[0] = std::max(alpha[0], alpha[1]) - std::max(alpha[2], alpha[3]);
  metric[1] = std::max(alpha[0], alpha[2]) - std::max(alpha[1], alpha[3]);
  metric[2] = (z_i < 0 ? -1 : 1) * (best_alpha - best_beta);
  metric[3] = (z_q < 0 ? -1 : 1) * (best_alpha - best_gamma);
}

static int64_t metric_round(int64_t metric) {
  return std::min(std::max(floor_shift(metric + 2, 2), -(int64_t{1} << 17)), (int64_t{1} << 17) - 1);
}

int64_t llr_value(int64_t component, int64_t mantissa, int shift) {
  const int64_t product = component * mantissa;
  if (shift <= 0) return sat(product * (int64_t{1} << -shift), kLlrWidth);
  return sat(floor_shift(product + (int64_t{1} << (shift - 1)), shift), kLlrWidth);
}

void Model::demap_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  DemapCarrier& demap = state.demap;
  if (token.apply) {
    if (state.shadow.mod() != state.demap_active.mod() || state.shadow.apsk != state.demap_active.apsk) {
      demap.count = 0;
    }
    state.demap_active = state.shadow;
    schedule_event(now_ + kApplyReportDelay, Stage::Report, token.carrier, kReportDemap);
  }
  if (token.first) demap.count = 0;

  const uint32_t est = globals_.est;
  const int shift = static_cast<int>(est & 0xF);
  const int floor_bits = static_cast<int>((est >> 4) & 0xF);
  const int64_t m2_min = (est >> 8) & 0xFFFF;
  const int64_t llr_scale = globals_.llr_scale & 0xFFFF;
  const int mod = state.demap_active.mod();
  const uint64_t apsk = state.demap_active.apsk;

  // scale from the averages through the previous symbol
  const int64_t count = demap.count;
  const int64_t m2 = demap.m2;
  const int64_t m4 = demap.m4;
  const bool use_estimate = count >= 64 && m2 >= 256 * m2_min;

  // estimator update
  update_averages(&demap, token.i, token.q, shift);

  // held scale
  if (token.first) {
    demap.hold_gain = 163840;
    demap.hold_exponent = 6;
    demap.esn0 = 2560;
    demap.hold_amplitude = 16384;
    demap.hold_pairs = 2;
  }
  if (use_estimate) {
    const int64_t apsk_gain = mod == kMod16apsk ? static_cast<int64_t>((apsk >> 32) & 0xFFFF) : 16384;
    const Scale scale = estimate_scale(m2, m4, floor_bits, apsk_gain);
    demap.hold_gain = scale.gain;
    demap.hold_exponent = scale.exponent;
    demap.esn0 = scale.esn0;
    demap.hold_amplitude = scale.amplitude;
    demap.hold_pairs = scale.pairs;
  }

  // llrs and decisions
  int64_t constant = 32768;
  if (mod == kModBpsk) constant = 65536;
  if (mod == kModQpsk) constant = 46341;
  const int64_t factor = ((constant * llr_scale) >> 14) * demap.hold_gain;
  const int reduce = std::max(bit_length(static_cast<uint64_t>(factor)) - 18, 0);
  const int64_t mantissa = factor >> reduce;
  const int exponent = 41 - reduce - static_cast<int>(demap.hold_exponent);

  int64_t component[4] = {0, 0, 0, 0};
  int bits = 0;
  token.hard = 0;
  if (mod == kModBpsk || mod == kModQpsk) {
    component[0] = token.i;
    component[1] = token.q;
    bits = mod == kModBpsk ? 1 : 2;
    for (int bit = 0; bit < bits; ++bit) token.hard |= component[bit] < 0 ? 1 << bit : 0;
  } else {
    int64_t metric[4];
    demap_metrics(mod, token.i, token.q, apsk, demap.hold_amplitude, demap.hold_pairs, metric);
    bits = mod == kMod8psk ? 3 : 4;
    for (int bit = 0; bit < bits; ++bit) {
      component[bit] = metric_round(metric[bit]);
      token.hard |= metric[bit] < 0 ? 1 << bit : 0;
    }
  }
  for (int bit = 0; bit < 4; ++bit) {
    token.llr[bit] = bit < bits ? static_cast<int>(llr_value(component[bit], mantissa, exponent)) : 0;
  }

  token.mod = mod;
  token.stage = Stage::Fifo;
  schedule(now_ + kDemapLatency + kFifoDelay, token);
}


}  // namespace pzl
