#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>

#include "Vpzl_ted_norm_recip.h"
#include "verilated.h"
#include "norm_inputs.h"

namespace {

const int kLatency = 19;
const double kNominalSquare = 8192.0 * 8192.0;
const double kTolerance = 1.0;
const uint32_t kRhoValues[] = {0x0000, 0x0001, 0x0400, 0x4000, 0xFFFF};

struct Pending {
  uint64_t cycle;
  Sample sample;
  uint32_t rho;
};

double saturate(double value) { return value > 32767.0 ? 32767.0 : (value < -32768.0 ? -32768.0 : value); }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(argc > 1 ? strtoull(argv[1], nullptr, 0) : 11);
  std::vector<Sample> samples = norm_inputs(rng, 1000000);

  Vpzl_ted_norm_recip* dut = new Vpzl_ted_norm_recip;
  dut->clk = 0;
  dut->rst_n = 0;
  dut->in_valid = 0;
  dut->eval();
  for (int cycle = 0; cycle < 3; ++cycle) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  std::deque<Pending> pending;
  size_t next = 0;
  long errors = 0;
  long checked = 0;
  long clamped = 0;
  long saturated = 0;
  long held = 0;
  double worst = 0.0;
  int last_i = 0;
  int last_q = 0;
  uint64_t cycle = 0;

  auto report = [&](const char* text) {
    if (errors < 20) printf("cycle %llu: %s\n", (unsigned long long)cycle, text);
    ++errors;
  };

  while (next < samples.size() || !pending.empty()) {
    bool valid = next < samples.size() && (rng() % 4 != 0);
    Sample sample = valid ? samples[next++] : Sample{(int)(int16_t)rng(), (int)(int16_t)rng()};
    uint32_t rho = rng() % 6 == 5 ? (uint32_t)(rng() & 0xFFFF) : kRhoValues[rng() % 5];
    dut->in_valid = valid;
    dut->in_i = (uint16_t)sample.i;
    dut->in_q = (uint16_t)sample.q;
    dut->in_rho = rho;
    dut->eval();
    if (valid) pending.push_back({cycle + kLatency, sample, rho});

    int out_i = (int16_t)dut->out_i;
    int out_q = (int16_t)dut->out_q;
    if (!pending.empty() && pending.front().cycle == cycle) {
      Pending in = pending.front();
      pending.pop_front();
      if (!dut->out_valid) report("out_valid missing");
      double power = (double)in.sample.i * in.sample.i + (double)in.sample.q * in.sample.q;
      double clamp = (double)in.rho * 4096.0;
      double denominator = power > clamp ? power : clamp;
      double want_i = 0.0;
      double want_q = 0.0;
      if (power > 0) {
        want_i = saturate(kNominalSquare * in.sample.i / denominator);
        want_q = saturate(kNominalSquare * in.sample.q / denominator);
      } else if (out_i != 0 || out_q != 0) {
        report("zero input gives a non-zero output");
      }
      clamped += power > 0 && power < clamp;
      saturated += std::fabs(want_i) >= 32767.0 || std::fabs(want_q) >= 32767.0;
      double error = std::max(std::fabs(out_i - want_i), std::fabs(out_q - want_q));
      if (error > worst) worst = error;
      if (error > kTolerance) {
        char text[200];
        snprintf(text, sizeof text, "x (%d, %d) RHO_MIN %04x gives (%d, %d), expected (%.3f, %.3f)", in.sample.i,
                 in.sample.q, in.rho, out_i, out_q, want_i, want_q);
        report(text);
      }
      ++checked;
    } else {
      if (dut->out_valid) report("unexpected out_valid");
      if (cycle > kLatency && (out_i != last_i || out_q != last_q)) report("output changed without out_valid");
      ++held;
    }
    last_i = out_i;
    last_q = out_q;

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    ++cycle;
  }

  dut->final();
  delete dut;
  printf("pzl_ted_norm_recip: %ld samples (%ld clamped, %ld saturated), %ld idle cycles, worst error %.3f LSB, "
         "tolerance %.1f LSB\n",
         checked, clamped, saturated, held, worst, kTolerance);
  if (errors || checked != (long)samples.size() || clamped == 0 || saturated == 0) {
    printf("unit-cordic pzl_ted_norm_recip FAILED, %ld errors\n", errors);
    return 1;
  }
  printf("unit-cordic pzl_ted_norm_recip PASSED\n");
  return 0;
}
