#ifndef PZL_MODEL_CORE_H
#define PZL_MODEL_CORE_H

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace pzl {

// widths and sizes
constexpr int kIqWidth = 12;
constexpr int kDataWidth = 16;
constexpr int kNumSets = 8;
constexpr int kNumCoef = 21;
constexpr int kNumTaps = 41;
constexpr int kLlrWidth = 6;
constexpr int kCounterMax = 0xFFFF;
constexpr int kSeqMask = 0xFFFF;

// fixed timing in cycles
constexpr int kIngressLatency = 4;
constexpr int kMfLatency = 12;
constexpr int kInterpLatency = 10;
constexpr int kTedSampleDelay = 1;
constexpr int kTedSymbolLatency = 12;
constexpr int kTedCorrLatency = 30;
constexpr int kCprLatency = 13;
constexpr int kDemapLatency = 52;
constexpr int kFifoDelay = 1;
constexpr int kApplyReportDelay = 1;
constexpr int kMarkLead = kIngressLatency + kMfLatency;
constexpr int kDrainCycles = 192;
constexpr int kDirectDelay = 2;
constexpr int kAlignHoldCycles = 3;
constexpr int kCorrQueue = 4;
constexpr int kEventDelay = 2;
constexpr int64_t kCountMask = 0xFF;
constexpr int64_t kGainOne = 0x8000;
constexpr int64_t kUnitTime = int64_t{1} << 30;
constexpr int64_t kFrequencyLimit = int64_t{1} << 27;

// global register offsets
constexpr int kRegId = 0x000;
constexpr int kRegBuild = 0x004;
constexpr int kRegCtrl = 0x008;
constexpr int kRegCommit = 0x00C;
constexpr int kRegIrqStatus = 0x010;
constexpr int kRegIrqEnable = 0x014;
constexpr int kRegSlotErrors = 0x018;
constexpr int kRegStatus = 0x01C;
constexpr int kRegAgc = 0x020;
constexpr int kRegLlrScale = 0x024;
constexpr int kRegTlock = 0x028;
constexpr int kRegClock = 0x02C;
constexpr int kRegRhoMin = 0x030;
constexpr int kRegEst = 0x034;

// per-carrier register offsets
constexpr int kCarrierBase = 0x100;
constexpr int kCarrierStride = 0x40;
constexpr int kCregCfg = 0x00;
constexpr int kCregStep = 0x04;
constexpr int kCregTloop = 0x08;
constexpr int kCregTpull = 0x0C;
constexpr int kCregCloop = 0x10;
constexpr int kCregCacq = 0x14;
constexpr int kCregRing = 0x18;
constexpr int kCregStatus = 0x20;
constexpr int kCregEsn0 = 0x24;
constexpr int kCregFreq = 0x28;
constexpr int kCregGaps = 0x2C;
constexpr int kCregDrops = 0x30;
constexpr int kCregAgcGain = 0x34;

// coefficient memory
constexpr int kCoefBase = 0x1000;
constexpr int kCoefSetStride = 0x80;

// register values and masks
constexpr uint32_t kIdValue = 0x505A4C44u;
constexpr uint32_t kCfgMask = 0x000000FFu;
constexpr int kCfgSetLsb = 5;
constexpr uint32_t kCfgSetBits = 7u << kCfgSetLsb;
constexpr uint32_t kGainMask = 0x1FFF1FFFu;
constexpr uint32_t kTloopMask = 0x9FFF1FFFu;
constexpr uint32_t kCacqMask = 0x00FF1FFFu;
constexpr uint32_t kTpullMask = 0x00FFFFFFu;
constexpr uint32_t kRingMask = 0x000007FFu;
constexpr uint32_t kAgcMask = 0x001F1FFFu;
constexpr uint32_t kLockMask = 0x000FFFFFu;
constexpr uint32_t kEstMask = 0x00FFFFFFu;
constexpr uint32_t kLlrScaleMask = 0x0000FFFFu;
constexpr uint32_t kRhoMinMask = 0x0000FFFFu;
constexpr uint32_t kIrqMask = 0x1Fu;

constexpr uint32_t kCfgReset = 0x00000022u;
constexpr uint32_t kStepReset = 0x80000000u;
constexpr uint32_t kTpullReset = 0x00418937u;
constexpr uint32_t kRingReset = 0x000002DAu;
constexpr uint32_t kAgcReset = 0x000702ACu;
constexpr uint32_t kTloopReset = 0x8FC3058Fu;
constexpr uint32_t kTlockReset = 0x000A807Au;
constexpr uint32_t kRhoMinReset = 0x00000400u;
constexpr uint32_t kCloopReset = 0x0DA806C4u;
constexpr uint32_t kCacqReset = 0x00890A80u;
constexpr uint32_t kClockReset = 0x00083050u;
constexpr uint32_t kLlrScaleReset = 0x00000200u;
constexpr uint32_t kEstReset = 0x00004088u;

// interrupt bits
constexpr int kIrqSlotError = 0;
constexpr int kIrqDrop = 1;
constexpr int kIrqGap = 2;
constexpr int kIrqTlockLoss = 3;
constexpr int kIrqClockLoss = 4;

// modulation and detector mode
constexpr int kModBpsk = 0;
constexpr int kModQpsk = 1;
constexpr int kMod8psk = 2;
constexpr int kMod16apsk = 3;
constexpr int kMuPlus1 = 0;
constexpr int kMuZero = 1;
constexpr int kMuMinus1 = 2;

// output beat layout
constexpr int kBeatHardLsb = 24;
constexpr int kBeatModLsb = 28;
constexpr int kBeatTlockBit = 30;
constexpr int kBeatClockBit = 31;
constexpr int kBeatSeqLsb = 32;
constexpr int kBeatCarrierLsb = 56;

constexpr int64_t kNever = INT64_MIN / 4;

int64_t sat(int64_t value, int width);
int64_t round_shift(int64_t value, int shift);
int64_t floor_shift(int64_t value, int shift);
int64_t sign_extend(int64_t value, int width);


struct CarrierConfig {
  uint32_t cfg = kCfgReset;
  uint32_t step = kStepReset;
  uint32_t tloop = kTloopReset;
  uint32_t tpull = kTpullReset;
  uint32_t cloop = kCloopReset;
  uint32_t cacq = kCacqReset;
  uint32_t ring = kRingReset;
  uint64_t apsk = 0;

  bool enable() const { return (cfg & 1u) != 0; }
  int mod() const { return static_cast<int>((cfg >> 1) & 3u); }
  int mu() const;
  int set() const { return static_cast<int>((cfg >> 5) & 7u); }
};

struct GlobalRegisters {
  uint32_t agc = kAgcReset;
  uint32_t llr_scale = kLlrScaleReset;
  uint32_t tlock = kTlockReset;
  uint32_t clock = kClockReset;
  uint32_t rho_min = kRhoMinReset;
  uint32_t est = kEstReset;
};

enum class Stage { Mf, Interp, Ted, Cpr, Demap, Fifo, Report, Gap, SlotError, MfLoad, TlockLoss, ClockLoss };

// one token on any boundary; each stage fills what it produces
struct Token {
  Stage stage = Stage::Mf;
  int carrier = 0;
  bool first = false;
  bool apply = false;
  bool ontime = false;
  int64_t count = 0;
  int64_t accept_cycle = 0;
  int64_t i = 0;
  int64_t q = 0;
  bool tlock = false;
  bool clock = false;
  int mod = 0;
  int llr[4] = {0, 0, 0, 0};
  int hard = 0;
  int unit = 0;
};

// datapath state of every unit, one entry per carrier
struct IngressCarrier {
  bool started = false;
  int64_t count = 0;
  int64_t gain = 0;
  bool armed = false;
  int64_t target = 0;
};

struct MfCarrier {
  std::deque<int64_t> history_i = std::deque<int64_t>(kNumTaps - 1, 0);
  std::deque<int64_t> history_q = std::deque<int64_t>(kNumTaps - 1, 0);
};

struct Correction {
  int64_t value = 0;
  int64_t target = 0;
  int64_t visible = 0;
};

struct LoopOutput {
  int64_t correction = 0;
  int64_t integrator = 0;
};

int64_t step_ratio(uint32_t step);
LoopOutput timing_loop(int64_t error, uint32_t tloop, uint32_t tpull, int64_t ratio, int64_t integrator, bool hop);

struct InterpCarrier {
  int64_t time = 0;
  bool ontime = true;
  bool first = true;
  int64_t correction = 0;
  std::deque<Correction> queue;
  int64_t past_i[3] = {0, 0, 0};
  int64_t past_q[3] = {0, 0, 0};
};

struct TedCarrier {
  bool awaiting_first = false;
  bool first_on_mid = false;
  int64_t mid_i = 0;
  int64_t mid_q = 0;
  int64_t previous_i = 0;
  int64_t previous_q = 0;
  int64_t integrator = 0;
  int64_t power = 0;
  int64_t deviation = 0;
  int64_t age = 0;
  bool lock = false;
  int64_t hop_reference = 0;
  int64_t hop_sum = 0;
  int64_t hop_difference = 0;
  int64_t hop_position = 0;
  int64_t hop_remaining = 0;
};

struct CprCarrier {
  int64_t phase = 0;
  int64_t freq = 0;
  int64_t lock_metric = 0;
  bool lock = false;
  bool acq = false;
  int64_t count = 0;
  int64_t prev_i = 0;
  int64_t prev_q = 0;
  int64_t w_i = 0;
  int64_t w_q = 0;
};

struct Differential {
  int64_t i = 0;
  int64_t q = 0;
};

struct Decision {
  int64_t y_i = 0;
  int64_t y_q = 0;
  int64_t error = 0;
  bool vote = false;
  bool frequency_used = false;
};

struct DemapCarrier {
  int64_t m2 = 0;
  int64_t m4 = 0;
  int64_t count = 0;
  int64_t hold_gain = 0;
  int64_t hold_exponent = 0;
  int64_t esn0 = 0;
  int64_t hold_amplitude = 0;
  int64_t hold_pairs = 0;
};

struct Scale {
  int64_t gain = 0;
  int64_t exponent = 0;
  int64_t esn0 = 0;
  int64_t amplitude = 0;
  int64_t pairs = 0;
};

struct Normalized {
  int64_t i = 0;
  int64_t q = 0;
};

int bit_length(uint64_t value);
uint64_t isqrt(uint64_t value);
double rrc_pulse(double time, double rolloff);
int64_t fir(const std::deque<int64_t>& window, const std::vector<int16_t>& coef);
int64_t agc_scale(int64_t sample, int64_t gain);
int64_t farrow_sample(int64_t a, int64_t b, int64_t c, int64_t d, int64_t mu);
void phase_sin_cos(uint32_t phase, int64_t* sine, int64_t* cosine);
Decision cpr_decide(int mod, int64_t z_i, int64_t z_q, int64_t ring_sum, bool acquiring);
Differential differential_product(int64_t y_i, int64_t y_q, int64_t prev_i, int64_t prev_q);
int64_t frequency_detector(int mod, const Differential& w);
int64_t frequency_start(int64_t freq, int64_t fd, uint32_t cacq, bool driving);
Scale estimate_scale(int64_t m2, int64_t m4, int floor_bits, int64_t apsk_gain);
uint64_t ring_constants(uint32_t ring);
void timing_lock(TedCarrier* ted, int64_t i, int64_t q, uint32_t tlock);
bool half_symbol_hop(TedCarrier* ted, int64_t on_i, int64_t on_q, int64_t mid_i, int64_t mid_q, bool enable);
Normalized normalize_cordic(int64_t i, int64_t q);
Normalized normalize_reciprocal(int64_t i, int64_t q, uint32_t rho_min);
void demap_metrics(int mod, int64_t z_i, int64_t z_q, uint64_t apsk, int64_t amplitude, int64_t pairs,
                   int64_t metric[4]);
void update_averages(DemapCarrier* demap, int64_t i, int64_t q, int shift);

// commit bookkeeping of pzl_ctx
enum Report {
  kReportIngress = 1,
  kReportMf = 2,
  kReportInterp = 4,
  kReportTed = 8,
  kReportCpr = 16,
  kReportDemap = 32,
  kReportFifo = 64,
  kReportAll = 127
};

struct CommitState {
  bool pending = false;
  int64_t write_cycle = 0;
  bool marked = false;
  int reports = 0;
  // a direct apply keeps the commit pending until the units have written their owed rows
  int64_t clear_cycle = kNever;
};

struct CarrierState {
  CarrierConfig shadow;
  CarrierConfig ingress_active;
  CarrierConfig mf_active;
  CarrierConfig interp_active;
  CarrierConfig ted_active;
  CarrierConfig cpr_active;
  CarrierConfig demap_active;

  CommitState commit;
  int64_t idle_from = kNever;

  int gaps = 0;
  int drops = 0;
  int seq = 0;

  IngressCarrier ingress;
  MfCarrier mf;
  InterpCarrier interp;
  TedCarrier ted;
  CprCarrier cpr;
  DemapCarrier demap;

  std::deque<uint64_t> output;
  std::deque<uint64_t> published;
};

// overrides for measurement probes, never installed by the model itself
class ProbeHooks {
 public:
  virtual ~ProbeHooks() = default;
  // before the nco of every interpolator run, with the matched filter output in the token
  virtual void interp(int carrier, const Token& token, InterpCarrier* interp) = 0;
  // before the derotation of every symbol
  virtual void cpr(int carrier, const Token& token, CprCarrier* cpr) = 0;
};

// register updates collected during a cycle and applied at its closing edge
struct CycleEffects {
  uint32_t irq_set = 0;
  uint32_t irq_clear = 0;
  bool slot_error = false;
  bool slot_errors_clear = false;
  std::vector<int> gap_carriers;
  std::vector<int> gaps_clear;
  std::vector<int> drops_clear;
  std::vector<int> pending_clear;
  std::vector<int> direct_apply;
  uint32_t commit_set = 0;
  bool resync = false;
  struct Write {
    int addr;
    uint32_t data;
  };
  std::vector<Write> writes;
};

class Model {
 public:
  explicit Model(int num_carriers);

  void reset();
  int apb_write(int addr, uint32_t data, int strb);
  int apb_read(int addr, uint32_t* data);
  void cycle(bool tvalid, uint32_t tdata, uint32_t tuser);
  void flush();
  int available(int carrier) const;
  bool pop(int carrier, uint64_t* beat);

  int num_carriers() const { return num_carriers_; }
  int64_t now() const { return now_; }

  // read-only view of a carrier's datapath state for debug probes
  const CarrierState& carrier_state(int carrier) const { return carriers_[carrier]; }
  // a flush works on a copy that calls the same hooks, so a probe with hooks must not flush
  void set_probe_hooks(ProbeHooks* hooks) { hooks_ = hooks; }

  // datapath pieces, public for the self-checks
  static std::vector<int16_t> default_coefficients(int set);

 private:
  enum class AddrKind { Unmapped, Global, Carrier, Coef };
  struct Decoded {
    AddrKind kind = AddrKind::Unmapped;
    int offset = 0;
    int carrier = 0;
    int set = 0;
    int word = 0;
  };
  Decoded decode(int addr) const;

  bool idle(int carrier, int64_t cycle) const;
  bool pipeline_empty(int64_t cycle) const;
  bool set_in_use(int set, int64_t cycle) const;
  void load_all_units(int carrier);
  void apply_shadow_write(int carrier, int offset, uint32_t data);

  void decide_direct_apply();
  void ingress_cycle(bool tvalid, uint32_t tdata, uint32_t tuser);
  void ingress_token(int carrier, bool real_sample, bool apply, int64_t i, int64_t q);
  void run_events(int64_t cycle);
  void schedule(int64_t cycle, const Token& token);
  void schedule_event(int64_t cycle, Stage stage, int carrier, int unit = 0);
  void close_cycle();
  void report(int carrier, int unit);

  // unit arithmetic
  void ingress_agc(int carrier, bool first, bool real_sample, int64_t* i, int64_t* q);
  void mf_stage(Token token);
  void interp_stage(Token token);
  void ted_stage(Token token);
  void cpr_stage(Token token);
  void demap_stage(Token token);
  void fifo_stage(const Token& token);
  void push_correction(int carrier, int64_t value, int64_t target, int64_t visible);

  int num_carriers_;
  int slot_bits_;
  int k_a_;
  int l_t_;

  int64_t now_ = 0;

  GlobalRegisters globals_;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  int slot_errors_ = 0;
  std::vector<std::vector<int16_t>> coef_;
  std::vector<CarrierState> carriers_;

  // slot counter
  bool aligned_ = false;
  int slot_ = 0;
  bool resync_busy_ = false;
  int64_t stop_until_ = kNever;
  int64_t hold_until_ = kNever;
  int64_t resync_cycle_ = kNever;
  int64_t last_busy_ = -1;

  std::map<int64_t, std::vector<Token>> events_;
  CycleEffects effects_;
  ProbeHooks* hooks_ = nullptr;
};

}  // namespace pzl

#endif
