// Host steps of the closed-loop and DMA tests, and the replay of the records through the model
#include "lnt_tb_test_loop.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>

namespace lnt_tb {

namespace {

constexpr double kT0 = 1.0e-3;
constexpr double kCarrierUnit = 107.3741824;
constexpr double kCodeUnit = 214.7483648;
constexpr double kTwoTo32 = 4294967296.0;
constexpr int64_t kMantissaMax = (int64_t(1) << 23) - 1;
constexpr int64_t kMantissaMin = -(int64_t(1) << 23);
constexpr unsigned kCoefShiftMax = 63;
constexpr unsigned kServiceCycles = 2000;
constexpr size_t kOffsetSamples = 256;
constexpr unsigned kUnusedEntry = 63;
constexpr unsigned kProfileFreqShift = 12;
constexpr unsigned kPullinAvgFllLong = 1u << 8;
constexpr unsigned kPullinAvgRoundsShift = 12;
constexpr unsigned kPullinAvgRoundsMask = 0x3u;
constexpr unsigned kEpochsPerSymbol = 10;

bool in_window(uint32_t addr, uint32_t base) { return addr >= base && addr < base + 0x1000u; }

// Windows whose registers the bench's register model follows
bool regs_model_address(uint32_t addr) {
  return addr < LNT_GLOBAL_BASE + 0x1000u || in_window(addr, LNT_CHCFG_BASE) ||
         in_window(addr, LNT_SMP_BASE);
}

int64_t q770(uint32_t word) {
  return (int64_t(int32_t(word)) * int64_t(LNT_LOOP_RECIP_770) + (int64_t(1) << 31)) >> 32;
}

int64_t q763(uint32_t word) {
  return (int64_t(int32_t(word)) * int64_t(LNT_LOOP_RECIP_763) + (int64_t(1) << 31)) >> 32;
}

}  // namespace

// Coefficients

uint32_t coefficient_register(double k, double unit) {
  const double value = k * unit;
  if (value == 0.0) return 0;
  for (int shift = int(kCoefShiftMax); shift >= 0; --shift) {
    const int64_t mantissa = std::llround(std::ldexp(value, shift));
    if (mantissa >= kMantissaMin && mantissa <= kMantissaMax) {
      return LNT_PROF_COEF(int32_t(mantissa), unsigned(shift));
    }
  }
  fail_now("testbench: coefficient %g does not fit 24 signed bits", value);
  return 0;
}

ProfileRegisters profile_registers(const LoopProfile &profile, double dll_gain) {
  ProfileRegisters regs;
  if (profile.pll_hz > 0.0 && profile.pll_second_order) {
    const double w = profile.pll_hz / 0.53;
    regs.coefficients[0] = coefficient_register(1.414 * w, kCarrierUnit);
    regs.coefficients[1] = coefficient_register(w * w * kT0, kCarrierUnit);
  } else if (profile.pll_hz > 0.0) {
    const double w = profile.pll_hz / 0.7845;
    regs.coefficients[0] = coefficient_register(2.4 * w, kCarrierUnit);
    regs.coefficients[1] = coefficient_register(1.1 * w * w * kT0, kCarrierUnit);
    regs.coefficients[2] = coefficient_register(w * w * w * kT0 * kT0, kCarrierUnit);
  }
  if (profile.fll_hz > 0.0) {
    const double w = profile.fll_hz / 0.53;
    regs.coefficients[3] = coefficient_register(2000.0 * 1.414 * w * kT0, kCarrierUnit);
    if (profile.fll_second_order) {
      regs.coefficients[4] = coefficient_register(2000.0 * w * w * kT0 * kT0, kCarrierUnit);
    }
  }
  if (profile.dll_hz > 0.0) {
    const double w = profile.dll_hz / 0.53;
    regs.coefficients[5] = coefficient_register(1.414 * w * dll_gain, kCodeUnit);
    regs.coefficients[6] = coefficient_register(w * w * kT0 * dll_gain, kCodeUnit);
  }
  if (profile.sc_hz > 0.0) {
    const double w = profile.sc_hz / 0.53;
    regs.coefficients[7] = coefficient_register(1.414 * w, kCarrierUnit);
    regs.coefficients[8] = coefficient_register(w * w * kT0, kCarrierUnit);
  }
  regs.pullin_avg = (profile.pullin_log2 & LNT_PROF_PULLIN_AVG_LOG2_MASK) |
                    ((profile.rounds & kPullinAvgRoundsMask) << kPullinAvgRoundsShift) |
                    (profile.fll_long ? kPullinAvgFllLong : 0u);
  return regs;
}

// Replay

Replay::Replay() { model_.set_record_partial_sums(false); }

void Replay::fail(const char *format, ...) {
  ++errors_;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  error("replay: %s", text);
}

void Replay::add_sample(const lnt::SmpOut &sample) {
  if (have_samples_ && !samples_.empty() && sample.index != samples_.back().index + 1) {
    fail("delivered sample %" PRIu64 " follows %" PRIu64, sample.index, samples_.back().index);
  }
  have_samples_ = true;
  samples_.push_back(sample);
}

void Replay::at(uint64_t index, std::function<void(lnt::Track &)> action) {
  actions_.push_back(Action{index, std::move(action)});
}

void Replay::track(unsigned channel) {
  Channel &ch = channels_.at(channel);
  ch = Channel();
  ch.tracked = true;
}

void Replay::track_open_loop(unsigned channel) {
  track(channel);
  channels_.at(channel).open_loop = true;
}

// Latches after the last dump the model reached may fall after the stop
void Replay::close(unsigned channel) {
  Channel &ch = channels_.at(channel);
  ch.closed = true;
  ch.optional_from = ch.last_dump_sample + 1;
}

void Replay::close(unsigned channel, const lnt::ShadowValues &words) {
  close(channel);
  Channel &ch = channels_.at(channel);
  ch.stop_words_valid = true;
  ch.stop_words = words;
}

void Replay::set_generation(unsigned channel, unsigned gen) {
  channels_.at(channel).gen = int(gen & LNT_NCO_STATUS_GEN_MASK);
}

bool Replay::other_run(Channel &ch, unsigned gen) {
  return ch.gen >= 0 && unsigned(ch.gen) != (gen & LNT_NCO_STATUS_GEN_MASK);
}

void Replay::set_meas_window(uint64_t from, uint64_t until) {
  meas_from_ = from;
  meas_until_ = until;
}

void Replay::dump_record(const lnt::DumpRecord &record) {
  Channel &ch = channels_.at(record.header.channel);
  if (!ch.tracked) {
    fail("dump record of channel %u, which the test never started", record.header.channel);
    return;
  }
  if (other_run(ch, record.header.gen)) {
    ++ch.other_generation;
    return;
  }
  if (!ch.open_loop && !ch.records.empty() && ch.records.front().header.gen != record.header.gen) {
    fail("dump record of channel %u with generation %u after generation %u",
         record.header.channel, record.header.gen, ch.records.front().header.gen);
  }
  ch.records.push_back(record);
}

void Replay::meas_record(const lnt::MeasRecord &record) {
  Channel &ch = channels_.at(record.header.channel);
  if (!ch.tracked) {
    fail("measurement record of channel %u, which the test never started", record.header.channel);
    return;
  }
  if (other_run(ch, record.header.gen)) {
    ++ch.other_generation;
    return;
  }
  ch.meas.push_back(record);
}

void Replay::symbol_record(const lnt::SymbolRecord &record) {
  Channel &ch = channels_.at(record.header.channel);
  if (!ch.tracked) {
    fail("symbol record of channel %u, which the test never started", record.header.channel);
    return;
  }
  if (other_run(ch, record.header.gen)) {
    ++ch.other_generation;
    return;
  }
  ch.symbols.push_back(record);
}

// Record k+1 holds the words that the dump ending integration k applied, so
// they are committed between dumps k-1 and k. A dump on the start sample
// itself comes before any commit can, and applies nothing.
bool Replay::blocked() {
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    Channel &ch = channels_[c];
    if (!ch.tracked || ch.open_loop || model_.run_state(c) != lnt::kRunning) continue;
    if (ch.closed && !ch.stop_words_valid) continue;
    if (other_run(ch, model_.generation(c))) continue;
    const size_t target = ch.emitted + 1;
    if (ch.committed >= target) continue;
    if (ch.committed + 1 < target) ch.committed = target - 1;
    if (ch.records.size() > target) {
      commit_next(c);
      continue;
    }
    if (!ch.closed) return true;

    // The stop cut the integration whose record would hold these words
    model_.loop_commit(c, model_.generation(c), lnt::kFieldB1cFreq | lnt::kFieldB1iFreq | lnt::kFieldCodeFreq,
                       ch.stop_words);
    ch.committed = target;
    ch.stop_words_valid = false;
  }
  return false;
}

void Replay::commit_next(unsigned channel) {
  Channel &ch = channels_[channel];
  const size_t target = ch.emitted + 1;
  const lnt::DumpRecord &r = ch.records[target];
  lnt::ShadowValues values;
  values.b1c_freq = r.b1c_freq;
  values.b1i_freq = r.b1i_freq;
  values.code_freq = r.code_freq;
  values.slew_rate = r.slew_rate;
  values.slew_count = r.slew_count;
  values.step =
      (r.step_b1c ? LNT_NCO_STEP_B1C_HALF : 0u) | (r.step_b1i ? LNT_NCO_STEP_B1I_HALF : 0u);
  unsigned fields = lnt::kFieldB1cFreq | lnt::kFieldB1iFreq | lnt::kFieldCodeFreq;
  if (r.slew_count != 0) fields |= lnt::kFieldSlew;
  if (values.step != 0) fields |= lnt::kFieldStep;
  model_.loop_commit(channel, model_.generation(channel), fields, values);

  // The sequencer levels in force at this dump are not visible to the
  // testbench, so they are taken from the length of the next integration.
  // A length above 1 that does not divide 10 needs a confirmed pilot.
  const bool single = r.epochs == 1;
  const bool confirmed = !single && kEpochsPerSymbol % r.epochs != 0;
  model_.set_sequencer(channel, single, confirmed);
  ch.committed = target;
}

void Replay::collect() {
  if (on_outputs) on_outputs(model_);
  for (const lnt::Integration &intg : model_.integrations()) {
    Channel &ch = channels_[intg.channel];
    if (!ch.tracked || other_run(ch, intg.gen)) continue;
    if (!ch.closed) ch.last_dump_sample = intg.sample;
    if (ch.open_loop) {
      ++ch.emitted;
      ch.open_intg.push_back(intg);
      continue;
    }
    const size_t k = ch.emitted++;
    // Past the last record the test has, the words after this dump are unknown
    if (ch.closed && ch.committed < k + 1) {
      ch.optional_from = std::min(ch.optional_from, intg.sample);
      ch.unknown_words_from = std::min(ch.unknown_words_from, intg.sample);
    }
    if (k >= ch.records.size()) {
      if (!ch.closed) {
        fail("channel %u: the model closed integration %zu at sample %" PRIu64
             " without its dump record",
             intg.channel, k, intg.sample);
      }
      continue;
    }
    const lnt::DumpRecord expected = lnt::expected_dump(intg);
    const std::string diff = lnt::compare_records(expected, ch.records[k]);
    if (!diff.empty()) {
      fail("channel %u dump record %zu (dump sample %" PRIu64 ") differs, expected/seen:%s",
           intg.channel, k, intg.sample, diff.c_str());
    } else {
      ++ch.matched_dumps;
    }
  }
  model_.integrations().clear();

  for (const lnt::Latch &latch : model_.latches()) {
    Channel &ch = channels_[latch.channel];
    if (ch.tracked && !other_run(ch, latch.gen)) ch.latches.push_back(latch);
  }
  model_.latches().clear();

  for (const lnt::Symbol &symbol : model_.symbols()) {
    Channel &ch = channels_[symbol.channel];
    if (ch.tracked && symbol.sym_en && !other_run(ch, symbol.gen)) ch.model_symbols.push_back(symbol);
  }
  model_.symbols().clear();
  model_.partial_sums().clear();
}

// Records of a channel on its staged words may be missing, so each model
// integration waits for the record of its epoch; those left at the end are the
// ones the design dropped.
void Replay::match_open_loop(unsigned channel) {
  Channel &ch = channels_[channel];
  for (auto intg = ch.open_intg.begin(); intg != ch.open_intg.end();) {
    auto found = std::find_if(ch.records.begin(), ch.records.end(), [&](const lnt::DumpRecord &r) {
      return r.header.epoch == intg->epoch && r.header.gen == intg->gen;
    });
    if (found == ch.records.end()) {
      ++intg;
      continue;
    }
    const std::string diff = lnt::compare_records(lnt::expected_dump(*intg), *found);
    if (!diff.empty()) {
      fail("channel %u dump record of epoch %u (dump sample %" PRIu64 ") differs, expected/seen:%s",
           channel, intg->epoch, intg->sample, diff.c_str());
    } else {
      ++ch.matched_dumps;
    }
    ch.records.erase(found);
    intg = ch.open_intg.erase(intg);
  }
}

void Replay::match_meas(unsigned channel, bool final_pass) {
  Channel &ch = channels_[channel];
  while (!ch.latches.empty() && !ch.meas.empty()) {
    const lnt::Latch &latch = ch.latches.front();
    const lnt::MeasRecord &record = ch.meas.front();
    if (latch.sample == record.index && latch.sample >= ch.optional_from) {
      ch.latches.pop_front();
      ch.meas.pop_front();
    } else if (latch.sample == record.index) {
      const std::string diff = lnt::compare_latched(lnt::expected_latch(latch), record);
      if (!diff.empty()) {
        fail("channel %u measurement record of sample %" PRIu64 " differs, expected/seen:%s",
             channel, record.index, diff.c_str());
      } else {
        ++ch.matched_meas;
      }
      ch.latches.pop_front();
      ch.meas.pop_front();
    } else if (latch.sample < record.index) {
      if (latch.sample >= meas_from_ && latch.sample <= meas_until_ &&
          latch.sample < ch.optional_from) {
        fail("channel %u latched at epoch sample %" PRIu64 " but no measurement record came",
             channel, latch.sample);
      }
      ch.latches.pop_front();
    } else {
      fail("channel %u measurement record of sample %" PRIu64
           ", where the model latched nothing",
           channel, record.index);
      ch.meas.pop_front();
    }
  }
  while (!ch.meas.empty() && ch.meas.front().index < next_index_ && ch.latches.empty()) {
    fail("channel %u measurement record of sample %" PRIu64 ", where the model latched nothing",
         channel, ch.meas.front().index);
    ch.meas.pop_front();
  }
  if (final_pass) {
    for (const lnt::Latch &latch : ch.latches) {
      if (latch.sample >= meas_from_ && latch.sample <= meas_until_ &&
          latch.sample < ch.optional_from) {
        fail("channel %u latched at epoch sample %" PRIu64 " but no measurement record came",
             channel, latch.sample);
      }
    }
    ch.latches.clear();
  }
}

void Replay::match_symbols(unsigned channel, bool final_pass) {
  Channel &ch = channels_[channel];
  while (!ch.model_symbols.empty() && !ch.symbols.empty()) {
    const lnt::Symbol &symbol = ch.model_symbols.front();
    lnt::SymbolRecord expected = lnt::expected_symbol(symbol);
    const bool unknown = symbol.sample > ch.unknown_words_from;
    if (unknown) {
      expected.re = ch.symbols.front().re;
      expected.im = ch.symbols.front().im;
    }
    const std::string diff = lnt::compare_records(expected, ch.symbols.front());
    if (!diff.empty()) {
      fail("channel %u symbol record differs, expected/seen:%s", channel, diff.c_str());
    } else if (unknown) {
      ++unchecked_symbols_;
      note("replay: channel %u symbol ending at epoch %u matched without its sums, which ran past the "
           "dump at sample %" PRIu64 " whose words no record gave",
           channel, symbol.epoch, ch.unknown_words_from);
    } else {
      ++matched_symbols_;
    }
    ch.model_symbols.pop_front();
    ch.symbols.pop_front();
  }
  if (final_pass && !ch.closed && !ch.model_symbols.empty()) {
    fail("channel %u: %zu model symbols without a symbol record", channel,
         ch.model_symbols.size());
  }
  if (final_pass && !ch.symbols.empty()) {
    fail("channel %u: %zu symbol records the model did not form", channel, ch.symbols.size());
  }
}

void Replay::advance() {
  while (!samples_.empty()) {
    const lnt::SmpOut &sample = samples_.front();
    while (!actions_.empty() && actions_.front().index <= sample.index) {
      actions_.front().apply(model_);
      actions_.pop_front();
    }
    if (blocked()) break;
    model_.step(sample);
    next_index_ = sample.index + 1;
    samples_.pop_front();
    collect();
  }
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (!channels_[c].tracked) continue;
    if (channels_[c].open_loop) match_open_loop(c);
    match_meas(c, false);
    match_symbols(c, false);
  }
}

void Replay::final_checks() {
  advance();
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    Channel &ch = channels_[c];
    if (!ch.tracked) continue;
    if (ch.open_loop) match_open_loop(c);
    if (ch.open_loop && !ch.records.empty()) {
      fail("channel %u: %zu dump records match no integration of the model, the first %s", c,
           ch.records.size(), lnt::describe(ch.records.front()).c_str());
    }
    // The stop may cut the integration that was running at its write
    if (!ch.open_loop && ch.records.size() > ch.emitted + 1) {
      fail("channel %u: %zu dump records, the model reached only %zu integrations", c,
           ch.records.size(), ch.emitted);
    }
    match_meas(c, true);
    match_symbols(c, true);
  }
}

// Harness

LoopHarness::LoopHarness(Bench &bench_ref)
    : tb(bench_ref),
      readers_{lnt::RingReader(lnt::kRingMeas), lnt::RingReader(lnt::kRingSymbol)} {
  tb.on_deliver = [this](const Delivered &delivered) { on_sample(delivered); };
}

LoopHarness::~LoopHarness() { tb.on_deliver = nullptr; }

void LoopHarness::on_sample(const Delivered &delivered) {
  const lnt::SmpOut sample{delivered.i,     delivered.q,     delivered.index,
                           delivered.epoch, delivered.blank, delivered.gap};
  replay.add_sample(sample);
  last_index_ = delivered.index;
  if (delivered.epoch) {
    ++epoch_flags;
    if (first_epoch_flag == ~uint64_t(0)) first_epoch_flag = delivered.index;
  }
  if (signal_log_start_ != 0 && !offset_known_) {
    recent_.emplace_back(uint8_t(delivered.i), uint8_t(delivered.q));
    if (recent_.size() > kOffsetSamples) recent_.pop_front();
    if (recent_.size() == kOffsetSamples) find_offset();
  }
}

// The delivered values equal the raw port values under the reset SMP_CFG, so
// the capture log tells which delivered index got synthesizer sample 0.
void LoopHarness::find_offset() {
  const std::vector<Capture> &log = tb.smp.log();
  const uint64_t first = last_index_ + 1 - kOffsetSamples;
  // The newest delivered sample was captured a FIFO's depth or so ago
  const int64_t newest = int64_t(log.size()) - 1 - int64_t(last_index_);
  for (int64_t shift = newest - 96; shift <= newest; ++shift) {
    const int64_t start = int64_t(first) + shift;
    if (start < 0 || size_t(start) + kOffsetSamples > log.size()) continue;
    bool same = true;
    for (size_t k = 0; k < kOffsetSamples && same; ++k) {
      const Capture &capture = log[size_t(start) + k];
      same = capture.raw_i == recent_[k].first && capture.raw_q == recent_[k].second;
    }
    if (!same) continue;
    signal.offset = int64_t(signal_log_start_) - shift;
    offset_known_ = true;
    return;
  }
  if (last_index_ > 200000) fail_now("testbench: the delivered samples do not match the captures");
}

uint8_t LoopHarness::write_expect(uint32_t addr, uint32_t value, uint8_t resp) {
  const uint8_t seen = tb.raw_write(addr, value);
  if (seen != resp) {
    error("write 0x%08x to 0x%05x: BRESP %u, expected %u", value, addr, seen, resp);
  }
  if (seen == kRespSlverr) tb.regs.count_refused();
  return seen;
}

void LoopHarness::write(uint32_t addr, uint32_t value) {
  if (addr == LNT_CTRL) {
    replay.at(last_index_ + 1, [value](lnt::Track &model) { model.write(LNT_CTRL, value); });
  }
  if (regs_model_address(addr)) {
    tb.write(addr, value);
    return;
  }
  write_expect(addr, value, kRespOkay);
}

uint32_t LoopHarness::read(uint32_t addr) {
  if (regs_model_address(addr)) return tb.read(addr);
  uint32_t value = 0;
  const uint8_t resp = tb.raw_read(addr, value);
  if (resp != kRespOkay) {
    error("read 0x%05x: RRESP %u, expected OKAY", addr, resp);
    tb.regs.count_refused();
  }
  return value;
}

uint32_t LoopHarness::counter(unsigned n) {
  uint32_t value = 0;
  if (tb.raw_read(LNT_COUNTER(n), value) != kRespOkay) error("COUNTER(%u) read refused", n);
  return value;
}

void LoopHarness::start_signal(const std::vector<lnt::SatelliteParams> &params, unsigned epoch_min,
                               unsigned epoch_max) {
  signal = signal_plan(tb, params, epoch_min, epoch_max);
  satellites_.clear();
  past_.clear();
  for (size_t k = 0; k < params.size(); ++k) {
    satellites_.emplace_back(params[k], signal.codes[k], signal.source.noise_sigma);
  }
  const uint64_t now = last_index_;
  tb.wait_until([&] { return last_index_ > now; }, 400, "a delivered sample");
  signal_log_start_ = tb.smp.log().size() + 1;
  tb.smp.set_source(signal.source, signal.seed);
  offset_known_ = false;
  recent_.clear();
  tb.wait_until([&] { return offset_known_; }, 40000, "the synthesizer to reach the core");
}

lnt::Staging LoopHarness::truth(unsigned satellite, unsigned mode, uint64_t s0) const {
  return follow(signal, satellite, mode, s0);
}

const lnt::Satellite &LoopHarness::truth_at(unsigned satellite, uint64_t index, uint64_t &n) const {
  for (const Segment &segment : past_) {
    if (index < segment.until) {
      n = uint64_t(int64_t(index) - segment.offset);
      return segment.satellites.at(satellite);
    }
  }
  n = uint64_t(int64_t(index) - signal.offset);
  return satellites_.at(satellite);
}

double LoopHarness::truth_doppler(unsigned satellite, uint64_t index) const {
  uint64_t n = 0;
  const lnt::Satellite &truth = truth_at(satellite, index, n);
  return truth.doppler(n);
}

double LoopHarness::truth_ticks(unsigned satellite, uint64_t index) const {
  uint64_t n = 0;
  const lnt::Satellite &truth = truth_at(satellite, index, n);
  return truth.tick_position(n);
}

// The synthesizer restarts at its sample 0 on the capture that start_signal
// counts as the first, so the old run's sample m there is known exactly, and
// each satellite is restarted from its state at m. The B1I phase follows,
// because the subcarrier phase is 7 times the tick position.
void LoopHarness::change_satellite(unsigned k, const std::function<void(lnt::SatelliteParams &)> &edit) {
  const uint64_t now = last_index_;
  tb.wait_until([&] { return last_index_ > now; }, 400, "a delivered sample");
  const size_t log_start = tb.smp.log().size() + 1;
  const uint64_t m = log_start - signal_log_start_;
  std::vector<lnt::SatelliteParams> params = signal.source.satellites;
  for (size_t j = 0; j < params.size(); ++j) {
    const lnt::Satellite &old = satellites_.at(j);
    if (params[j].doppler_accel_hz_s2 != 0.0) fail_now("testbench: a change needs a Doppler without acceleration");
    params[j].start_tick = old.tick_position(m);
    params[j].carrier_phase_cycles = std::fmod(old.carrier_cycles_b1c(m), 1.0);
    params[j].doppler_hz = old.doppler(m);
  }
  edit(params.at(k));

  Segment segment;
  segment.offset = signal.offset;
  segment.until = ~uint64_t(0);
  segment.satellites = satellites_;
  past_.push_back(segment);
  satellites_.clear();
  for (size_t j = 0; j < params.size(); ++j) {
    satellites_.emplace_back(params[j], signal.codes[j], signal.source.noise_sigma);
  }
  signal.source.satellites = params;
  signal_log_start_ = log_start;
  tb.smp.set_source(signal.source, signal.seed);
  offset_known_ = false;
  recent_.clear();
  tb.wait_until([&] { return offset_known_; }, 40000, "the changed signal to reach the core");
  past_.back().until = uint64_t(signal.offset);
  note("satellite %u changed from sample %" PRId64 " on", k, signal.offset);
}

lnt::Staging LoopHarness::handoff(unsigned satellite, unsigned mode, uint64_t s0,
                                  double doppler_error_hz, double code_error_ticks) const {
  const bool legacy = mode == lnt::kModeB1iLegacy;
  lnt::Staging staging = truth(satellite, mode, s0);
  staging.b1c_freq = carrier_word(truth_doppler(satellite, s0) + doppler_error_hz);
  staging.b1i_freq = (mode == lnt::kModeB1cPilot || mode == lnt::kModeB1cDataPilot)
                         ? 0u
                         : b1i_word_for(staging.b1c_freq);
  staging.code_freq = uint32_t(int64_t(LNT_LOOP_F_TICK_RESET) + q770(staging.b1c_freq));
  if (legacy) {
    // B1I sits at 109/110 of the B1C Doppler, and the code word follows it by 1/763
    const double b1i_doppler = truth_doppler(satellite, s0) * 109.0 / 110.0 + doppler_error_hz;
    staging.b1i_freq = carrier_word(b1i_doppler) - LNT_LOOP_F_SC_RESET;
    staging.code_freq = uint32_t(int64_t(LNT_LOOP_F_TICK_RESET) +
                                 q763(staging.b1i_freq + LNT_LOOP_F_SC_RESET));
    staging.b1c_freq = 0;
  }
  staging.b1c_phase = 0;
  staging.b1i_phase = 0;

  const uint64_t span = uint64_t(legacy ? lnt::kB1iChips : lnt::kB1cTicks) << 32;
  const uint64_t position = (uint64_t(staging.code_tick) << 32) | staging.code_frac;
  const int64_t shift = std::llround(code_error_ticks * kTwoTo32);
  const int64_t wrapped = (int64_t(position % span) + shift + int64_t(span)) % int64_t(span);
  const uint64_t moved = uint64_t(wrapped);
  const unsigned old_period = staging.code_tick / lnt::kTicksPerEpoch;
  const bool wrapped_back = legacy && shift < 0 && int64_t(position % span) + shift < 0;
  const bool wrapped_ahead = legacy && shift > 0 && int64_t(position % span) + shift >= int64_t(span);
  staging.code_tick = unsigned(moved >> 32);
  staging.code_frac = uint32_t(moved);
  int delta = int((staging.code_tick / lnt::kTicksPerEpoch + 15 - old_period) % 10) - 5;
  if (legacy) delta = wrapped_back ? -1 : wrapped_ahead ? 1 : 0;
  staging.epoch = unsigned((int(staging.epoch) + delta + int(lnt::kEpochsPerFrame)) %
                           int(lnt::kEpochsPerFrame));
  return staging;
}

void LoopHarness::load_satellite(unsigned satellite) {
  const lnt::CodeSet &codes = signal.codes.at(satellite);
  const unsigned entry = 4 * satellite;
  const unsigned word_base = 1024 * satellite;
  const lnt::Chips *primary[] = {&codes.b1i, &codes.b1c_pilot, &codes.b1c_data};
  unsigned word = word_base;
  for (unsigned k = 0; k < 3; ++k) {
    const std::vector<uint32_t> words = lnt::pack_chips(*primary[k]);
    write(LNT_CODE_ENTRY_BASE(entry + k), word);
    write(LNT_CODE_ENTRY_LEN(entry + k), uint32_t(primary[k]->size()));
    for (size_t w = 0; w < words.size(); ++w) write(LNT_CODE_RAM(word + w), words[w]);
    const unsigned base = word;
    const lnt::Chips chips = *primary[k];
    replay.at(last_index_ + 1, [entry, k, base, chips](lnt::Track &model) {
      model.load_code(entry + k, base, chips);
    });
    word += unsigned(words.size());
  }
  const std::vector<uint32_t> secondary = lnt::pack_chips(codes.secondary);
  const unsigned sec_base = 64 * satellite;
  write(LNT_SEC_ENTRY_BASE(satellite), sec_base);
  write(LNT_SEC_ENTRY_LEN(satellite), uint32_t(codes.secondary.size()));
  for (size_t w = 0; w < secondary.size(); ++w) write(LNT_SEC_RAM(sec_base + w), secondary[w]);
  const lnt::Chips chips = codes.secondary;
  replay.at(last_index_ + 1, [satellite, sec_base, chips](lnt::Track &model) {
    model.load_secondary(satellite, sec_base, chips);
  });
}

void LoopHarness::write_profile(unsigned profile, const LoopProfile &loop, double dll_gain) {
  const ProfileRegisters regs = profile_registers(loop, dll_gain);
  const uint32_t addresses[] = {LNT_PROF_PLL_K1(profile), LNT_PROF_PLL_K2(profile),
                                LNT_PROF_PLL_K3(profile), LNT_PROF_FLL_K1(profile),
                                LNT_PROF_FLL_K2(profile), LNT_PROF_DLL_K1(profile),
                                LNT_PROF_DLL_K2(profile), LNT_PROF_SC_K1(profile),
                                LNT_PROF_SC_K2(profile)};
  for (unsigned k = 0; k < 9; ++k) {
    write(addresses[k], regs.coefficients[k]);
    if (read(addresses[k]) != regs.coefficients[k]) {
      error("profile %u coefficient %u does not read back", profile, k);
    }
  }
  write(LNT_PROF_PULLIN_AVG(profile), regs.pullin_avg);
}

void LoopHarness::write_sequencer(const SequencerPlan &plan) {
  write(LNT_SEQ_DWELL_PULLIN, plan.dwell_pullin);
  write(LNT_SEQ_DWELL_PLL, plan.dwell_pll);
  write(LNT_SEQ_LOSS_COUNT, plan.loss_count);
  write(LNT_SEQ_PLL_LOCK_THR, plan.pll_lock_thr);
  write(LNT_SEQ_CODE_LOCK_THR, plan.code_lock_thr);
  write(LNT_DISC_LOCK_FILTER, plan.lock_filter);
  write(LNT_SEQ_SC_LOCK_THR, plan.sc_lock_thr);
  write(LNT_SEQ_DWELL_SC, plan.dwell_sc);
  write(LNT_SEQ_AMBIG_EPOCHS, plan.ambig_epochs);
  write(LNT_SEQ_FALLBACK_DWELL, plan.fallback_dwell);
  write(LNT_SEQ_RETRY_LIMIT, plan.retry_limit);
}

void LoopHarness::configure(unsigned channel, const LoopChannel &setup) {
  channels[channel] = setup;
  lnt::ChannelConfig config;
  config.mode = setup.mode;
  config.epochs = setup.epochs;
  config.dump_rec_en = setup.dump_rec;
  config.sym_en = setup.sym;
  config.spacing_b1i = setup.spacing_b1i;
  config.spacing_b1c = setup.spacing_b1c;
  const unsigned entry = 4 * setup.satellite;
  const bool b1i = lnt::mode_has_b1i_data(setup.mode) || setup.mode == lnt::kModeJoint;
  config.code_b1i = b1i ? entry : kUnusedEntry;
  config.code_pilot = entry + 1;
  config.code_data = entry + 2;
  config.code_sec = setup.satellite;
  config.profile = (setup.profile_pullin << LNT_CH_PROFILE_PULLIN_SHIFT) |
                   (setup.profile_lock << LNT_CH_PROFILE_LOCK_SHIFT) |
                   (setup.profile_coherent << LNT_CH_PROFILE_COH_SHIFT) |
                   (setup.profile_freq << kProfileFreqShift);
  config.tag = setup.tag;

  write(LNT_CH_MODE(channel), (config.mode << LNT_CH_MODE_MODE_SHIFT) |
                                  (config.epochs << LNT_CH_MODE_EPOCHS_SHIFT) |
                                  (config.dump_rec_en ? LNT_CH_MODE_DUMP_REC_EN : 0u) |
                                  (config.sym_en ? LNT_CH_MODE_SYM_EN : 0u));
  write(LNT_CH_SPACING(channel), (config.spacing_b1i << LNT_CH_SPACING_B1I_SHIFT) |
                                     (config.spacing_b1c << LNT_CH_SPACING_B1C_SHIFT));
  write(LNT_CH_CODES(channel), (config.code_b1i << LNT_CH_CODES_B1I_SHIFT) |
                                   (config.code_pilot << LNT_CH_CODES_PILOT_SHIFT) |
                                   (config.code_data << LNT_CH_CODES_DATA_SHIFT) |
                                   (config.code_sec << LNT_CH_CODES_SEC_SHIFT));
  write(LNT_CH_PROFILE(channel), config.profile);
  write(LNT_CH_TAG(channel), config.tag);
  replay.at(last_index_ + 1,
            [channel, config](lnt::Track &model) { model.set_config(channel, config); });
}

void LoopHarness::write_staging(unsigned channel, const lnt::Staging &staging) {
  const uint32_t block = LNT_NCO_REG(channel, 0);
  write(block + LNT_NCO_STG_B1C_PHASE, staging.b1c_phase);
  write(block + LNT_NCO_STG_B1C_FREQ, staging.b1c_freq);
  write(block + LNT_NCO_STG_B1I_PHASE, staging.b1i_phase);
  write(block + LNT_NCO_STG_B1I_FREQ, staging.b1i_freq);
  write(block + LNT_NCO_STG_CODE_FRAC, staging.code_frac);
  write(block + LNT_NCO_STG_CODE_TICK, staging.code_tick);
  write(block + LNT_NCO_STG_CODE_FREQ, staging.code_freq);
  write(block + LNT_NCO_STG_EPOCH, staging.epoch);
  write(block + LNT_NCO_STG_START_LO, uint32_t(staging.start));
  write(block + LNT_NCO_STG_START_HI, uint32_t(staging.start >> 32));
}

void LoopHarness::start(unsigned channel, const lnt::Staging &staging,
                        const std::function<void()> &before_go) {
  const uint32_t block = LNT_NCO_REG(channel, 0);
  write_staging(channel, staging);
  if (staging.start < last_index_ + LNT_START_LEAD_SAMPLES + 64) {
    fail_now("testbench: start sample %" PRIu64 " too close to index %" PRIu64, staging.start,
             last_index_);
  }
  if (manual) write(LNT_SEQ_CH_CMD(channel), LNT_CMD_MANUAL);
  if (before_go) before_go();
  write(block + LNT_NCO_START, LNT_NCO_START_GO);
  if (manual) {
    replay.track_open_loop(channel);
  } else {
    replay.track(channel);
  }
  const uint32_t status = read(block + LNT_NCO_STATUS);
  replay.set_generation(channel, (status >> LNT_NCO_STATUS_GEN_SHIFT) & LNT_NCO_STATUS_GEN_MASK);
  replay.at(last_index_ + 1, [channel, staging](lnt::Track &model) {
    model.stage(channel, staging);
    if (model.go(channel) != lnt::StartResult::kScheduled) {
      error("replay: the model refuses the start of channel %u", channel);
    }
  });
  started[channel] = true;
  staged[channel] = staging;
}

void LoopHarness::stop(unsigned channel, bool read_words) {
  write(LNT_NCO_REG(channel, LNT_NCO_START), LNT_NCO_START_STOP);
  replay.at(last_index_ + 1, [channel](lnt::Track &model) { model.stop(channel); });
  if (read_words) {
    // The first read takes the snapshot of the stopped context
    const uint32_t block = LNT_NCO_REG(channel, 0);
    read(block + LNT_NCO_B1C_PHASE);
    lnt::ShadowValues words;
    words.b1c_freq = read(block + LNT_NCO_B1C_FREQ);
    words.b1i_freq = read(block + LNT_NCO_B1I_FREQ);
    words.code_freq = read(block + LNT_NCO_CODE_FREQ);
    // The record of a dump just before the stop may still be in the rings.
    // The model waits for it here, so the words read go to the dump after it.
    wait_samples(kEpochSampleCount / 8);
    replay.close(channel, words);
  } else {
    replay.close(channel);
  }
  started[channel] = false;
}

void LoopHarness::set_nh_phase(unsigned channel, bool valid, unsigned offset) {
  nh_register_[channel] = (valid ? LNT_DUMP_PHASE_VALID : 0u) | offset;
  write(LNT_DUMP_NH_PHASE(channel), nh_register_[channel]);
  replay.at(last_index_ + 1, [channel, valid, offset](lnt::Track &model) {
    model.set_nh_phase(channel, valid, offset);
  });
}

void LoopHarness::set_sec_phase(unsigned channel, bool valid, unsigned offset) {
  sec_register_[channel] = (valid ? LNT_DUMP_PHASE_VALID : 0u) | offset;
  write(LNT_DUMP_SEC_PHASE(channel), sec_register_[channel]);
  replay.at(last_index_ + 1, [channel, valid, offset](lnt::Track &model) {
    model.set_sec_phase(channel, valid, offset);
  });
}

uint32_t LoopHarness::seq_state(unsigned channel) { return read(LNT_SEQ_CH_STATE(channel)); }

void LoopHarness::watch_phases(unsigned channel) {
  watched_[channel] = true;
  nh_register_[channel] = read(LNT_DUMP_NH_PHASE(channel));
  sec_register_[channel] = read(LNT_DUMP_SEC_PHASE(channel));
}

void LoopHarness::poll_phases() {
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (!watched_[c]) continue;
    for (const bool nh : {true, false}) {
      // A value seen by this read was written after any dump before this sample
      const uint64_t before = last_index_;
      const uint32_t value = read(nh ? LNT_DUMP_NH_PHASE(c) : LNT_DUMP_SEC_PHASE(c));
      uint32_t &known = nh ? nh_register_[c] : sec_register_[c];
      if (value == known) continue;
      known = value;
      phase_writes.push_back(PhaseWrite{c, nh, value, before});
      const bool valid = (value & LNT_DUMP_PHASE_VALID) != 0;
      const unsigned offset = value & (nh ? LNT_DUMP_NH_PHASE_OFFSET_MASK : 0x7FFu);
      note("channel %u: %s phase register reads 0x%08x at sample %" PRIu64, c, nh ? "NH" : "secondary",
           value, before);
      replay.at(before + 1, [c, nh, valid, offset](lnt::Track &model) {
        if (nh) {
          model.set_nh_phase(c, valid, offset);
        } else {
          model.set_sec_phase(c, valid, offset);
        }
      });
    }
  }
}

void LoopHarness::setup_dma(const DmaPlan &plan) {
  dma = plan;
  for (unsigned r = 0; r < 2; ++r) {
    const RingPlan &ring = plan.rings[r];
    if (!ring.enable) continue;
    write(LNT_DMA_BASE_LO(r), uint32_t(ring.base));
    write(LNT_DMA_BASE_HI(r), uint32_t(ring.base >> 32) & LNT_DMA_BASE_HI_MASK);
    write(LNT_DMA_SIZE(r), ring.size);
    write(LNT_DMA_RING_THRESH(r), ring.thresh);
    tb.axi.set_ring(r, ring.base, ring.size);
    readers_[r].reset(ring.base, ring.size);
  }
  write(LNT_DMA_AXI_CFG, (plan.cache << LNT_DMA_AXI_CFG_AWCACHE_SHIFT) |
                             (plan.prot << LNT_DMA_AXI_CFG_AWPROT_SHIFT) |
                             (plan.max_len << LNT_DMA_AXI_CFG_MAX_LEN_SHIFT));
  tb.axi.set_axi_cfg(plan.cache, plan.prot, plan.max_len);
  tb.axi.traffic_allowed = true;
  for (unsigned r = 0; r < 2; ++r) {
    if (plan.rings[r].enable) set_ring_enable(r, true);
  }
  const uint32_t ctrl = read(LNT_CTRL);
  write(LNT_CTRL, ctrl | LNT_CTRL_DMA_EN);
}

void LoopHarness::set_ring_enable(unsigned ring, bool enable) {
  write(LNT_DMA_RING_CTRL(ring), enable ? LNT_DMA_RING_CTRL_EN : 0u);
  if (enable) {
    readers_[ring].reset(dma.rings[ring].base, dma.rings[ring].size);
    dma.rings[ring].enable = true;
  }
}

void LoopHarness::enable_measurements(bool enable) {
  write(LNT_MEAS_CFG, enable ? LNT_MEAS_CFG_EN : 0u);
  if (enable) {
    replay.set_meas_window(last_index_ + 64, ~uint64_t(0));
  } else {
    replay.set_meas_window(0, last_index_ > 64 ? last_index_ - 64 : 0);
  }
}

uint32_t LoopHarness::wptr(unsigned ring) { return read(LNT_DMA_WPTR(ring)); }

void LoopHarness::service() {
  last_service_ = tb.cycle;
  poll_phases();
  {
    for (unsigned r = 0; r < 2; ++r) {
      if (!dma.rings[r].enable || !drain[r]) continue;
      const uint32_t write_pointer = wptr(r);
      std::vector<lnt::RingReader::Record> records;
      std::string why;
      const bool ok = readers_[r].read(
          write_pointer, [this](uint64_t addr) { return tb.axi.word(addr); }, records, why);
      for (auto &record : records) {
        dispatch(RingRecord{r, record.offset, tb.cycle, std::move(record.words)});
      }
      if (!ok) fail_now("ring %u: %s", r, why.c_str());
      if (!records.empty()) write(LNT_DMA_RPTR(r), readers_[r].rptr());
    }
  }
  replay.advance();
}

void LoopHarness::dispatch(const RingRecord &record) {
  received.push_back(record);
  if (on_record) on_record(record);
  const lnt::RecordHeader header = lnt::parse_header(record.words.at(0));
  std::string why;
  if (header.type == lnt::kRecordMeas) {
    lnt::MeasRecord meas_record;
    if (!lnt::parse_record(record.words, meas_record, why)) {
      error("ring %u offset %u: %s", record.ring, record.offset, why.c_str());
      return;
    }
    const unsigned c = meas_record.header.channel;
    if (c >= kLoopChannels) {
      error("measurement record of channel %u", c);
      return;
    }
    const LoopChannel &setup = channels[c];
    if (meas_record.mode != setup.mode || meas_record.tag != setup.tag) {
      error("%s: mode or tag differs from CH_MODE %u and CH_TAG %u",
            lnt::describe(meas_record).c_str(), setup.mode, setup.tag);
    }
    if (meas_record.gap && !gap_allowed) {
      error("%s: GAP set, but no sample was lost", lnt::describe(meas_record).c_str());
    }
    if (meas_record.comb_valid && meas_record.state != 6) {
      error("%s: COMB_VALID outside COHERENT", lnt::describe(meas_record).c_str());
    }
    if (meas_record.state > 8 || (!manual && meas_record.state < 1)) {
      error("%s: state of a running channel", lnt::describe(meas_record).c_str());
    }
    meas[c].push_back(meas_record);
    replay.meas_record(meas_record);
  } else if ((header.type == lnt::kRecordDump || header.type == lnt::kRecordSymbol) &&
             own_dump_records) {
    return;
  } else if (header.type == lnt::kRecordDump) {
    lnt::DumpRecord dump_record;
    if (!lnt::parse_record(record.words, dump_record, why)) {
      error("ring %u offset %u: %s", record.ring, record.offset, why.c_str());
      return;
    }
    if (dump_record.underrun || dump_record.lost) {
      error("%s: UNDERRUN or LOST set", lnt::describe(dump_record).c_str());
    }
    replay.dump_record(dump_record);
  } else if (header.type == lnt::kRecordSymbol) {
    lnt::SymbolRecord symbol_record;
    if (!lnt::parse_record(record.words, symbol_record, why)) {
      error("ring %u offset %u: %s", record.ring, record.offset, why.c_str());
      return;
    }
    replay.symbol_record(symbol_record);
  }
}

void LoopHarness::clear_irq(uint32_t bits) {
  for (unsigned bit = 0; bit < 32; ++bit) {
    if (bits & (1u << bit)) tb.regs.irq_event(bit, tb.cycle);
  }
  tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
  tb.write(LNT_IRQ_STATUS, bits);
}

void LoopHarness::after_core_reset(const std::function<void()> &at_release) {
  tb.wait_until([&] { return tb.core_in_reset; }, 100, "the core reset");
  tb.wait_until([&] { return !tb.core_in_reset; }, 2000, "the core reset to end");
  if (at_release) at_release();
  replay = Replay();
  received.clear();
  for (auto &list : meas) list.clear();
  started.fill(false);
  dma = DmaPlan();
  epoch_flags = 0;
  first_epoch_flag = ~uint64_t(0);
  tb.axi.traffic_allowed = false;
  for (unsigned r = 0; r < 2; ++r) tb.axi.set_ring(r, 0, 0);
  last_index_ = 0;
  offset_known_ = false;
  recent_.clear();
  tb.wait_until([&] { return offset_known_; }, 200000, "the sample stream after the reset");
}

void LoopHarness::wait_cycles(unsigned cycles) {
  while (cycles > 0) {
    const unsigned step = std::min(cycles, kServiceCycles);
    tb.wait_cycles(step);
    cycles -= step;
    service();
  }
}

void LoopHarness::wait_samples(uint64_t samples) {
  const uint64_t target = last_index_ + samples;
  while (last_index_ < target) {
    const uint64_t left = target - last_index_;
    tb.wait_cycles(unsigned(std::min<uint64_t>(left * 10 + 10, kServiceCycles)));
    if (tb.cycle - last_service_ >= kServiceCycles) service();
  }
  service();
}

void LoopHarness::wait_until(const std::function<bool()> &condition, uint64_t max_samples,
                             const char *what) {
  const uint64_t limit = last_index_ + max_samples;
  while (!condition()) {
    if (last_index_ > limit) {
      fail_now("timed out after %" PRIu64 " samples waiting for %s", max_samples, what);
    }
    wait_cycles(kServiceCycles);
  }
}

void LoopHarness::finish(const std::vector<unsigned> &counters_allowed) {
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (started[c]) stop(c);
  }
  // Records of the last integrations drain through the rings
  wait_samples(kEpochSampleCount / 2);
  replay.final_checks();

  // Every epoch flag is latched, whether or not records are formed
  const uint64_t flags_before = epoch_flags;
  const uint32_t latched = read(LNT_MEAS_EPOCHS);
  if (latched != uint32_t(flags_before) && latched != uint32_t(epoch_flags) &&
      latched + 1 != uint32_t(flags_before)) {
    error("MEAS_EPOCHS reads %u after %" PRIu64 " epoch flags", latched, flags_before);
  }

  uint32_t cleared = 0;
  for (unsigned n = 0; n < LNT_NUM_COUNTERS; ++n) {
    if (n == LNT_CNT_BLANKED || n == LNT_CNT_REG_REFUSED || n == LNT_CNT_SAMPLE_GAP) continue;
    const bool allowed = n == LNT_CNT_STALE_DROP ||
                         std::find(counters_allowed.begin(), counters_allowed.end(), n) !=
                             counters_allowed.end();
    const uint32_t value = counter(n);
    if (value != 0 && !allowed) error("COUNTER(%u) reads %u at the end, expected 0", n, value);
    if (value != 0) cleared |= LNT_IRQ_COUNTER(n);
  }
  if (cleared != 0) {
    for (unsigned n = 0; n < 15; ++n) {
      if (cleared & LNT_IRQ_COUNTER(n)) tb.regs.irq_event(n, tb.cycle);
    }
    tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
    for (unsigned n = 0; n < 15; ++n) {
      if (cleared & LNT_IRQ_COUNTER(n)) tb.write(LNT_COUNTER(n), 0);
    }
    tb.write(LNT_IRQ_STATUS, cleared);
  }

  uint64_t dumps = 0;
  uint64_t meas_matched = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    dumps += replay.matched_dumps(c);
    meas_matched += replay.matched_meas(c);
  }
  note("records: %zu received, %" PRIu64 " dump and %" PRIu64 " measurement records and %" PRIu64
       " symbols matched the replay (%" PRIu64 " symbols without their sums); %" PRIu64 " epoch flags; AXI %" PRIu64
       " bursts, at most %u and %u outstanding per ring, %" PRIu64 " stalled cycles",
       received.size(), dumps, meas_matched, replay.matched_symbols(), replay.unchecked_symbols(), epoch_flags,
       tb.axi.bursts(), tb.axi.max_outstanding(0), tb.axi.max_outstanding(1),
       tb.axi.stalled_cycles());
}

// Steps shared by the mode and corner tests

DmaPlan split_rings(unsigned max_len) {
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x80FFFFFFC8ull, 1400, 0};
  plan.rings[1] = RingPlan{true, 0x0123450E00ull, 2003, 0};
  plan.max_len = max_len;
  plan.cache = 0xB;
  plan.prot = 2;
  return plan;
}

lnt::SatelliteParams random_satellite(lnt::Rng &rng, double cn0, double start_epoch) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = cn0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 3000.0;
  satellite.doppler_rate_hz_s = (2.0 * rng.uniform() - 1.0) * 20.0;
  satellite.start_tick = start_epoch < 0.0 ? rng.uniform() * lnt::kTicksPerFrame
                                           : start_epoch * lnt::kTicksPerEpoch;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

void write_mode_profiles(LoopHarness &h, unsigned mode, unsigned spacing_b1i,
                         unsigned spacing_b1c, unsigned pullin_log2) {
  const bool b1i_dll = mode == lnt::kModeB1iLegacy || mode == lnt::kModeB1iBpskLike ||
                       mode == lnt::kModeJoint;
  const double gain = b1i_dll ? (32.0 - double(spacing_b1i)) / 32.0
                              : (32.0 - 3.0 * double(spacing_b1c)) / 48.0;
  LoopProfile pullin;
  pullin.pll_hz = 40.0;
  pullin.pll_second_order = true;
  pullin.fll_hz = 15.0;
  pullin.fll_second_order = false;
  pullin.dll_hz = 5.0;
  pullin.pullin_log2 = pullin_log2;
  h.write_profile(kPullinProfile, pullin, gain);
  LoopProfile lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  lock.sc_hz = 10.0;
  h.write_profile(kLockProfile, lock, gain);
  h.write_profile(kCoherentProfile, lock, gain);
}

TruthError truth_error(LoopHarness &h, const lnt::MeasRecord &record, unsigned satellite) {
  const bool legacy = record.mode == lnt::kModeB1iLegacy;
  const double doppler = h.truth_doppler(satellite, record.index);
  TruthError e;
  if (legacy) {
    const double word = double(int32_t(record.b1i_freq + LNT_LOOP_F_SC_RESET));
    e.freq_hz = word * lnt::kSampleRate / kTwoTo32 - doppler * 109.0 / 110.0;
  } else {
    e.freq_hz = double(int32_t(record.b1c_freq)) * lnt::kSampleRate / kTwoTo32 - doppler;
  }
  const double period = legacy ? lnt::kB1iChips : lnt::kB1cTicks;
  const double truth_ticks = std::fmod(h.truth_ticks(satellite, record.index + 1), period);
  const double replica_ticks = std::fmod(record.tick + double(record.frac) / kTwoTo32, period);
  double wrapped = std::fmod(replica_ticks - truth_ticks + 1.5 * period, period) - period / 2;
  e.code_ticks = wrapped;
  return e;
}

uint64_t next_epoch_edge(LoopHarness &h, unsigned satellite, uint64_t index) {
  const double period = lnt::kTicksPerEpoch;
  const double start = h.truth_ticks(satellite, index);
  const double per_sample = h.truth_ticks(satellite, index + 1000) - start;
  double left = period - std::fmod(start, period);
  uint64_t n = index + uint64_t(std::max(0.0, left / (per_sample / 1000.0) - 4.0));
  const double base = std::floor(start / period);
  while (std::floor(h.truth_ticks(satellite, n) / period) == base) ++n;
  return n;
}

unsigned __int128 spec_code_delay(const lnt::MeasRecord &record) {
  const unsigned __int128 ticks =
      (unsigned __int128)lnt::kTicksPerEpoch * record.header.epoch + record.tick % lnt::kTicksPerEpoch;
  return 14 * ((ticks << 32) + record.frac);
}

unsigned __int128 spec_combined_delay(const lnt::MeasRecord &record) {
  const __int128 c = __int128(spec_code_delay(record));
  const uint32_t s = uint32_t(2u * (record.b1c_phase - record.b1i_phase) - 0x80000000u);
  const __int128 d = c - __int128(s);
  const __int128 one = __int128(1) << 32;
  // Arithmetic shift of d + 2^31, a floor for negative values as well
  __int128 shifted = d + (one >> 1);
  __int128 w = shifted / one;
  if (shifted % one != 0 && shifted < 0) --w;
  const __int128 modulus = __int128(kFrameTs) << 32;
  __int128 cd = (w * one + __int128(s)) % modulus;
  if (cd < 0) cd += modulus;
  return (unsigned __int128)cd;
}

}  // namespace lnt_tb
