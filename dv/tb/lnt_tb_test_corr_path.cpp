// Correlator-path checker: model alternatives, output matching and the monitor's entries
#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>

#include "lnt_tb_test_corr.h"
#include "svdpi.h"

namespace lnt_tb {

CorrPath *corr_path = nullptr;

namespace {

// A write whose response comes this long before the round of a sample applies before it
constexpr Cycle kResponseLead = 20;

std::string text(const char *format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char *format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

bool in_range(uint32_t addr, uint32_t base, uint32_t size) {
  return addr >= base && addr - base < size;
}

bool chcfg_address(uint32_t addr) { return in_range(addr, LNT_CHCFG_BASE, 0x1000u); }

bool regs_address(uint32_t addr) { return addr == LNT_CTRL || chcfg_address(addr); }

bool model_address(uint32_t addr) {
  return in_range(addr, LNT_CODE_BASE, 0x1000u) || in_range(addr, LNT_DUMP_BASE, 0x1000u) ||
         in_range(addr, LNT_NCO_BASE, LNT_NCO_STRIDE * LNT_NUM_CHANNELS) ||
         in_range(addr, LNT_CODE_RAM_BASE, 4u * LNT_CODE_RAM_WORDS) ||
         in_range(addr, LNT_SEC_RAM_BASE, 4u * LNT_SEC_RAM_WORDS);
}

// Channels whose outputs depend on the sample an access lands on
void classify(uint32_t addr, uint32_t value, uint32_t &mask, bool &stops) {
  mask = 0;
  stops = false;
  if (addr == LNT_CTRL) {
    if (!(value & LNT_CTRL_TRACK_EN)) {
      mask = kAllChannels;
      stops = true;
    }
  } else if (chcfg_address(addr)) {
    const uint32_t offset = addr - LNT_CHCFG_BASE;
    const unsigned channel = offset / LNT_CH_STRIDE;
    if (channel < kCorrChannels && offset % LNT_CH_STRIDE == 0) mask = 1u << channel;
  } else if (addr == LNT_DUMP_NH_CODE) {
    mask = kAllChannels;
  } else if (in_range(addr, LNT_DUMP_SEC_PHASE(0), 4u * kCorrChannels)) {
    mask = 1u << ((addr - LNT_DUMP_SEC_PHASE(0)) / 4);
  } else if (in_range(addr, LNT_DUMP_NH_PHASE(0), 4u * kCorrChannels)) {
    mask = 1u << ((addr - LNT_DUMP_NH_PHASE(0)) / 4);
  } else if (in_range(addr, LNT_NCO_BASE, LNT_NCO_STRIDE * kCorrChannels)) {
    const unsigned channel = (addr - LNT_NCO_BASE) / LNT_NCO_STRIDE;
    const uint32_t offset = (addr - LNT_NCO_BASE) % LNT_NCO_STRIDE;
    if (offset == LNT_NCO_START) {
      mask = 1u << channel;
      stops = true;
    } else if (offset == LNT_NCO_COMMIT) {
      mask = 1u << channel;
    }
  }
}

lnt::Access apply_to_model(lnt::Track &model, const HostAccess &access) {
  switch (access.kind) {
    case AccessKind::kModelRead: {
      uint32_t value = 0;
      return model.read(access.addr, value);
    }
    default:
      return model.write(access.addr, access.value);
  }
}

// State of the channels in a mask that decides what their future outputs are
struct ChannelState {
  unsigned run;
  unsigned gen;
  unsigned pending;
  unsigned length;
  bool operator==(const ChannelState &other) const {
    return run == other.run && gen == other.gen && pending == other.pending &&
           length == other.length;
  }
};

std::vector<ChannelState> channel_states(const lnt::Track &model, uint32_t mask) {
  std::vector<ChannelState> states;
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    if (!(mask & (1u << c))) continue;
    states.push_back(ChannelState{unsigned(model.run_state(c)), model.generation(c),
                                  model.pending_fields(c), model.integration_length(c)});
  }
  return states;
}

std::string describe_sums(const lnt::CorrelatorSums &re, const lnt::CorrelatorSums &im) {
  std::string out;
  for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
    out += text("%s%d%+di", k ? " " : "", re[k], im[k]);
  }
  return out;
}

}  // namespace

CorrPath::CorrPath(Bench &tb) : tb_(tb) {
  variants_.push_back(std::make_unique<Variant>());
  corr_path = this;
}

CorrPath::~CorrPath() { detach(); }

void CorrPath::detach() {
  if (corr_path == this) corr_path = nullptr;
}

// Host side

AccessPtr CorrPath::track(AccessKind kind, const OpPtr &op, uint32_t addr, uint32_t value) {
  if (draining_) {
    error("testbench: register access 0x%05x after the correlator checks settled", addr);
  }
  auto access = std::make_shared<HostAccess>();
  access->id = next_id_++;
  access->kind = kind;
  access->op = op;
  access->addr = addr;
  access->value = value;
  if (kind != AccessKind::kModelRead) classify(addr, value, access->mask, access->stops);
  unresolved_.push_back(access);
  return access;
}

OpPtr CorrPath::issue(uint32_t addr, uint32_t value) {
  if (!regs_address(addr) && !model_address(addr)) {
    fail_now("testbench: 0x%05x is not a correlator-path register", addr);
  }
  OpPtr op = tb_.start_write(addr, value);
  track(regs_address(addr) ? AccessKind::kRegsWrite : AccessKind::kModelWrite, op, addr, value);
  return op;
}

uint8_t CorrPath::complete(const OpPtr &op) {
  tb_.wait_op(op);
  if (regs_address(op->addr)) {
    const bool taken = tb_.regs.write(op->addr, op->data, 0xF);
    const uint8_t expected = taken ? kRespOkay : kRespSlverr;
    if (op->resp != expected) {
      error("write 0x%08x to 0x%05x: BRESP %u, expected %u", op->data, op->addr, op->resp,
            expected);
    }
  } else if (op->resp == kRespSlverr) {
    tb_.regs.count_refused();
  }
  return op->resp;
}

uint8_t CorrPath::write(uint32_t addr, uint32_t value) { return complete(issue(addr, value)); }

uint32_t CorrPath::read(uint32_t addr) {
  if (regs_address(addr)) return tb_.read(addr);
  if (!model_address(addr)) fail_now("testbench: 0x%05x is not a correlator-path register", addr);
  OpPtr op = tb_.start_read(addr);
  track(AccessKind::kModelRead, op, addr, 0);
  tb_.wait_op(op);
  if (op->resp == kRespSlverr) tb_.regs.count_refused();
  return op->rdata;
}

void CorrPath::enable_tracking() {
  for (unsigned c = 0; c < LNT_NUM_CHANNELS; ++c) {
    OpPtr op = tb_.start_write(LNT_SEQ_CH_CMD(c), LNT_CMD_MANUAL);
    tb_.wait_op(op);
    if (op->resp != kRespOkay) {
      error("write MANUAL to SEQ_CH_CMD(%u): BRESP %u, expected OKAY", c, op->resp);
    }
  }
  write(LNT_CTRL, LNT_CTRL_TRACK_EN);
}

void CorrPath::expect_counter(unsigned n, uint32_t expected, const char *what) {
  const uint32_t value = tb_.read(LNT_COUNTER(n));
  if (value != expected) error("%s: COUNTER(%u) reads %u, expected %u", what, n, value, expected);
}

uint64_t CorrPath::last_index() const {
  return samples_.empty() ? 0 : samples_.back().sample.index;
}

Cycle CorrPath::last_delivery() const { return samples_.empty() ? 0 : samples_.back().cycle; }

Cycle CorrPath::estimate_delivery(uint64_t index) const {
  if (samples_.empty()) return tb_.cycle;
  const Delivered &last = samples_.back();
  if (index > last.sample.index) return last.cycle + kRoundCycles * (index - last.sample.index);
  if (index >= delivery_base_) return delivery_cycles_[size_t(index - delivery_base_)];
  return delivery_cycles_.empty() ? last.cycle : delivery_cycles_.front();
}

void CorrPath::wait_for_index(uint64_t index) {
  tb_.wait_until([&] { return !samples_.empty() && last_index() >= index; },
                 unsigned(std::max<int64_t>(0, int64_t(index) - int64_t(last_index())) * 12 + 2000),
                 "a sample index");
}

const lnt::Track &CorrPath::model() const { return variants_.front()->model; }

std::vector<Placement> CorrPath::placements() const { return variants_.front()->placements; }

uint64_t CorrPath::matched_integrations(unsigned channel) const {
  return variants_.front()->matched_intg[channel];
}

uint64_t CorrPath::matched_symbols() const { return variants_.front()->matched_sym; }

uint64_t CorrPath::matched_latch_sets() const { return variants_.front()->matched_latch_sets; }

uint64_t CorrPath::latched_entries() const { return variants_.front()->latched_entries; }

// Dumps of the first alternative over the coming samples, from its present
// state and the accesses already placed. Sample values do not move a dump.
std::vector<DumpAt> CorrPath::upcoming_dumps(uint64_t samples) const {
  const Variant &variant = *variants_.front();
  lnt::Track model = variant.model;
  std::deque<Planned> planned = variant.planned;
  std::vector<DumpAt> dumps;
  model.integrations().clear();
  for (uint64_t n = model_index_; n < model_index_ + samples; ++n) {
    while (!planned.empty() && planned.front().position <= n) {
      apply_to_model(model, *planned.front().access);
      planned.pop_front();
    }
    const lnt::SmpOut zero{0, 0, n, false, false, false};
    model.step(zero);
    for (const lnt::Integration &intg : model.integrations()) {
      dumps.push_back(DumpAt{intg.channel, intg.sample});
    }
    model.integrations().clear();
    model.symbols().clear();
    model.partial_sums().clear();
    model.latches().clear();
  }
  return dumps;
}

// Monitor side

void CorrPath::sample(const lnt::SmpOut &sample, Cycle cycle) {
  if (!samples_.empty() && sample.index != last_index() + 1) {
    error("testbench: delivered sample index %" PRIu64 " follows %" PRIu64
          "; the correlator checks need a gapless index",
          sample.index, last_index());
  }
  samples_.push_back(Delivered{sample, cycle});
  if (sample.epoch) epoch_flags_.push_back(sample.index);
  if (delivery_cycles_.empty()) delivery_base_ = sample.index;
  delivery_cycles_.push_back(cycle);
  if (delivery_cycles_.size() > kDeliveryHistory) {
    delivery_cycles_.pop_front();
    ++delivery_base_;
  }
  if (!started_) {
    started_ = true;
    model_index_ = sample.index;
    for (auto &variant : variants_) variant->last_position = sample.index;
  }
  advance();
}

void CorrPath::integration(const SeenIntegration &seen) {
  if (seen.channel >= kCorrChannels) {
    error("integration of channel %u, which does not exist", seen.channel);
    return;
  }
  for (auto &variant : variants_) variant->seen_intg[seen.channel].push_back(seen);
}

void CorrPath::symbol(const SeenSymbol &seen) {
  if (seen.channel >= kCorrChannels) {
    error("symbol of channel %u, which does not exist", seen.channel);
    return;
  }
  for (auto &variant : variants_) variant->seen_sym[seen.channel].push_back(seen);
}

void CorrPath::latch_set(const SeenLatchSet &seen) {
  for (auto &variant : variants_) variant->seen_latch.push_back(seen);
}

void CorrPath::monitor_error(const std::string &message) { error("%s", message.c_str()); }

// Sample windows

const CorrPath::Delivered *CorrPath::find(uint64_t index) const {
  if (samples_.empty()) return nullptr;
  const uint64_t first = samples_.front().sample.index;
  if (index < first || index > last_index()) return nullptr;
  return &samples_[size_t(index - first)];
}

// First delivered sample whose delivery comes after the cycle, or the next
// sample to come
uint64_t CorrPath::first_after(Cycle cycle) const {
  auto found = std::upper_bound(samples_.begin(), samples_.end(), cycle,
                                [](Cycle value, const Delivered &d) { return value < d.cycle; });
  if (found == samples_.end()) return last_index() + 1;
  return found->sample.index;
}

bool CorrPath::accepted(const HostAccess &access, Cycle &at) const {
  const AxilOp &op = *access.op;
  const bool taken = op.done || (op.write ? (op.aw_done && op.w_done) : op.ar_done);
  at = op.t_accept;
  return taken;
}

// A sample whose round ended before the access was accepted is not affected
// by it, and one whose round begins two rounds after the response is.
bool CorrPath::try_resolve(HostAccess &access) {
  Cycle accept = 0;
  Cycle response = 0;
  if (!access.op->done) return false;
  if (access.op->lost) error("an access to 0x%05x was lost to a core reset", access.addr);
  accept = access.op->t_accept;
  response = access.op->t_resp;
  if (samples_.empty() || last_delivery() < response + kResponseLead) return false;

  const Cycle reach = access.stops ? kStopReach : 0;
  const Cycle bound = accept > reach + kRoundCycles + 1 ? accept - reach - kRoundCycles - 1 : 0;
  access.first = first_after(bound);
  access.last = first_after(response + kResponseLead - 1);
  if (access.first < model_index_) {
    error("testbench: the model ran past sample %" PRIu64 " before an access to 0x%05x resolved",
          access.first, access.addr);
    access.first = model_index_;
  }
  access.last = std::max(access.last, access.first);
  access.resolved = true;
  return true;
}

uint64_t CorrPath::horizon() const {
  if (samples_.empty()) return model_index_;
  uint64_t limit = last_index() + 1;
  const Cycle now = tb_.cycle;
  const Cycle lag = kStopReach + kRoundCycles + 1;
  if (!draining_) {
    limit = std::min(limit, now > lag ? first_after(now - lag) : samples_.front().sample.index);
  }
  for (const AccessPtr &access : unresolved_) {
    Cycle at = 0;
    if (!accepted(*access, at)) continue;
    const Cycle reach = access->stops ? kStopReach : 0;
    const Cycle bound = at > reach + kRoundCycles + 1 ? at - reach - kRoundCycles - 1 : 0;
    limit = std::min(limit, first_after(bound));
  }
  return std::max(limit, model_index_);
}

// Model stepping

void CorrPath::catch_up(lnt::Track &model, std::deque<Planned> &planned, uint64_t from,
                        uint64_t to) const {
  for (uint64_t n = from; n < to; ++n) {
    while (!planned.empty() && planned.front().position <= n) {
      apply_to_model(model, *planned.front().access);
      planned.pop_front();
    }
    model.step(find(n)->sample);
    model.integrations().clear();
    model.symbols().clear();
    model.partial_sums().clear();
    model.latches().clear();
  }
}

// Every outcome of a resolved access becomes an alternative: one for its
// earliest sample, and one after each output of its channels inside the window
void CorrPath::plan(const AccessPtr &access) {
  const size_t count = variants_.size();
  for (size_t k = 0; k < count; ++k) {
    Variant &variant = *variants_[k];
    const uint64_t lo = std::max(access->first, variant.last_position);
    const uint64_t hi = std::max(access->last, variant.last_position);
    if (access->kind == AccessKind::kModelRead) {
      check_read(variant, *access);
      continue;
    }

    std::vector<uint64_t> positions{lo};
    if (access->mask != 0 && hi > lo) {
      lnt::Track probe = variant.model;
      std::deque<Planned> pending = variant.planned;
      probe.integrations().clear();
      probe.symbols().clear();
      probe.latches().clear();
      probe.partial_sums().clear();
      catch_up(probe, pending, model_index_, lo);
      while (!pending.empty()) {
        apply_to_model(probe, *pending.front().access);
        pending.pop_front();
      }
      for (uint64_t n = lo; n < hi; ++n) {
        const std::vector<ChannelState> before = channel_states(probe, access->mask);
        probe.step(find(n)->sample);
        bool changed = !(channel_states(probe, access->mask) == before);
        for (const auto &intg : probe.integrations()) changed |= (access->mask >> intg.channel) & 1;
        if (access->stops) {
          for (const auto &symbol : probe.symbols()) {
            changed |= (access->mask >> symbol.channel) & 1;
          }
          for (const auto &latch : probe.latches()) changed |= (access->mask >> latch.channel) & 1;
        }
        probe.integrations().clear();
        probe.symbols().clear();
        probe.latches().clear();
        probe.partial_sums().clear();
        if (changed) positions.push_back(n + 1);
      }
    }

    for (size_t p = 1; p < positions.size(); ++p) {
      if (variants_.size() >= kMaxAlternatives) {
        error("testbench: more than %zu model alternatives; accesses land too close together",
              kMaxAlternatives);
        break;
      }
      auto fork = std::make_unique<Variant>(variant);
      fork->planned.push_back(Planned{access, positions[p]});
      fork->last_position = positions[p];
      fork->placements.push_back(Placement{access->id, access->first, access->last, positions[p]});
      variants_.push_back(std::move(fork));
    }
    variant.planned.push_back(Planned{access, lo});
    variant.last_position = lo;
    variant.placements.push_back(Placement{access->id, access->first, access->last, lo});
  }
}

// A read may have sampled the state before any sample of its window
void CorrPath::check_read(Variant &variant, const HostAccess &access) {
  const uint64_t lo = std::max(access.first, variant.last_position);
  const uint64_t hi = std::max(access.last, variant.last_position);
  lnt::Track probe = variant.model;
  std::deque<Planned> pending = variant.planned;
  catch_up(probe, pending, model_index_, lo);
  while (!pending.empty()) {
    apply_to_model(probe, *pending.front().access);
    pending.pop_front();
  }
  const AxilOp &op = *access.op;
  std::string candidates;
  for (uint64_t n = lo; n <= hi; ++n) {
    uint32_t value = 0;
    const lnt::Access result = probe.read(access.addr, value);
    if (result == lnt::Access::kNotHeld) {
      error("testbench: the model does not hold 0x%05x", access.addr);
      return;
    }
    if (result == lnt::Access::kRefused) {
      if (op.resp == kRespSlverr && op.rdata == 0) return;
      candidates += " SLVERR";
    } else if (result == lnt::Access::kVolatile) {
      if (op.resp == kRespOkay) return;
      candidates += " OKAY";
    } else {
      if (op.resp == kRespOkay && op.rdata == value) return;
      candidates += text(" 0x%08x", value);
    }
    if (n < hi) {
      probe.step(find(n)->sample);
      probe.integrations().clear();
      probe.symbols().clear();
      probe.latches().clear();
      probe.partial_sums().clear();
    }
  }
  fail(variant, text("read 0x%05x (accepted in cycle %" PRIu64 ", samples %" PRIu64 " to %" PRIu64
                     "): RRESP %u data 0x%08x, expected one of:%s",
                     access.addr, op.t_accept, lo, hi, op.resp, op.rdata, candidates.c_str()));
}

void CorrPath::apply(Variant &variant, const HostAccess &access) {
  const lnt::Access result = apply_to_model(variant.model, access);
  if (access.kind != AccessKind::kModelWrite) return;
  if (result == lnt::Access::kNotHeld) {
    error("testbench: the model does not hold 0x%05x", access.addr);
    return;
  }
  const uint8_t expected = result == lnt::Access::kRefused ? kRespSlverr : kRespOkay;
  if (access.op->resp != expected) {
    fail(variant, text("write 0x%08x to 0x%05x: BRESP %u, expected %u", access.value, access.addr,
                       access.op->resp, expected));
  }
}

void CorrPath::step(Variant &variant, const Delivered &delivered, bool first) {
  const uint64_t n = delivered.sample.index;
  while (!variant.planned.empty() && variant.planned.front().position <= n) {
    apply(variant, *variant.planned.front().access);
    variant.planned.pop_front();
  }
  lnt::Track &model = variant.model;
  model.step(delivered.sample);

  for (lnt::Integration &intg : model.integrations()) {
    variant.expect_intg[intg.channel].push_back(Expected<lnt::Integration>{intg, delivered.cycle});
  }
  model.integrations().clear();
  for (lnt::Symbol &symbol : model.symbols()) {
    variant.expect_sym[symbol.channel].push_back(Expected<lnt::Symbol>{symbol, delivered.cycle});
  }
  model.symbols().clear();
  if (delivered.sample.epoch) {
    ExpectedLatchSet set;
    set.index = n;
    set.cycle = delivered.cycle;
    for (const lnt::Latch &latch : model.latches()) {
      set.running |= 1u << latch.channel;
      set.latch[latch.channel] = latch;
    }
    variant.expect_latch.push_back(set);
  }
  model.latches().clear();
  if (first && on_step) on_step(model, delivered.sample);
  model.partial_sums().clear();
}

void CorrPath::fail(Variant &variant, const std::string &message) {
  if (variant.failure.empty()) variant.failure = message;
}

// Compares what both sides have, oldest first
void CorrPath::match(Variant &variant, bool final_pass) {
  const Cycle now = tb_.cycle;
  const Delivered *modelled = find(model_index_ - 1);
  const Cycle model_cycle = modelled ? modelled->cycle : 0;

  for (unsigned c = 0; c < kCorrChannels; ++c) {
    auto &expect = variant.expect_intg[c];
    auto &seen = variant.seen_intg[c];
    while (!expect.empty() && !seen.empty()) {
      const lnt::Integration &e = expect.front().value;
      const SeenIntegration &s = seen.front();
      std::string diff;
      if (s.gen != e.gen) diff += text(" gen %u/%u", s.gen, e.gen);
      if (s.epoch != e.epoch) diff += text(" epoch %u/%u", s.epoch, e.epoch);
      if (s.epochs != e.epochs) diff += text(" N %u/%u", s.epochs, e.epochs);
      if (s.first != e.first) diff += text(" first %d/%d", s.first, e.first);
      if (s.underrun) diff += " underrun 1/0";
      if (s.lost) diff += " lost 1/0";
      for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
        if (s.re[k] != e.re[k] || s.im[k] != e.im[k]) {
          diff += text(" sum%u %d%+di/%d%+di", k, s.re[k], s.im[k], e.re[k], e.im[k]);
        }
      }
      if (s.fll_cross != e.fll_cross) {
        diff += text(" cross %" PRId64 "/%" PRId64, s.fll_cross, e.fll_cross);
      }
      if (s.fll_dot != e.fll_dot) diff += text(" dot %" PRId64 "/%" PRId64, s.fll_dot, e.fll_dot);
      if (!diff.empty()) {
        fail(variant, text("channel %u integration %" PRIu64 " (dump sample %" PRIu64
                           "), seen/expected:%s",
                           c, variant.matched_intg[c], e.sample, diff.c_str()));
      } else {
        ++variant.matched_intg[c];
      }
      expect.pop_front();
      seen.pop_front();
    }
    if (!seen.empty() && model_cycle >= seen.front().cycle) {
      const SeenIntegration &s = seen.front();
      fail(variant, text("channel %u: integration (gen %u, epoch %u, N %u, first %d, sums %s) that "
                         "the model does not have",
                         c, s.gen, s.epoch, s.epochs, s.first, describe_sums(s.re, s.im).c_str()));
      seen.pop_front();
    }
    if (!expect.empty()) {
      const lnt::Integration &e = expect.front().value;
      if (final_pass || now >= expect.front().cycle + kOutputLatency) {
        fail(variant, text("channel %u: missing integration (gen %u, epoch %u, N %u, dump sample "
                           "%" PRIu64 ")",
                           c, e.gen, e.epoch, e.epochs, e.sample));
        expect.pop_front();
      }
    }

    auto &expect_sym = variant.expect_sym[c];
    auto &seen_sym = variant.seen_sym[c];
    while (!expect_sym.empty() && !seen_sym.empty()) {
      const lnt::Symbol &e = expect_sym.front().value;
      const SeenSymbol &s = seen_sym.front();
      if (s.gen != e.gen || s.epoch != e.epoch || s.kind != e.kind || s.tag != e.tag ||
          s.re != e.re || s.im != e.im) {
        fail(variant, text("channel %u symbol (sample %" PRIu64 "), seen gen %u epoch %u kind %u "
                           "tag %u %d%+di, expected gen %u epoch %u kind %u tag %u %d%+di",
                           c, e.sample, s.gen, s.epoch, s.kind, s.tag, s.re, s.im, e.gen, e.epoch,
                           e.kind, e.tag, e.re, e.im));
      } else {
        ++variant.matched_sym;
      }
      expect_sym.pop_front();
      seen_sym.pop_front();
    }
    if (!seen_sym.empty() && model_cycle >= seen_sym.front().cycle) {
      const SeenSymbol &s = seen_sym.front();
      fail(variant, text("channel %u: symbol (gen %u, epoch %u, kind %u) that the model does not "
                         "have",
                         c, s.gen, s.epoch, s.kind));
      seen_sym.pop_front();
    }
    if (!expect_sym.empty()) {
      const lnt::Symbol &e = expect_sym.front().value;
      if (final_pass || now >= expect_sym.front().cycle + kOutputLatency) {
        fail(variant, text("channel %u: missing symbol (gen %u, epoch %u, kind %u, sample %" PRIu64
                           ")",
                           c, e.gen, e.epoch, e.kind, e.sample));
        expect_sym.pop_front();
      }
    }
  }

  // Latch sets, by the index of their epoch sample
  auto &expect = variant.expect_latch;
  auto &seen = variant.seen_latch;
  while (!expect.empty() || !seen.empty()) {
    if (!expect.empty() && !seen.empty()) {
      const ExpectedLatchSet &e = expect.front();
      const SeenLatchSet &s = seen.front();
      if (s.index > e.index) {
        if (e.running != 0) {
          fail(variant, text("no latch set for epoch sample %" PRIu64 " (channels 0x%06x running); "
                             "the next set is for sample %" PRIu64,
                             e.index, e.running, s.index));
        }
        expect.pop_front();
        continue;
      }
      if (s.index < e.index) {
        fail(variant,
             text("latch set for sample %" PRIu64 ", which carried no epoch flag", s.index));
        seen.pop_front();
        continue;
      }
      std::string diff;
      for (unsigned c = 0; c < kCorrChannels; ++c) {
        const SeenLatch &x = s.entries[c];
        const bool running = (e.running >> c) & 1;
        if (x.active != running) {
          diff += text(" ch%u active %d/%d", c, x.active, running);
          continue;
        }
        if (!running) continue;
        const lnt::NcoContext &y = e.latch[c].context;
        const auto field = [&](const char *name, uint32_t a, uint32_t b) {
          if (a != b) diff += text(" ch%u %s 0x%08x/0x%08x", c, name, a, b);
        };
        field("gen", x.gen, e.latch[c].gen);
        field("b1c_phase", x.b1c_phase, uint32_t(y.b1c_phase));
        field("b1c_cycles", x.b1c_cycles, uint32_t(y.b1c_phase >> 32));
        field("b1c_freq", x.b1c_freq, y.b1c_freq);
        field("b1i_phase", x.b1i_phase, uint32_t(y.b1i_phase));
        field("b1i_cycles", x.b1i_cycles, uint32_t(y.b1i_phase >> 32));
        field("b1i_freq", x.b1i_freq, y.b1i_freq);
        field("frac", x.frac, y.frac);
        field("tick", x.tick, y.tick);
        field("code_freq", x.code_freq, y.code_freq);
        field("epoch", x.epoch, y.epoch);
        ++variant.latched_entries;
      }
      if (!diff.empty()) {
        fail(variant, text("latch set of epoch sample %" PRIu64 ", seen/expected:%s", e.index,
                           diff.c_str()));
      } else {
        ++variant.matched_latch_sets;
      }
      expect.pop_front();
      seen.pop_front();
      continue;
    }
    if (!seen.empty()) {
      if (model_index_ > seen.front().index) {
        fail(variant, text("latch set for sample %" PRIu64 ", which carried no epoch flag",
                           seen.front().index));
        seen.pop_front();
        continue;
      }
      break;
    }
    const ExpectedLatchSet &e = expect.front();
    if (final_pass || now >= e.cycle + kOutputLatency) {
      if (e.running != 0) {
        fail(variant, text("no latch set for epoch sample %" PRIu64 " (channels 0x%06x running, "
                           "delivered in cycle %" PRIu64 ")",
                           e.index, e.running, e.cycle));
      }
      expect.pop_front();
      continue;
    }
    break;
  }
}

// Failed alternatives leave while another still matches. When none is left,
// the design is wrong: the first is reported and kept so that checking goes on.
void CorrPath::prune() {
  size_t alive = 0;
  for (const auto &variant : variants_) alive += variant->failure.empty() ? 1 : 0;
  if (alive == variants_.size()) return;
  if (alive > 0) {
    variants_.erase(std::remove_if(variants_.begin(), variants_.end(),
                                   [](const std::unique_ptr<Variant> &v) {
                                     return !v->failure.empty();
                                   }),
                    variants_.end());
    return;
  }
  if (variants_.size() > 1) {
    error("%s (and %zu other model alternatives fail too)", variants_.front()->failure.c_str(),
          variants_.size() - 1);
  } else {
    error("%s", variants_.front()->failure.c_str());
  }
  variants_.resize(1);
  variants_.front()->failure.clear();
}

void CorrPath::advance() {
  if (in_advance_) return;
  in_advance_ = true;
  while (!unresolved_.empty() && try_resolve(*unresolved_.front())) {
    plan(unresolved_.front());
    unresolved_.pop_front();
  }
  const uint64_t limit = horizon();
  while (model_index_ < limit) {
    const Delivered *delivered = find(model_index_);
    for (size_t k = 0; k < variants_.size(); ++k) step(*variants_[k], *delivered, k == 0);
    ++model_index_;
  }
  for (auto &variant : variants_) match(*variant, false);
  prune();
  while (samples_.size() > 1 && samples_.front().sample.index + 1 < model_index_) {
    samples_.pop_front();
  }
  in_advance_ = false;
}

void CorrPath::settle() {
  tb_.wait_until([&] { return tb_.axil.idle(); }, 4000, "the register bus to go idle");
  const Cycle end = tb_.cycle + kOutputLatency + kStopReach + 200;
  tb_.wait_until([&] { return unresolved_.empty() && tb_.cycle >= end; },
                 unsigned(kOutputLatency + kStopReach + 20000), "the correlator checks to settle");
  draining_ = true;
  advance();

  // Outputs of samples delivered too late to be due are left alone
  const Cycle cutoff = tb_.cycle - kOutputLatency;
  for (auto &variant : variants_) {
    for (unsigned c = 0; c < kCorrChannels; ++c) {
      auto &expect = variant->expect_intg[c];
      while (!expect.empty() && expect.back().cycle > cutoff) expect.pop_back();
      auto &expect_sym = variant->expect_sym[c];
      while (!expect_sym.empty() && expect_sym.back().cycle > cutoff) expect_sym.pop_back();
    }
    auto &latches = variant->expect_latch;
    while (!latches.empty() && latches.back().cycle > cutoff) latches.pop_back();
    match(*variant, true);
  }
  prune();
  if (variants_.size() > 1) {
    note("%zu model alternatives still match the design at the end", variants_.size());
  }
}

}  // namespace lnt_tb

// Entries for the monitor bound into lnt_top

namespace {

lnt_tb::SeenIntegration pending_integration;
lnt_tb::SeenLatchSet pending_latches;

lnt_tb::Cycle cycle_of(unsigned long long now) { return now / lnt_tb::kCorePeriodPs + 1; }

}  // namespace

extern "C" {

svBit lnt_tb_corr_active() { return lnt_tb::corr_path != nullptr; }

void lnt_tb_corr_sample(unsigned long long now, unsigned long long index, int i, int q,
                        svBit epoch, svBit blank, svBit gap) {
  if (!lnt_tb::corr_path) return;
  const lnt::SmpOut sample{int8_t(i), int8_t(q), index, epoch != 0, blank != 0, gap != 0};
  lnt_tb::corr_path->sample(sample, cycle_of(now));
}

void lnt_tb_corr_sum(int k, int re, int im) {
  if (k < 0 || k >= int(lnt::kCorrelators)) return;
  pending_integration.re[size_t(k)] = re;
  pending_integration.im[size_t(k)] = im;
}

void lnt_tb_corr_intg(unsigned long long now, int channel, int gen, int epoch, int epochs,
                      svBit first, svBit underrun, svBit lost, long long cross, long long dot) {
  if (!lnt_tb::corr_path) return;
  pending_integration.channel = unsigned(channel);
  pending_integration.gen = unsigned(gen);
  pending_integration.epoch = unsigned(epoch);
  pending_integration.epochs = unsigned(epochs);
  pending_integration.first = first != 0;
  pending_integration.underrun = underrun != 0;
  pending_integration.lost = lost != 0;
  pending_integration.fll_cross = cross;
  pending_integration.fll_dot = dot;
  pending_integration.cycle = cycle_of(now);
  lnt_tb::corr_path->integration(pending_integration);
}

void lnt_tb_corr_sym(unsigned long long now, int channel, int gen, int epoch, int kind, int tag,
                     int re, int im) {
  if (!lnt_tb::corr_path) return;
  lnt_tb::SeenSymbol seen;
  seen.channel = unsigned(channel);
  seen.gen = unsigned(gen);
  seen.epoch = unsigned(epoch);
  seen.kind = unsigned(kind);
  seen.tag = unsigned(tag);
  seen.re = re;
  seen.im = im;
  seen.cycle = cycle_of(now);
  lnt_tb::corr_path->symbol(seen);
}

void lnt_tb_corr_latch_entry(int channel, svBit active, int gen, unsigned b1c_phase,
                             unsigned b1c_cycles, unsigned b1c_freq, unsigned b1i_phase,
                             unsigned b1i_cycles, unsigned b1i_freq, unsigned frac, unsigned tick,
                             unsigned code_freq, unsigned epoch) {
  if (channel < 0 || channel >= int(lnt_tb::kCorrChannels)) return;
  lnt_tb::SeenLatch &entry = pending_latches.entries[size_t(channel)];
  entry.active = active != 0;
  entry.gen = unsigned(gen);
  entry.b1c_phase = b1c_phase;
  entry.b1c_cycles = b1c_cycles;
  entry.b1c_freq = b1c_freq;
  entry.b1i_phase = b1i_phase;
  entry.b1i_cycles = b1i_cycles;
  entry.b1i_freq = b1i_freq;
  entry.frac = frac;
  entry.tick = tick;
  entry.code_freq = code_freq;
  entry.epoch = epoch;
}

void lnt_tb_corr_latch_done(unsigned long long now, unsigned long long index) {
  if (!lnt_tb::corr_path) return;
  pending_latches.index = index;
  pending_latches.cycle = cycle_of(now);
  lnt_tb::corr_path->latch_set(pending_latches);
  pending_latches = lnt_tb::SeenLatchSet();
}

void lnt_tb_corr_monitor_error(const char *message) {
  if (lnt_tb::corr_path) lnt_tb::corr_path->monitor_error(message);
}

}
