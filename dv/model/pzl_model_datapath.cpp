#include <algorithm>
#include <cmath>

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
  const int64_t t = floor_shift((d - a) * 43691 + (int64_t{1} << 16), 17);
  const int64_t c3 = t + (b - c);
  const int64_t c2 = a + c - 2 * b;
  const int64_t c1 = 2 * (c - b) - c2 - c3;
  const int64_t h2 = c2 + floor_shift(c3 * m + (int64_t{1} << 16), 17);
  const int64_t h1 = floor_shift(h2 * m + c1 * (int64_t{1} << 17) + (int64_t{1} << 17), 18);
  return sat(floor_shift(h1 * m + b * (int64_t{1} << 17) + (int64_t{1} << 16), 17), kDataWidth);
}

void Model::interp_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  InterpCarrier& interp = state.interp;
  if (token.first) {
    interp = InterpCarrier();
    interp.time = int64_t{2} << 30;
  }

  const bool strobe = state.interp_active.enable() && interp.time < kUnitTime;
  const int64_t mu = interp.time & (kUnitTime - 1);
  const bool ontime = strobe && interp.ontime;
  const bool first = strobe && interp.first;

  // commit mark
  const bool mark = ontime && state.commit.pending && !state.commit.marked;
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

LoopOutput timing_loop(int64_t error, uint32_t tloop, uint32_t tpull, int64_t integrator) {
  const int kp_mant = static_cast<int>(tloop & 0xFF);
  const int kp_shift = static_cast<int>((tloop >> 8) & 0x1F);
  const int ki_mant = static_cast<int>((tloop >> 16) & 0xFF);
  const int ki_shift = static_cast<int>((tloop >> 24) & 0x1F);
  const int64_t proportional = sat(floor_shift(error * kp_mant, kp_shift - 9), 32);
  const int64_t scaled = error * ki_mant;
  const int64_t increment =
      sat(ki_shift <= 14 ? scaled * (int64_t{1} << (14 - ki_shift)) : round_shift(scaled, ki_shift - 14), 31);
  const int64_t range = static_cast<int64_t>(tpull) * 32;

  LoopOutput output;
  output.correction = sat(proportional + floor_shift(integrator, 5), 32);
  output.integrator = std::min(std::max(integrator + increment, -range), range);
  return output;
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
  const uint32_t tlock = globals_.tlock;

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
    ted.difference = 0;
    ted.age = 0;
    ted.lock = false;
    ted.awaiting_first = false;
  }

  // gardner detector, n(x) = x in every mode
  const int64_t delta_i = first ? 0 : ted.previous_i - token.i;
  const int64_t delta_q = first ? 0 : ted.previous_q - token.q;
  const int64_t error = sat(floor_shift(delta_i * ted.mid_i + delta_q * ted.mid_q + (1 << 12), 13), 18);
  ted.previous_i = token.i;
  ted.previous_q = token.q;

  // loop filter
  const LoopOutput loop = timing_loop(error, tloop, tpull, ted.integrator);
  ted.integrator = loop.integrator;
  push_correction(token.carrier, loop.correction, (token.count + l_t_) & kCountMask,
                  now_ - kTedSampleDelay + kTedCorrLatency + 1);

  // timing lock
  const int average = static_cast<int>((tlock >> 16) & 0xF);
  const int64_t lock_on = tlock & 0xFF;
  const int64_t lock_off = (tlock >> 8) & 0xFF;
  const int64_t power_on = (token.i * token.i + token.q * token.q) >> 16;
  const int64_t power_mid = (ted.mid_i * ted.mid_i + ted.mid_q * ted.mid_q) >> 16;
  ted.power = ted.power - (ted.power >> average) + power_on;
  ted.difference = ted.difference - floor_shift(ted.difference, average) + (power_on - power_mid);
  ted.age = std::min<int64_t>(ted.age + 1, 65535);
  const bool rise = ted.age >= (int64_t{1} << average) && 1024 * ted.difference >= lock_on * ted.power;
  const bool fall = 1024 * ted.difference < lock_off * ted.power;
  ted.lock = ted.lock ? !fall : rise;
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

static int64_t loop_term(int64_t error, uint32_t mantissa, uint32_t shift) {
  return floor_shift(error * static_cast<int64_t>(mantissa) * 256, static_cast<int>(shift));
}

void Model::cpr_stage(Token token) {
  CarrierState& state = carriers_[token.carrier];
  CprCarrier& cpr = state.cpr;
  const bool lock_before = cpr.lock;
  if (token.apply) {
    state.cpr_active = state.shadow;
    schedule_event(now_ + kApplyReportDelay, Stage::Report, token.carrier, kReportCpr);
  }
  if (token.first) {
    cpr.phase = 0;
    cpr.freq = 0;
    cpr.lock_metric = 0;
    cpr.lock = false;
  }
  const uint32_t clock = globals_.clock;
  const int mod = state.cpr_active.mod();
  const uint32_t cloop = state.cpr_active.cloop;

  // derotation
  int64_t sine = 0;
  int64_t cosine = 0;
  phase_sin_cos(static_cast<uint32_t>(cpr.phase), &sine, &cosine);
  const int64_t z_i = sat(floor_shift(token.i * cosine + token.q * sine + (1 << 14), 15), kDataWidth);
  const int64_t z_q = sat(floor_shift(token.q * cosine - token.i * sine + (1 << 14), 15), kDataWidth);

  // phase detector
  int64_t error = 0;
  if (mod == kModQpsk) error = z_q * sign_of(z_i) - z_i * sign_of(z_q);
  if (mod == kModBpsk) error = z_q * sign_of(z_i);

  // loop filter
  const int64_t proportional = loop_term(error, cloop & 0xFF, (cloop >> 8) & 0x1F);
  const int64_t integral = loop_term(error, (cloop >> 16) & 0xFF, (cloop >> 24) & 0x1F);
  const uint32_t freq = wrap32(static_cast<int64_t>(wrap32(cpr.freq)) + integral);
  cpr.freq = static_cast<int32_t>(freq);
  cpr.phase = wrap32(cpr.phase + proportional + static_cast<int64_t>(freq));

  // lock detector
  const int64_t abs_i = z_i < 0 ? -z_i : z_i;
  const int64_t abs_q = z_q < 0 ? -z_q : z_q;
  bool inside = false;
  if (mod == kModQpsk) inside = 128 * std::min(abs_i, abs_q) >= 53 * std::max(abs_i, abs_q);
  if (mod == kModBpsk) inside = abs_i >= abs_q;
  const int average = static_cast<int>((clock >> 16) & 0xF);
  const int64_t vote = inside ? (int64_t{1} << 16) : -(int64_t{1} << 16);
  cpr.lock_metric = cpr.lock_metric - floor_shift(cpr.lock_metric, average) + floor_shift(vote, average);
  const int64_t lock_on = 256 * static_cast<int64_t>(clock & 0xFF);
  const int64_t lock_off = 256 * static_cast<int64_t>((clock >> 8) & 0xFF);
  if (!cpr.lock && cpr.lock_metric >= lock_on) cpr.lock = true;
  else if (cpr.lock && cpr.lock_metric < lock_off) cpr.lock = false;
  if (lock_before && !cpr.lock) schedule_event(now_ + kCprLatency, Stage::ClockLoss, token.carrier);

  token.i = z_i;
  token.q = z_q;
  token.clock = cpr.lock;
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

Scale estimate_scale(int64_t m2, int64_t m4, int floor_bits) {
  int j = 13;
  while (j > 0 && (static_cast<Wide>(m2) << (2 * j)) >= (Wide{1} << 26)) --j;
  const int64_t m = static_cast<int64_t>((static_cast<Wide>(m2) << (2 * j)) >> 11);
  const Wide x_wide = (static_cast<Wide>(m4) << (4 * j)) >> 10;
  const int64_t x = x_wide > Wide{0x7FFFFFFF} ? 0x7FFFFFFF : static_cast<int64_t>(x_wide);
  const int64_t radicand = std::max<int64_t>(2 * m * m - x, 0);
  const int64_t signal = static_cast<int64_t>(isqrt(static_cast<uint64_t>(radicand)));
  const int64_t noise = std::max(m - signal, std::max<int64_t>(m >> floor_bits, 1));
  const int e = 16 - bit_length(static_cast<uint64_t>(noise));
  const int64_t reciprocal = 0x7FFFFFFF / (noise << e);
  const int64_t amplitude = static_cast<int64_t>(isqrt(static_cast<uint64_t>(signal) << 15));

  Scale scale;
  scale.gain = (amplitude * reciprocal) >> 14;
  scale.exponent = j + e;
  scale.esn0 = std::min<int64_t>((signal * reciprocal) >> (23 - e), 65535);
  return scale;
}

void update_averages(DemapCarrier* demap, int64_t i, int64_t q, int shift) {
  const int64_t p2 = std::min<int64_t>((i * i + q * q) >> 14, (1 << 17) - 1);
  const int64_t p4 = p2 * p2;
  const int weight = std::min(bit_length(static_cast<uint64_t>(demap->count)), shift);
  demap->m2 += round_shift(256 * p2 - demap->m2, weight);
  demap->m4 += round_shift(16 * p4 - demap->m4, weight);
  demap->count = std::min<int64_t>(demap->count + 1, 32767);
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
    if (state.shadow.mod() != state.demap_active.mod()) demap.count = 0;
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
  }
  if (use_estimate) {
    const Scale scale = estimate_scale(m2, m4, floor_bits);
    demap.hold_gain = scale.gain;
    demap.hold_exponent = scale.exponent;
    demap.esn0 = scale.esn0;
  }

  // llrs and decisions
  int64_t constant = 0;
  if (mod == kModBpsk) constant = 65536;
  if (mod == kModQpsk) constant = 46341;
  const int64_t factor = ((constant * llr_scale) >> 14) * demap.hold_gain;
  const int reduce = std::max(bit_length(static_cast<uint64_t>(factor)) - 18, 0);
  const int64_t mantissa = factor >> reduce;
  const int exponent = 41 - reduce - static_cast<int>(demap.hold_exponent);

  for (int index = 0; index < 4; ++index) token.llr[index] = 0;
  token.hard = 0;
  if (mod == kModBpsk || mod == kModQpsk) {
    token.llr[0] = static_cast<int>(llr_value(token.i, mantissa, exponent));
    token.hard = token.i < 0 ? 1 : 0;
  }
  if (mod == kModQpsk) {
    token.llr[1] = static_cast<int>(llr_value(token.q, mantissa, exponent));
    token.hard |= token.q < 0 ? 2 : 0;
  }
  token.mod = mod;
  token.stage = Stage::Fifo;
  schedule(now_ + kDemapLatency + kFifoDelay, token);
}


}  // namespace pzl
