#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "pzl_model.h"
#include "pzl_model_core.h"

namespace {

int failures = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  std::printf("%s %s%s%s\n", condition ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ",
              detail.c_str());
  if (!condition) ++failures;
}

std::string text(const char* format, double a, double b = 0, double c = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof(buffer), format, a, b, c);
  return buffer;
}

// register map helpers
constexpr int kCommit = 0x00C;
constexpr int kIrqStatus = 0x010;
constexpr int kSlotErrors = 0x018;
constexpr int kStatus = 0x01C;
constexpr int kAgc = 0x020;

// R1 + R2 of the RING reset value, 6503 + 18542
constexpr int64_t kResetRingSum = 25045;
int carrier_reg(int carrier, int offset) { return 0x100 + 0x40 * carrier + offset; }

struct Harness {
  void* model;
  explicit Harness(int carriers) : model(pzl_model_create(carriers)) {}
  ~Harness() { pzl_model_destroy(model); }
  uint32_t read(int addr, int* error = nullptr) {
    int data = 0;
    const int status = pzl_model_apb_read(model, addr, &data);
    if (error) *error = status;
    return static_cast<uint32_t>(data);
  }
  int write(int addr, uint32_t data, int strb = 0xF) {
    return pzl_model_apb_write(model, addr, static_cast<int>(data), strb);
  }
  void idle(int cycles) {
    for (int index = 0; index < cycles; ++index) pzl_model_cycle(model, 0, 0, 0);
  }
  void sample(int carrier, int i, int q) {
    pzl_model_cycle(model, 1, (i & 0xFFF) | ((q & 0xFFF) << 12), carrier);
  }
};

// farrow against the designed cubic in real arithmetic

void test_farrow() {
  std::mt19937_64 random(1);
  std::uniform_int_distribution<int> value(-32768, 32767);
  std::uniform_int_distribution<int64_t> phase(0, (int64_t{1} << 30) - 1);

  bool exact_at_zero = true;
  double worst = 0.0;
  for (int trial = 0; trial < 400000; ++trial) {
    const int64_t a = value(random), b = value(random), c = value(random), d = value(random);
    if (pzl::farrow_sample(a, b, c, d, 0) != b) exact_at_zero = false;

    // full-scale corners and the top of the mu range now and then
    int64_t mu = phase(random);
    if (trial % 97 == 0) mu = (int64_t{1} << 30) - 1 - (mu & 0xFFF);
    const double x = static_cast<double>(mu) / (1 << 30);
    const double c3 = (56440.0 * (d - a) + 163814.0 * (b - c)) / 262144.0;
    const double c2 = (175610.0 * a - 331953.0 * b + 159515.0 * c + 6291.0 * d) / 262144.0;
    const double c1 = (c - b) - c2 - c3;
    double exact = b + x * (c1 + x * (c2 + x * c3));
    exact = std::min(32767.0, std::max(-32768.0, exact));
    worst = std::max(worst, std::fabs(pzl::farrow_sample(a, b, c, d, mu) - exact));
  }
  for (int64_t corner = 0; corner < 16; ++corner) {
    const int64_t a = corner & 1 ? 32767 : -32768, b = corner & 2 ? 32767 : -32768;
    const int64_t c = corner & 4 ? 32767 : -32768, d = corner & 8 ? 32767 : -32768;
    for (int64_t step = 0; step <= 64; ++step) {
      const int64_t mu = std::min(step << 24, (int64_t{1} << 30) - 1);
      const double x = static_cast<double>(mu) / (1 << 30);
      const double c3 = (56440.0 * (d - a) + 163814.0 * (b - c)) / 262144.0;
      const double c2 = (175610.0 * a - 331953.0 * b + 159515.0 * c + 6291.0 * d) / 262144.0;
      const double c1 = (c - b) - c2 - c3;
      const double exact = std::min(32767.0, std::max(-32768.0, b + x * (c1 + x * (c2 + x * c3))));
      worst = std::max(worst, std::fabs(pzl::farrow_sample(a, b, c, d, mu) - exact));
    }
  }
  // vectors from a separate big-integer evaluation of the fixed-point steps
  const int64_t vectors[8][6] = {{-32768, 32767, -32768, 32767, 1073741823, -32768},
                                 {32767, -32768, 32767, -32768, 536870912, -1},
                                 {1000, -2000, 3000, -4000, 123456789, -1450},
                                 {-5, 7, 11, -13, 987654321, 12},
                                 {713, 14225, -28967, 28262, 534836507, -10999},
                                 {-25972, -12210, -17930, 15963, 1007318097, -18270},
                                 {-450, 17138, -19403, -88, 28162508, 16443},
                                 {-4361, 20729, 3864, -8903, 836310264, 9320}};
  bool vectors_ok = true;
  std::string vector_detail;
  for (const auto& v : vectors) {
    const int64_t y = pzl::farrow_sample(v[0], v[1], v[2], v[3], v[4]);
    if (y != v[5]) {
      vectors_ok = false;
      vector_detail += text("mu %.0f gives %.0f, expected %.0f ", v[4], y, v[5]);
    }
  }
  check(vectors_ok, "farrow matches eight fixed-point vectors", vector_detail);
  check(exact_at_zero, "farrow returns x[n-2] at mu = 0");
  check(worst <= 1.78, "farrow within 1.78 LSB of the designed cubic", text("worst %.3f LSB", worst));

  // a constant input is low by 0.0361 mu (1 - mu)
  const double middle = pzl::farrow_sample(30000, 30000, 30000, 30000, int64_t{1} << 29);
  const double expected = 30000.0 * (1.0 - 0.0361 * 0.25);
  check(std::fabs(middle - expected) <= 1.5, "farrow passes a constant as x (1 - 0.0361 mu (1 - mu))",
        text("%.0f at mu = 0.5, expected %.1f", middle, expected));
}

// matched filter dc gain of the default sets

void test_fir() {
  bool unit_gain = true;
  std::string detail;
  for (int set = 0; set < pzl::kNumSets; ++set) {
    const std::vector<int16_t> coef = pzl::Model::default_coefficients(set);
    int64_t sum = coef[pzl::kNumCoef - 1];
    for (int tap = 0; tap < pzl::kNumCoef - 1; ++tap) sum += 2 * coef[tap];
    if (std::llabs(sum - 32768) > 4) unit_gain = false;

    const std::deque<int64_t> window(pzl::kNumTaps, 1000);
    const int64_t output = pzl::fir(window, coef);
    const double expected = 1000.0 * sum / 2048.0;
    if (std::fabs(output - expected) > 1.0) {
      unit_gain = false;
      detail += text("set %.0f output %.0f expected %.1f ", set, output, expected);
    }
  }
  check(unit_gain, "default sets sum to 32768 within 4 and filter dc exactly", detail);
}

// derotation table

void test_sine() {
  const double pi = std::acos(-1.0);
  double worst = 0.0;
  for (uint64_t index = 0; index < 4096; ++index) {
    int64_t sine = 0, cosine = 0;
    pzl::phase_sin_cos(static_cast<uint32_t>(index << 20), &sine, &cosine);
    const double angle = 2.0 * pi * (index + 0.5) / 4096.0;
    worst = std::max(worst, std::fabs(sine - 32767.0 * std::sin(angle)));
    worst = std::max(worst, std::fabs(cosine - 32767.0 * std::cos(angle)));
  }
  check(worst <= 0.5, "sine and cosine within 0.5 LSB of (p + 0.5) / 4096 turn", text("worst %.3f", worst));
}

// agc unit gain and square roots

void test_small_pieces() {
  bool identity = true;
  for (int64_t x = -2048; x < 2048; ++x) {
    if (pzl::agc_scale(x, pzl::kGainOne) != x) identity = false;
  }
  check(identity, "agc code 0x8000 is a gain of one");

  const double two = pzl::agc_scale(1000, 0x9000);
  check(two == 2000, "agc code 0x9000 doubles", text("got %.0f", two));

  bool roots = true;
  std::mt19937_64 random(2);
  for (int trial = 0; trial < 100000; ++trial) {
    const uint64_t value = random() >> (trial % 40);
    const uint64_t root = pzl::isqrt(value);
    const unsigned __int128 low = static_cast<unsigned __int128>(root) * root;
    const unsigned __int128 high = static_cast<unsigned __int128>(root + 1) * (root + 1);
    if (low > value || high <= value) roots = false;
  }
  check(roots, "isqrt is floor(sqrt)");
}

// m2m4 estimate of a constant-modulus signal in gaussian noise

void test_estimator() {
  bool close = true;
  std::string detail;
  for (double signal : {4096.0, 256.0}) {
    for (double snr_db : {0.0, 5.0, 10.0, 15.0}) {
      const double noise = signal / std::pow(10.0, snr_db / 10.0);
      const double mean_p2 = signal + noise;
      const double mean_p4 = signal * signal + 4.0 * signal * noise + 2.0 * noise * noise;
      const int64_t m2 = std::llround(256.0 * mean_p2);
      const int64_t m4 = std::llround(16.0 * mean_p4);
      const pzl::Scale scale = pzl::estimate_scale(m2, m4, 8, 16384);

      // p2 is |z|^2 / 2^14, so A / N in input units is sqrt(2^14 signal) / (2^14 noise)
      const double esn0 = scale.esn0 / 256.0;
      const double gain = std::ldexp(static_cast<double>(scale.gain), static_cast<int>(scale.exponent) - 33);
      const double truth = signal / noise;
      const double gain_truth = std::sqrt(16384.0 * signal) / (16384.0 * noise);
      if (std::fabs(esn0 / truth - 1.0) > 0.02 || std::fabs(gain / gain_truth - 1.0) > 0.02) {
        close = false;
        detail += text("p2 %.0f snr %.0f dB: ", signal, snr_db);
        detail += text("esn0 %.3f truth %.3f gain ratio %.4f ", esn0, truth, gain / gain_truth);
      }
    }
  }
  check(close, "esn0 and A/N within 2 % for exact moments", detail);

  const double default_gain = std::ldexp(163840.0, 6 - 33);
  const double nominal = std::sqrt(16384.0 * 4096.0) / (16384.0 * 409.6);
  check(std::fabs(default_gain / nominal - 1.0) < 1e-3, "default hold is A_NOM at 10 dB",
        text("ratio %.5f", default_gain / nominal));
}

// averages against a floating-point rounding of every step

void test_averages() {
  std::mt19937_64 random(3);
  std::uniform_int_distribution<int> amplitude(-32768, 32767);
  std::uniform_int_distribution<int> scale_bits(0, 15);
  bool exact = true;
  std::string detail;
  for (int shift = 0; shift <= 15 && exact; ++shift) {
    pzl::DemapCarrier demap;
    double m2 = 0.0;
    double m4 = 0.0;
    for (int n = 0; n < 3000; ++n) {
      const int bits = scale_bits(random);
      const int64_t i = amplitude(random) >> bits;
      const int64_t q = amplitude(random) >> bits;
      const double p2 = std::min(std::floor((double(i) * i + double(q) * q) / 16384.0), 131071.0);
      int weight = 0;
      while (weight < shift && (1 << weight) <= n) ++weight;
      const double unit = std::ldexp(1.0, weight);
      m2 += std::floor((256.0 * p2 - m2) / unit + (weight > 0 ? 0.5 : 0.0));
      m4 += std::floor((16.0 * p2 * p2 - m4) / unit + (weight > 0 ? 0.5 : 0.0));

      pzl::update_averages(&demap, i, q, shift);
      if (demap.m2 != static_cast<int64_t>(m2) || demap.m4 != static_cast<int64_t>(m4) ||
          demap.count != n + 1) {
        exact = false;
        detail = text("shift %.0f symbol %.0f", shift, n);
        break;
      }
    }
  }
  check(exact, "averages follow the rounded steps and weights", detail);

  pzl::DemapCarrier full;
  full.count = 32767;
  pzl::update_averages(&full, -32768, -32768, 8);
  check(full.count == 32767 && full.m2 == 131071 && full.m4 == 1073725440,
        "p2 clips at 2^17 - 1 and count saturates at 32767",
        text("count %.0f M2 %.0f M4 %.0f", full.count, full.m2, full.m4));
}

// register file and access rules

void test_registers() {
  Harness h(8);
  int error = 0;
  check(h.read(0x000) == 0x505A4C44u, "ID");
  check(h.read(0x004) == 8u, "BUILD");
  check(h.read(carrier_reg(3, 0x00)) == 0x22u && h.read(carrier_reg(3, 0x04)) == 0x80000000u &&
            h.read(carrier_reg(3, 0x0C)) == 0x00418937u && h.read(carrier_reg(3, 0x18)) == 0x2DAu,
        "per-carrier reset values");

  h.read(0x038, &error);
  check(error == 1, "unmapped global address");
  h.read(carrier_reg(2, 0x1C), &error);
  check(error == 1, "carrier offset 0x1C unmapped");
  const uint32_t above = h.read(carrier_reg(8, 0x00), &error);
  check(error == 1 && above == 0, "carrier block above N - 1 unmapped, data zero");
  h.read(0x1000 + 0x80 * 2 + 4 * 21, &error);
  check(error == 1, "coefficient word 21 unmapped");
  h.read(0x1400, &error);
  check(error == 1, "coefficient space ends at 0x1400");
  check(h.write(0x000, 1) == 1, "write to ID refused");
  check(h.write(carrier_reg(0, 0x24), 1) == 1, "write to ESN0 refused");
  check(h.write(kAgc, 0x1234, 0x7) == 1, "partial strobe refused");
  check(h.write(kSlotErrors, 0) == 0, "counter write accepted");

  h.write(kAgc, 0xFFFFFFFFu);
  h.idle(1);
  check(h.read(kAgc) == 0x001F1FFFu, "AGC reserved bits read zero");
  h.write(0x024, 0xFFFFFFFFu);
  h.idle(1);
  h.write(0x030, 0xFFFFFFFFu);
  h.idle(1);
  check(h.read(0x024) == 0xFFFFu && h.read(0x030) == 0xFFFFu, "LLR_SCALE and RHO_MIN keep [15:0]");
  check(h.read(carrier_reg(4, 0x14)) == 0x00890A80u, "CACQ reset value");
  check(h.read(0x028) == 0x000A807Au && h.read(0x02C) == 0x00083050u, "TLOCK and CLOCK reset values");
  check(h.read(carrier_reg(4, 0x10)) == 0x0DA806C4u, "CLOOP reset value");
  check(h.read(carrier_reg(4, 0x08)) == 0x8FC3058Fu, "TLOOP reset value with HOP_EN set");
  h.write(carrier_reg(5, 0x08), 0xFFFFFFFFu);
  h.idle(1);
  h.write(carrier_reg(5, 0x10), 0xFFFFFFFFu);
  h.idle(1);
  check(h.read(carrier_reg(5, 0x08)) == 0x9FFF1FFFu && h.read(carrier_reg(5, 0x10)) == 0x1FFF1FFFu,
        "TLOOP keeps HOP_EN in bit 31, CLOOP reserved bits read zero");
  h.write(carrier_reg(1, 0x00), 0xFFFFFFFFu);
  h.idle(1);
  check(h.read(carrier_reg(1, 0x00)) == 0xFFu, "CFG masked to [7:0]");
  h.write(0x1000 + 0x80 * 5 + 4 * 3, 0x0000FFFEu);
  h.idle(1);
  check(h.read(0x1000 + 0x80 * 5 + 4 * 3) == 0xFFFFFFFEu, "coefficient read sign-extended");
}

// direct apply to an idle carrier in cycle u = t + 2, pending until u + 2N
void commit_window(int carriers, bool flowing) {
  Harness h(carriers);
  const int cfg = carrier_reg(2, 0x00);
  const std::string name = text("N = %.0f, ", carriers) + (flowing ? "samples flowing" : "no input");
  int cycle = 0;
  auto step = [&]() {
    if (flowing) h.sample(cycle % carriers, 200, -200);
    else h.idle(1);
    ++cycle;
  };

  h.write(cfg, 0x23);
  step();
  for (int index = 0; index < 3 * carriers; ++index) step();

  const int t = cycle;
  h.write(kCommit, 1u << 2);
  step();
  const int last = t + 2 + 2 * carriers;
  bool held = true;
  bool refused = true;
  int cleared = -1;
  int accepted = -1;
  while (cycle <= last + 1) {
    const uint32_t pending = h.read(kCommit);
    if (cycle <= last && pending != 4u) held = false;
    if (cleared < 0 && pending == 0u) cleared = cycle;
    if (cycle == last && h.write(cfg, 0x45) != 1) refused = false;
    if (cycle == last + 1) accepted = h.write(cfg, 0x25);
    step();
  }
  check(held && cleared == last + 1, "direct apply to an idle carrier reads pending until u + 2N, " + name,
        text("first 0 in t + %.0f, expected t + %.0f", cleared - t, last + 1 - t));
  check(refused && accepted == 0 && h.read(cfg) == 0x25u, "shadow writes refused until u + 1 + 2N, " + name);
}

void test_commit() {
  for (int carriers : {8, 32}) {
    for (bool flowing : {false, true}) commit_window(carriers, flowing);
  }

  // set 1 is now selected by an enabled carrier
  Harness h(8);
  h.write(carrier_reg(2, 0x00), 0x23);
  h.idle(1);
  h.write(kCommit, 1u << 2);
  h.idle(2 + 2 * 8 + 1);
  check(h.read(kCommit) == 0u, "idle carrier commit done");
  check(h.write(0x1000 + 0x80 * 1, 5) == 1, "coefficient write to a set in use refused");
  check(h.write(0x1000 + 0x80 * 2, 5) == 0, "coefficient write to a free set accepted");
}

void test_input() {
  Harness h(8);
  h.write(carrier_reg(0, 0x00), 0x23);
  h.idle(1);
  h.write(kCommit, 1);
  h.idle(8);

  // align on slot 0, then a gap on carrier 0 and a slot error on slot 1
  for (int slot = 0; slot < 8; ++slot) h.sample(slot, 100, 0);
  check(h.read(kStatus) == 1u, "aligned after the first valid sample");
  pzl_model_cycle(h.model, 0, 0, 0);
  pzl_model_cycle(h.model, 1, 0, 5);
  for (int slot = 2; slot < 8; ++slot) h.sample(slot, 0, 0);
  h.idle(2);
  check(h.read(kSlotErrors) == 1u, "slot error counted", text("%.0f", h.read(kSlotErrors)));
  check(h.read(carrier_reg(0, 0x2C)) == 1u, "gap counted on the enabled carrier");
  check(h.read(kIrqStatus) == 0x5u, "SLOT_ERROR and GAP set", text("0x%.0f", h.read(kIrqStatus)));

  // w1c, and a counter clear in the cycle of an increment reads 1
  h.write(kIrqStatus, 0x1);
  h.idle(1);
  check(h.read(kIrqStatus) == 0x4u, "IRQ_STATUS write one to clear");
  h.write(kSlotErrors, 0);
  pzl_model_cycle(h.model, 1, 0, 7);
  h.idle(3);
  check(h.read(kSlotErrors) == 1u, "slot error two cycles after a counter clear still counts");

  // resync: status from t + 1, stopped for N cycles, then realigned
  h.write(0x008, 1);
  h.idle(1);
  check(h.read(kStatus) == 3u, "RESYNC and ALIGNED in the cycle after the write",
        text("0x%.0f", h.read(kStatus)));
  h.idle(1);
  check(h.read(kStatus) == 2u, "alignment lost one cycle later");
  for (int slot = 0; slot < 7; ++slot) h.sample(slot, 0, 0);
  check(h.read(kStatus) == 2u, "samples during the N-cycle stop are dropped");
  h.sample(3, 0, 0);
  check(h.read(kStatus) == 1u, "realigned on the next valid sample");
}

// output rate and sign conventions through the whole model

int run_constant(double step, int i, int q, int samples, std::vector<long long>* beats, uint32_t cfg = 0x23) {
  Harness h(8);
  h.write(carrier_reg(0, 0x04), static_cast<uint32_t>(std::llround(step * (1 << 30))));
  h.idle(1);
  h.write(carrier_reg(0, 0x08), 0);
  h.idle(1);
  h.write(carrier_reg(0, 0x00), cfg);
  h.idle(1);
  h.write(kCommit, 1);
  h.idle(8);
  for (int n = 0; n < samples; ++n) {
    for (int slot = 0; slot < 8; ++slot) {
      if (slot == 0) h.sample(0, i, q);
      else pzl_model_cycle(h.model, 1, 0, slot);
    }
  }
  pzl_model_flush(h.model);
  long long beat = 0;
  while (pzl_model_pop(h.model, 0, &beat)) beats->push_back(beat);
  return static_cast<int>(beats->size());
}

void test_output() {
  for (double step : {1.1, 1.37, 1.6180339, 2.0}) {
    std::vector<long long> beats;
    const int samples = 5000;
    const int symbols = run_constant(step, 300, 300, samples, &beats);
    const int64_t step_code = std::llround(step * (1 << 30));
    const double interpolants = std::floor((samples - 3) * double(1 << 30) / step_code) + 1;
    const double expected = std::ceil(interpolants / 2.0);
    check(std::fabs(symbols - expected) <= 1.0, "symbol count equals the sum of 1/W",
          text("step %.4f symbols %.0f expected %.0f", step, symbols, expected));

    bool sequence = true;
    for (size_t index = 0; index < beats.size(); ++index) {
      const unsigned long long value = static_cast<unsigned long long>(beats[index]);
      if (((value >> 32) & 0xFFFF) != index || ((value >> 48) & 1) != 0 || ((value >> 56) & 0x1F) != 0) {
        sequence = false;
      }
    }
    check(sequence, "sequence numbers count from 0, DROP and CARRIER zero", text("step %.4f", step));
  }

  const int quadrant_i[4] = {1, -1, -1, 1};
  const int quadrant_q[4] = {1, 1, -1, -1};
  for (int quadrant = 0; quadrant < 4; ++quadrant) {
    std::vector<long long> beats;
    run_constant(2.0, 300 * quadrant_i[quadrant], 300 * quadrant_q[quadrant], 400, &beats);
    bool signs = !beats.empty();
    for (size_t index = 50; index < beats.size(); ++index) {
      const unsigned long long value = static_cast<unsigned long long>(beats[index]);
      const int llr0 = static_cast<int>((value & 0x3F) ^ 0x20) - 0x20;
      const int llr1 = static_cast<int>(((value >> 6) & 0x3F) ^ 0x20) - 0x20;
      const int hard = static_cast<int>((value >> 24) & 0xF);
      const int expected_hard = (quadrant_i[quadrant] < 0 ? 1 : 0) | (quadrant_q[quadrant] < 0 ? 2 : 0);
      if (hard != expected_hard || (llr0 > 0) != (quadrant_i[quadrant] > 0) ||
          (llr1 > 0) != (quadrant_q[quadrant] > 0) || ((value >> 28) & 3) != 1) {
        signs = false;
      }
    }
    check(signs, "qpsk hard decision and llr signs of a noiseless point", text("quadrant %.0f", quadrant));
  }
}

void test_8psk_output() {
  const double pi = std::acos(-1.0);
  const int labels[8] = {4, 0, 1, 3, 2, 6, 7, 5};
  bool decided = true;
  std::string detail;
  for (int k = 0; k < 8; ++k) {
    std::vector<long long> beats;
    const int i = static_cast<int>(std::lround(424 * std::cos(k * pi / 4)));
    const int q = static_cast<int>(std::lround(424 * std::sin(k * pi / 4)));
    run_constant(2.0, i, q, 600, &beats, 0x25);
    for (size_t index = 50; index < beats.size(); ++index) {
      const unsigned long long value = static_cast<unsigned long long>(beats[index]);
      const int hard = static_cast<int>((value >> 24) & 0xF);
      bool signs = ((value >> 18) & 0x3F) == 0;
      for (int bit = 0; bit < 3; ++bit) {
        const int llr = static_cast<int>(((value >> (6 * bit)) & 0x3F) ^ 0x20) - 0x20;
        if ((llr > 0) == (((labels[k] >> bit) & 1) != 0)) signs = false;
      }
      if (hard != labels[k] || !signs || ((value >> 28) & 3) != 2) {
        if (decided) detail = text("point %.0f hard %.0f", k, hard);
        decided = false;
      }
    }
  }
  check(decided, "8psk hard decision and llr signs of a noiseless point through the model", detail);
}

// carrier loop decisions against the nearest point by angle

struct Constellation {
  double angle_step;
  double angle_offset;
  double magnitude;
  double window;
};

void test_cpr_decisions() {
  const double pi = std::acos(-1.0);
  const double degree = pi / 180.0;
  std::mt19937_64 random(7);
  std::uniform_real_distribution<double> angle(-pi, pi);
  std::uniform_real_distribution<double> radius(300.0, 23000.0);

  struct Case {
    int mod;
    int64_t ring_sum;
    bool acquiring;
  };
  const Case cases[6] = {{pzl::kModBpsk, kResetRingSum, true},
                         {pzl::kModQpsk, kResetRingSum, false},
                         {pzl::kMod8psk, kResetRingSum, true},
                         {pzl::kMod16apsk, kResetRingSum, true},
                         {pzl::kMod16apsk, kResetRingSum, false},
                         {pzl::kMod16apsk, 36000, true}};
  const char* names[4] = {"bpsk", "qpsk", "8psk", "16apsk"};
  for (const Case& item : cases) {
    const int mod = item.mod;
    const double threshold = item.ring_sum / 4.0;
    const double weight = item.acquiring ? 8.0 : 4.0;
    const std::string name =
        mod == pzl::kMod16apsk
            ? text("16apsk with R1 + R2 = %.0f, ", item.ring_sum) + (item.acquiring ? "acquiring" : "tracking")
            : names[mod];
    int compared = 0;
    bool points = true;
    bool votes = true;
    bool errors = true;
    std::string detail;
    for (int trial = 0; trial < 200000; ++trial) {
      const double r = radius(random);
      const double theta = angle(random);
      const int64_t z_i = std::llround(r * std::cos(theta));
      const int64_t z_q = std::llround(r * std::sin(theta));
      const double exact = std::atan2(static_cast<double>(z_q), static_cast<double>(z_i));
      const double magnitude = std::hypot(static_cast<double>(z_i), static_cast<double>(z_q));

      Constellation set = {pi, 0.0, 1.0, 45.0 * degree};
      if (mod == pzl::kModQpsk) set = {pi / 2, pi / 4, std::sqrt(2.0), 22.5 * degree};
      if (mod == pzl::kMod8psk) set = {pi / 4, 0.0, 1.0, 11.25 * degree};
      const bool outer = magnitude >= threshold;
      const bool weak = magnitude < 1024.0;
      if (std::fabs(magnitude - 1024.0) < 2.0) continue;
      if (mod == pzl::kMod16apsk) {
        if (std::fabs(magnitude - threshold) < 2.0) continue;
        set = outer ? Constellation{pi / 6, pi / 12, 1.0, 7.5 * degree}
                    : Constellation{pi / 2, pi / 4, 1.0, 22.5 * degree};
      }

      // nearest point, skipping symbols close to a boundary of the k / 256 lines
      const double steps = std::round((exact - set.angle_offset) / set.angle_step);
      const double point = set.angle_offset + steps * set.angle_step;
      const double offset = exact - point;
      if (std::fabs(std::fabs(offset) - set.angle_step / 2) < 0.1 * degree) continue;
      if (std::fabs(std::fabs(offset) - set.window) < 0.1 * degree) continue;
      ++compared;

      const pzl::Decision decision = pzl::cpr_decide(mod, z_i, z_q, item.ring_sum, item.acquiring);
      const double y_i = set.magnitude * magnitude * std::cos(offset);
      const double y_q = set.magnitude * magnitude * std::sin(offset);
      if (std::fabs(decision.y_i - y_i) > 3.0 || std::fabs(decision.y_q - y_q) > 3.0) {
        if (points) detail += text("z (%.0f, %.0f) y_i %.0f ", z_i, z_q, decision.y_i);
        points = false;
      }
      if (decision.vote != (!weak && std::fabs(offset) < set.window)) votes = false;
      double error = y_q;
      if (weak) error = 0.0;
      else if (mod == pzl::kMod16apsk && !outer) error = weight * y_q;
      if (std::fabs(decision.error - error) > (error == y_q ? 3.0 : 3.0 * weight)) errors = false;
    }
    check(points && compared > 100000, name + " stripped symbol is z times the nearest point",
          text("%.0f symbols ", compared) + detail);
    check(votes, name + " lock vote within half a sector of the point");
    check(errors, name + " phase error is the stripped quadrature part, 0 when weak");
  }
}

// 16-apsk ring boundary at radius (R1 + R2) / 4 and the saturated inner ring error

void test_ring_decision() {
  bool boundary = true;
  std::string detail;
  for (uint32_t ring : {0x000u, 0x055u, 0x100u, 0x2DAu, 0x400u, 0x7FFu}) {
    const uint64_t apsk = pzl::ring_constants(ring);
    const int64_t sum = static_cast<int64_t>((apsk & 0xFFFF) + ((apsk >> 16) & 0xFFFF));
    // smallest r on the axis with 16 r^2 >= sum^2, and on the diagonal with 32 r^2 >= sum^2
    const int64_t axis = (sum + 3) / 4;
    int64_t diagonal = static_cast<int64_t>(std::ceil(sum / std::sqrt(32.0))) - 2;
    while (32 * diagonal * diagonal < sum * sum) ++diagonal;
    const pzl::Decision axis_out = pzl::cpr_decide(pzl::kMod16apsk, axis, 0, sum, true);
    const pzl::Decision axis_in = pzl::cpr_decide(pzl::kMod16apsk, 0, -(axis - 1), sum, true);
    const pzl::Decision diagonal_out = pzl::cpr_decide(pzl::kMod16apsk, -diagonal, diagonal, sum, true);
    const pzl::Decision diagonal_in = pzl::cpr_decide(pzl::kMod16apsk, diagonal - 1, diagonal - 1, sum, true);
    const bool strong_in = (axis - 1) >= 1024;
    if (!axis_out.frequency_used || !diagonal_out.frequency_used ||
        (strong_in && (axis_in.frequency_used || diagonal_in.frequency_used))) {
      boundary = false;
      detail += text("RING 0x%03.0f sum %.0f axis %.0f ", ring, sum, axis);
    }
  }
  check(boundary, "16apsk outer ring from 16 |z|^2 >= (R1 + R2)^2 for six RING values", detail);

  // an outer point at 15 degrees strips to y_Q = floor(-1100 * 4240 / 2^14), unweighted
  const pzl::Decision zero = pzl::cpr_decide(pzl::kMod16apsk, 1100, 0, 0, false);
  const int64_t outer_q = static_cast<int64_t>(std::floor(-1100.0 * 4240.0 / 16384.0));
  check(zero.frequency_used && zero.error == outer_q,
        "16apsk with R1 = R2 = 0 puts every strong symbol on the outer ring",
        text("error %.0f expected %.0f", zero.error, outer_q));

  // the largest radii make every unsaturated symbol inner, where 8 y_Q clips
  const int64_t widest = 2 * 0xFFFF;
  const int64_t exact_q = static_cast<int64_t>(std::floor((11000.0 - 9000.0) * 11585.0 / 16384.0));
  const int64_t high_q = static_cast<int64_t>(std::floor(32767.0 * 11585.0 / 16384.0));
  const int64_t low_q = static_cast<int64_t>(std::floor(-32767.0 * 11585.0 / 16384.0));
  for (bool acquiring : {true, false}) {
    const int64_t weight = acquiring ? 8 : 4;
    const pzl::Decision high = pzl::cpr_decide(pzl::kMod16apsk, 0, 32767, widest, acquiring);
    const pzl::Decision low = pzl::cpr_decide(pzl::kMod16apsk, 32767, 0, widest, acquiring);
    const pzl::Decision exact = pzl::cpr_decide(pzl::kMod16apsk, 9000, 11000, widest, acquiring);
    const int64_t expected[3] = {std::min<int64_t>(weight * high_q, 131071), std::max<int64_t>(weight * low_q, -131072),
                                 weight * exact_q};
    check(high.error == expected[0] && low.error == expected[1] && exact.error == expected[2],
          std::string("16apsk inner ring error is sat_18(") + (acquiring ? "8" : "4") + " y_Q)",
          text("errors %.0f %.0f %.0f", high.error, low.error, exact.error) +
              text(" expected %.0f %.0f %.0f", expected[0], expected[1], expected[2]));
  }
}

// every point inside radius 1024 votes -1 and drives no detector

void test_weak_symbols() {
  bool quiet = true;
  std::string detail;
  for (int mod = 0; mod < 4; ++mod) {
    for (int64_t z_i = -1024; z_i <= 1024; ++z_i) {
      for (int64_t z_q = -1024; z_q <= 1024; ++z_q) {
        if (z_i * z_i + z_q * z_q >= 1048576) continue;
        const pzl::Decision decision = pzl::cpr_decide(mod, z_i, z_q, kResetRingSum, (z_i & 1) != 0);
        if (decision.vote || decision.error != 0 || decision.frequency_used) {
          if (quiet) detail = text("mod %.0f z (%.0f, %.0f)", mod, z_i, z_q);
          quiet = false;
        }
      }
    }
  }
  check(quiet, "weak symbols never vote locked and give e = 0", detail);

  // the first point on the axis outside the circle is strong again
  const pzl::Decision inside = pzl::cpr_decide(pzl::kModBpsk, 1023, 0, kResetRingSum, true);
  const pzl::Decision outside = pzl::cpr_decide(pzl::kModBpsk, 1024, 0, kResetRingSum, true);
  check(!inside.vote && outside.vote && outside.frequency_used, "weak threshold at |z|^2 = 2^20");
}

// a silent carrier never reports either lock, even with zero thresholds

void test_zero_carrier() {
  struct Setting {
    uint32_t tlock;
    uint32_t clock;
    uint32_t cacq;
    const char* name;
  };
  const Setting settings[3] = {{0x000A807Au, 0x00083050u, 0x00890A80u, "reset registers"},
                               {0x00000000u, 0x00000000u, 0x00890A80u, "zero thresholds"},
                               {0x00000000u, 0x00000000u, 0x00890A00u, "zero thresholds, FLL_MANT = 0"}};
  for (const Setting& setting : settings) {
    Harness h(8);
    h.write(0x028, setting.tlock);
    h.idle(1);
    h.write(0x02C, setting.clock);
    h.idle(1);
    for (int carrier = 0; carrier < 4; ++carrier) {
      h.write(carrier_reg(carrier, 0x14), setting.cacq);
      h.idle(1);
      h.write(carrier_reg(carrier, 0x00), 0x21u | (static_cast<uint32_t>(carrier) << 1));
      h.idle(1);
    }
    h.write(kCommit, 0xF);
    h.idle(8);

    bool silent = true;
    int fewest = 1 << 30;
    std::string detail;
    std::vector<int> counts(4, 0);
    for (int cycle = 0; cycle < 8 * 4 * 5000; ++cycle) {
      pzl_model_cycle(h.model, 1, 0, cycle % 8);
      long long beat = 0;
      for (int carrier = 0; carrier < 4; ++carrier) {
        while (pzl_model_pop(h.model, carrier, &beat)) {
          ++counts[carrier];
          if ((static_cast<unsigned long long>(beat) >> 30) & 3u) {
            if (silent) detail = text("carrier %.0f symbol %.0f", carrier, counts[carrier]);
            silent = false;
          }
        }
      }
    }
    h.idle(300);
    for (int carrier = 0; carrier < 4; ++carrier) {
      fewest = std::min(fewest, counts[carrier]);
      if (h.read(carrier_reg(carrier, 0x20)) & 3u) {
        silent = false;
        detail += text(" CSTATUS of carrier %.0f is 0x%.0f", carrier, h.read(carrier_reg(carrier, 0x20)));
      }
    }
    check(silent && fewest > 4000, std::string("all-zero carrier never shows TLOCK or CLOCK, ") + setting.name,
          text("%.0f symbols on the slowest carrier ", fewest) + detail);
  }
}

// frequency detector gain and the pull-in of a rotating carrier

int64_t qpsk_detector(double previous_angle, double angle) {
  const pzl::Decision previous = pzl::cpr_decide(pzl::kModQpsk, std::llround(8192 * std::cos(previous_angle)),
                                                 std::llround(8192 * std::sin(previous_angle)), 0, true);
  const pzl::Decision current = pzl::cpr_decide(pzl::kModQpsk, std::llround(8192 * std::cos(angle)),
                                                std::llround(8192 * std::sin(angle)), 0, true);
  return pzl::frequency_detector(pzl::kModQpsk,
                                 pzl::differential_product(current.y_i, current.y_q, previous.y_i, previous.y_q));
}

void test_frequency_detector() {
  const double pi = std::acos(-1.0);
  bool gain = true;
  std::string detail;
  for (double f : {-0.02, -0.005, 0.001, 0.004, 0.01, 0.03}) {
    for (double start : {0.3, 1.1, 2.0}) {
      const int64_t fd = qpsk_detector(start, start + 2 * pi * f);
      if (std::fabs(fd - 2048 * std::sin(2 * pi * f)) > 2.0) {
        gain = false;
        detail += text("f %.3f fd %.0f expected %.1f ", f, fd, 2048 * std::sin(2 * pi * f));
      }
    }
  }
  check(gain, "qpsk frequency detector is 2^11 sin(2 pi f) at A_NOM", detail);

  // pairs that cross a decision boundary keep the full slope
  bool crossing = true;
  detail.clear();
  for (double f : {-0.03, -0.01, 0.004, 0.02}) {
    for (double boundary : {0.0, 0.5 * pi, pi, 1.5 * pi}) {
      const int64_t fd = qpsk_detector(boundary - pi * f, boundary + pi * f);
      if (std::fabs(fd - 2048 * std::sin(2 * pi * f)) > 2.0) {
        crossing = false;
        detail += text("f %.3f fd %.0f expected %.1f ", f, fd, 2048 * std::sin(2 * pi * f));
      }
    }
  }
  check(crossing, "qpsk frequency detector across a decision boundary is 2^11 sin(2 pi f)", detail);

  // fold of w on the grid of each modulation against atan2, away from the fold lines
  std::mt19937_64 random(29);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const struct {
    int mod;
    double grid;
    const char* name;
  } grids[4] = {{pzl::kModBpsk, pi, "bpsk"}, {pzl::kModQpsk, pi / 2, "qpsk"}, {pzl::kMod8psk, pi / 4, "8psk"},
                {pzl::kMod16apsk, pi / 6, "16apsk"}};
  for (const auto& grid : grids) {
    bool folded = true;
    int compared = 0;
    double worst = 0.0;
    for (int trial = 0; trial < 100000; ++trial) {
      const double magnitude = 4.0 + 131000.0 * unit(random);
      const double angle = 2.0 * pi * unit(random);
      const int64_t w_i = std::llround(magnitude * std::cos(angle));
      const int64_t w_q = std::llround(magnitude * std::sin(angle));
      if (std::max(std::abs(w_i), std::abs(w_q)) > 131071) continue;
      const double exact_angle = std::atan2(static_cast<double>(w_q), static_cast<double>(w_i));
      const double point = std::round(exact_angle / grid.grid) * grid.grid;
      const double offset = exact_angle - point;
      if (std::fabs(offset) > 0.5 * grid.grid - 0.01) continue;
      pzl::Differential w;
      w.i = w_i;
      w.q = w_q;
      const double length = std::hypot(static_cast<double>(w_i), static_cast<double>(w_q));
      const double error = std::fabs(pzl::frequency_detector(grid.mod, w) - length * std::sin(offset));
      worst = std::max(worst, error);

      // the floor, and half an LSB in each of the two grid constants
      folded = folded && error <= 1.0 + length / 16384.0;
      ++compared;
    }
    pzl::Differential zero;
    folded = folded && pzl::frequency_detector(grid.mod, zero) == 0;
    check(folded && compared > 50000, std::string(grid.name) + " frequency detector is |w| sin of w against the grid",
          text("%.0f pairs, worst %.2f", compared, worst));
  }
}

struct Rotation {
  uint32_t freq;
  uint32_t status;
  int acquiring_symbols;
};

// one qpsk carrier at four samples per symbol with a fixed timing loop, turning by f per symbol
Rotation run_rotation(double f, uint32_t cacq, int samples) {
  const double pi = std::acos(-1.0);
  Harness h(8);
  h.write(carrier_reg(0, 0x04), 0x80000000u);
  h.idle(1);
  h.write(carrier_reg(0, 0x08), 0);
  h.idle(1);
  h.write(carrier_reg(0, 0x14), cacq);
  h.idle(1);
  h.write(carrier_reg(0, 0x00), 0x23);
  h.idle(1);
  h.write(kCommit, 1);
  h.idle(8);

  Rotation result = {0, 0, 0};
  for (int n = 0; n < samples; ++n) {
    const double phase = pi / 4 + pi * f * n / 2;
    h.sample(0, static_cast<int>(std::lround(400 * std::cos(phase))), static_cast<int>(std::lround(400 * std::sin(phase))));
    for (int slot = 1; slot < 8; ++slot) pzl_model_cycle(h.model, 1, 0, slot);
    if (n % 4 == 0 && (h.read(carrier_reg(0, 0x20)) & 8u)) ++result.acquiring_symbols;
  }
  h.idle(200);
  result.freq = h.read(carrier_reg(0, 0x28));
  result.status = h.read(carrier_reg(0, 0x20));
  return result;
}

void test_pull_in() {
  for (double f : {0.006, -0.012, 0.02}) {
    const Rotation run = run_rotation(f, 0x00890A80u, 80000);
    const double freq = static_cast<int32_t>(run.freq) / 4294967296.0;
    check(std::fabs(freq / f - 1.0) < 0.01 && (run.status & 0xAu) == 0x2u && run.acquiring_symbols > 256,
          "fll pulls FREQ to the carrier rotation, then hands over",
          text("f %.4f FREQ %.5f CSTATUS %.0f ", f, freq, run.status) +
              text("acquiring for %.0f symbols", run.acquiring_symbols));
  }

  const Rotation off = run_rotation(0.02, 0x00890A00u, 80000);
  check(off.acquiring_symbols == 0 && (off.status & 0x8u) == 0, "FLL_MANT = 0 never acquires",
        text("acquiring for %.0f symbols", off.acquiring_symbols));
}

// carrier lock of a silent carrier forced to full lock falls after 134 weak symbols at the reset CLOCK

class ForcedLock : public pzl::ProbeHooks {
 public:
  void interp(int, const pzl::Token&, pzl::InterpCarrier*) override {}
  void cpr(int carrier, const pzl::Token&, pzl::CprCarrier* cpr) override {
    if (carrier != 0) return;
    if (symbols == kStart) {
      cpr->lock_metric = 1 << 16;
      cpr->lock = true;
      cpr->acq = false;
      cpr->count = 0;
    }
    if (symbols > kStart) held.push_back(cpr->lock);
    ++symbols;
  }
  static constexpr int kStart = 100;
  int symbols = 0;
  std::vector<bool> held;
};

void test_lock_drop() {
  pzl::Model model(8);
  ForcedLock hooks;
  model.set_probe_hooks(&hooks);
  model.apb_write(carrier_reg(0, 0x00), 0x23u, 0xF);
  model.cycle(false, 0, 0);
  model.apb_write(kCommit, 1u, 0xF);
  for (int cycle = 0; cycle < 100; ++cycle) model.cycle(false, 0, 0);
  for (int cycle = 0; cycle < 32 * 400; ++cycle) model.cycle(true, 0, static_cast<uint32_t>(cycle % 8));
  for (int cycle = 0; cycle < 300; ++cycle) model.cycle(false, 0, 0);

  std::vector<int> clock;
  uint64_t beat = 0;
  while (model.pop(0, &beat)) clock.push_back(static_cast<int>((beat >> 31) & 1));
  int updates = -1;
  for (size_t index = 0; index < hooks.held.size(); ++index) {
    if (!hooks.held[index]) {
      updates = static_cast<int>(index) + 1;
      break;
    }
  }
  const size_t last = ForcedLock::kStart + 133;
  const bool reported = clock.size() > last && clock[last - 1] == 1 && clock[last] == 0;
  check(updates == 134 && reported, "forced lock falls after 134 weak symbols and CLOCK falls in the same beat",
        text("lock fell at update %.0f, %.0f beats", updates, clock.size()));
}

// timing loop filter scaled by G from STEP, against exact rational arithmetic

__extension__ typedef __int128 Exact;

Exact floor_divide(Exact numerator, Exact denominator) {
  Exact quotient = numerator / denominator;
  if (numerator % denominator != 0 && numerator < 0) --quotient;
  return quotient;
}

Exact clamp(Exact value, Exact low, Exact high) { return std::min(high, std::max(low, value)); }

// frequency start f_A against exact arithmetic, and the limit through the whole model

class ForcedFrequency : public pzl::ProbeHooks {
 public:
  ForcedFrequency(int64_t freq, bool acq, bool lock) : freq_(freq), acq_(acq), lock_(lock) {}
  void interp(int, const pzl::Token&, pzl::InterpCarrier*) override {}
  void cpr(int carrier, const pzl::Token&, pzl::CprCarrier* cpr) override {
    if (carrier != 0) return;
    if (symbols == kStart) {
      cpr->freq = freq_;
      cpr->acq = acq_;
      cpr->lock = lock_;
      cpr->lock_metric = lock_ ? 1 << 16 : 0;
      cpr->count = 0;
    }
    if (symbols == kStart + 1) after = cpr->freq;
    ++symbols;
  }
  static constexpr int kStart = 50;
  int symbols = 0;
  int64_t after = 0;

 private:
  int64_t freq_;
  bool acq_;
  bool lock_;
};

int64_t forced_frequency(int64_t freq, bool acq, bool lock) {
  pzl::Model model(8);
  ForcedFrequency hooks(freq, acq, lock);
  model.set_probe_hooks(&hooks);
  model.apb_write(carrier_reg(0, 0x00), 0x23u, 0xF);
  model.cycle(false, 0, 0);
  model.apb_write(kCommit, 1u, 0xF);
  for (int cycle = 0; cycle < 100; ++cycle) model.cycle(false, 0, 0);
  for (int cycle = 0; cycle < 8 * 4 * 80; ++cycle) model.cycle(true, 0, static_cast<uint32_t>(cycle % 8));
  return hooks.symbols > ForcedFrequency::kStart + 1 ? hooks.after : -1;
}

void test_frequency_limit() {
  std::mt19937_64 random(31);
  std::uniform_int_distribution<uint32_t> word(0, 0xFFFFFFFFu);
  std::uniform_int_distribution<int64_t> detector(-(1 << 17), (1 << 17) - 1);
  bool exact = true;
  bool limited = false;
  std::string detail;
  for (int trial = 0; trial < 400000; ++trial) {
    const int64_t freq = static_cast<int32_t>(word(random)) >> (trial % 8);
    const int64_t fd = trial % 5 == 0 ? detector(random) >> 8 : detector(random);
    const uint32_t cacq = word(random) & 0x00FF1FFFu;
    const bool driving = trial % 4 != 0;
    const Exact term = floor_divide(Exact{fd} * (cacq & 0xFF) * 4096, Exact{1} << ((cacq >> 8) & 0x1F));
    const Exact expected = driving ? clamp(Exact{freq} + term, -(Exact{1} << 27), (Exact{1} << 27) - 1) : Exact{freq};
    if (pzl::frequency_start(freq, fd, cacq, driving) != expected) {
      if (exact) detail = text("freq %.0f fd %.0f CACQ %.0f", freq, fd, cacq);
      exact = false;
    }
    if (driving && (expected == -(Exact{1} << 27) || expected == (Exact{1} << 27) - 1)) limited = true;
  }
  check(exact && limited, "f_A is freq + t_F limited to [-2^27, 2^27) while acquiring without lock", detail);

  // a silent carrier has fd = 0 and e = 0, so only the limit can move freq
  const int64_t far = int64_t{1} << 28;
  const int64_t acquiring = forced_frequency(far, true, false);
  const int64_t negative = forced_frequency(-far, true, false);
  const int64_t inside = forced_frequency((int64_t{1} << 27) - 5, true, false);
  const int64_t tracking = forced_frequency(far, false, false);
  const int64_t locked = forced_frequency(far, true, true);
  check(acquiring == (int64_t{1} << 27) - 1 && negative == -(int64_t{1} << 27) && inside == (int64_t{1} << 27) - 5 &&
            tracking == far && locked == far,
        "freq of 2^28 is limited in acquisition without lock and kept in tracking or with lock",
        text("%.0f %.0f %.0f ", acquiring, negative, inside) + text("%.0f %.0f", tracking, locked));
}

void test_timing_loop() {
  const uint32_t steps[5] = {0x80000000u, 0xFFFFFFFFu, 0x40000000u, 1181116006u, 0x5C000000u};
  const int64_t ratios[5] = {256, 512, 128, 141, 184};
  bool ratio_ok = true;
  for (int index = 0; index < 5; ++index) ratio_ok = ratio_ok && pzl::step_ratio(steps[index]) == ratios[index];
  check(ratio_ok, "G = 256 at STEP 2.0, 512 at 2^32 - 1, 128 at 1.0, 141 at 1.1");

  std::mt19937_64 random(17);
  std::uniform_int_distribution<int64_t> error_value(-(1 << 17), (1 << 17) - 1);
  std::uniform_int_distribution<int64_t> ratio_value(128, 512);
  std::uniform_int_distribution<uint32_t> word(0, 0xFFFFFFFFu);
  bool unscaled = true;
  bool exact = true;
  std::string detail;
  for (int trial = 0; trial < 400000; ++trial) {
    const int64_t error = trial % 7 == 0 ? error_value(random) >> 10 : error_value(random);
    const uint32_t tloop = word(random) & 0x1FFF1FFFu;
    const uint32_t tpull = word(random) & 0x00FFFFFFu;
    const Exact range = Exact{tpull} * 32;
    const int64_t integrator = static_cast<int64_t>(clamp(static_cast<int32_t>(word(random)) >> 2, -range, range));
    const int64_t ratio = trial % 2 == 0 ? 256 : ratio_value(random);
    const Exact kp_mant = tloop & 0xFF;
    const int kp_shift = static_cast<int>((tloop >> 8) & 0x1F);
    const Exact ki_mant = (tloop >> 16) & 0xFF;
    const int ki_shift = static_cast<int>((tloop >> 24) & 0x1F);

    // prop = floor(u KP_MANT G 2^(1 - KP_SHIFT)), inc = floor(u KI_MANT G 2^(6 - KI_SHIFT) + 1/2)
    const Exact proportional = clamp(floor_divide(Exact{error} * kp_mant * ratio * 2, Exact{1} << kp_shift),
                                     -(Exact{1} << 31), (Exact{1} << 31) - 1);
    const Exact increment =
        clamp(floor_divide(Exact{error} * ki_mant * ratio * 128 + (Exact{1} << ki_shift), Exact{1} << (ki_shift + 1)),
              -(Exact{1} << 30), (Exact{1} << 30) - 1);
    const bool hop = trial % 3 == 0;
    const Exact correction = clamp(proportional + floor_divide(integrator, 32) + (hop ? ratio * 524288 : 0),
                                   -(Exact{1} << 31), (Exact{1} << 31) - 1);
    const Exact next = clamp(integrator + increment, -range, range);

    const pzl::LoopOutput loop = pzl::timing_loop(error, tloop, tpull, ratio, integrator, hop);
    if (loop.correction != correction || loop.integrator != next) {
      if (exact) detail = text("u %.0f TLOOP %.0f G %.0f", error, tloop, ratio);
      exact = false;
    }

    // at G = 256 the filter is the unscaled one with prop = floor(u KP_MANT 2^(9 - KP_SHIFT))
    if (ratio == 256 && !hop) {
      const Exact old_proportional = clamp(floor_divide(Exact{error} * kp_mant * 512, Exact{1} << kp_shift),
                                           -(Exact{1} << 31), (Exact{1} << 31) - 1);
      if (loop.correction != clamp(old_proportional + floor_divide(integrator, 32), -(Exact{1} << 31),
                                   (Exact{1} << 31) - 1)) {
        unscaled = false;
      }
    }
  }
  check(exact, "timing loop with kp = KP_MANT G, ki = KI_MANT G and the hop term G 2^19 matches exact arithmetic",
        detail);
  check(unscaled, "timing loop at G = 256 equals the unscaled filter");
}

// timing lock from the mean deviation of the on-time power

struct LockReference {
  uint64_t sp = 0;
  uint64_t sa = 0;
  uint64_t age = 0;
  bool lock = false;

  void update(int64_t i, int64_t q, uint32_t tlock) {
    const uint64_t on = tlock & 0xFF;
    const uint64_t off = (tlock >> 8) & 0xFF;
    const uint64_t scale = uint64_t{1} << ((tlock >> 16) & 0xF);
    const uint64_t vp = static_cast<uint64_t>(i * i + q * q) / 65536;
    const uint64_t m = std::min<uint64_t>(sp / scale, 131071);
    const uint64_t dev = std::min<uint64_t>(vp > m ? vp - m : m - vp, 65535);
    sp = sp - sp / scale + vp;
    sa = sa - sa / scale + dev;
    age = std::min<uint64_t>(age + 1, 65535);
    const bool powered = sp >= 8 * scale;
    const bool rise = age >= scale && powered && sa <= on * sp / 256;
    const bool fall = !powered || sa > off * sp / 256;
    lock = lock ? !fall : rise;
  }
};

void test_timing_lock() {
  std::mt19937_64 random(19);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::uniform_int_distribution<uint32_t> word(0, 0xFFFFFFFFu);
  const double pi = std::acos(-1.0);

  // random registers and signals against the reference, symbol by symbol
  bool same = true;
  bool toggled = false;
  std::string detail;
  for (int run = 0; run < 400 && same; ++run) {
    uint32_t tlock = word(random) & 0x000FFFFFu;
    if (run % 4 == 0) tlock = (tlock & 0xFFFF) | (static_cast<uint32_t>(run % 8) << 16);
    pzl::TedCarrier ted;
    LockReference reference;
    const double level = std::ldexp(1.0, static_cast<int>(word(random) % 15));
    const double spread = (word(random) % 100) / 100.0;
    bool previous = false;
    for (int symbol = 0; symbol < 3000; ++symbol) {
      const double angle = 2.0 * pi * (word(random) % 4) / 4.0 + pi / 4;
      const double i = std::min(32767.0, std::max(-32768.0, level * (std::cos(angle) + spread * noise(random))));
      const double q = std::min(32767.0, std::max(-32768.0, level * (std::sin(angle) + spread * noise(random))));
      const int64_t x_i = std::llround(i);
      const int64_t x_q = std::llround(q);
      pzl::timing_lock(&ted, x_i, x_q, tlock);
      reference.update(x_i, x_q, tlock);
      if (ted.power != static_cast<int64_t>(reference.sp) || ted.deviation != static_cast<int64_t>(reference.sa) ||
          ted.age != static_cast<int64_t>(reference.age) || ted.lock != reference.lock) {
        detail = text("TLOCK %.0f symbol %.0f", tlock, symbol);
        same = false;
        break;
      }
      if (ted.lock != previous) toggled = true;
      previous = ted.lock;
    }
  }
  check(same && toggled, "timing lock accumulators and flag match the TLOCK rules for random registers", detail);

  // reset TLOCK: a constant-power carrier locks, noise alone does not, and lock falls when the power spreads
  pzl::TedCarrier ted;
  int locked_at = -1;
  for (int symbol = 0; symbol < 8000 && locked_at < 0; ++symbol) {
    const double angle = pi / 4 + pi / 2 * (word(random) % 4);
    pzl::timing_lock(&ted, std::llround(8192 * std::cos(angle)), std::llround(8192 * std::sin(angle)), 0x000A807Au);
    if (ted.lock) locked_at = symbol + 1;
  }
  int lost_after = -1;
  for (int symbol = 0; symbol < 4000 && lost_after < 0 && locked_at > 0; ++symbol) {
    pzl::timing_lock(&ted, std::llround(5793 * noise(random)), std::llround(5793 * noise(random)), 0x000A807Au);
    if (!ted.lock) lost_after = symbol + 1;
  }
  check(locked_at >= 1024 && locked_at <= 4000 && lost_after > 0,
        "constant power locks at the reset TLOCK between 1,024 and 4,000 symbols, Gaussian power unlocks",
        text("locked at %.0f, lost after %.0f", locked_at, lost_after));

  pzl::TedCarrier silent;
  pzl::TedCarrier gaussian;
  bool quiet = true;
  for (int symbol = 0; symbol < 20000; ++symbol) {
    pzl::timing_lock(&silent, 0, 0, 0x00000000u);
    pzl::timing_lock(&gaussian, std::llround(5793 * noise(random)), std::llround(5793 * noise(random)), 0x000A807Au);
    if (silent.lock || gaussian.lock) quiet = false;
  }
  check(quiet, "zero input with TLOCK = 0 and Gaussian power at the reset TLOCK never lock");
}

// half-symbol hop against a window-by-window reference

struct HopReference {
  std::vector<uint64_t> on;
  std::vector<uint64_t> mid;
  uint64_t reference = 0;
  int remaining = 0;

  // h of one symbol, from the powers kept for the whole window
  bool update(int64_t on_i, int64_t on_q, int64_t mid_i, int64_t mid_q, bool lock) {
    on.push_back(static_cast<uint64_t>(on_i * on_i + on_q * on_q) / 65536);
    mid.push_back(static_cast<uint64_t>(mid_i * mid_i + mid_q * mid_q) / 65536);
    bool hop = false;
    if (on.size() == 256) {
      long long difference = 0;
      uint64_t sum = 0;
      for (size_t index = 0; index < 256; ++index) {
        const long long r = static_cast<long long>(reference);
        difference += std::min(std::llabs(static_cast<long long>(on[index]) - r), 65535LL);
        difference -= std::min(std::llabs(static_cast<long long>(mid[index]) - r), 65535LL);
        sum += on[index];
      }
      hop = !lock && reference >= 8 && difference > static_cast<long long>(16 * reference);
      reference = sum / 256;
      on.clear();
      mid.clear();
    }
    const bool active = hop || remaining > 0;
    remaining = hop ? 7 : std::max(remaining - 1, 0);
    return active;
  }
};

void test_half_symbol_hop() {
  std::mt19937_64 random(23);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::uniform_int_distribution<int> coin(0, 99);

  // random levels, spreads and lock, symbol by symbol
  bool same = true;
  int hops = 0;
  std::string detail;
  for (int run = 0; run < 60 && same; ++run) {
    pzl::TedCarrier ted;
    HopReference reference;
    const double level = std::ldexp(1.0, 6 + run % 10);
    const double on_spread = (run % 5) * 0.25;
    const double mid_spread = ((run / 5) % 5) * 0.25;
    const int lock_percent = run % 3 == 0 ? 0 : 10 * (run % 7);
    for (int symbol = 0; symbol < 3000; ++symbol) {
      auto rail = [&](double spread) {
        return std::min<int64_t>(32767, std::max<int64_t>(-32768, std::llround(level * (1.0 + spread * noise(random)))));
      };
      const int64_t on_i = rail(on_spread);
      const int64_t on_q = rail(on_spread);
      const int64_t mid_i = rail(mid_spread);
      const int64_t mid_q = rail(mid_spread);
      ted.lock = coin(random) < lock_percent;
      const bool expected = reference.update(on_i, on_q, mid_i, mid_q, ted.lock);
      if (pzl::half_symbol_hop(&ted, on_i, on_q, mid_i, mid_q, true) != expected) {
        detail = text("run %.0f symbol %.0f", run, symbol);
        same = false;
        break;
      }
      if (expected && ted.hop_remaining == 7) ++hops;
    }
  }
  check(same && hops > 20, "half-symbol hop flag follows the window rule for random levels, spreads and lock",
        text("%.0f hops", hops) + (detail.empty() ? "" : ", " + detail));

  // spread on-time and steady mid power: the first decision at symbol 512, eight symbols with h
  pzl::TedCarrier ted;
  pzl::TedCarrier disabled;
  std::vector<int> flagged;
  bool same_state = true;
  bool never = true;
  for (int symbol = 1; symbol <= 1100; ++symbol) {
    const int64_t on = std::llround(8192 * (1.0 + 0.5 * noise(random)));
    if (pzl::half_symbol_hop(&ted, on, 0, 8192, 0, true)) flagged.push_back(symbol);
    never = never && !pzl::half_symbol_hop(&disabled, on, 0, 8192, 0, false);
    same_state = same_state && disabled.hop_reference == ted.hop_reference && disabled.hop_sum == ted.hop_sum &&
                 disabled.hop_difference == ted.hop_difference && disabled.hop_position == ted.hop_position &&
                 disabled.hop_remaining == 0;
  }
  const std::vector<int> expected = {512, 513, 514, 515, 516, 517, 518, 519, 768, 769, 770, 771, 772, 773, 774, 775,
                                     1024, 1025, 1026, 1027, 1028, 1029, 1030, 1031};
  check(flagged == expected, "spread on-time power hops at symbols 512, 768 and 1024 for eight symbols each",
        text("%.0f flagged symbols", flagged.size()));
  check(never && same_state, "HOP_EN = 0 never hops and updates the window state as with HOP_EN = 1");

  // no hop while locked, for a silent carrier, or when the mid power spreads more
  pzl::TedCarrier locked;
  pzl::TedCarrier silent;
  pzl::TedCarrier centred;
  bool quiet = true;
  for (int symbol = 0; symbol < 3000; ++symbol) {
    const int64_t on = std::llround(8192 * (1.0 + 0.5 * noise(random)));
    const int64_t mid = std::llround(8192 * (1.0 + 0.5 * noise(random)));
    locked.lock = true;
    quiet = quiet && !pzl::half_symbol_hop(&locked, on, 0, 8192, 0, true);
    quiet = quiet && !pzl::half_symbol_hop(&silent, 0, 0, 0, 0, true);
    quiet = quiet && !pzl::half_symbol_hop(&centred, 8192, 0, mid, 0, true);
  }
  check(quiet, "no hop with LOCK set, with zero input or with the spread on the mid interpolants");
}

// hop through the whole model: QPSK at 4 samples per symbol with the gains at 0, so that every correction is h G 2^19

class CorrectionLog : public pzl::ProbeHooks {
 public:
  void interp(int carrier, const pzl::Token&, pzl::InterpCarrier* interp) override {
    if (carrier != 0) return;
    for (const pzl::Correction& correction : interp->queue) {
      if (correction.visible > last_visible) {
        values.push_back(correction.value);
        last_visible = correction.visible;
      }
    }
  }
  void cpr(int carrier, const pzl::Token& token, pzl::CprCarrier*) override {
    if (carrier == 0 && powers.size() < 500) powers.push_back(static_cast<double>(token.i * token.i + token.q * token.q));
  }

  // mean deviation of the on-time power over its mean, large when the on-time interpolants fall between symbols
  double spread() const {
    double mean = 0.0;
    for (double power : powers) mean += power / powers.size();
    double deviation = 0.0;
    for (double power : powers) deviation += std::fabs(power - mean) / powers.size();
    return deviation / mean;
  }

  int64_t last_visible = -1;
  std::vector<int64_t> values;
  std::vector<double> powers;
};

std::vector<int64_t> hop_corrections(int offset, uint32_t tloop, double* spread = nullptr) {
  const double pi = std::acos(-1.0);
  std::mt19937_64 random(37);
  const int symbols = 1200;
  const int span = 64;
  std::vector<double> wave_i(4 * symbols + 2 * span, 0.0);
  std::vector<double> wave_q(wave_i.size(), 0.0);
  for (int symbol = 0; symbol < symbols; ++symbol) {
    const double angle = pi / 4 + pi / 2 * static_cast<double>(random() % 4);
    for (int tap = -span; tap <= span; ++tap) {
      const int sample = 4 * symbol + offset + tap + span;
      if (sample < 0 || sample >= static_cast<int>(wave_i.size())) continue;
      const double pulse = pzl::rrc_pulse(tap / 4.0, 0.05);
      wave_i[sample] += 600 * pulse * std::cos(angle);
      wave_q[sample] += 600 * pulse * std::sin(angle);
    }
  }

  pzl::Model model(8);
  CorrectionLog log;
  model.set_probe_hooks(&log);
  const uint32_t writes[3][2] = {{0x04, 0x80000000u}, {0x08, tloop}, {0x00, 0x23u}};
  for (const auto& write : writes) {
    model.apb_write(carrier_reg(0, static_cast<int>(write[0])), write[1], 0xF);
    model.cycle(false, 0, 0);
  }
  model.apb_write(kCommit, 1u, 0xF);
  for (int cycle = 0; cycle < 100; ++cycle) model.cycle(false, 0, 0);
  for (size_t sample = 0; sample < wave_i.size(); ++sample) {
    const int64_t i = std::min<int64_t>(2047, std::max<int64_t>(-2048, std::llround(wave_i[sample])));
    const int64_t q = std::min<int64_t>(2047, std::max<int64_t>(-2048, std::llround(wave_q[sample])));
    model.cycle(true, static_cast<uint32_t>((i & 0xFFF) | ((q & 0xFFF) << 12)), 0);
    for (int slot = 1; slot < 8; ++slot) model.cycle(true, 0, static_cast<uint32_t>(slot));
  }
  if (spread != nullptr) *spread = log.spread();
  return log.values;
}

void test_hop_through_model() {
  const int64_t hop = int64_t{256} << 19;
  std::vector<int> hopped;
  std::string detail;
  bool values_ok = true;
  int widest = -1;
  double widest_spread = 0.0;
  for (int offset = 0; offset < 4; ++offset) {
    double spread = 0.0;
    const std::vector<int64_t> values = hop_corrections(offset, 0x80000000u, &spread);
    if (spread > widest_spread) {
      widest = offset;
      widest_spread = spread;
    }
    std::vector<int> flagged;
    for (size_t index = 0; index < values.size(); ++index) {
      if (values[index] == hop) flagged.push_back(static_cast<int>(index) + 1);
      else if (values[index] != 0) values_ok = false;
    }
    detail += text("offset %.0f: on-time spread %.2f, %.0f", offset, spread, values.size()) +
              text(" corrections, %.0f with h", flagged.size()) +
              (flagged.empty() ? "" : text(" from symbol %.0f", flagged[0])) + ". ";
    const bool eight = flagged.size() == 8 && flagged.front() == 512 && flagged.back() == 519;
    if (eight) hopped.push_back(offset);
    if (!eight && !flagged.empty()) values_ok = false;
  }
  check(values_ok && hopped.size() == 1 && hopped[0] == widest,
        "only the sample offset with the widest on-time power spread hops, at symbol 512 with eight corrections of "
        "G 2^19, and never again",
        detail);

  bool disabled = true;
  for (int offset : hopped) {
    for (int64_t value : hop_corrections(offset, 0x00000000u)) disabled = disabled && value == 0;
  }
  check(disabled && !hopped.empty(), "the same carriers with HOP_EN = 0 never hop");
}

// timing detector normalizers against the exact functions

void test_normalizers() {
  std::mt19937_64 random(11);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<std::pair<int64_t, int64_t>> inputs = {
      {1, 0}, {-1, 0}, {0, 1}, {0, -1}, {1, 1}, {-1, -1}, {32767, 0}, {-32768, 0}, {0, -32768},
      {-32768, -32768}, {32767, 32767}, {-32768, 32767}, {8192, 0}, {5793, 5793}, {2048, 0}, {-3, 2}};
  for (int trial = 0; trial < 300000; ++trial) {
    const double magnitude = std::pow(2.0, 15.5 * unit(random));
    const double angle = 2.0 * std::acos(-1.0) * unit(random);
    const int64_t i = std::min<int64_t>(32767, std::max<int64_t>(-32768, std::llround(magnitude * std::cos(angle))));
    const int64_t q = std::min<int64_t>(32767, std::max<int64_t>(-32768, std::llround(magnitude * std::sin(angle))));
    inputs.push_back({i, q});
  }

  double worst_cordic = 0.0;
  for (const auto& input : inputs) {
    if (input.first == 0 && input.second == 0) continue;
    const pzl::Normalized n = pzl::normalize_cordic(input.first, input.second);
    const double scale = 8192.0 / std::hypot(static_cast<double>(input.first), static_cast<double>(input.second));
    worst_cordic = std::max(worst_cordic, std::fabs(n.i - input.first * scale));
    worst_cordic = std::max(worst_cordic, std::fabs(n.q - input.second * scale));
  }
  const pzl::Normalized zero = pzl::normalize_cordic(0, 0);
  check(worst_cordic <= 1.0 && zero.i == 0 && zero.q == 0, "cordic within 1 LSB of A_NOM x / |x|",
        text("worst %.3f LSB", worst_cordic));

  double worst_reciprocal = 0.0;
  bool zeros = true;
  for (uint32_t rho_min : {0x0u, 0x1u, 0x100u, 0x400u, 0x4000u, 0xFFFFu, 0xABCD0400u}) {
    const double clamp = static_cast<double>(rho_min & 0xFFFFu) * 4096.0;
    for (const auto& input : inputs) {
      const double i = static_cast<double>(input.first);
      const double q = static_cast<double>(input.second);
      const pzl::Normalized n = pzl::normalize_reciprocal(input.first, input.second, rho_min);
      if (input.first == 0 && input.second == 0) {
        zeros = zeros && n.i == 0 && n.q == 0;
        continue;
      }
      const double denominator = std::max(i * i + q * q, clamp);
      const double exact_i = std::min(32767.0, std::max(-32768.0, 67108864.0 * i / denominator));
      const double exact_q = std::min(32767.0, std::max(-32768.0, 67108864.0 * q / denominator));
      worst_reciprocal = std::max(worst_reciprocal, std::fabs(n.i - exact_i));
      worst_reciprocal = std::max(worst_reciprocal, std::fabs(n.q - exact_q));
    }
    zeros = zeros && pzl::normalize_reciprocal(0, 0, rho_min).i == 0;
  }
  check(worst_reciprocal <= 1.0 && zeros, "reciprocal within 1 LSB of sat_16(A_NOM^2 x / max(|x|^2, R))",
        text("worst %.3f LSB", worst_reciprocal));
}

// ring-ratio constants against floating point

void test_ring() {
  char word[32];
  std::snprintf(word, sizeof(word), "0x%012llx", static_cast<unsigned long long>(pzl::ring_constants(0x2DA)));
  check(pzl::ring_constants(0x2DA) == 0x53D6486E1967ull, "RING reset value gives 0x53D6_486E_1967", word);

  double worst[3] = {0.0, 0.0, 0.0};
  int saturated_low = -1;
  int saturated_high = -1;
  bool saturation = true;
  for (uint32_t g = 0; g < 2048; ++g) {
    const uint64_t word = pzl::ring_constants(g);
    const double gamma = g / 256.0;
    const double r1 = 2.0 / std::sqrt(1.0 + 3.0 * gamma * gamma);
    const double r2 = gamma * r1;
    const double k_a = (std::pow(r1, 4) + 3.0 * std::pow(r2, 4)) / 4.0;
    worst[0] = std::max(worst[0], std::fabs(static_cast<double>(word & 0xFFFF) - 16384.0 * r1));
    worst[1] = std::max(worst[1], std::fabs(static_cast<double>((word >> 16) & 0xFFFF) - 16384.0 * r2));
    const double inverse = k_a >= 2.0 ? 65536.0 : 16384.0 / (2.0 - k_a);
    const uint64_t field = (word >> 32) & 0xFFFF;
    if (inverse >= 65535.5) {
      if (field != 0xFFFF) saturation = false;
      if (saturated_low < 0) saturated_low = static_cast<int>(g);
      saturated_high = static_cast<int>(g);
    } else {
      worst[2] = std::max(worst[2], std::fabs(static_cast<double>(field) - inverse));
    }
  }
  check(worst[0] < 1.0 && worst[1] < 1.0 && worst[2] < 1.0, "R1, R2 and 1 / (2 - k_a) within 1 LSB for every RING",
        text("worst %.3f %.3f %.3f", worst[0], worst[1], worst[2]));
  check(saturation && saturated_low == 0 && saturated_high == 0x72, "1 / (2 - k_a) saturates for RING 0 to 0x72",
        text("saturated from %.0f to %.0f", saturated_low, saturated_high));
  check(pzl::ring_constants(0) == 0xFFFF00008000ull, "gamma = 0 gives R1 = 2.0 and R2 = 0");
}

// 8-psk and 16-apsk metrics against an exhaustive max-log over the constellation

struct Point {
  double i;
  double q;
  int label;
};

std::vector<Point> constellation(int mod, double r1, double r2) {
  const double pi = std::acos(-1.0);
  std::vector<Point> points;
  if (mod == pzl::kMod8psk) {
    const int labels[8] = {1, 0, 4, 6, 2, 3, 7, 5};
    for (int k = 0; k < 8; ++k) {
      // label b0 b1 b2 written msb first, stored with b0 in bit 0
      const int word = labels[k];
      const int label = ((word >> 2) & 1) | (((word >> 1) & 1) << 1) | ((word & 1) << 2);
      points.push_back({std::cos(k * pi / 4), std::sin(k * pi / 4), label});
    }
    return points;
  }
  const double angle[4] = {pi / 4, pi / 12, 5 * pi / 12, pi / 4};
  for (int quadrant = 0; quadrant < 4; ++quadrant) {
    const double sign_i = (quadrant & 1) ? -1.0 : 1.0;
    const double sign_q = (quadrant & 2) ? -1.0 : 1.0;
    for (int k = 0; k < 4; ++k) {
      const double radius = k == 3 ? r1 : r2;
      const int label = ((k >> 1) & 1) | ((k & 1) << 1) | (quadrant << 2);
      points.push_back({sign_i * radius * std::cos(angle[k]), sign_q * radius * std::sin(angle[k]), label});
    }
  }
  return points;
}

void test_demap_metrics() {
  const uint64_t apsk = pzl::ring_constants(0x2DA);
  const double r1 = static_cast<double>(apsk & 0xFFFF) / 16384.0;
  const double r2 = static_cast<double>((apsk >> 16) & 0xFFFF) / 16384.0;
  const char* names[4] = {"", "", "8psk", "16apsk"};

  for (int mod : {pzl::kMod8psk, pzl::kMod16apsk}) {
    const int bits = mod == pzl::kMod8psk ? 3 : 4;
    const std::vector<Point> points = constellation(mod, r1, r2);

    // noiseless points at A_NOM with the default held amplitude
    bool labels = true;
    for (const Point& point : points) {
      int64_t metric[4];
      pzl::demap_metrics(mod, std::llround(8192 * point.i), std::llround(8192 * point.q), apsk, 16384, 2, metric);
      for (int bit = 0; bit < bits; ++bit) {
        if ((metric[bit] < 0) != (((point.label >> bit) & 1) != 0) || metric[bit] == 0) labels = false;
      }
    }
    check(labels, std::string(names[mod]) + " noiseless points decide their own label");

    // random symbols at several amplitudes
    std::mt19937_64 random(13);
    std::normal_distribution<double> noise(0.0, 1.0);
    std::uniform_int_distribution<int> pick(0, static_cast<int>(points.size()) - 1);
    double worst = 0.0;
    for (int trial = 0; trial < 100000; ++trial) {
      const int64_t hold_amplitude = 8000 + trial % 9000;
      const int64_t pairs = 1 + trial % 4;
      const double amplitude = hold_amplitude * std::ldexp(1.0, static_cast<int>(1 - pairs));
      const Point& sent = points[pick(random)];
      const int64_t z_i = std::llround(amplitude * sent.i + 0.2 * amplitude * noise(random));
      const int64_t z_q = std::llround(amplitude * sent.q + 0.2 * amplitude * noise(random));
      if (std::llabs(z_i) > 32767 || std::llabs(z_q) > 32767) continue;

      int64_t metric[4];
      pzl::demap_metrics(mod, z_i, z_q, apsk, hold_amplitude, pairs, metric);
      for (int bit = 0; bit < bits; ++bit) {
        double best[2] = {-1e300, -1e300};
        for (const Point& point : points) {
          const double rho = std::hypot(point.i, point.q);
          const double projection = (z_i * point.i + z_q * point.q) / rho;
          const double v = rho * projection - amplitude * rho * rho / 2.0;
          const int value = (point.label >> bit) & 1;
          best[value] = std::max(best[value], v);
        }
        worst = std::max(worst, std::fabs(metric[bit] / 4.0 - (best[0] - best[1])));
      }
    }
    check(worst < 2.0, std::string(names[mod]) + " metrics within 2 LSB of the exact max-log difference",
          text("worst %.3f LSB", worst));
  }
}

// mark rule: first on-time sample accepted in t + 1 - MARK_LEAD or later

void test_mark() {
  bool all_marked = true;
  bool all_cleared = true;
  std::string detail;
  for (int offset = 0; offset < 40; ++offset) {
    Harness h(8);
    h.write(carrier_reg(0, 0x08), 0);
    h.idle(1);
    h.write(carrier_reg(0, 0x00), 0x23);
    h.idle(1);
    h.write(kCommit, 1);
    h.idle(8);

    // carrier 0 sample n is accepted in cycle start + 8 n, on-time samples are n = 2 + 4 k
    const int start = 0;
    const int commit_cycle = start + 8 * 40 + offset;
    int cycle = 0;
    bool cleared = false;
    for (int n = 0; n < 120; ++n) {
      for (int slot = 0; slot < 8; ++slot, ++cycle) {
        if (cycle == commit_cycle) {
          h.write(carrier_reg(0, 0x00), 0x21);
        } else if (cycle == commit_cycle + 1) {
          h.write(kCommit, 1);
        } else if (cycle > commit_cycle + 1 && cycle % 4 == 0 && !cleared) {
          cleared = h.read(kCommit) == 0;
        }
        if (slot == 0) h.sample(0, 300, 300);
        else pzl_model_cycle(h.model, 1, 0, slot);
      }
    }
    pzl_model_flush(h.model);

    const int write_cycle = commit_cycle + 1;
    int expected_first = 0;
    const int mark_lead = 16;
    while (start + 8 * (2 + 4 * expected_first) < write_cycle + 1 - mark_lead) ++expected_first;
    int first_bpsk = -1;
    long long beat = 0;
    for (int index = 0; pzl_model_pop(h.model, 0, &beat); ++index) {
      const int mod = static_cast<int>((static_cast<unsigned long long>(beat) >> 28) & 3);
      if (mod == 0 && first_bpsk < 0) first_bpsk = index;
      if (mod != 0 && first_bpsk >= 0) first_bpsk = -2;
    }
    if (first_bpsk != expected_first) {
      all_marked = false;
      detail += text("write %.0f first %.0f expected %.0f ", write_cycle, first_bpsk, expected_first);
    }
    if (!cleared) all_cleared = false;
  }
  check(all_marked, "marked symbol follows MARK_LEAD for 40 commit cycles", detail);
  check(all_cleared, "marked commit clears pending");
}

// a flush publishes beats early and leaves later results unchanged

void test_flush() {
  std::vector<long long> beats[2];
  for (int variant = 0; variant < 2; ++variant) {
    Harness h(8);
    for (int carrier = 0; carrier < 3; ++carrier) {
      h.write(carrier_reg(carrier, 0x04), 0x5C000000u + 0x01234567u * carrier);
      h.idle(1);
      h.write(carrier_reg(carrier, 0x00), 0x23);
      h.idle(1);
    }
    h.write(kCommit, 7);
    h.idle(8);
    std::mt19937 random(5);
    std::normal_distribution<double> noise(0.0, 300.0);
    for (int cycle = 0; cycle < 8 * 3000; ++cycle) {
      pzl_model_cycle(h.model, 1,
                      (static_cast<int>(noise(random)) & 0xFFF) | ((static_cast<int>(noise(random)) & 0xFFF) << 12),
                      cycle % 8);
      if (variant == 1 && cycle % 64 == 0) pzl_model_flush(h.model);
      long long beat = 0;
      for (int carrier = 0; carrier < 3; ++carrier) {
        while (pzl_model_pop(h.model, carrier, &beat)) beats[variant].push_back(beat);
      }
    }
    h.idle(200);
    long long beat = 0;
    for (int carrier = 0; carrier < 3; ++carrier) {
      while (pzl_model_pop(h.model, carrier, &beat)) beats[variant].push_back(beat);
    }
  }
  std::sort(beats[0].begin(), beats[0].end());
  std::sort(beats[1].begin(), beats[1].end());
  check(!beats[0].empty() && beats[0] == beats[1], "periodic flush leaves the beats unchanged",
        text("%.0f and %.0f beats", beats[0].size(), beats[1].size()));
}

struct SelfTest {
  const char* name;
  void (*run)();
};

const SelfTest kSelfTests[] = {
    {"farrow", test_farrow},
    {"fir", test_fir},
    {"sine", test_sine},
    {"small_pieces", test_small_pieces},
    {"estimator", test_estimator},
    {"averages", test_averages},
    {"registers", test_registers},
    {"commit", test_commit},
    {"input", test_input},
    {"output", test_output},
    {"8psk_output", test_8psk_output},
    {"cpr_decisions", test_cpr_decisions},
    {"ring_decision", test_ring_decision},
    {"weak_symbols", test_weak_symbols},
    {"zero_carrier", test_zero_carrier},
    {"frequency_detector", test_frequency_detector},
    {"frequency_limit", test_frequency_limit},
    {"pull_in", test_pull_in},
    {"lock_drop", test_lock_drop},
    {"timing_loop", test_timing_loop},
    {"timing_lock", test_timing_lock},
    {"half_symbol_hop", test_half_symbol_hop},
    {"hop_through_model", test_hop_through_model},
    {"normalizers", test_normalizers},
    {"ring", test_ring},
    {"demap_metrics", test_demap_metrics},
    {"mark", test_mark},
    {"flush", test_flush},
};

std::vector<std::string> split_names(const std::string& list) {
  std::vector<std::string> names;
  size_t begin = 0;
  while (begin <= list.size()) {
    const size_t end = std::min(list.find(',', begin), list.size());
    if (end > begin) names.push_back(list.substr(begin, end - begin));
    begin = end + 1;
  }
  return names;
}

}  // namespace

// --only and --except take comma-separated names without the test_ prefix
int main(int argc, char** argv) {
  std::vector<std::string> only;
  std::vector<std::string> except;
  for (int index = 1; index < argc; ++index) {
    const std::string flag = argv[index];
    if ((flag == "--only" || flag == "--except") && index + 1 < argc) {
      std::vector<std::string>& names = flag == "--only" ? only : except;
      for (const std::string& name : split_names(argv[++index])) names.push_back(name);
    } else {
      std::fprintf(stderr, "usage: pzl_model_selftest [--only NAMES | --except NAMES]\n");
      return 2;
    }
  }

  // a misspelt name must not drop a test silently
  for (const std::vector<std::string>* names : {&only, &except}) {
    for (const std::string& name : *names) {
      const bool known = std::any_of(std::begin(kSelfTests), std::end(kSelfTests),
                                     [&](const SelfTest& test) { return name == test.name; });
      if (!known) {
        std::fprintf(stderr, "unknown self-test %s\n", name.c_str());
        return 2;
      }
    }
  }

  int run = 0;
  for (const SelfTest& test : kSelfTests) {
    const bool listed = std::find(only.begin(), only.end(), test.name) != only.end();
    const bool excluded = std::find(except.begin(), except.end(), test.name) != except.end();
    if ((!only.empty() && !listed) || excluded) continue;
    test.run();
    ++run;
  }
  std::printf("%d failed in %d self-tests\n", failures, run);
  return failures == 0 && run > 0 ? 0 : 1;
}
