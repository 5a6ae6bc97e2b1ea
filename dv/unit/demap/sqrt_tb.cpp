#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>

#include "Vpzl_sqrt.h"
#include "demap_ref.h"
#include "verilated.h"

// every root value at its lower and upper input bound, then random inputs with gaps
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const int latency = 16;
  Vpzl_sqrt* top = new Vpzl_sqrt;
  std::mt19937 rng(5);
  std::deque<std::pair<uint64_t, uint32_t>> pending;
  uint64_t cycle = 0;
  uint64_t checked = 0;
  auto tick = [&](bool valid, uint32_t value) {
    top->in_valid = valid;
    top->in_value = value;
    top->eval();
    if (!pending.empty() && pending.front().first == cycle) {
      uint32_t expected = static_cast<uint32_t>(demap_ref::isqrt(pending.front().second));
      if (!top->out_valid || top->out_root != expected) {
        std::printf("FAIL sqrt(%u) = %u valid %d, expected %u\n", pending.front().second, top->out_root,
                    top->out_valid, expected);
        std::exit(1);
      }
      pending.pop_front();
      ++checked;
    } else if (top->out_valid) {
      std::printf("FAIL unexpected valid at cycle %llu\n", static_cast<unsigned long long>(cycle));
      std::exit(1);
    }
    if (valid) pending.emplace_back(cycle + latency, value);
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
  for (uint64_t root = 0; root < 65536; ++root) {
    uint64_t low = root * root;
    uint64_t high = low + 2 * root;
    tick(true, static_cast<uint32_t>(low));
    tick(true, static_cast<uint32_t>(high));
    if (low > 0) tick(true, static_cast<uint32_t>(low - 1));
  }
  tick(true, 0xFFFFFFFFu);
  for (int index = 0; index < 1000000; ++index) tick((rng() % 4) != 0, rng());
  for (int index = 0; index < latency + 2; ++index) tick(false, 0);
  top->final();
  delete top;
  std::printf("PASS pzl_sqrt: %llu results\n", static_cast<unsigned long long>(checked));
  return 0;
}
