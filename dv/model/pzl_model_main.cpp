#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "pzl_model.h"

namespace {

constexpr int kRegCommit = 0x00C;
constexpr int kCommitTimeout = 100000;
constexpr int kHoldCycles = 3;

struct Options {
  int carriers = 8;
  std::string regs;
  std::string stream;
  std::string script;
  bool quiet = false;
};

void usage() {
  std::fprintf(stderr,
               "usage: pzl_model_main --carriers N (--regs FILE.regs --stream FILE.bin | --script FILE)"
               " [--quiet]\n");
}

long long number(const std::string& text) { return std::strtoll(text.c_str(), nullptr, 0); }

void print_beat(long long beat) {
  const unsigned long long value = static_cast<unsigned long long>(beat);
  int llr[4];
  for (int index = 0; index < 4; ++index) {
    int field = static_cast<int>((value >> (6 * index)) & 0x3F);
    llr[index] = field >= 32 ? field - 64 : field;
  }
  std::printf("%2d %5d %016llx llr %3d %3d %3d %3d hard %x mod %d tlock %d clock %d drop %d\n",
              static_cast<int>((value >> 56) & 0x1F), static_cast<int>((value >> 32) & 0xFFFF), value,
              llr[0], llr[1], llr[2], llr[3], static_cast<int>((value >> 24) & 0xF),
              static_cast<int>((value >> 28) & 3), static_cast<int>((value >> 30) & 1),
              static_cast<int>((value >> 31) & 1), static_cast<int>((value >> 48) & 1));
}

void drain(void* model, int carriers, bool quiet, long long* total) {
  for (int carrier = 0; carrier < carriers; ++carrier) {
    long long beat = 0;
    while (pzl_model_pop(model, carrier, &beat)) {
      ++*total;
      if (!quiet) print_beat(beat);
    }
  }
}

// configuration writes, one per cycle with the input idle, then wait for every commit
bool apply_regs(void* model, const std::string& path, long long* cycles) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  std::string address;
  std::string data;
  while (file >> address >> data) {
    const int error = pzl_model_apb_write(model, static_cast<int>(std::strtol(address.c_str(), nullptr, 16)),
                                          static_cast<int>(std::strtoul(data.c_str(), nullptr, 16)), 0xF);
    if (error) std::fprintf(stderr, "write %s %s: PSLVERR\n", address.c_str(), data.c_str());
    pzl_model_cycle(model, 0, 0, 0);
    ++*cycles;
  }
  for (int wait = 0; wait < kCommitTimeout; ++wait) {
    int pending = 0;
    pzl_model_apb_read(model, kRegCommit, &pending);
    pzl_model_cycle(model, 0, 0, 0);
    ++*cycles;
    if (pending == 0) {
      for (int hold = 0; hold < kHoldCycles; ++hold) pzl_model_cycle(model, 0, 0, 0);
      *cycles += kHoldCycles;
      return true;
    }
  }
  std::fprintf(stderr, "commit still pending after %d cycles\n", kCommitTimeout);
  return false;
}

// big-endian words: [31] valid, [28:24] tuser, [23:0] tdata
bool apply_stream(void* model, const std::string& path, long long* cycles) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  unsigned char bytes[4];
  while (file.read(reinterpret_cast<char*>(bytes), 4)) {
    const unsigned word = (static_cast<unsigned>(bytes[0]) << 24) | (static_cast<unsigned>(bytes[1]) << 16) |
                          (static_cast<unsigned>(bytes[2]) << 8) | bytes[3];
    pzl_model_cycle(model, static_cast<int>(word >> 31), static_cast<int>(word & 0xFFFFFF),
                    static_cast<int>((word >> 24) & 0x1F));
    ++*cycles;
  }
  return true;
}

// script lines: write ADDR DATA [STRB], read ADDR, cycle VALID TDATA TUSER, idle COUNT, flush, reset
bool run_script(void* model, const std::string& path, int carriers, bool quiet, long long* cycles,
                long long* total) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  int line_number = 0;
  while (std::getline(file, line)) {
    ++line_number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream words(line);
    std::string command;
    if (!(words >> command)) continue;
    std::vector<std::string> args;
    std::string arg;
    while (words >> arg) args.push_back(arg);

    if (command == "write" && args.size() >= 2) {
      const int strb = args.size() >= 3 ? static_cast<int>(number(args[2])) : 0xF;
      const int error =
          pzl_model_apb_write(model, static_cast<int>(number(args[0])), static_cast<int>(number(args[1])), strb);
      std::printf("@%lld write %s %s%s\n", *cycles, args[0].c_str(), args[1].c_str(), error ? " PSLVERR" : "");
    } else if (command == "read" && args.size() >= 1) {
      int data = 0;
      const int error = pzl_model_apb_read(model, static_cast<int>(number(args[0])), &data);
      std::printf("@%lld read %s = 0x%08x%s\n", *cycles, args[0].c_str(), static_cast<unsigned>(data),
                  error ? " PSLVERR" : "");
    } else if (command == "cycle" && args.size() >= 3) {
      pzl_model_cycle(model, static_cast<int>(number(args[0])), static_cast<int>(number(args[1])),
                      static_cast<int>(number(args[2])));
      ++*cycles;
    } else if (command == "idle" && args.size() >= 1) {
      const long long count = number(args[0]);
      for (long long index = 0; index < count; ++index) pzl_model_cycle(model, 0, 0, 0);
      *cycles += count;
    } else if (command == "flush") {
      pzl_model_flush(model);
    } else if (command == "reset") {
      pzl_model_reset(model);
      *cycles = 0;
    } else {
      std::fprintf(stderr, "%s:%d: cannot parse '%s'\n", path.c_str(), line_number, line.c_str());
      return false;
    }
    drain(model, carriers, quiet, total);
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    const std::string flag = argv[index];
    const bool has_value = index + 1 < argc;
    if (flag == "--carriers" && has_value) {
      options.carriers = std::atoi(argv[++index]);
    } else if (flag == "--regs" && has_value) {
      options.regs = argv[++index];
    } else if (flag == "--stream" && has_value) {
      options.stream = argv[++index];
    } else if (flag == "--script" && has_value) {
      options.script = argv[++index];
    } else if (flag == "--quiet") {
      options.quiet = true;
    } else {
      usage();
      return 2;
    }
  }
  if (options.script.empty() && options.stream.empty()) {
    usage();
    return 2;
  }

  void* model = pzl_model_create(options.carriers);
  if (model == nullptr) {
    std::fprintf(stderr, "unsupported number of carriers %d\n", options.carriers);
    return 2;
  }

  long long cycles = 0;
  long long total = 0;
  bool ok = true;
  if (!options.script.empty()) {
    ok = run_script(model, options.script, options.carriers, options.quiet, &cycles, &total);
  } else {
    if (!options.regs.empty()) ok = apply_regs(model, options.regs, &cycles);
    if (ok) ok = apply_stream(model, options.stream, &cycles);
  }
  pzl_model_flush(model);
  drain(model, options.carriers, options.quiet, &total);
  std::fprintf(stderr, "%lld cycles, %lld beats\n", cycles, total);
  pzl_model_destroy(model);
  return ok ? 0 : 1;
}
