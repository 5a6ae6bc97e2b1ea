#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>

#include "Vpzl_cordic.h"
#include "verilated.h"
#include "norm_inputs.h"

namespace {

const int kLatency = 19;
const double kNominal = 8192.0;
const double kTolerance = 1.0;

struct Pending {
  uint64_t cycle;
  Sample sample;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(argc > 1 ? strtoull(argv[1], nullptr, 0) : 7);
  std::vector<Sample> samples = norm_inputs(rng, 1000000);

  Vpzl_cordic* dut = new Vpzl_cordic;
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
    // gaps carry random inputs, which must not reach the output
    bool valid = next < samples.size() && (rng() % 4 != 0);
    Sample sample = valid ? samples[next++] : Sample{(int)(int16_t)rng(), (int)(int16_t)rng()};
    dut->in_valid = valid;
    dut->in_i = (uint16_t)sample.i;
    dut->in_q = (uint16_t)sample.q;
    dut->eval();
    if (valid) pending.push_back({cycle + kLatency, sample});

    int out_i = (int16_t)dut->out_i;
    int out_q = (int16_t)dut->out_q;
    if (!pending.empty() && pending.front().cycle == cycle) {
      Sample in = pending.front().sample;
      pending.pop_front();
      if (!dut->out_valid) report("out_valid missing");
      double magnitude = std::hypot((double)in.i, (double)in.q);
      double want_i = magnitude > 0 ? kNominal * in.i / magnitude : 0.0;
      double want_q = magnitude > 0 ? kNominal * in.q / magnitude : 0.0;
      double error = std::max(std::fabs(out_i - want_i), std::fabs(out_q - want_q));
      if (magnitude == 0 && (out_i != 0 || out_q != 0)) report("zero input gives a non-zero output");
      if (error > worst) worst = error;
      if (error > kTolerance) {
        char text[160];
        snprintf(text, sizeof text, "x (%d, %d) gives (%d, %d), expected (%.3f, %.3f)", in.i, in.q, out_i, out_q,
                 want_i, want_q);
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
  printf("pzl_cordic: %ld samples, %ld idle cycles, worst error %.3f LSB, tolerance %.1f LSB\n", checked, held,
         worst, kTolerance);
  if (errors || checked != (long)samples.size()) {
    printf("unit-cordic pzl_cordic FAILED, %ld errors\n", errors);
    return 1;
  }
  printf("unit-cordic pzl_cordic PASSED\n");
  return 0;
}
