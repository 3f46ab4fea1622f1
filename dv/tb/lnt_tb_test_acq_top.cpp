// Top-level acquisition: the shared harness, host searches, search timing and a search under tracking load
#include "lnt_tb_test_acq_top.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>

namespace lnt_tb {

namespace {

constexpr uint64_t kKeepSamples = 2000000;
constexpr unsigned kPollCycles = 200;
constexpr unsigned kDrainCycles = 2000;
constexpr double kTwoTo32 = 4294967296.0;
constexpr double kCoreHz = 400.0e6;
constexpr unsigned kB1iPasses = 8;
constexpr unsigned kB1cPasses = 80;
constexpr uint32_t kPassCycles = 32768;
constexpr unsigned kFullGridBins = 201;
constexpr uint32_t kFullGridStep = 53687;
constexpr uint64_t kMeasRingBase = 0x0000400000ull;
constexpr uint64_t kDumpRingBase = 0x0000800000ull;
constexpr uint32_t kMeasRingWords = 8192;
constexpr uint32_t kDumpRingWords = 16384;
constexpr unsigned kSatellitesMax = 16;

uint32_t hz_word(double hz) { return uint32_t(int32_t(std::llround(hz * kTwoTo32 / lnt::kSampleRate))); }

double word_hz(uint32_t word) { return double(int32_t(word)) * lnt::kSampleRate / kTwoTo32; }

// Circular distance of two hypotheses
double hypothesis_distance(double a, double b, double count) {
  double d = std::fmod(std::fabs(a - b), count);
  return std::min(d, count - d);
}

}  // namespace

// Stimulus and channel settings

lnt::SatelliteParams acq_satellite(lnt::Rng &rng, double cn0, double doppler_hz) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = cn0;
  satellite.doppler_hz = doppler_hz;
  satellite.doppler_rate_hz_s = 0.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

void write_acq_profiles(LoopHarness &h) {
  const double b1c_gain = (32.0 - 3.0 * 4.0) / 48.0;
  const double b1i_gain = (32.0 - 8.0) / 32.0;
  LoopProfile pullin;
  pullin.pll_hz = 40.0;
  pullin.pll_second_order = true;
  pullin.fll_hz = 15.0;
  pullin.fll_second_order = false;
  pullin.dll_hz = 5.0;
  pullin.pullin_log2 = 2;
  LoopProfile lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  h.write_profile(kB1cPullinProfile, pullin, b1c_gain);
  h.write_profile(kB1cLockProfile, lock, b1c_gain);
  h.write_profile(kB1iPullinProfile, pullin, b1i_gain);
  h.write_profile(kB1iLockProfile, lock, b1i_gain);
}

LoopChannel acq_channel(unsigned mode, unsigned satellite, unsigned tag) {
  LoopChannel setup;
  const bool legacy = mode == lnt::kModeB1iLegacy;
  setup.mode = mode;
  setup.epochs = 1;
  setup.dump_rec = false;
  setup.sym = false;
  setup.spacing_b1i = 8;
  setup.spacing_b1c = 4;
  setup.satellite = satellite;
  setup.tag = tag;
  setup.profile_pullin = legacy ? kB1iPullinProfile : kB1cPullinProfile;
  setup.profile_lock = legacy ? kB1iLockProfile : kB1cLockProfile;
  setup.profile_coherent = setup.profile_lock;
  setup.profile_freq = setup.profile_pullin;
  return setup;
}

// Harness

AcqTop::AcqTop(Bench &bench_ref) : tb(bench_ref), h(bench_ref) {
  auto inner = tb.on_deliver;
  tb.on_deliver = [this, inner](const Delivered &delivered) {
    inner(delivered);
    store(delivered);
  };
}

AcqTop::~AcqTop() { tb.on_deliver = nullptr; }

void AcqTop::store(const Delivered &delivered) {
  if (!samples_.empty() && delivered.index != first_ + samples_.size()) {
    error("delivered sample %" PRIu64 " follows %" PRIu64, delivered.index,
          first_ + samples_.size() - 1);
    samples_.clear();
  }
  if (samples_.empty()) first_ = delivered.index;
  AcqModelSample sample;
  sample.i = delivered.i;
  sample.q = delivered.q;
  sample.gap = delivered.gap;
  samples_.push_back(Stored{sample, delivered.cycle});
  if (samples_.size() > kKeepSamples) {
    samples_.pop_front();
    ++first_;
  }
}

std::vector<AcqModelSample> AcqTop::stream(uint64_t from, size_t count) const {
  if (from < first_ || from + count > first_ + samples_.size()) {
    fail_now("testbench: samples %" PRIu64 " to %" PRIu64 " are not stored (%" PRIu64 " to %" PRIu64
             ")",
             from, from + count - 1, first_, first_ + samples_.size() - 1);
  }
  std::vector<AcqModelSample> out;
  out.reserve(count);
  for (size_t k = 0; k < count; ++k) out.push_back(samples_[size_t(from - first_) + k].sample);
  return out;
}

Cycle AcqTop::delivery_cycle(uint64_t index) const {
  if (index < first_ || index >= first_ + samples_.size()) return 0;
  return samples_[size_t(index - first_)].cycle;
}

const lnt::Chips &AcqTop::code(unsigned entry) const {
  const lnt::CodeSet &codes = h.signal.codes.at(entry / 4);
  const unsigned kind = entry % 4;
  if (kind == 0) return codes.b1i;
  if (kind == 1) return codes.b1c_pilot;
  return codes.b1c_data;
}

void AcqTop::begin_signal(const std::vector<lnt::SatelliteParams> &params) {
  if (params.size() > kSatellitesMax) fail_now("testbench: too many satellites");
  signal_rng_ = tb.rng;
  switch_signal(params);
}

// The signal plan draws its seed from the bench generator, so restoring the
// generator gives the same codes and noise seed.
void AcqTop::switch_signal(const std::vector<lnt::SatelliteParams> &params) {
  tb.rng = signal_rng_;
  h.start_signal(params, 12000, 24000);
  satellites_.clear();
  for (size_t k = 0; k < params.size(); ++k) {
    satellites_.emplace_back(params[k], h.signal.codes[k], h.signal.source.noise_sigma);
  }
}

void AcqTop::idle(uint64_t cycles) {
  while (cycles > 0) {
    const unsigned step = unsigned(std::min<uint64_t>(cycles, kDrainCycles));
    tb.wait_cycles(step);
    cycles -= step;
    drain();
  }
}

void AcqTop::idle_samples(uint64_t samples) {
  const uint64_t target = index() + samples;
  const Cycle limit = tb.cycle + samples * 12 + 4000;
  while (index() < target) {
    if (tb.cycle > limit) fail_now("timed out waiting for %" PRIu64 " samples", samples);
    idle(kDrainCycles);
  }
}

void AcqTop::drain() {
  h.replay.advance();
  if (!records_on_) return;
  for (unsigned r = 0; r < 2; ++r) {
    if (!h.dma.rings[r].enable) continue;
    const uint32_t write_pointer = h.wptr(r);
    std::vector<lnt::RingReader::Record> found;
    std::string why;
    const bool ok = h.reader(r).read(
        write_pointer, [this](uint64_t addr) { return tb.axi.word(addr); }, found, why);
    for (const auto &record : found) {
      const lnt::RecordHeader header = lnt::parse_header(record.words.at(0));
      if (header.type != lnt::kRecordMeas) continue;
      lnt::MeasRecord meas;
      if (!lnt::parse_record(record.words, meas, why)) {
        error("ring %u offset %u: %s", r, record.offset, why.c_str());
        continue;
      }
      if (meas.header.channel >= kLoopChannels) {
        error("measurement record of channel %u", meas.header.channel);
        continue;
      }
      if (meas.gap) error("%s: GAP set, but no sample was lost", lnt::describe(meas).c_str());
      std::deque<lnt::MeasRecord> &list = meas_[meas.header.channel];
      list.push_back(meas);
      if (list.size() > 256) list.pop_front();
    }
    if (!ok) fail_now("ring %u: %s", r, why.c_str());
    if (!found.empty()) h.write(LNT_DMA_RPTR(r), h.reader(r).rptr());
  }
}

void AcqTop::enable_records(bool dump_ring) {
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, kMeasRingBase, kMeasRingWords, 0};
  if (dump_ring) plan.rings[1] = RingPlan{true, kDumpRingBase, kDumpRingWords, 0};
  plan.max_len = 15;
  plan.cache = 3;
  h.setup_dma(plan);
  h.enable_measurements(true);
  records_on_ = true;
}

// Host requests

uint8_t AcqTop::push(const HostRequest &r, uint8_t expected_resp, const char *what) {
  h.write(LNT_ACQ_CENTER, r.center);
  h.write(LNT_ACQ_CODE, r.entry | (r.boc ? LNT_ACQ_CODE_BOC : 0u));
  h.write(LNT_ACQ_DOPP_START, r.dopp_start);
  h.write(LNT_ACQ_DOPP_STEP, r.dopp_step);
  h.write(LNT_ACQ_GRID, (r.bins << LNT_ACQ_GRID_BINS_SHIFT) | (r.coh << LNT_ACQ_GRID_COH_SHIFT));
  h.write(LNT_ACQ_RATIO, r.ratio);
  h.write(LNT_ACQ_TAG, r.tag);
  const uint8_t seen = tb.raw_write(LNT_ACQ_PUSH, LNT_ACQ_PUSH_GO);
  if (seen != expected_resp) {
    error("%s: ACQ_PUSH answered BRESP %u, expected %u", what, seen, expected_resp);
  }
  if (seen == kRespSlverr) tb.regs.count_refused();
  return seen;
}

ResultRegs AcqTop::read_result() {
  ResultRegs r;
  const uint32_t status_word = h.read(LNT_ACQ_RES_STATUS);
  r.valid = (status_word & LNT_ACQ_RES_STATUS_VALID) != 0;
  r.detected = (status_word & LNT_ACQ_RES_STATUS_DETECTED) != 0;
  r.tag = (status_word >> 8) & 0xFFu;
  r.bin = (status_word >> 16) & 0xFFu;
  r.peak = h.read(LNT_ACQ_RES_PEAK);
  r.second = h.read(LNT_ACQ_RES_SECOND);
  r.code_phase = h.read(LNT_ACQ_RES_CODE_PHASE);
  r.doppler = h.read(LNT_ACQ_RES_DOPPLER);
  const uint32_t lo = h.read(LNT_ACQ_RES_INDEX_LO);
  const uint32_t hi = h.read(LNT_ACQ_RES_INDEX_HI);
  r.index = (uint64_t(hi & 0xFFFFu) << 32) | lo;
  if ((status_word & ~0x00FFFF03u) != 0 || (r.code_phase >> 16) != 0 || (hi >> 16) != 0) {
    error("result registers: reserved bits set (status 0x%08x, code phase 0x%08x, index hi "
          "0x%08x)",
          status_word, r.code_phase, hi);
  }
  return r;
}

void AcqTop::check_status(unsigned queued, bool busy, unsigned results, unsigned host,
                          const char *what) {
  const uint32_t value = status();
  const uint32_t expected = (queued << LNT_ACQ_STATUS_QUEUED_SHIFT) | (busy ? LNT_ACQ_STATUS_BUSY : 0u) |
                            (results << LNT_ACQ_STATUS_RESULTS_SHIFT) |
                            (host << LNT_ACQ_STATUS_HOST_SHIFT);
  if (value != expected) {
    error("%s: ACQ_STATUS reads 0x%08x, expected 0x%08x (QUEUED %u, BUSY %d, RESULTS %u, HOST %u)",
          what, value, expected, queued, busy, results, host);
  }
}

SearchTiming AcqTop::wait_result(unsigned count, uint64_t max_cycles) {
  SearchTiming timing;
  const Cycle limit = tb.cycle + max_cycles;
  Cycle last_drain = tb.cycle;
  while (true) {
    const uint32_t value = status();
    if ((value & LNT_ACQ_STATUS_BUSY) && timing.busy == 0) timing.busy = tb.cycle;
    if (((value >> LNT_ACQ_STATUS_RESULTS_SHIFT) & LNT_ACQ_STATUS_RESULTS_MASK) >= count) break;
    if (tb.cycle > limit) fail_now("timed out after %" PRIu64 " cycles waiting for a result", max_cycles);
    tb.wait_cycles(kPollCycles);
    if (tb.cycle - last_drain >= kDrainCycles) {
      drain();
      last_drain = tb.cycle;
    }
  }
  timing.done = tb.cycle;
  return timing;
}

bool AcqTop::check_result(const HostRequest &request, const ResultRegs &seen, int satellite,
                          const char *what) {
  if (!seen.valid) {
    error("%s: ACQ_RES_STATUS.VALID is 0", what);
    return false;
  }
  AcqModelGrid grid;
  grid.center = request.center;
  grid.dopp_start = request.dopp_start;
  grid.dopp_step = request.dopp_step;
  grid.bins = request.bins;
  grid.coh = request.coh;
  grid.boc = request.boc;
  grid.ratio = request.ratio;
  const AcqModelResult model =
      acq_model_search(stream(seen.index, kAcqCaptureSamples), seen.index, code(request.entry), grid);
  if (model.index != seen.index) error("%s: the model capture restarted at a gap", what);
  bool ok = true;
  if (seen.detected != model.detected || seen.peak != model.peak || seen.second != model.second ||
      seen.code_phase != model.code_phase || seen.doppler != model.doppler ||
      seen.bin != model.bin || seen.tag != request.tag) {
    error("%s: result DETECTED %d peak %u second %u h %u Doppler %d bin %u tag 0x%02x, the model "
          "gives %d %u %u %u %d %u tag 0x%02x",
          what, seen.detected, seen.peak, seen.second, seen.code_phase, int32_t(seen.doppler),
          seen.bin, seen.tag, model.detected, model.peak, model.second, model.code_phase,
          int32_t(model.doppler), model.bin, request.tag);
    ok = false;
  }
  note("%s: S0 %" PRIu64 ", DETECTED %d, peak %u, second %u, h %u, bin %u at %.1f Hz", what,
       seen.index, seen.detected, seen.peak, seen.second, seen.code_phase, seen.bin,
       word_hz(seen.doppler));
  if (satellite < 0) return ok;

  const lnt::Satellite &sat = satellites_.at(size_t(satellite));
  const double count = 2.0 * acq_model_code_ticks(request.boc);
  const double true_h =
      acq_model_true_hypothesis(sat, uint64_t(int64_t(seen.index) - h.signal.offset), request.boc);
  const double true_w = acq_model_true_doppler(sat, !request.boc);
  const double h_error = hypothesis_distance(double(seen.code_phase), true_h, count);
  const double w_error = std::fabs(double(int32_t(seen.doppler)) - true_w);
  note("%s: truth h %.2f and %.1f Hz, result %.2f hypotheses and %.1f Hz off", what, true_h,
       true_w * lnt::kSampleRate / kTwoTo32, h_error, w_error * lnt::kSampleRate / kTwoTo32);
  // A B1I search can miss even a strong signal: when the epoch edge falls
  // mid-block, an NH transition cancels the block. The model comparison above
  // is the check of a miss.
  if (!seen.detected) {
    note("%s: not detected, as the model predicts", what);
    return ok;
  }
  // An NH or secondary-code transition inside a coherent block can move the
  // peak by a bin, so the truth is only required within one bin step
  if (h_error > 1.5 || w_error > double(request.dopp_step) + double(hz_word(30.0))) {
    error("%s: the peak is %.2f hypotheses and %.1f Hz from the truth", what, h_error,
          w_error * lnt::kSampleRate / kTwoTo32);
    ok = false;
  }
  return ok;
}

// Channels

void AcqTop::host_start(unsigned channel, const lnt::Staging &staging) {
  if (staging.start < index() + LNT_START_LEAD_SAMPLES + 64) {
    fail_now("testbench: start sample %" PRIu64 " too close to index %" PRIu64, staging.start,
             index());
  }
  h.write_staging(channel, staging);
  h.write(LNT_NCO_REG(channel, LNT_NCO_START), LNT_NCO_START_GO);
}

uint32_t AcqTop::live_doppler(unsigned channel, unsigned mode) {
  h.read(LNT_NCO_REG(channel, LNT_NCO_B1C_PHASE));
  const uint32_t b1c = h.read(LNT_NCO_REG(channel, LNT_NCO_B1C_FREQ));
  const uint32_t b1i = h.read(LNT_NCO_REG(channel, LNT_NCO_B1I_FREQ));
  return mode == lnt::kModeB1iLegacy ? b1i + LNT_LOOP_F_SC_RESET : b1c;
}

void AcqTop::write_search(const SeqSearch &search) {
  h.write(LNT_ACQ_DOPP_START, search.dopp_start);
  h.write(LNT_ACQ_DOPP_STEP, search.dopp_step);
  h.write(LNT_ACQ_GRID, (search.bins << LNT_ACQ_GRID_BINS_SHIFT) |
                            (search.coh << LNT_ACQ_GRID_COH_SHIFT));
  h.write(LNT_ACQ_RATIO, search.ratio);
}

void AcqTop::finish(uint32_t acq_refused) {
  h.enable_measurements(false);
  h.write(LNT_CTRL, h.read(LNT_CTRL) & ~(LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN));
  idle_samples(2000);
  idle(4000);

  uint32_t cleared = 0;
  for (unsigned n = 0; n < LNT_NUM_COUNTERS; ++n) {
    if (n == LNT_CNT_BLANKED || n == LNT_CNT_REG_REFUSED || n == LNT_CNT_SAMPLE_GAP) continue;
    const uint32_t value = h.counter(n);
    const uint32_t expected = n == LNT_CNT_ACQ_REFUSED ? acq_refused : 0u;
    if (n != LNT_CNT_STALE_DROP && value != expected) {
      error("COUNTER(%u) reads %u at the end, expected %u", n, value, expected);
    }
    if (value != 0) cleared |= LNT_IRQ_COUNTER(n);
  }
  for (unsigned n = 0; n < 15; ++n) {
    if (cleared & LNT_IRQ_COUNTER(n)) tb.regs.irq_event(n, tb.cycle);
  }
  tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
  for (unsigned n = 0; n < 15; ++n) {
    if (cleared & LNT_IRQ_COUNTER(n)) tb.write(LNT_COUNTER(n), 0);
  }
  h.clear_irq(cleared | LNT_IRQ_CHAN_EVENT | LNT_IRQ_ACQ_DONE | LNT_IRQ_MEAS_RING_THR |
              LNT_IRQ_SYM_RING_THR);
}

namespace {

// Host requests of the tests below

HostRequest b1i_request(unsigned satellite, uint32_t truth_word, unsigned bins, unsigned tag,
                        lnt::Rng &rng) {
  HostRequest r;
  r.center = uint32_t(-int64_t(LNT_LOOP_F_SC_RESET));
  r.entry = 4 * satellite;
  r.boc = false;
  r.bins = bins;
  r.dopp_step = kAcqStep250Hz;
  // The truth lies within the middle bin, or within the first of two
  const double offset = (rng.uniform() - 0.5) * 0.6 * double(r.dopp_step);
  r.dopp_start = uint32_t(int64_t(truth_word) - int64_t((bins - 1) / 2) * int64_t(r.dopp_step) +
                          int64_t(std::llround(offset)));
  r.tag = tag;
  return r;
}

HostRequest b1c_request(unsigned satellite, uint32_t truth_word, unsigned bins, unsigned tag,
                        lnt::Rng &rng) {
  HostRequest r = b1i_request(satellite, truth_word, bins, tag, rng);
  r.center = 0;
  r.entry = 4 * satellite + 1;
  r.boc = true;
  return r;
}

double random_doppler(lnt::Rng &rng) {
  const double magnitude = 800.0 + 1700.0 * rng.uniform();
  return rng.uniform() < 0.5 ? -magnitude : magnitude;
}

Cycle wait_busy(AcqTop &a) {
  for (unsigned k = 0; k < 40; ++k) {
    if (a.status() & LNT_ACQ_STATUS_BUSY) return a.tb.cycle;
    a.tb.wait_cycles(20);
  }
  error("ACQ_STATUS.BUSY did not rise after ACQ_EN was set");
  return 0;
}

// One search run alone: push, wait, compare, pop
struct Measured {
  SearchTiming timing;
  uint64_t compute = 0;
  uint64_t capture = 0;
};

Measured run_one(AcqTop &a, const HostRequest &request, int satellite, const char *what,
                 unsigned passes) {
  a.push(request, kRespOkay, what);
  const uint64_t budget = uint64_t(kAcqCaptureSamples) * 12 +
                          uint64_t(request.bins) * passes * kPassCycles * 2 + 200000;
  Measured m;
  m.timing = a.wait_result(1, budget);
  const ResultRegs seen = a.read_result();
  a.check_result(request, seen, satellite, what);
  m.timing.capture_end = a.delivery_cycle(seen.index + kAcqCaptureSamples - 1);
  const Cycle capture_start = a.delivery_cycle(seen.index);
  if (m.timing.capture_end == 0 || capture_start == 0) {
    error("%s: the capture samples are no longer stored", what);
  } else {
    m.compute = m.timing.done - m.timing.capture_end;
    m.capture = m.timing.capture_end - capture_start;
  }
  a.h.write(LNT_ACQ_RES_POP, 1);
  a.h.clear_irq(LNT_IRQ_ACQ_DONE);
  note("%s: capture %" PRIu64 " cycles, search %" PRIu64 " cycles after the last captured sample",
       what, m.capture, m.compute);
  return m;
}

// Time of a full search from two grids of one and two bins, with the
// specification's pass of about 32,768 cycles per bin
void report_grid(const char *signal, const Measured &one, const Measured &two, unsigned passes,
                 double spec_seconds) {
  const double per_bin = double(two.compute) - double(one.compute);
  const double per_pass = per_bin / passes;
  const double overhead = double(one.compute) - per_bin;
  const double full = double(one.capture) + kFullGridBins * per_bin + overhead;
  note("%s: %.0f cycles per bin, %.1f per pass, %.0f cycles of fixed overhead, capture %" PRIu64
       " cycles",
       signal, per_bin, per_pass, overhead, one.capture);
  note("%s: a full search of %u bins (plus or minus 50 kHz at 500 Hz, DOPP_STEP %u) takes "
       "%.0f cycles, %.4f s at 400 MHz (specification about %.2f s)",
       signal, kFullGridBins, kFullGridStep, full, full / kCoreHz, spec_seconds);
  if (std::fabs(per_pass - kPassCycles) > 0.05 * kPassCycles) {
    error("%s: %.1f cycles per bin and pass, expected about %u", signal, per_pass, kPassCycles);
  }
  if (std::fabs(full / kCoreHz - spec_seconds) > 0.1 * spec_seconds) {
    error("%s: the full search takes %.4f s, expected about %.2f s", signal, full / kCoreHz,
          spec_seconds);
  }
}

// Requests, refusals, the result FIFO and ACQ_DONE
void run_host(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const std::vector<lnt::SatelliteParams> params{
      acq_satellite(tb.rng, 60.0, random_doppler(tb.rng)),
      acq_satellite(tb.rng, 60.0, random_doppler(tb.rng))};
  a.begin_signal(params);
  h.load_satellite(0);
  h.load_satellite(1);
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_ACQ_DONE);
  uint32_t refused = 0;

  a.check_status(0, false, 0, 0, "after reset");
  const ResultRegs empty = a.read_result();
  if (empty.valid || empty.peak || empty.second || empty.code_phase || empty.doppler || empty.index ||
      empty.tag || empty.bin) {
    error("the result registers do not read 0 while the FIFO is empty");
  }

  // Register refusals that do not count as push refusals
  h.write_expect(LNT_ACQ_GRID, 1u << LNT_ACQ_GRID_COH_SHIFT, kRespSlverr);
  if (h.read(LNT_ACQ_GRID) != kAcqGridReset) error("ACQ_GRID changed by a refused write");
  h.write_expect(LNT_ACQ_RES_POP, 1, kRespSlverr);
  h.write_expect(LNT_ACQ_RES_POP, 0, kRespOkay);

  const uint32_t truth0 = hz_word(params[0].doppler_hz * 109.0 / 110.0);
  const uint32_t truth1 = hz_word(params[1].doppler_hz * 109.0 / 110.0);
  const uint32_t truth1_b1c = hz_word(params[1].doppler_hz);

  // Push refusals
  HostRequest bad = b1i_request(0, truth0, 1, 0x01, tb.rng);
  bad.coh = 1;
  bad.dopp_step = LNT_ACQ_DOPP_STEP_MAX_COH1 + 1;
  a.push(bad, kRespSlverr, "DOPP_STEP above the 2 ms limit");
  ++refused;
  bad = b1i_request(0, truth0, 1, 0x02, tb.rng);
  bad.boc = true;
  a.push(bad, kRespSlverr, "BOC on a 2,046-chip entry");
  ++refused;
  bad = b1c_request(0, truth0, 1, 0x03, tb.rng);
  bad.boc = false;
  a.push(bad, kRespSlverr, "no BOC on a 10,230-chip entry");
  ++refused;
  a.check_status(0, false, 0, 0, "after refused pushes");

  // Four requests fill the queue while the engine is off
  const HostRequest first = b1i_request(0, truth0, 3, 0xA5, tb.rng);
  HostRequest second = b1i_request(1, truth1, 1, 0x3C, tb.rng);
  HostRequest third = b1c_request(1, truth1_b1c, 1, 0x11, tb.rng);
  third.coh = 1;
  third.dopp_step = LNT_ACQ_DOPP_STEP_MAX_COH1;
  HostRequest fourth = b1i_request(0, truth0, 1, 0x22, tb.rng);
  fourth.coh = 3;
  fourth.dopp_step = LNT_ACQ_DOPP_STEP_MAX_COH3;
  a.push(first, kRespOkay, "first request");
  a.check_status(1, false, 0, 1, "one request queued");
  a.push(second, kRespOkay, "second request");
  a.push(third, kRespOkay, "third request");
  a.push(fourth, kRespOkay, "fourth request");
  a.check_status(4, false, 0, 4, "four requests queued");
  a.push(second, kRespSlverr, "a push into a full queue");
  ++refused;
  h.write_expect(LNT_ACQ_PUSH, 0, kRespOkay);
  a.check_status(4, false, 0, 4, "after a push write with bit 0 clear");

  // The first search runs alone
  h.write(LNT_CTRL, LNT_CTRL_ACQ_EN);
  const Cycle busy1 = wait_busy(a);
  h.write(LNT_CTRL, 0);
  a.check_status(3, true, 0, 4, "first search running with ACQ_EN cleared");
  const SearchTiming t1 = a.wait_result(1, 4000000);
  tb.wait_cycles(8);
  const uint32_t irq_status = h.read(LNT_IRQ_STATUS);
  if (!(irq_status & LNT_IRQ_ACQ_DONE)) error("IRQ_STATUS 0x%08x without ACQ_DONE", irq_status);
  if (!tb.irq) error("irq is low with ACQ_DONE set and enabled");
  a.check_status(3, false, 1, 4, "first result waiting");
  a.push(second, kRespSlverr, "a fifth host request with room in the queue");
  ++refused;
  const ResultRegs r1 = a.read_result();
  a.check_result(first, r1, 0, "first request (3 B1I bins)");
  const Cycle capture1 = a.delivery_cycle(r1.index);
  if (capture1 + 200 < busy1 || capture1 > busy1 + 200) {
    error("the capture began at cycle %" PRIu64 ", but BUSY was first seen at %" PRIu64, capture1,
          busy1);
  }
  h.write_expect(LNT_ACQ_RES_POP, 1, kRespOkay);
  a.check_status(3, false, 0, 3, "after the pop");
  const ResultRegs gone = a.read_result();
  if (gone.valid || gone.peak || gone.index) error("the result registers do not read 0 after the pop");
  h.clear_irq(LNT_IRQ_ACQ_DONE);
  tb.wait_cycles(8);
  if (tb.irq) error("irq stays high after ACQ_DONE was cleared");

  // The second runs alone too
  h.write(LNT_CTRL, LNT_CTRL_ACQ_EN);
  wait_busy(a);
  h.write(LNT_CTRL, 0);
  const SearchTiming t2 = a.wait_result(1, 4000000);
  const ResultRegs r2 = a.read_result();
  a.check_result(second, r2, 1, "second request (1 B1I bin)");
  h.write_expect(LNT_ACQ_RES_POP, 1, kRespOkay);
  h.clear_irq(LNT_IRQ_ACQ_DONE);
  a.check_status(2, false, 0, 2, "two requests left");

  const Cycle end1 = a.delivery_cycle(r1.index + kAcqCaptureSamples - 1);
  const Cycle end2 = a.delivery_cycle(r2.index + kAcqCaptureSamples - 1);
  note("search after the capture: %" PRIu64 " cycles for 3 bins, %" PRIu64 " for 1 bin",
       t1.done - end1, t2.done - end2);

  const uint32_t count = h.counter(LNT_CNT_ACQ_REFUSED);
  if (count != refused) error("ACQ_REFUSED reads %u after %u refused pushes", count, refused);
  a.finish(refused);
}

// Grids of one and two bins for B1I and for B1C, each against the model
void run_time(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const std::vector<lnt::SatelliteParams> params{acq_satellite(tb.rng, 60.0, random_doppler(tb.rng))};
  a.begin_signal(params);
  h.load_satellite(0);
  h.write(LNT_CTRL, LNT_CTRL_ACQ_EN);
  const uint32_t b1i_truth = hz_word(params[0].doppler_hz * 109.0 / 110.0);
  const uint32_t b1c_truth = hz_word(params[0].doppler_hz);

  const Measured b1i_one = run_one(a, b1i_request(0, b1i_truth, 1, 0x41, tb.rng), 0, "B1I, 1 bin", kB1iPasses);
  const Measured b1i_two = run_one(a, b1i_request(0, b1i_truth, 2, 0x42, tb.rng), 0, "B1I, 2 bins", kB1iPasses);
  const Measured b1c_one = run_one(a, b1c_request(0, b1c_truth, 1, 0x43, tb.rng), 0, "B1C, 1 bin", kB1cPasses);
  const Measured b1c_two = run_one(a, b1c_request(0, b1c_truth, 2, 0x44, tb.rng), 0, "B1C, 2 bins", kB1cPasses);
  report_grid("B1I", b1i_one, b1i_two, kB1iPasses, 0.13);
  report_grid("B1C", b1c_one, b1c_two, kB1cPasses, 1.3);
  a.finish(0);
}

// A B1C search while 24 joint channels track, with dump and measurement records flowing
void run_load(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const unsigned satellites = 3;
  std::vector<lnt::SatelliteParams> params;
  for (unsigned k = 0; k < satellites; ++k) {
    params.push_back(acq_satellite(tb.rng, 60.0, random_doppler(tb.rng)));
  }
  a.begin_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < satellites; ++k) h.load_satellite(k);
  write_mode_profiles(h, lnt::kModeJoint, 8, 4, 2);
  SequencerPlan plan;
  plan.dwell_pullin = 1000;
  h.write_sequencer(plan);
  a.enable_records(true);

  const uint64_t s0 = a.index() + 8000;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeJoint;
    setup.satellite = c % satellites;
    setup.tag = 0x80 + c;
    setup.dump_rec = true;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    setup.profile_coherent = kCoherentProfile;
    h.configure(c, setup);
    lnt::Staging staging = h.truth(setup.satellite, setup.mode, s0 + 37 * c);
    staging.start = s0 + 37 * c;
    a.host_start(c, staging);
  }
  a.idle_samples(8000 + 37 * kLoopChannels + 200);
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t run = a.run_status(c) & LNT_NCO_STATUS_RUN_MASK;
    if (run != 2) error("channel %u: NCO_STATUS.RUN %u after its start sample", c, run);
  }

  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN);
  run_one(a, b1c_request(0, hz_word(params[0].doppler_hz), 1, 0x5B, tb.rng), 0,
          "B1C search under load", kB1cPasses);

  unsigned running = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t run = a.run_status(c) & LNT_NCO_STATUS_RUN_MASK;
    const uint32_t state = a.state(c) & LNT_SEQ_CH_STATE_STATE_MASK;
    if (run == 2 && state == kAcqStatePullIn) ++running;
    if (a.records(c).empty()) error("channel %u: no measurement record", c);
  }
  if (running != kLoopChannels) error("only %u of 24 channels still track in PULL_IN", running);
  for (const unsigned n : {LNT_CNT_FIFO_OVERFLOW, LNT_CNT_SAMPLE_GAP, LNT_CNT_CHIP_UNDERRUN,
                           LNT_CNT_PSUM_OVERFLOW, LNT_CNT_DUMPQ_OVERFLOW,
                           LNT_CNT_RECFIFO_OVERFLOW}) {
    const uint32_t value = h.counter(n);
    if (value != 0) error("COUNTER(%u) reads %u with a search running beside 24 channels", n, value);
  }
  a.finish(0);
}

}  // namespace

LNT_TEST(acq_host, 16000000) { run_host(tb); }

LNT_TEST(acq_time, 40000000) { run_time(tb); }

LNT_TEST(acq_load, 12000000) { run_load(tb); }

}  // namespace lnt_tb
