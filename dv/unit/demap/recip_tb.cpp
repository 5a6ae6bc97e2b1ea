#include <cstdint>
#include <cstdio>
#include <deque>

#include "Vpzl_recip.h"
#include "demap_ref.h"
#include "verilated.h"

// every normalized divisor, once back to back and once with gaps
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const int latency = 16;
  Vpzl_recip* top = new Vpzl_recip;
  std::deque<std::pair<uint64_t, uint32_t>> pending;
  uint64_t cycle = 0;
  uint64_t checked = 0;
  auto tick = [&](bool valid, uint32_t divisor) {
    top->in_valid = valid;
    top->in_divisor = divisor;
    top->eval();
    if (!pending.empty() && pending.front().first == cycle) {
      uint32_t expected = static_cast<uint32_t>(demap_ref::recip(pending.front().second));
      if (!top->out_valid || top->out_quotient != expected) {
        std::printf("FAIL recip(%u) = %u valid %d, expected %u\n", pending.front().second, top->out_quotient,
                    top->out_valid, expected);
        std::exit(1);
      }
      pending.pop_front();
      ++checked;
    } else if (top->out_valid) {
      std::printf("FAIL unexpected valid at cycle %llu\n", static_cast<unsigned long long>(cycle));
      std::exit(1);
    }
    if (valid) pending.emplace_back(cycle + latency, divisor);
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    ++cycle;
  };
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();
  top->rst_n = 1;
  top->eval();
  for (uint32_t divisor = 1u << 15; divisor < (1u << 16); ++divisor) tick(true, divisor);
  for (uint32_t divisor = 1u << 15; divisor < (1u << 16); ++divisor) {
    tick(true, divisor);
    if (divisor % 3 == 0) tick(false, 0);
  }
  for (int index = 0; index < latency + 2; ++index) tick(false, 0);
  top->final();
  delete top;
  std::printf("PASS pzl_recip: %llu results\n", static_cast<unsigned long long>(checked));
  return 0;
}
