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

// farrow against the exact cubic

void test_farrow() {
  std::mt19937_64 random(1);
  std::uniform_int_distribution<int> value(-32768, 32767);
  std::uniform_int_distribution<int64_t> phase(0, (int64_t{1} << 30) - 1);

  bool exact_at_zero = true;
  double worst = 0.0;
  for (int trial = 0; trial < 200000; ++trial) {
    const int64_t a = value(random), b = value(random), c = value(random), d = value(random);
    if (pzl::farrow_sample(a, b, c, d, 0) != b) exact_at_zero = false;

    const int64_t mu = phase(random);
    const double x = static_cast<double>(mu) / (1 << 30);
    // lagrange basis over nodes -1, 0, 1, 2 at x
    const double la = -x * (x - 1) * (x - 2) / 6.0;
    const double lb = (x + 1) * (x - 1) * (x - 2) / 2.0;
    const double lc = -(x + 1) * x * (x - 2) / 2.0;
    const double ld = (x + 1) * x * (x - 1) / 6.0;
    double exact = a * la + b * lb + c * lc + d * ld;
    exact = std::min(32767.0, std::max(-32768.0, exact));
    worst = std::max(worst, std::fabs(pzl::farrow_sample(a, b, c, d, mu) - exact));
  }
  check(exact_at_zero, "farrow returns x[n-2] at mu = 0");
  check(worst <= 1.67, "farrow within 1.67 LSB of the exact cubic", text("worst %.3f LSB", worst));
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
      const pzl::Scale scale = pzl::estimate_scale(m2, m4, 8);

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
  h.write(carrier_reg(1, 0x00), 0xFFFFFFFFu);
  h.idle(1);
  check(h.read(carrier_reg(1, 0x00)) == 0xFFu, "CFG masked to [7:0]");
  h.write(0x1000 + 0x80 * 5 + 4 * 3, 0x0000FFFEu);
  h.idle(1);
  check(h.read(0x1000 + 0x80 * 5 + 4 * 3) == 0xFFFFFFFEu, "coefficient read sign-extended");
}

void test_commit() {
  Harness h(8);
  const int cfg = carrier_reg(2, 0x00);
  h.write(cfg, 0x23);
  h.idle(1);

  // direct apply to an idle carrier: u = t + 2, reads 0 from u + 1
  h.write(kCommit, 1u << 2);
  h.idle(1);
  const uint32_t at_1 = h.read(kCommit);
  const int refused = h.write(cfg, 0x25);
  h.idle(1);
  const uint32_t at_2 = h.read(kCommit);
  h.idle(1);
  const uint32_t at_3 = h.read(kCommit);
  check(at_1 == 4u && at_2 == 4u && at_3 == 0u, "idle carrier commit clears after t + 2",
        text("reads %.0f %.0f %.0f", at_1, at_2, at_3));
  check(refused == 1 && h.read(cfg) == 0x23u, "shadow write refused while pending");

  // set 1 is now selected by an enabled carrier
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

int run_constant(double step, int i, int q, int samples, std::vector<long long>* beats) {
  Harness h(8);
  h.write(carrier_reg(0, 0x04), static_cast<uint32_t>(std::llround(step * (1 << 30))));
  h.idle(1);
  h.write(carrier_reg(0, 0x08), 0);
  h.idle(1);
  h.write(carrier_reg(0, 0x00), 0x23);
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

}  // namespace

int main() {
  test_farrow();
  test_fir();
  test_sine();
  test_small_pieces();
  test_estimator();
  test_averages();
  test_registers();
  test_commit();
  test_input();
  test_output();
  test_mark();
  test_flush();
  std::printf("%d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
