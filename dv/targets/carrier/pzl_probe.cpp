#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <string>
#include <vector>

#include "pzl_model_core.h"

namespace {

constexpr int kRegCommit = 0x00C;
constexpr int kCommitTimeout = 100000;
constexpr int kHoldCycles = 3;
constexpr int kInterpToCpr = 21;
constexpr int64_t kUnit = int64_t{1} << 30;

struct Symbol {
  int64_t sample = 0;
  int64_t mu = 0;
  int64_t phase = 0;
  int64_t freq = 0;
  int64_t due = 0;
  bool first = false;
  bool sampled = false;
  uint64_t beat = 0;
  bool has_beat = false;
};

struct Track {
  bool started = false;
  int64_t runs = 0;
  int64_t time = 0;
  bool ontime = true;
  std::vector<Symbol> symbols;
  std::deque<size_t> waiting;
  size_t beats = 0;
};

bool read_words(const std::string& path, std::vector<uint32_t>* words) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  unsigned char bytes[4];
  while (file.read(reinterpret_cast<char*>(bytes), 4)) {
    words->push_back((uint32_t{bytes[0]} << 24) | (uint32_t{bytes[1]} << 16) | (uint32_t{bytes[2]} << 8) |
                     uint32_t{bytes[3]});
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  int carriers = 8;
  std::string regs;
  std::string stream;
  std::string out;
  int64_t tail = 400;
  for (int index = 1; index + 1 < argc; index += 2) {
    const std::string key = argv[index];
    const std::string value = argv[index + 1];
    if (key == "--carriers") carriers = std::atoi(value.c_str());
    else if (key == "--regs") regs = value;
    else if (key == "--stream") stream = value;
    else if (key == "--out") out = value;
    else if (key == "--tail") tail = std::atoll(value.c_str());
  }
  if (regs.empty() || stream.empty() || out.empty()) {
    std::fprintf(stderr, "usage: pzl_probe --carriers N --regs F.regs --stream F.bin --out F.txt\n");
    return 2;
  }

  std::vector<uint32_t> words;
  if (!read_words(stream, &words)) {
    std::fprintf(stderr, "cannot read %s\n", stream.c_str());
    return 2;
  }

  pzl::Model model(carriers);
  model.reset();

  // configuration, as the model driver does it
  std::ifstream file(regs);
  if (!file) {
    std::fprintf(stderr, "cannot read %s\n", regs.c_str());
    return 2;
  }
  std::string address;
  std::string data;
  while (file >> address >> data) {
    if (model.apb_write(static_cast<int>(std::strtol(address.c_str(), nullptr, 16)),
                        static_cast<uint32_t>(std::strtoul(data.c_str(), nullptr, 16)), 0xF)) {
      std::fprintf(stderr, "write %s %s refused\n", address.c_str(), data.c_str());
      return 1;
    }
    model.cycle(false, 0, 0);
  }
  bool committed = false;
  for (int wait = 0; wait < kCommitTimeout && !committed; ++wait) {
    uint32_t pending = 0;
    model.apb_read(kRegCommit, &pending);
    model.cycle(false, 0, 0);
    committed = pending == 0;
  }
  if (!committed) {
    std::fprintf(stderr, "commit never cleared\n");
    return 1;
  }
  for (int hold = 0; hold < kHoldCycles; ++hold) model.cycle(false, 0, 0);

  std::vector<Track> tracks(carriers);
  const size_t total = words.size() + static_cast<size_t>(tail * carriers);
  for (size_t position = 0; position < total; ++position) {
    const uint32_t word = position < words.size() ? words[position] : 0;
    model.cycle((word >> 31) != 0, word & 0xFFFFFF, (word >> 24) & 0x1F);
    const int64_t cycle = model.now() - 1;

    for (int c = 0; c < carriers; ++c) {
      Track& track = tracks[c];
      const pzl::CarrierState& state = model.carrier_state(c);

      // interpolator run, seen as a change of the nco
      if (!track.started && state.interp.time != 0) {
        track.started = true;
        track.runs = 1;
        track.time = state.interp.time;
        track.ontime = state.interp.ontime;
      } else if (track.started && state.interp.time != track.time) {
        if (track.time < kUnit && track.ontime) {
          Symbol symbol;
          symbol.sample = track.runs;
          symbol.mu = track.time;
          symbol.due = cycle + kInterpToCpr;
          symbol.first = track.symbols.empty();
          track.symbols.push_back(symbol);
          track.waiting.push_back(track.symbols.size() - 1);
        }
        ++track.runs;
        track.time = state.interp.time;
        track.ontime = state.interp.ontime;
      }

      // phase and frequency that the carrier loop uses for the symbol
      while (!track.waiting.empty() && track.symbols[track.waiting.front()].due <= cycle) {
        Symbol& symbol = track.symbols[track.waiting.front()];
        symbol.phase = symbol.first ? 0 : state.cpr.phase;
        symbol.freq = symbol.first ? 0 : state.cpr.freq;
        symbol.sampled = true;
        track.waiting.pop_front();
      }

      uint64_t beat = 0;
      while (model.pop(c, &beat)) {
        if (track.beats < track.symbols.size()) {
          track.symbols[track.beats].beat = beat;
          track.symbols[track.beats].has_beat = true;
        }
        ++track.beats;
      }
    }
  }

  FILE* output = std::fopen(out.c_str(), "w");
  if (output == nullptr) {
    std::fprintf(stderr, "cannot write %s\n", out.c_str());
    return 2;
  }
  std::fprintf(output, "# carrier symbol sample mu phase freq beat\n");
  for (int c = 0; c < carriers; ++c) {
    const Track& track = tracks[c];
    for (size_t k = 0; k < track.symbols.size(); ++k) {
      const Symbol& symbol = track.symbols[k];
      if (!symbol.sampled || !symbol.has_beat) continue;
      std::fprintf(output, "%d %zu %lld %lld %lld %lld %016llx\n", c, k, static_cast<long long>(symbol.sample),
                   static_cast<long long>(symbol.mu), static_cast<long long>(symbol.phase & 0xFFFFFFFF),
                   static_cast<long long>(pzl::sign_extend(symbol.freq & 0xFFFFFFFF, 32)),
                   static_cast<unsigned long long>(symbol.beat));
    }
    if (track.beats != track.symbols.size()) {
      std::fprintf(stderr, "carrier %d: %zu beats for %zu symbols\n", c, track.beats, track.symbols.size());
    }
  }
  std::fclose(output);
  return 0;
}
