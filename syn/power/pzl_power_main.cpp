#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vpzl_demod.h"
#include "verilated.h"
#include "verilated_vcd_c.h"

namespace {

const uint64_t kPeriodPs = 2353;
const uint64_t kLowPs = kPeriodPs / 2;
const int kResetCycles = 8;
const int kReadyTimeout = 64;
const int kWriteTimeout = 256;

struct Options {
  std::string regs;
  std::string stream;
  std::string vcd;
  long start = 0;
  long window = 0;
};

class Harness {
 public:
  Harness(Vpzl_demod* top, VerilatedVcdC* trace) : top_(top), trace_(trace) {}

  // inputs are applied in the low phase and outputs are read before the rising edge
  void cycle() {
    top_->clk = 0;
    top_->eval();
    if (tracing_) trace_->dump(time_);
    pready_ = top_->pready;
    if (top_->m_axis_tvalid && top_->m_axis_tready) beats_++;
    if (tracing_ && top_->m_axis_tvalid) window_beats_++;
    time_ += kLowPs;

    top_->clk = 1;
    top_->eval();
    if (tracing_) trace_->dump(time_);
    time_ += kPeriodPs - kLowPs;
    cycles_++;
  }

  void idle_inputs() {
    top_->s_axis_tvalid = 0;
    top_->s_axis_tdata = 0;
    top_->s_axis_tuser = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->pstrb = 0;
    top_->pprot = 0;
    top_->m_axis_tready = 1;
  }

  bool reset() {
    idle_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < kResetCycles; i++) cycle();
    top_->rst_n = 1;
    for (int i = 0; i < kReadyTimeout; i++) {
      cycle();
      if (pready_) return true;
    }
    return false;
  }

  bool write(uint32_t addr, uint32_t data) {
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = 1;
    top_->paddr = addr;
    top_->pwdata = data;
    top_->pstrb = 0xF;
    cycle();
    top_->penable = 1;
    bool done = false;
    for (int i = 0; i < kWriteTimeout && !done; i++) {
      cycle();
      done = pready_;
    }
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    return done;
  }

  void drive(uint32_t word) {
    top_->s_axis_tvalid = (word >> 31) & 1;
    top_->s_axis_tuser = (word >> 24) & 0x1F;
    top_->s_axis_tdata = word & 0xFFFFFF;
  }

  void set_tracing(bool on) { tracing_ = on; }
  long cycles() const { return cycles_; }
  long beats() const { return beats_; }
  long window_beats() const { return window_beats_; }

 private:
  Vpzl_demod* top_;
  VerilatedVcdC* trace_;
  uint64_t time_ = 0;
  long cycles_ = 0;
  long beats_ = 0;
  long window_beats_ = 0;
  bool pready_ = false;
  bool tracing_ = false;
};

bool read_stream(const std::string& path, std::vector<uint32_t>& words) {
  FILE* file = fopen(path.c_str(), "rb");
  if (!file) return false;
  unsigned char bytes[4];
  while (fread(bytes, 1, 4, file) == 4) {
    words.push_back((uint32_t(bytes[0]) << 24) | (uint32_t(bytes[1]) << 16) |
                    (uint32_t(bytes[2]) << 8) | uint32_t(bytes[3]));
  }
  fclose(file);
  return true;
}

bool read_writes(const std::string& path, std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  FILE* file = fopen(path.c_str(), "r");
  if (!file) return false;
  unsigned addr = 0;
  unsigned data = 0;
  while (fscanf(file, "%x %x", &addr, &data) == 2) writes.emplace_back(addr, data);
  fclose(file);
  return true;
}

bool parse(int argc, char** argv, Options& options) {
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string key = argv[i];
    std::string value = argv[i + 1];
    if (key == "--regs") options.regs = value;
    else if (key == "--stream") options.stream = value;
    else if (key == "--vcd") options.vcd = value;
    else if (key == "--start") options.start = atol(value.c_str());
    else if (key == "--window") options.window = atol(value.c_str());
    else return false;
  }
  return !options.regs.empty() && !options.stream.empty() && !options.vcd.empty() &&
         options.window > 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    fprintf(stderr,
            "usage: %s --regs FILE --stream FILE --vcd FILE --start CYCLE --window CYCLES\n",
            argv[0]);
    return 2;
  }

  std::vector<uint32_t> words;
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  if (!read_stream(options.stream, words) || !read_writes(options.regs, writes)) {
    fprintf(stderr, "power: cannot read %s or %s\n", options.stream.c_str(),
            options.regs.c_str());
    return 1;
  }
  if ((long)words.size() < options.start + options.window) {
    fprintf(stderr, "power: the stream holds %zu cycles, the window ends at %ld\n",
            words.size(), options.start + options.window);
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->traceEverOn(true);
  auto top = std::make_unique<Vpzl_demod>(context.get());
  auto trace = std::make_unique<VerilatedVcdC>();
  Harness harness(top.get(), trace.get());

  if (!harness.reset()) {
    fprintf(stderr, "power: pready did not rise after reset\n");
    return 1;
  }

  for (const auto& write : writes) {
    if (!harness.write(write.first, write.second)) {
      fprintf(stderr, "power: write of 0x%08x to 0x%04x did not complete\n", write.second,
              write.first);
      return 1;
    }
  }

  // the stream starts on slot 0 and runs without a break, and the window is
  // counted in stream cycles
  for (long k = 0; k < options.start + options.window; k++) {
    if (k == options.start) {
      top->trace(trace.get(), 99);
      trace->open(options.vcd.c_str());
      harness.set_tracing(true);
    }
    harness.drive(words[k]);
    harness.cycle();
  }
  harness.set_tracing(false);
  trace->close();
  top->final();

  printf("power: %ld cycles, %ld output beats, %ld in the window of %ld cycles\n",
         harness.cycles(), harness.beats(), harness.window_beats(), options.window);
  if (harness.window_beats() == 0) {
    fprintf(stderr, "power: no output beat in the window\n");
    return 1;
  }
  return 0;
}
