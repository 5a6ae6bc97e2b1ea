#include <cmath>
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
constexpr int64_t kUnit = int64_t{1} << 30;
constexpr int kInterpolantOffset = 22;
constexpr int kPhaseSteps = 4096;
constexpr int kPhaseIndexShift = 20;

// symbol time of carrier sample m is start + m rate, carrier phase in turns is dft t + phase
struct Truth {
  double start = 0.0;
  double rate = 0.0;
  double dft = 0.0;
  double phase = 0.0;
};

struct Symbol {
  int64_t sample = 0;
  int64_t mu = 0;
  int64_t phase = 0;
  int64_t freq = 0;
  bool sampled = false;
  uint64_t beat = 0;
  bool has_beat = false;
};

// places every interpolant at its true time and derotates by the true phase when asked to
class Overrides : public pzl::ProbeHooks {
 public:
  Overrides(int carriers, bool timing, bool phase, const std::vector<Truth>& truth)
      : symbols(carriers), filtered(carriers), force_timing_(timing), force_phase_(phase), truth_(truth),
        runs_(carriers, -1), waiting_(carriers) {}

  void interp(int carrier, const pzl::Token& token, pzl::InterpCarrier* interp) override {
    runs_[carrier] = token.first ? 0 : runs_[carrier] + 1;
    const int64_t run = runs_[carrier];
    filtered[carrier].push_back(static_cast<int16_t>(token.i));
    filtered[carrier].push_back(static_cast<int16_t>(token.q));

    if (force_timing_) {
      const Truth& truth = truth_[carrier];
      const double earliest = truth.start + static_cast<double>(run - kInterpolantOffset) * truth.rate;
      const double half = std::ceil(2.0 * earliest) / 2.0;
      const double mu = (half - truth.start) / truth.rate - static_cast<double>(run - kInterpolantOffset);
      if (mu < 1.0) {
        interp->time = std::min(std::max<int64_t>(static_cast<int64_t>(std::floor(mu * kUnit)), 0), kUnit - 1);
        interp->ontime = half == std::floor(half);
      } else {
        interp->time = kUnit + kUnit / 2;
      }
    }

    if (interp->time < kUnit && interp->ontime) {
      Symbol symbol;
      symbol.sample = run;
      symbol.mu = interp->time;
      symbols[carrier].push_back(symbol);
      waiting_[carrier].push_back(symbols[carrier].size() - 1);
    }
  }

  void cpr(int carrier, const pzl::Token&, pzl::CprCarrier* cpr) override {
    if (waiting_[carrier].empty()) {
      std::fprintf(stderr, "carrier %d: symbol at the carrier loop without an interpolant\n", carrier);
      std::exit(1);
    }
    Symbol& symbol = symbols[carrier][waiting_[carrier].front()];
    waiting_[carrier].pop_front();
    if (force_phase_) {
      const Truth& truth = truth_[carrier];
      const double position =
          static_cast<double>(symbol.sample - kInterpolantOffset) + static_cast<double>(symbol.mu) / kUnit;
      const double turns = truth.dft * (truth.start + position * truth.rate) + truth.phase;
      const double steps = (turns - std::floor(turns)) * kPhaseSteps - 0.5;
      const int64_t index = static_cast<int64_t>(std::llround(steps)) & (kPhaseSteps - 1);
      cpr->phase = index << kPhaseIndexShift;
    }
    symbol.phase = cpr->phase;
    symbol.freq = cpr->freq;
    symbol.sampled = true;
  }

  std::vector<std::vector<Symbol>> symbols;
  std::vector<std::vector<int16_t>> filtered;

 private:
  bool force_timing_;
  bool force_phase_;
  std::vector<Truth> truth_;
  std::vector<int64_t> runs_;
  std::vector<std::deque<size_t>> waiting_;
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
  std::string truth_path;
  std::string out;
  std::string records;
  std::string filtered_path;
  std::string timing = "loop";
  std::string phase = "loop";
  int64_t tail = 400;
  for (int index = 1; index + 1 < argc; index += 2) {
    const std::string key = argv[index];
    const std::string value = argv[index + 1];
    if (key == "--carriers") carriers = std::atoi(value.c_str());
    else if (key == "--regs") regs = value;
    else if (key == "--stream") stream = value;
    else if (key == "--truth") truth_path = value;
    else if (key == "--out") out = value;
    else if (key == "--records") records = value;
    else if (key == "--filtered") filtered_path = value;
    else if (key == "--timing") timing = value;
    else if (key == "--phase") phase = value;
    else if (key == "--tail") tail = std::atoll(value.c_str());
  }
  const bool modes_known = (timing == "loop" || timing == "truth") && (phase == "loop" || phase == "truth");
  if (regs.empty() || stream.empty() || truth_path.empty() || (out.empty() && records.empty()) || !modes_known) {
    std::fprintf(stderr,
                 "usage: pzl_loss_probe --regs F.regs --stream F.bin --truth F.txt {--out F.txt | --records F.bin}"
                 " [--timing loop|truth] [--phase loop|truth] [--filtered F.bin]\n");
    return 2;
  }

  std::vector<uint32_t> words;
  if (!read_words(stream, &words)) {
    std::fprintf(stderr, "cannot read %s\n", stream.c_str());
    return 2;
  }
  std::vector<Truth> truth(carriers);
  std::ifstream truth_file(truth_path);
  int listed = 0;
  int carrier = 0;
  Truth row;
  while (truth_file >> carrier >> row.start >> row.rate >> row.dft >> row.phase) {
    if (carrier < 0 || carrier >= carriers) break;
    truth[carrier] = row;
    ++listed;
  }
  if (listed != carriers) {
    std::fprintf(stderr, "%s: %d of %d carriers\n", truth_path.c_str(), listed, carriers);
    return 2;
  }

  pzl::Model model(carriers);
  model.reset();
  Overrides overrides(carriers, timing == "truth", phase == "truth", truth);
  model.set_probe_hooks(&overrides);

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

  std::vector<size_t> beats(carriers, 0);
  const size_t total = words.size() + static_cast<size_t>(tail * carriers);
  for (size_t position = 0; position < total; ++position) {
    const uint32_t word = position < words.size() ? words[position] : 0;
    model.cycle((word >> 31) != 0, word & 0xFFFFFF, (word >> 24) & 0x1F);
    for (int c = 0; c < carriers; ++c) {
      uint64_t beat = 0;
      while (model.pop(c, &beat)) {
        if (beats[c] < overrides.symbols[c].size()) {
          overrides.symbols[c][beats[c]].beat = beat;
          overrides.symbols[c][beats[c]].has_beat = true;
        }
        ++beats[c];
      }
    }
  }

  // one line per symbol as pzl_probe writes it, or the same fields as seven 64-bit words
  FILE* output = out.empty() ? nullptr : std::fopen(out.c_str(), "w");
  FILE* binary = records.empty() ? nullptr : std::fopen(records.c_str(), "wb");
  if ((!out.empty() && output == nullptr) || (!records.empty() && binary == nullptr)) {
    std::fprintf(stderr, "cannot write %s\n", output == nullptr ? out.c_str() : records.c_str());
    return 2;
  }
  if (output != nullptr) std::fprintf(output, "# carrier symbol sample mu phase freq beat\n");
  for (int c = 0; c < carriers; ++c) {
    const std::vector<Symbol>& symbols = overrides.symbols[c];
    for (size_t k = 0; k < symbols.size(); ++k) {
      const Symbol& symbol = symbols[k];
      if (!symbol.sampled || !symbol.has_beat) continue;
      const int64_t phase = symbol.phase & 0xFFFFFFFF;
      const int64_t freq = pzl::sign_extend(symbol.freq & 0xFFFFFFFF, 32);
      if (output != nullptr) {
        std::fprintf(output, "%d %zu %lld %lld %lld %lld %016llx\n", c, k, static_cast<long long>(symbol.sample),
                     static_cast<long long>(symbol.mu), static_cast<long long>(phase),
                     static_cast<long long>(freq), static_cast<unsigned long long>(symbol.beat));
      }
      if (binary != nullptr) {
        const int64_t row[7] = {c, static_cast<int64_t>(k), symbol.sample, symbol.mu, phase, freq,
                                static_cast<int64_t>(symbol.beat)};
        std::fwrite(row, sizeof(row), 1, binary);
      }
    }
    if (beats[c] > symbols.size()) {
      std::fprintf(stderr, "carrier %d: %zu beats for %zu symbols\n", c, beats[c], symbols.size());
      return 1;
    }
  }
  if (output != nullptr) std::fclose(output);
  if (binary != nullptr) std::fclose(binary);

  // matched filter output of every run, per carrier a count and then I, Q pairs
  if (!filtered_path.empty()) {
    FILE* dump = std::fopen(filtered_path.c_str(), "wb");
    if (dump == nullptr) {
      std::fprintf(stderr, "cannot write %s\n", filtered_path.c_str());
      return 2;
    }
    for (int c = 0; c < carriers; ++c) {
      const int64_t count = static_cast<int64_t>(overrides.filtered[c].size() / 2);
      std::fwrite(&count, sizeof(count), 1, dump);
      std::fwrite(overrides.filtered[c].data(), sizeof(int16_t), overrides.filtered[c].size(), dump);
    }
    std::fclose(dump);
  }
  return 0;
}
