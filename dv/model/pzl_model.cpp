#include "pzl_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "pzl_model_core.h"

namespace pzl {

int64_t sat(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return std::min(high, std::max(low, value));
}

int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t{1} << -shift);
  return value >> shift;
}

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t{1} << -shift);
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

int64_t sign_extend(int64_t value, int width) {
  const int64_t mask = (int64_t{1} << width) - 1;
  value &= mask;
  if (value & (int64_t{1} << (width - 1))) value -= int64_t{1} << width;
  return value;
}

int CarrierConfig::mu() const {
  const int field = static_cast<int>((cfg >> 3) & 3u);
  return field == 3 ? kMuPlus1 : field;
}

Model::Model(int num_carriers) : num_carriers_(num_carriers) {
  if (num_carriers < 8 || (num_carriers & (num_carriers - 1)) != 0) {
    throw std::invalid_argument("number of carriers must be a power of two, at least 8");
  }
  slot_bits_ = 0;
  while ((1 << slot_bits_) < num_carriers_) ++slot_bits_;
  k_a_ = kMarkLead / num_carriers_ + 1;
  l_t_ = (48 + num_carriers_ - 1) / num_carriers_;
  reset();
}

void Model::reset() {
  now_ = 0;
  globals_ = GlobalRegisters();
  irq_status_ = 0;
  irq_enable_ = 0;
  slot_errors_ = 0;

  coef_.assign(kNumSets, std::vector<int16_t>());
  for (int set = 0; set < kNumSets; ++set) coef_[set] = default_coefficients(set);

  carriers_.assign(num_carriers_, CarrierState());
  for (CarrierState& carrier : carriers_) {
    carrier.shadow.apsk = ring_constants(carrier.shadow.ring);
    carrier.ingress_active = carrier.shadow;
    carrier.mf_active = carrier.shadow;
    carrier.mf_active.cfg &= ~kCfgSetBits;
    carrier.interp_active = carrier.shadow;
    carrier.ted_active = carrier.shadow;
    carrier.cpr_active = carrier.shadow;
    carrier.demap_active = carrier.shadow;
    carrier.demap_active.apsk = 0;
  }

  aligned_ = false;
  slot_ = 0;
  resync_busy_ = false;
  stop_until_ = kNever;
  hold_until_ = kNever;
  resync_cycle_ = kNever;
  last_busy_ = -1;

  events_.clear();
  effects_ = CycleEffects();
}

// address decode

Model::Decoded Model::decode(int addr) const {
  Decoded result;
  const int address = addr & 0xFFFC;
  if (address <= kRegEst) {
    result.kind = AddrKind::Global;
    result.offset = address;
    return result;
  }

  const int carrier_end = kCarrierBase + kCarrierStride * num_carriers_;
  if (address >= kCarrierBase && address < carrier_end) {
    const int offset = (address - kCarrierBase) % kCarrierStride;
    const bool shadow = offset <= kCregRing;
    const bool status = offset >= kCregStatus && offset <= kCregAgcGain;
    if (shadow || status) {
      result.kind = AddrKind::Carrier;
      result.carrier = (address - kCarrierBase) / kCarrierStride;
      result.offset = offset;
    }
    return result;
  }

  const int coef_end = kCoefBase + kCoefSetStride * kNumSets;
  if (address >= kCoefBase && address < coef_end) {
    const int set = (address - kCoefBase) / kCoefSetStride;
    const int word = ((address - kCoefBase) % kCoefSetStride) / 4;
    if (word < kNumCoef) {
      result.kind = AddrKind::Coef;
      result.set = set;
      result.word = word;
    }
  }
  return result;
}

// carrier and pipeline status as pzl_ctx sees it

bool Model::idle(int carrier, int64_t cycle) const {
  const CarrierState& state = carriers_[carrier];
  return !state.ingress_active.enable() && cycle >= state.idle_from;
}

bool Model::pipeline_empty(int64_t cycle) const { return cycle > last_busy_ + kDrainCycles; }

bool Model::set_in_use(int set, int64_t cycle) const {
  for (int carrier = 0; carrier < num_carriers_; ++carrier) {
    const CarrierState& state = carriers_[carrier];
    const bool selected = state.shadow.set() == set || state.mf_active.set() == set;
    const bool busy = state.shadow.enable() || !idle(carrier, cycle);
    if (selected && busy) return true;
  }
  return false;
}

// apb

int Model::apb_write(int addr, uint32_t data, int strb) {
  const Decoded decoded = decode(addr);
  if (decoded.kind == AddrKind::Unmapped) return 1;
  if ((strb & 0xF) != 0xF) return 1;

  if (decoded.kind == AddrKind::Global) {
    switch (decoded.offset) {
      case kRegId:
      case kRegBuild:
      case kRegStatus:
        return 1;
      case kRegCtrl:
        if (data & 1u) effects_.resync = true;
        return 0;
      case kRegCommit:
        for (int carrier = 0; carrier < num_carriers_; ++carrier) {
          if (((data >> carrier) & 1u) && !carriers_[carrier].commit.pending) {
            effects_.commit_set |= 1u << carrier;
          }
        }
        return 0;
      case kRegIrqStatus:
        effects_.irq_clear |= data & kIrqMask;
        return 0;
      case kRegSlotErrors:
        effects_.slot_errors_clear = true;
        return 0;
      default:
        effects_.writes.push_back({decoded.offset, data});
        return 0;
    }
  }

  if (decoded.kind == AddrKind::Carrier) {
    const int carrier = decoded.carrier;
    switch (decoded.offset) {
      case kCregStatus:
      case kCregEsn0:
      case kCregFreq:
      case kCregAgcGain:
        return 1;
      case kCregGaps:
        effects_.gaps_clear.push_back(carrier);
        return 0;
      case kCregDrops:
        effects_.drops_clear.push_back(carrier);
        return 0;
      default:
        if (carriers_[carrier].commit.pending) return 1;
        effects_.writes.push_back({kCarrierBase + kCarrierStride * carrier + decoded.offset, data});
        return 0;
    }
  }

  if (set_in_use(decoded.set, now_)) return 1;
  effects_.writes.push_back({kCoefBase + kCoefSetStride * decoded.set + 4 * decoded.word, data});
  return 0;
}

int Model::apb_read(int addr, uint32_t* data) {
  *data = 0;
  const Decoded decoded = decode(addr);
  if (decoded.kind == AddrKind::Unmapped) return 1;

  if (decoded.kind == AddrKind::Global) {
    uint32_t pending = 0;
    for (int carrier = 0; carrier < num_carriers_; ++carrier) {
      if (carriers_[carrier].commit.pending) pending |= 1u << carrier;
    }
    switch (decoded.offset) {
      case kRegId: *data = kIdValue; break;
      case kRegBuild: *data = static_cast<uint32_t>(num_carriers_); break;
      case kRegCtrl: *data = 0; break;
      case kRegCommit: *data = pending; break;
      case kRegIrqStatus: *data = irq_status_; break;
      case kRegIrqEnable: *data = irq_enable_; break;
      case kRegSlotErrors: *data = static_cast<uint32_t>(slot_errors_); break;
      case kRegStatus: *data = (aligned_ ? 1u : 0u) | (resync_busy_ ? 2u : 0u); break;
      case kRegAgc: *data = globals_.agc; break;
      case kRegLlrScale: *data = globals_.llr_scale; break;
      case kRegTlock: *data = globals_.tlock; break;
      case kRegClock: *data = globals_.clock; break;
      case kRegRhoMin: *data = globals_.rho_min; break;
      case kRegEst: *data = globals_.est; break;
      default: break;
    }
    return 0;
  }

  if (decoded.kind == AddrKind::Carrier) {
    const CarrierState& state = carriers_[decoded.carrier];
    switch (decoded.offset) {
      case kCregCfg: *data = state.shadow.cfg; break;
      case kCregStep: *data = state.shadow.step; break;
      case kCregTloop: *data = state.shadow.tloop; break;
      case kCregTpull: *data = state.shadow.tpull; break;
      case kCregCloop: *data = state.shadow.cloop; break;
      case kCregCacq: *data = state.shadow.cacq; break;
      case kCregRing: *data = state.shadow.ring; break;
      case kCregStatus:
        *data = (state.ted.lock ? 1u : 0u) | (state.cpr.lock && !state.cpr.acq ? 2u : 0u) |
                (state.ingress_active.enable() ? 4u : 0u) | (state.cpr.acq ? 8u : 0u);
        break;
      case kCregEsn0: *data = static_cast<uint32_t>(state.demap.esn0) & 0xFFFFu; break;
      case kCregFreq: *data = static_cast<uint32_t>(state.cpr.freq); break;
      case kCregGaps: *data = static_cast<uint32_t>(state.gaps); break;
      case kCregDrops: *data = static_cast<uint32_t>(state.drops); break;
      case kCregAgcGain: *data = static_cast<uint32_t>(state.ingress.gain); break;
      default: break;
    }
    return 0;
  }

  *data = static_cast<uint32_t>(static_cast<int32_t>(coef_[decoded.set][decoded.word]));
  return 0;
}

void Model::apply_shadow_write(int carrier, int offset, uint32_t data) {
  CarrierConfig& shadow = carriers_[carrier].shadow;
  switch (offset) {
    case kCregCfg: shadow.cfg = data & kCfgMask; break;
    case kCregStep: shadow.step = data; break;
    case kCregTloop: shadow.tloop = data & kTloopMask; break;
    case kCregTpull: shadow.tpull = data & kTpullMask; break;
    case kCregCloop: shadow.cloop = data & kGainMask; break;
    case kCregCacq: shadow.cacq = data & kCacqMask; break;
    case kCregRing:
      shadow.ring = data & kRingMask;
      shadow.apsk = ring_constants(shadow.ring);
      break;
    default: break;
  }
}

// commit

void Model::load_all_units(int carrier) {
  CarrierState& state = carriers_[carrier];
  const bool enable = state.shadow.enable();

  if (state.shadow.mod() != state.demap_active.mod() || state.shadow.apsk != state.demap_active.apsk) {
    state.demap.count = 0;
  }

  state.ingress_active = state.shadow;
  state.mf_active = state.shadow;
  state.interp_active = state.shadow;
  state.ted_active = state.shadow;
  state.cpr_active = state.shadow;
  state.demap_active = state.shadow;
  state.ingress.armed = false;

  if (state.ted.lock) {
    state.ted.lock = false;
    if (enable) schedule_event(now_ + 1, Stage::TlockLoss, carrier);
  }
  if (!enable) {
    state.ingress.started = false;
    state.idle_from = std::min(state.idle_from, now_ + 1);
  }
}

void Model::decide_direct_apply() {
  for (int carrier = 0; carrier < num_carriers_; ++carrier) {
    const CommitState& commit = carriers_[carrier].commit;
    if (!commit.pending || now_ < commit.write_cycle + kDirectDelay) continue;
    if (commit.clear_cycle != kNever) {
      if (now_ == commit.clear_cycle) effects_.pending_clear.push_back(carrier);
      continue;
    }
    if (idle(carrier, now_) || pipeline_empty(now_)) effects_.direct_apply.push_back(carrier);
  }
  if (!effects_.direct_apply.empty()) hold_until_ = now_ + kAlignHoldCycles - 1;
}

// a disable never clears on its reports, only through the direct apply once idle
void Model::report(int carrier, int unit) {
  CarrierState& state = carriers_[carrier];
  if (!state.commit.pending || state.commit.clear_cycle != kNever) return;
  state.commit.reports |= unit;
  if (state.commit.reports == kReportAll && state.shadow.enable()) {
    effects_.pending_clear.push_back(carrier);
  }
}

// input stream

void Model::ingress_cycle(bool tvalid, uint32_t tdata, uint32_t tuser) {
  // ing_idle is low in the resync cycle itself unless the counter was unaligned with no sample
  if (now_ <= stop_until_) {
    if (now_ == resync_cycle_ && (aligned_ || tvalid)) last_busy_ = now_;
    return;
  }

  const int user = static_cast<int>(tuser) & (num_carriers_ - 1);
  if (!aligned_) {
    if (!tvalid) return;
    last_busy_ = now_;
    if (now_ <= hold_until_) return;
    aligned_ = true;
    resync_busy_ = false;
    slot_ = user;
  }

  last_busy_ = now_;
  const int carrier = slot_;
  slot_ = (slot_ + 1) % num_carriers_;

  const bool slot_error = tvalid && user != carrier;
  if (slot_error) schedule_event(now_ + kEventDelay, Stage::SlotError, carrier);

  CarrierState& state = carriers_[carrier];
  if (!state.ingress_active.enable()) return;

  // marked apply at sample n + K_A
  IngressCarrier& ingress = state.ingress;
  const int64_t count = ingress.started ? ingress.count : 0;
  bool apply = false;
  if (ingress.armed && ingress.target == count) {
    ingress.armed = false;
    apply = true;
    state.ingress_active.cfg = (state.ingress_active.cfg & ~1u) | (state.shadow.cfg & 1u);
    schedule_event(now_ + kEventDelay, Stage::Report, carrier, kReportIngress);
    if (!state.ingress_active.enable()) {
      ingress.started = false;
      if (state.commit.pending) state.idle_from = now_ + kDrainCycles;
      return;
    }
  }

  if (!tvalid) schedule_event(now_ + kEventDelay, Stage::Gap, carrier);
  const bool real_sample = tvalid && !slot_error;
  const int64_t i = real_sample ? sign_extend(tdata, kIqWidth) : 0;
  const int64_t q = real_sample ? sign_extend(tdata >> kIqWidth, kIqWidth) : 0;
  ingress_token(carrier, real_sample, apply, i, q);
}

void Model::ingress_token(int carrier, bool real_sample, bool apply, int64_t i, int64_t q) {
  IngressCarrier& ingress = carriers_[carrier].ingress;
  Token token;
  token.stage = Stage::Mf;
  token.carrier = carrier;
  token.first = !ingress.started;
  token.apply = apply;
  token.count = ingress.started ? ingress.count : 0;
  token.accept_cycle = now_;
  ingress.started = true;
  ingress.count = (token.count + 1) & kCountMask;

  ingress_agc(carrier, token.first, real_sample, &i, &q);
  token.i = i;
  token.q = q;
  schedule(now_ + kIngressLatency, token);
}

// events

void Model::schedule(int64_t cycle, const Token& token) { events_[cycle].push_back(token); }

void Model::schedule_event(int64_t cycle, Stage stage, int carrier, int unit) {
  Token token;
  token.stage = stage;
  token.carrier = carrier;
  token.unit = unit;
  schedule(cycle, token);
}

void Model::run_events(int64_t cycle) {
  auto found = events_.find(cycle);
  if (found == events_.end()) return;
  for (size_t index = 0; index < events_[cycle].size(); ++index) {
    const Token token = events_[cycle][index];
    switch (token.stage) {
      case Stage::Mf: mf_stage(token); break;
      case Stage::Interp: interp_stage(token); break;
      case Stage::Ted: ted_stage(token); break;
      case Stage::Cpr: cpr_stage(token); break;
      case Stage::Demap: demap_stage(token); break;
      case Stage::Fifo: fifo_stage(token); break;
      case Stage::Report: report(token.carrier, token.unit); break;
      case Stage::MfLoad:
        carriers_[token.carrier].mf_active.cfg =
            (carriers_[token.carrier].mf_active.cfg & ~kCfgSetBits) | (static_cast<uint32_t>(token.unit) << kCfgSetLsb);
        report(token.carrier, kReportMf);
        break;
      case Stage::Gap:
        effects_.gap_carriers.push_back(token.carrier);
        effects_.irq_set |= 1u << kIrqGap;
        break;
      case Stage::TlockLoss:
        if (carriers_[token.carrier].ingress_active.enable()) effects_.irq_set |= 1u << kIrqTlockLoss;
        break;
      case Stage::ClockLoss:
        if (carriers_[token.carrier].ingress_active.enable()) effects_.irq_set |= 1u << kIrqClockLoss;
        break;
      case Stage::SlotError:
        effects_.slot_error = true;
        effects_.irq_set |= 1u << kIrqSlotError;
        break;
    }
  }
  events_.erase(cycle);
}

void Model::fifo_stage(const Token& token) {
  CarrierState& state = carriers_[token.carrier];
  uint64_t beat = 0;
  for (int index = 0; index < 4; ++index) {
    beat |= static_cast<uint64_t>(token.llr[index] & 0x3F) << (kLlrWidth * index);
  }
  beat |= static_cast<uint64_t>(token.hard & 0xF) << kBeatHardLsb;
  beat |= static_cast<uint64_t>(token.mod & 3) << kBeatModLsb;
  beat |= static_cast<uint64_t>(token.tlock ? 1 : 0) << kBeatTlockBit;
  beat |= static_cast<uint64_t>(token.clock ? 1 : 0) << kBeatClockBit;
  beat |= static_cast<uint64_t>(state.seq) << kBeatSeqLsb;
  beat |= static_cast<uint64_t>(token.carrier) << kBeatCarrierLsb;
  state.seq = (state.seq + 1) & kSeqMask;

  // a beat already published by a flush is not queued twice
  if (state.published.empty()) {
    state.output.push_back(beat);
  } else {
    if (state.published.front() != beat) {
      std::fprintf(stderr, "pzl_model: carrier %d SEQ %d at cycle %lld differs from the beat published by flush\n",
                   token.carrier, static_cast<int>((beat >> kBeatSeqLsb) & kSeqMask), static_cast<long long>(now_));
    }
    state.published.pop_front();
  }

  if (token.apply) report(token.carrier, kReportFifo);
}

// closing edge of a cycle

void Model::close_cycle() {
  CycleEffects effects;
  std::swap(effects, effects_);

  for (int carrier : effects.direct_apply) {
    load_all_units(carrier);
    carriers_[carrier].commit.clear_cycle = now_ + 2 * num_carriers_;
  }
  for (int carrier : effects.pending_clear) carriers_[carrier].commit = CommitState();

  if (effects.slot_errors_clear) slot_errors_ = 0;
  if (effects.slot_error) slot_errors_ = std::min(kCounterMax, slot_errors_ + 1);
  for (int carrier : effects.gaps_clear) carriers_[carrier].gaps = 0;
  for (int carrier : effects.drops_clear) carriers_[carrier].drops = 0;
  for (int carrier : effects.gap_carriers) {
    carriers_[carrier].gaps = std::min(kCounterMax, carriers_[carrier].gaps + 1);
  }
  irq_status_ = ((irq_status_ & ~effects.irq_clear) | effects.irq_set) & kIrqMask;

  for (const CycleEffects::Write& write : effects.writes) {
    const int address = write.addr;
    if (address >= kCoefBase) {
      const int set = (address - kCoefBase) / kCoefSetStride;
      const int word = ((address - kCoefBase) % kCoefSetStride) / 4;
      coef_[set][word] = static_cast<int16_t>(write.data & 0xFFFFu);
    } else if (address >= kCarrierBase) {
      const int carrier = (address - kCarrierBase) / kCarrierStride;
      apply_shadow_write(carrier, (address - kCarrierBase) % kCarrierStride, write.data);
    } else {
      switch (address) {
        case kRegIrqEnable: irq_enable_ = write.data & kIrqMask; break;
        case kRegAgc: globals_.agc = write.data & kAgcMask; break;
        case kRegLlrScale: globals_.llr_scale = write.data & kLlrScaleMask; break;
        case kRegTlock: globals_.tlock = write.data & kLockMask; break;
        case kRegClock: globals_.clock = write.data & kLockMask; break;
        case kRegRhoMin: globals_.rho_min = write.data & kRhoMinMask; break;
        case kRegEst: globals_.est = write.data & kEstMask; break;
        default: break;
      }
    }
  }

  for (int carrier = 0; carrier < num_carriers_; ++carrier) {
    if (!((effects.commit_set >> carrier) & 1u)) continue;
    CommitState& commit = carriers_[carrier].commit;
    commit = CommitState();
    commit.pending = true;
    commit.write_cycle = now_;
  }

  if (now_ == resync_cycle_) aligned_ = false;
  if (effects.resync) {
    resync_busy_ = true;
    resync_cycle_ = now_ + 1;
    stop_until_ = now_ + num_carriers_;
  }
}

void Model::cycle(bool tvalid, uint32_t tdata, uint32_t tuser) {
  decide_direct_apply();
  ingress_cycle(tvalid, tdata, tuser);
  run_events(now_);
  close_cycle();
  ++now_;
}

// a copy completes the tokens in flight, so the state of this model does not move
void Model::flush() {
  Model ahead(*this);
  while (!ahead.events_.empty()) {
    ahead.now_ = ahead.events_.begin()->first;
    ahead.run_events(ahead.now_);
    ahead.close_cycle();
  }
  for (int carrier = 0; carrier < num_carriers_; ++carrier) {
    CarrierState& state = carriers_[carrier];
    const std::deque<uint64_t>& completed = ahead.carriers_[carrier].output;
    for (size_t index = state.output.size(); index < completed.size(); ++index) {
      state.output.push_back(completed[index]);
      state.published.push_back(completed[index]);
    }
  }
}

int Model::available(int carrier) const {
  if (carrier < 0 || carrier >= num_carriers_) return 0;
  return static_cast<int>(carriers_[carrier].output.size());
}

bool Model::pop(int carrier, uint64_t* beat) {
  if (carrier < 0 || carrier >= num_carriers_) return false;
  std::deque<uint64_t>& output = carriers_[carrier].output;
  if (output.empty()) return false;
  *beat = output.front();
  output.pop_front();
  return true;
}

}  // namespace pzl

// c interface

extern "C" {

void* pzl_model_create(int num_carriers) {
  try {
    return new pzl::Model(num_carriers);
  } catch (const std::exception&) {
    return nullptr;
  }
}

void pzl_model_destroy(void* handle) { delete static_cast<pzl::Model*>(handle); }

void pzl_model_reset(void* handle) { static_cast<pzl::Model*>(handle)->reset(); }

int pzl_model_apb_write(void* handle, int addr, int data, int strb) {
  return static_cast<pzl::Model*>(handle)->apb_write(addr, static_cast<uint32_t>(data), strb);
}

int pzl_model_apb_read(void* handle, int addr, int* data) {
  uint32_t value = 0;
  const int error = static_cast<pzl::Model*>(handle)->apb_read(addr, &value);
  *data = static_cast<int>(value);
  return error;
}

void pzl_model_cycle(void* handle, int tvalid, int tdata, int tuser) {
  static_cast<pzl::Model*>(handle)->cycle(tvalid != 0, static_cast<uint32_t>(tdata),
                                          static_cast<uint32_t>(tuser));
}

void pzl_model_flush(void* handle) { static_cast<pzl::Model*>(handle)->flush(); }

int pzl_model_available(void* handle, int carrier) {
  return static_cast<pzl::Model*>(handle)->available(carrier);
}

int pzl_model_pop(void* handle, int carrier, long long* beat) {
  uint64_t value = 0;
  if (!static_cast<pzl::Model*>(handle)->pop(carrier, &value)) return 0;
  *beat = static_cast<long long>(value);
  return 1;
}

}
