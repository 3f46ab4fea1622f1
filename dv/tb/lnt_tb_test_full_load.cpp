// Full load of targets 1 and 2, the record FIFO's peak register, and the partial-sum loss path
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr double kSignalCn0 = 60.0;
constexpr unsigned kSatellites = 4;

// Measurement epochs 39,994 to 39,996 samples apart, so 1 ms
constexpr unsigned kEpochSpacingMin = 39994;
constexpr unsigned kEpochSpacingMax = 39996;

// Channels start a quarter epoch after a code epoch edge, 37 samples apart
constexpr uint64_t kStartAfterEdge = 10000;
constexpr uint64_t kStartStagger = 37;

// Flags this close to a start or a dump could fall on either side of it
constexpr uint64_t kEdgeGuard = 3;

// Memory stalls of 1 to 800 cycles on AW, W and B, at least 100 cycles apart
constexpr unsigned kStallMeanGap = 1500;
constexpr unsigned kStallMaxSpan = 800;
constexpr unsigned kStallMinGap = 100;

// A B1C search over plus or minus 50 kHz at 500 Hz takes about 1.29 s, so it
// is still running when the run ends
constexpr unsigned kSearchBins = 201;
constexpr uint32_t kSearchStep = LNT_ACQ_DOPP_STEP_MAX_COH0;
constexpr unsigned kSearchTag = 0x5E;

// Loss counters of target 1, FIFO_OVERFLOW to DMA_RESP_ERR, and ACQ_REFUSED
constexpr unsigned kLossCounters[] = {
    LNT_CNT_FIFO_OVERFLOW, LNT_CNT_SAMPLE_GAP,     LNT_CNT_CHIP_UNDERRUN,    LNT_CNT_PSUM_OVERFLOW,
    LNT_CNT_DUMPQ_OVERFLOW, LNT_CNT_LATE_UPDATE,   LNT_CNT_STALE_DROP,       LNT_CNT_MEAS_OVERRUN,
    LNT_CNT_RECFIFO_OVERFLOW, LNT_CNT_MEAS_RING_FULL, LNT_CNT_SYM_RING_FULL, LNT_CNT_DMA_RESP_ERR,
    LNT_CNT_ACQ_REFUSED};

// A strong signal and starts from the signal's carrier phase, a few hertz
// and a few hundredths of a tick off, so the carrier is phase-locked from the
// first epoch and short dwells declare lock. The subcarrier states get dwells
// long enough that no channel can fall back inside the measured window:
// SC_ENABLE lasts up to SEQ_DWELL_SC + SEQ_LOSS_COUNT = 50 epochs, and a
// channel in AMBIGUITY or COHERENT falls back only after SEQ_LOSS_COUNT
// epochs without SC_LOCKED.
constexpr double kHandoffDopplerHz = 5.0;
constexpr double kHandoffCodeTicks = 0.05;
constexpr unsigned kNhPeriod = 20;

// A run: the pull-in and lock dwells, the epochs allowed from the start for
// every channel to close its subcarrier branch, then the measured window
struct FullLoadRun {
  unsigned dwell_pullin = 4;
  unsigned dwell_pll = 2;
  unsigned lock_epochs = 30;
  unsigned window_epochs = 20;
  // A window of 20 epochs holds one B1I bit edge of every channel
  bool require_symbols = true;
  const char *name = "full_load";
};

SequencerPlan full_load_plan(const FullLoadRun &run) {
  SequencerPlan plan;
  plan.dwell_pullin = run.dwell_pullin;
  plan.dwell_pll = run.dwell_pll;
  plan.loss_count = 40;
  plan.pll_lock_thr = 13107;  // 0.4
  plan.lock_filter = 2;
  plan.dwell_sc = 10;
  plan.ambig_epochs = 10;
  plan.fallback_dwell = 1000;
  plan.retry_limit = 0x302;
  return plan;
}

// Loss paths. A hold of the integration output over three dumps of 24
// channels overfills the 32-entry dump queue. A hold of the symbol output
// lasts until partial sums are lost, at most kSymbolHoldEpochs. The first
// symbol completes within an epoch of the hold's start and the loss follows
// about an epoch later, so four epochs without a loss fail the test.
constexpr uint64_t kIntgHoldSamples = 120000;
constexpr uint64_t kSymbolHoldEpochs = 4;
constexpr size_t kSubsetSearchLimit = 14;
constexpr unsigned kSymbolEpochs = 10;

lnt::SatelliteParams aligned_satellite(lnt::Rng &rng, double epoch_phase_ticks) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = kSignalCn0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 3000.0;
  satellite.start_tick =
      double(rng.below(lnt::kEpochsPerFrame)) * lnt::kTicksPerEpoch + epoch_phase_ticks;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

// Epoch edges of a satellite's code in (from, until]
std::vector<uint64_t> epoch_edges(LoopHarness &h, unsigned satellite, uint64_t from,
                                  uint64_t until) {
  std::vector<uint64_t> edges;
  uint64_t n = from + 1;
  while (true) {
    n = next_epoch_edge(h, satellite, n);
    if (n > until) break;
    edges.push_back(n);
    ++n;
  }
  return edges;
}

size_t count_in(const std::vector<uint64_t> &values, uint64_t from, uint64_t until) {
  size_t count = 0;
  for (const uint64_t v : values) count += (v > from && v <= until) ? 1 : 0;
  return count;
}

bool near_any(const std::vector<uint64_t> &values, uint64_t at) {
  for (const uint64_t v : values) {
    if (v + kEdgeGuard >= at && v <= at + kEdgeGuard) return true;
  }
  return false;
}

std::string counter_list(LoopHarness &h, const unsigned *counters, size_t count, bool &all_zero) {
  std::string text;
  all_zero = true;
  for (size_t k = 0; k < count; ++k) {
    const uint32_t value = h.counter(counters[k]);
    if (value != 0) all_zero = false;
    text += (k ? " " : "") + std::to_string(counters[k]) + "=" + std::to_string(value);
  }
  return text;
}

void push_search(LoopHarness &h, Bench &tb) {
  h.write(LNT_ACQ_CENTER, 0);
  h.write(LNT_ACQ_CODE, 1u | LNT_ACQ_CODE_BOC);
  h.write(LNT_ACQ_DOPP_START, uint32_t(-int64_t(kSearchBins / 2) * int64_t(kSearchStep)));
  h.write(LNT_ACQ_DOPP_STEP, kSearchStep);
  h.write(LNT_ACQ_GRID, kSearchBins << LNT_ACQ_GRID_BINS_SHIFT);
  h.write(LNT_ACQ_TAG, kSearchTag);
  const uint8_t resp = tb.raw_write(LNT_ACQ_PUSH, LNT_ACQ_PUSH_GO);
  if (resp != kRespOkay) {
    error("ACQ_PUSH of the background search answered BRESP %u", resp);
    tb.regs.count_refused();
  }
}

const char *state_name(unsigned state) {
  static const char *const names[] = {"IDLE",      "HANDOFF",  "PULL_IN",  "PLL_LOCK", "SC_ENABLE",
                                      "AMBIGUITY", "COHERENT", "FALLBACK", "REACQ"};
  return state < 9 ? names[state] : "?";
}

bool subcarrier_closed(unsigned state) {
  return state == LNT_STATE_SC_ENABLE || state == LNT_STATE_AMBIGUITY ||
         state == LNT_STATE_COHERENT;
}

// Sequencer states of all channels; false once a channel has left tracking
bool poll_states(LoopHarness &h, std::array<unsigned, kLoopChannels> &states, bool in_window) {
  bool ok = true;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = h.seq_state(c);
    const unsigned state = value & LNT_SEQ_CH_STATE_STATE_MASK;
    if (state != states[c]) {
      note("channel %u enters %s at sample %" PRIu64 " (SEQ_CH_STATE 0x%08x)", c,
           state_name(state), h.last_index(), value);
      states[c] = state;
    }
    if (state == LNT_STATE_REACQ || state == LNT_STATE_IDLE || state == LNT_STATE_FALLBACK) {
      error("channel %u left joint tracking: SEQ_CH_STATE 0x%08x", c, value);
      ok = false;
    } else if (in_window && !subcarrier_closed(state)) {
      error("channel %u in %s inside the measured window", c, state_name(state));
      ok = false;
    }
  }
  return ok;
}

// A satellite two epochs before a random B1I bit edge of the frame, plus a
// common code epoch phase, so every channel dumps in the same round, the
// channels can start in the last epoch of a bit, and all complete their
// first B1I symbol at the same dump
lnt::SatelliteParams bit_aligned_satellite(lnt::Rng &rng, double epoch_phase_ticks) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = kSignalCn0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 3000.0;
  const unsigned bits = lnt::kEpochsPerFrame / kNhPeriod;
  satellite.start_tick =
      double(rng.below(bits) * kNhPeriod + kNhPeriod - 2) * lnt::kTicksPerEpoch +
      epoch_phase_ticks;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

// Targets 1 and 2: 24 joint channels in closed loop brought to the subcarrier
// states, then a measured window beside a search and memory stalls
void run_full_load(Bench &tb, const FullLoadRun &run) {
  LoopHarness h(tb);
  std::vector<uint64_t> flags;
  auto inner = tb.on_deliver;
  tb.on_deliver = [&flags, inner](const Delivered &delivered) {
    inner(delivered);
    if (delivered.epoch) flags.push_back(delivered.index);
  };

  // Symbol records by channel and kind, as they leave ring 1
  uint64_t window_from = ~uint64_t(0);
  uint64_t window_until = ~uint64_t(0);
  std::array<std::array<unsigned, 2>, kLoopChannels> window_symbols{};
  h.on_record = [&](const RingRecord &ring_record) {
    if (lnt::parse_header(ring_record.words.at(0)).type != lnt::kRecordSymbol) return;
    lnt::SymbolRecord symbol;
    std::string why;
    if (!lnt::parse_record(ring_record.words, symbol, why)) return;
    const uint64_t at = h.last_index();
    if (at >= window_from && at <= window_until && symbol.header.channel < kLoopChannels) {
      ++window_symbols[symbol.header.channel][symbol.kind & 1u];
    }
  };

  const double phase = tb.rng.uniform() * lnt::kTicksPerEpoch;
  std::vector<lnt::SatelliteParams> params;
  for (unsigned k = 0; k < kSatellites; ++k) params.push_back(bit_aligned_satellite(tb.rng, phase));
  h.start_signal(params, kEpochSpacingMin, kEpochSpacingMax);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < kSatellites; ++k) h.load_satellite(k);
  write_mode_profiles(h, lnt::kModeJoint, 8, 4, 2);
  const SequencerPlan plan = full_load_plan(run);
  h.write_sequencer(plan);

  tb.axi.aw_stall = StallConfig{kStallMeanGap, kStallMaxSpan, 0, kStallMinGap};
  tb.axi.w_stall = StallConfig{kStallMeanGap, kStallMaxSpan, 0, kStallMinGap};
  tb.axi.b_stall = StallConfig{kStallMeanGap, kStallMaxSpan, 0, kStallMinGap};
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);
  push_search(h, tb);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN);

  // The channels start in the last epoch of a B1I bit, so their first whole
  // symbol opens at the next edge. A run without symbols starts at once.
  uint64_t edge0 = next_epoch_edge(h, 0, h.last_index() + 6000);
  while (run.require_symbols &&
         unsigned(std::floor(h.truth_ticks(0, edge0 + 1) / lnt::kTicksPerEpoch)) % kNhPeriod !=
             kNhPeriod - 1) {
    edge0 = next_epoch_edge(h, 0, edge0 + 1);
  }
  const uint64_t s0 = edge0 + kStartAfterEdge;
  std::array<uint64_t, kLoopChannels> starts{};
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeJoint;
    setup.satellite = c % kSatellites;
    setup.sym = true;
    setup.dump_rec = true;
    setup.tag = 0xA0 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    setup.profile_coherent = kCoherentProfile;
    h.configure(c, setup);
    // The staging epoch equals the signal's, so both phases are 0
    h.set_sec_phase(c, true, 0);
    h.set_nh_phase(c, true, 0);
    h.watch_phases(c);
    starts[c] = s0 + kStartStagger * c;
    const double doppler = (2.0 * tb.rng.uniform() - 1.0) * kHandoffDopplerHz;
    const double code = (2.0 * tb.rng.uniform() - 1.0) * kHandoffCodeTicks;
    lnt::Staging staging = h.handoff(setup.satellite, setup.mode, starts[c], doppler, code);
    const lnt::Staging truth = h.truth(setup.satellite, setup.mode, starts[c]);
    staging.b1c_phase = truth.b1c_phase;
    staging.b1i_phase = truth.b1i_phase;
    h.start(c, staging);
  }
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t status = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & LNT_NCO_STATUS_RUN_MASK;
    if (status == 0) error("channel %u is stopped after its GO", c);
  }

  // Every channel to a state with the subcarrier branch closed
  std::array<unsigned, kLoopChannels> states{};
  const uint64_t lock_limit = s0 + uint64_t(run.lock_epochs) * kEpochSampleCount;
  bool closed = false;
  while (!closed && h.last_index() < lock_limit) {
    h.wait_samples(kEpochSampleCount / 4);
    if (!poll_states(h, states, false)) break;
    closed = std::all_of(states.begin(), states.end(), subcarrier_closed);
  }
  if (!closed) {
    h.finish({});
    tb.on_deliver = inner;
    fail_now("%s: not every channel closed its subcarrier branch within %u epochs of the start",
             run.name, run.lock_epochs);
  }
  const uint64_t closed_at = h.last_index();
  note("%s: all 24 channels in a subcarrier state %.2f epochs after the first start", run.name,
       double(closed_at - s0) / kEpochSampleCount);

  // The measured window runs from the next edge plus a quarter epoch to half
  // an epoch past its last edge, so it begins and ends between dumps
  const uint32_t peak_lock = h.read(LNT_DMA_FIFO_PEAK) & LNT_DMA_FIFO_PEAK_MASK;
  uint64_t edge = next_epoch_edge(h, 0, h.last_index() + 1);
  window_from = edge + kEpochSampleCount / 4;
  h.wait_samples(window_from - h.last_index());
  h.write(LNT_DMA_FIFO_PEAK, 0);
  for (unsigned k = 0; k < run.window_epochs; ++k) edge = next_epoch_edge(h, 0, edge + 1);
  const uint64_t end = edge + kEpochSampleCount / 2;
  while (h.last_index() < end) {
    h.wait_samples(std::min<uint64_t>(end - h.last_index(), kEpochSampleCount / 4));
    poll_states(h, states, true);
  }
  window_until = h.last_index();
  const uint32_t peak = h.read(LNT_DMA_FIFO_PEAK) & LNT_DMA_FIFO_PEAK_MASK;

  // Target 1: no loss counter moved from reset to the end of the window
  bool all_zero = true;
  const std::string counters = counter_list(h, kLossCounters, std::size(kLossCounters), all_zero);
  if (!all_zero) error("loss counters after the run: %s, expected all 0", counters.c_str());
  const uint32_t search = h.read(LNT_ACQ_STATUS);
  const bool busy = (search & LNT_ACQ_STATUS_BUSY) != 0;
  const unsigned results = (search >> LNT_ACQ_STATUS_RESULTS_SHIFT) & LNT_ACQ_STATUS_RESULTS_MASK;
  if (!busy || results != 0) {
    error("ACQ_STATUS 0x%08x at the end of the window: the %u-bin B1C search should still run",
          search, kSearchBins);
  }
  std::array<unsigned, 9> in_state{};
  for (unsigned c = 0; c < kLoopChannels; ++c) ++in_state[states[c] < 9 ? states[c] : 0];
  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (peak > LNT_DMA_RECFIFO_WORDS || peak_lock > LNT_DMA_RECFIFO_WORDS) {
    error("DMA_FIFO_PEAK reads %u in the window and %u before it, beyond the %u-word FIFO", peak,
          peak_lock, LNT_DMA_RECFIFO_WORDS);
  }
  if (peak == 0) error("DMA_FIFO_PEAK reads 0 after a window full of records");

  // Symbols of both kinds in the window. B1C data symbols are formed in mode
  // 4 only, so a window of joint channels holds B1I symbols alone.
  unsigned b1i_symbols = 0;
  unsigned b1c_symbols = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (run.require_symbols && window_symbols[c][LNT_REC_SYM_KIND_B1I] == 0) {
      error("channel %u: no B1I symbol record in the measured window", c);
    }
    b1i_symbols += window_symbols[c][LNT_REC_SYM_KIND_B1I];
    b1c_symbols += window_symbols[c][LNT_REC_SYM_KIND_B1C];
  }
  if (b1c_symbols != 0) error("%u B1C data symbol records from joint channels", b1c_symbols);

  const uint64_t stop_index = h.last_index();
  h.finish({});
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  if (tb.axi.stalled_cycles() == 0) error("stimulus: the memory never stalled");

  // Target 2: every record the plan implies matched the model bit for bit
  uint64_t dumps = 0;
  uint64_t meas = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const unsigned satellite = c % kSatellites;
    const std::vector<uint64_t> own = epoch_edges(h, satellite, starts[c], stop_index);
    if (near_any(flags, starts[c]) || near_any(own, starts[c])) {
      note("channel %u: an edge or an epoch flag lies within %" PRIu64 " samples of the start", c,
           kEdgeGuard);
    }
    if (own.size() < run.window_epochs + 2) {
      error("stimulus: channel %u has %zu code epoch edges in its run", c, own.size());
      continue;
    }
    // Latches after the second last dump may be cut by the stop, and the
    // replay leaves them out
    const uint64_t checked_until = own[own.size() - 2];
    const size_t expected_meas = count_in(flags, starts[c], checked_until);
    const bool fuzzy = near_any(flags, starts[c]) || near_any(flags, checked_until);
    const uint64_t seen_meas = h.replay.matched_meas(c);
    const uint64_t seen_dumps = h.replay.matched_dumps(c);
    if (seen_dumps != own.size()) {
      error("channel %u: %" PRIu64 " dump records matched, the code gives %zu epochs", c,
            seen_dumps, own.size());
    }
    if (seen_meas != expected_meas && !(fuzzy && seen_meas + 1 >= expected_meas &&
                                        seen_meas <= expected_meas + 1)) {
      error("channel %u: %" PRIu64 " measurement records matched, %zu epoch flags in its run", c,
            seen_meas, expected_meas);
    }
    dumps += seen_dumps;
    meas += seen_meas;
  }

  const StallStats &aw = tb.axi.aw_stats();
  const StallStats &w = tb.axi.w_stats();
  const StallStats &b = tb.axi.b_stats();
  const uint64_t longest = std::max({aw.longest, w.longest, b.longest});
  if (longest > kStallMaxSpan) error("a stall of %" PRIu64 " cycles, the target allows 800", longest);
  if (aw.spans == 0 || w.spans == 0 || b.spans == 0) error("stimulus: a channel never stalled");
  tb.on_deliver = inner;
  h.on_record = nullptr;
  note("%s states at the end of the window: %u COHERENT, %u AMBIGUITY, %u SC_ENABLE", run.name,
       in_state[LNT_STATE_COHERENT], in_state[LNT_STATE_AMBIGUITY], in_state[LNT_STATE_SC_ENABLE]);
  if (in_state[LNT_STATE_COHERENT] != kLoopChannels) {
    note("%s: %u of 24 channels reached COHERENT; the others held the subcarrier branch closed "
         "in SC_ENABLE or AMBIGUITY through the window",
         run.name, in_state[LNT_STATE_COHERENT]);
  }
  note("%s summary: window of %.2f ms with all 24 channels in subcarrier states (%.2f epochs "
       "after the first start); %" PRIu64 " measurement, %" PRIu64 " dump and %" PRIu64
       " symbol records matched over the run, %u B1I and %u B1C data symbol records in the "
       "window; record FIFO peak %u of %u words in the window (%u before it); stall spans AW %" PRIu64
       " W %" PRIu64 " B %" PRIu64 ", longest %" PRIu64 " cycles; LATE_UPDATE %u; counters %s; "
       "search %s",
       run.name, double(window_until - window_from) / kEpochSampleCount,
       double(closed_at - s0) / kEpochSampleCount, meas, dumps, h.replay.matched_symbols(),
       b1i_symbols, b1c_symbols, peak, LNT_DMA_RECFIFO_WORDS, peak_lock, aw.spans, w.spans,
       b.spans, longest, late, counters.c_str(), busy ? "busy" : "not busy");
}

// Loss paths: the model's partial sums, closing integrations and symbols of
// one channel, and the records as they came
struct LossChannel {
  std::vector<lnt::PartialSum> psums;
  std::vector<lnt::Integration> closes;
  std::vector<lnt::Symbol> symbols;
  std::vector<lnt::DumpRecord> records;
  std::vector<lnt::SymbolRecord> symbol_records;
  std::vector<const lnt::PartialSum *> lost;
};

struct Window {
  uint64_t from = 0;
  uint64_t until = 0;
  bool holds(uint64_t sample) const { return sample >= from && sample <= until; }
};

struct LossTally {
  uint64_t lost = 0;
  uint64_t dropped = 0;
  uint64_t lost_records = 0;
  uint64_t merged = 0;
  uint64_t matched = 0;
  uint64_t symbols_matched = 0;
  uint64_t symbols_abandoned = 0;
};

void add_psum(lnt::CorrelatorSums &re, lnt::CorrelatorSums &im, const lnt::PartialSum &p) {
  for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
    re[k] = int32_t(uint32_t(re[k]) + uint32_t(p.re[k]));
    im[k] = int32_t(uint32_t(im[k]) + uint32_t(p.im[k]));
  }
}

// Sums of psums[from..to] without the ones marked lost
bool sums_match(const std::vector<lnt::PartialSum> &psums, size_t from, size_t to,
                const std::vector<bool> &lost, const lnt::DumpRecord &record) {
  lnt::CorrelatorSums re{};
  lnt::CorrelatorSums im{};
  for (size_t k = from; k <= to; ++k) {
    if (!lost[k - from]) add_psum(re, im, psums[k]);
  }
  return re == record.re && im == record.im;
}

// The partial sums a LOST record misses: a run first, then any subset of a
// short span. The closing sum itself arrived.
bool find_lost(const std::vector<lnt::PartialSum> &psums, size_t from, size_t to,
               const lnt::DumpRecord &record, std::vector<bool> &lost) {
  const size_t span = to - from + 1;
  for (size_t a = 0; a + 1 < span; ++a) {
    for (size_t b = a; b + 1 < span; ++b) {
      lost.assign(span, false);
      for (size_t k = a; k <= b; ++k) lost[k] = true;
      if (sums_match(psums, from, to, lost, record)) return true;
    }
  }
  if (span - 1 > kSubsetSearchLimit) return false;
  for (uint32_t mask = 1; mask < (1u << (span - 1)); ++mask) {
    lost.assign(span, false);
    for (size_t k = 0; k + 1 < span; ++k) lost[k] = (mask >> k) & 1u;
    if (sums_match(psums, from, to, lost, record)) return true;
  }
  return false;
}

// Walks one channel's dump records against its partial sums. A record closes
// at the partial sum of its model integration. Integrations that closed in
// the integration hold and have no record were dropped at the dump queue.
// Anything else missing between two records must be lost partial sums of a
// LOST record, and they must lie in the symbol hold.
void match_loss_channel(unsigned channel, LossChannel &lc, const Window &drop_window,
                        const Window &loss_window, LossTally &tally) {
  size_t next = 0;
  size_t close_index = 0;
  for (const lnt::DumpRecord &record : lc.records) {
    size_t c = close_index;
    while (c < lc.closes.size() && lc.closes[c].epoch != record.header.epoch) ++c;
    if (c == lc.closes.size()) {
      error("channel %u: %s closes at no model dump", channel, lnt::describe(record).c_str());
      return;
    }
    const lnt::Integration &close = lc.closes[c];
    size_t k = next;
    while (k < lc.psums.size() && !(lc.psums[k].last && lc.psums[k].sample == close.sample)) ++k;
    if (k == lc.psums.size()) {
      error("channel %u: no closing partial sum at sample %" PRIu64, channel, close.sample);
      return;
    }
    for (size_t j = next; j < k; ++j) {
      if (lc.psums[j].last && drop_window.holds(lc.psums[j].sample)) {
        ++tally.dropped;
        next = j + 1;
      }
    }

    std::vector<bool> lost(k - next + 1, false);
    bool found = sums_match(lc.psums, next, k, lost, record);
    if (!found && record.lost) found = find_lost(lc.psums, next, k, record, lost);
    size_t lost_count = 0;
    bool merged = false;
    for (size_t j = 0; j < lost.size(); ++j) {
      if (!lost[j]) continue;
      ++lost_count;
      merged = merged || lc.psums[next + j].last;
      lc.lost.push_back(&lc.psums[next + j]);
      const uint64_t at = lc.psums[next + j].sample;
      if (!loss_window.holds(at)) {
        error("channel %u: partial sum of sample %" PRIu64 " lost outside the symbol hold", channel,
              at);
      }
    }
    for (size_t j = next; j < k; ++j) {
      if (lc.psums[j].last && !lost[j - next]) {
        error("channel %u: the integration closed at sample %" PRIu64 " has no dump record",
              channel, lc.psums[j].sample);
      }
    }
    if (!found) {
      error("channel %u: %s does not match the model's partial sums %zu to %zu with any loss",
            channel, lnt::describe(record).c_str(), next, k);
    } else if (record.lost != (lost_count != 0)) {
      error("channel %u: %s has LOST %d, but %zu of its partial sums are missing", channel,
            lnt::describe(record).c_str(), record.lost, lost_count);
    } else {
      // The words are those of the partial sum that finally closes it. N is
      // checked where no integration merged into it.
      lnt::DumpRecord expected = lnt::expected_dump(close);
      expected.re = record.re;
      expected.im = record.im;
      expected.lost = record.lost;
      if (merged) expected.epochs = record.epochs;
      const std::string diff = lnt::compare_records(expected, record);
      if (!diff.empty()) {
        error("channel %u: %s differs from the model, expected/seen:%s", channel,
              lnt::describe(record).c_str(), diff.c_str());
      } else {
        ++tally.matched;
      }
      if (merged) {
        note("channel %u: %s runs on over a lost closing sum, %zu sums lost, N reads %u", channel,
             lnt::describe(record).c_str(), lost_count, record.epochs);
      }
    }
    tally.lost += lost_count;
    tally.lost_records += record.lost ? 1 : 0;
    tally.merged += merged ? 1 : 0;
    next = k + 1;
    close_index = c + 1;
  }
}

// A symbol is written when every partial sum of its ten epochs arrived, and a
// lost one abandons it. Symbols the stop may have cut are not required.
void match_loss_symbols(unsigned channel, const LossChannel &lc, uint64_t required_until,
                        LossTally &tally) {
  std::vector<bool> seen(lc.symbol_records.size(), false);
  for (const lnt::Symbol &symbol : lc.symbols) {
    if (!symbol.sym_en) continue;
    bool abandoned = false;
    for (const lnt::PartialSum *p : lc.lost) {
      const unsigned back = (symbol.epoch + lnt::kEpochsPerFrame - p->epoch) % lnt::kEpochsPerFrame;
      if (p->sample <= symbol.sample && back >= 1 && back <= kSymbolEpochs) abandoned = true;
    }
    size_t found = lc.symbol_records.size();
    for (size_t k = 0; k < lc.symbol_records.size(); ++k) {
      const lnt::SymbolRecord &r = lc.symbol_records[k];
      if (!seen[k] && r.header.epoch == symbol.epoch && r.kind == symbol.kind) found = k;
    }
    if (abandoned) {
      ++tally.symbols_abandoned;
      if (found != lc.symbol_records.size()) {
        error("channel %u: symbol record of epoch %u, but a partial sum of it was lost", channel,
              symbol.epoch);
        seen[found] = true;
      }
      continue;
    }
    if (found == lc.symbol_records.size()) {
      if (symbol.sample <= required_until) {
        error("channel %u: no symbol record for the symbol of epoch %u (sample %" PRIu64 ")",
              channel, symbol.epoch, symbol.sample);
      }
      continue;
    }
    seen[found] = true;
    const std::string diff =
        lnt::compare_records(lnt::expected_symbol(symbol), lc.symbol_records[found]);
    if (!diff.empty()) {
      error("channel %u: symbol record of epoch %u differs, expected/seen:%s", channel,
            symbol.epoch, diff.c_str());
    } else {
      ++tally.symbols_matched;
    }
  }
  for (size_t k = 0; k < seen.size(); ++k) {
    if (!seen[k]) {
      error("channel %u: symbol record of epoch %u matches no model symbol", channel,
            lc.symbol_records[k].header.epoch);
    }
  }
}

// lnt_dump held back at its two outputs: first the integrations, then the
// symbols until partial sums are lost
void run_psum_loss(Bench &tb) {
  LoopHarness h(tb);
  std::array<LossChannel, kLoopChannels> channels;
  h.own_dump_records = true;
  h.on_record = [&channels](const RingRecord &ring_record) {
    const unsigned type = lnt::parse_header(ring_record.words.at(0)).type;
    std::string why;
    if (type == lnt::kRecordDump) {
      lnt::DumpRecord record;
      if (!lnt::parse_record(ring_record.words, record, why) ||
          record.header.channel >= kLoopChannels) {
        error("ring %u offset %u: a bad dump record %s", ring_record.ring, ring_record.offset,
              why.c_str());
        return;
      }
      channels[record.header.channel].records.push_back(record);
    } else if (type == lnt::kRecordSymbol) {
      lnt::SymbolRecord record;
      if (!lnt::parse_record(ring_record.words, record, why) ||
          record.header.channel >= kLoopChannels) {
        error("ring %u offset %u: a bad symbol record %s", ring_record.ring, ring_record.offset,
              why.c_str());
        return;
      }
      channels[record.header.channel].symbol_records.push_back(record);
    }
  };
  h.replay.model().set_record_partial_sums(true);
  h.replay.on_outputs = [&channels](lnt::Track &model) {
    for (const lnt::PartialSum &p : model.partial_sums()) {
      if (p.wipe.nh_valid || p.wipe.sec_valid) fail_now("testbench: a partial sum with a wipe-off");
      channels[p.channel].psums.push_back(p);
    }
    for (const lnt::Integration &intg : model.integrations()) {
      channels[intg.channel].closes.push_back(intg);
    }
    for (const lnt::Symbol &symbol : model.symbols()) channels[symbol.channel].symbols.push_back(symbol);
  };

  // Mode 4 data symbols span the 10 epochs of a B1C primary period, so no
  // symbol, and with it no stall of lnt_dump, comes earlier than 10 epochs
  // after the start. The signal starts 7.8 epochs into a period, so the
  // period's last epoch begins 1.2 epochs in, just after the set-up writes,
  // the channels start in it and their first symbol opens at the next edge.
  lnt::Rng &rng = tb.rng;
  lnt::SatelliteParams satellite = aligned_satellite(rng, 0.3 * lnt::kTicksPerEpoch);
  satellite.start_tick = std::floor(satellite.start_tick / lnt::kB1cTicks) * lnt::kB1cTicks +
                         7.8 * lnt::kTicksPerEpoch;
  h.start_signal({satellite}, kEpochSpacingMin, kEpochSpacingMax);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000400000ull, 4096, 0};
  plan.rings[1] = RingPlan{true, 0x0000800000ull, 8192, 0};
  h.setup_dma(plan);
  h.enable_measurements(true);

  // Channels on their staged words with N = 1 and no phase valid, so every
  // integration is two plain partial sums
  h.manual = true;
  uint64_t edge = next_epoch_edge(h, 0, h.last_index() + 1);
  while (unsigned(std::floor(h.truth_ticks(0, edge + 1) / lnt::kTicksPerEpoch)) % kSymbolEpochs != 9) {
    edge = next_epoch_edge(h, 0, edge + 1);
  }
  const uint64_t s0 = edge + kStartAfterEdge;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cDataPilot;
    setup.sym = true;
    setup.tag = 0x60 + c;
    h.configure(c, setup);
    h.watch_phases(c);
    h.start(c, h.truth(0, setup.mode, s0 + kStartStagger * c));
  }
  std::vector<uint64_t> edges{s0};
  for (unsigned k = 1; k <= 16; ++k) edges.push_back(next_epoch_edge(h, 0, edges.back() + 1));
  const uint64_t quarter = kEpochSampleCount / 4;

  // Integration hold over the dumps at edges 3, 4 and 5
  h.wait_samples(edges[2] + quarter - h.last_index());
  Window drop_window{h.last_index(), 0};
  tb.hold_integrations = true;
  h.wait_samples(kIntgHoldSamples);
  const uint32_t level = h.read(LNT_DUMP_QUEUE_LEVEL) & LNT_DUMP_QUEUE_LEVEL_MASK;
  drop_window.until = h.last_index() + 100;
  tb.hold_integrations = false;
  if (level != LNT_DUMP_QUEUE_DEPTH) {
    error("DUMP_QUEUE_LEVEL reads %u at the end of the hold, expected the full %u", level,
          LNT_DUMP_QUEUE_DEPTH);
  }
  h.wait_samples(edges[6] + quarter - h.last_index());
  const uint32_t after = h.read(LNT_DUMP_QUEUE_LEVEL) & LNT_DUMP_QUEUE_LEVEL_MASK;
  if (after != 0) error("DUMP_QUEUE_LEVEL reads %u a quarter epoch after a dump", after);
  const uint32_t dumpq = h.counter(LNT_CNT_DUMPQ_OVERFLOW);
  const uint32_t lost_early = h.counter(LNT_CNT_PSUM_OVERFLOW);

  // Symbol hold from before the first symbol completes at edge 11 until
  // partial sums are lost, and then to a quarter epoch past the next edge
  h.wait_samples(edges[10] + quarter - h.last_index());
  Window loss_window{h.last_index(), 0};
  tb.hold_symbols = true;
  uint64_t held = 0;
  while (h.counter(LNT_CNT_PSUM_OVERFLOW) == lost_early && held < kSymbolHoldEpochs) {
    h.wait_samples(quarter);
    held = (h.last_index() - loss_window.from) / kEpochSampleCount;
  }
  const uint64_t release = next_epoch_edge(h, 0, h.last_index()) + quarter;
  h.wait_samples(release - h.last_index());
  loss_window.until = h.last_index() + 100;
  tb.hold_symbols = false;
  note("symbol output held from sample %" PRIu64 " to %" PRIu64, loss_window.from,
       loss_window.until);

  // The LOST records close at the first dump after the release
  h.wait_samples(2 * kEpochSampleCount);

  bool all_zero = true;
  const unsigned others[] = {LNT_CNT_FIFO_OVERFLOW,    LNT_CNT_SAMPLE_GAP,     LNT_CNT_CHIP_UNDERRUN,
                             LNT_CNT_LATE_UPDATE,      LNT_CNT_STALE_DROP,     LNT_CNT_MEAS_OVERRUN,
                             LNT_CNT_RECFIFO_OVERFLOW, LNT_CNT_MEAS_RING_FULL, LNT_CNT_SYM_RING_FULL,
                             LNT_CNT_DMA_RESP_ERR,     LNT_CNT_ACQ_REFUSED};
  const std::string counters = counter_list(h, others, std::size(others), all_zero);
  if (!all_zero) error("counters besides the two losses: %s, expected all 0", counters.c_str());
  const uint32_t overflow = h.counter(LNT_CNT_PSUM_OVERFLOW);
  const uint32_t dumpq_end = h.counter(LNT_CNT_DUMPQ_OVERFLOW);
  const uint32_t irq = h.read(LNT_IRQ_STATUS);
  const uint32_t loss_bits = LNT_IRQ_COUNTER(LNT_CNT_PSUM_OVERFLOW) | LNT_IRQ_COUNTER(LNT_CNT_DUMPQ_OVERFLOW);
  if ((irq & loss_bits) != loss_bits) error("IRQ_STATUS 0x%08x without bits 3 and 4", irq);
  const uint64_t required_until = h.last_index() - 2 * kEpochSampleCount;

  h.finish({LNT_CNT_PSUM_OVERFLOW, LNT_CNT_DUMPQ_OVERFLOW});
  LossTally tally;
  uint64_t closed_in_hold = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    for (const lnt::Integration &intg : channels[c].closes) {
      closed_in_hold += drop_window.holds(intg.sample) ? 1 : 0;
    }
    match_loss_channel(c, channels[c], drop_window, loss_window, tally);
    match_loss_symbols(c, channels[c], required_until, tally);
  }

  // The dump queue takes 32 integrations and drops the rest of the hold
  const uint64_t expected_drops =
      closed_in_hold > LNT_DUMP_QUEUE_DEPTH ? closed_in_hold - LNT_DUMP_QUEUE_DEPTH : 0;
  if (dumpq != expected_drops || dumpq_end != dumpq || tally.dropped != dumpq) {
    error("DUMPQ_OVERFLOW reads %u after the hold and %u at the end, %" PRIu64
          " integrations have no record, and %" PRIu64 " of the %" PRIu64
          " closed in the hold cannot fit the queue",
          dumpq, dumpq_end, tally.dropped, expected_drops, closed_in_hold);
  }
  if (lost_early != 0) error("PSUM_OVERFLOW reads %u after the integration hold", lost_early);
  if (tally.lost != overflow) {
    error("PSUM_OVERFLOW reads %u, but %" PRIu64 " partial sums are missing from the records",
          overflow, tally.lost);
  }
  if (overflow == 0) error("no partial sum was lost while the symbol output was held");
  if (tally.merged == 0) error("no integration ran on over a lost closing partial sum");
  note("psum_loss summary: integration hold dropped %" PRIu64 " of %" PRIu64
       " integrations (DUMPQ_OVERFLOW %u, DUMP_QUEUE_LEVEL %u); symbol hold of %.1f ms lost %" PRIu64
       " partial sums (PSUM_OVERFLOW %u) in %" PRIu64 " LOST records, %" PRIu64
       " running on; %" PRIu64 " dump records and %" PRIu64 " symbols matched, %" PRIu64
       " symbols abandoned",
       tally.dropped, closed_in_hold, dumpq, level,
       double(loss_window.until - loss_window.from) / kEpochSampleCount, tally.lost, overflow,
       tally.lost_records, tally.merged, tally.matched, tally.symbols_matched,
       tally.symbols_abandoned);
}

// Record FIFO peak: channels on their staged words fill the FIFO while both
// AXI write channels are held, then the memory is released and drains it. The
// words written to the rings are the words the FIFO took, and the data reader
// holds at most its four-beat buffer of them while the write channel stalls.
constexpr unsigned kPeakChannels = 16;
constexpr uint32_t kPeakTarget = 400;
constexpr unsigned kPeakMaxEpochs = 4;
constexpr uint32_t kReaderWords = 4;
constexpr unsigned kPeakSettleCycles = 6000;

uint32_t read_peak(LoopHarness &h) {
  const uint32_t value = h.read(LNT_DMA_FIFO_PEAK);
  if (value & ~LNT_DMA_FIFO_PEAK_MASK) error("DMA_FIFO_PEAK 0x%08x has undefined bits set", value);
  return value;
}

void run_recfifo_peak(Bench &tb) {
  LoopHarness h(tb);
  h.start_signal({aligned_satellite(tb.rng, 0.3 * lnt::kTicksPerEpoch)}, kEpochSpacingMin,
                 kEpochSpacingMax);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000400000ull, 4096, 0};
  plan.rings[1] = RingPlan{true, 0x0000800000ull, 8192, 0};
  h.setup_dma(plan);
  h.enable_measurements(true);
  const uint32_t reset_value = read_peak(h);
  if (reset_value != 0) error("DMA_FIFO_PEAK reads %u after reset, expected 0", reset_value);

  // Both write channels held from before the first record
  const StallConfig hold{0, 0, 100, 0};
  tb.axi.aw_stall = hold;
  tb.axi.w_stall = hold;
  h.manual = true;
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < kPeakChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cPilot;
    setup.tag = 0x30 + c;
    h.configure(c, setup);
    h.start(c, h.truth(0, setup.mode, s0 + kStartStagger * c));
  }

  // The peak rises with the words taken and never falls while nothing drains
  uint32_t peak = read_peak(h);
  unsigned rises = 0;
  const uint64_t limit = s0 + kPeakMaxEpochs * kEpochSampleCount;
  while (peak < kPeakTarget && h.last_index() < limit) {
    h.wait_samples(kEpochSampleCount / 4);
    const uint32_t now = read_peak(h);
    if (now < peak) error("DMA_FIFO_PEAK fell from %u to %u without a write", peak, now);
    rises += now > peak ? 1 : 0;
    peak = now;
  }
  for (unsigned c = 0; c < kPeakChannels; ++c) h.stop(c);
  h.wait_cycles(kPeakSettleCycles);
  const uint32_t held = read_peak(h);
  if (tb.axi.beats_stored(0) + tb.axi.beats_stored(1) != 0) {
    error("stimulus: words reached memory while both write channels were held");
  }

  // A write while the FIFO holds words restarts the peak from that level
  h.write(LNT_DMA_FIFO_PEAK, tb.rng.next_u32());
  const uint32_t restarted = read_peak(h);

  // Released, the FIFO drains, the peak holds, and a write then clears it
  tb.axi.aw_stall = StallConfig{};
  tb.axi.w_stall = StallConfig{};
  h.wait_cycles(kPeakSettleCycles);
  const uint32_t after_drain = read_peak(h);
  h.write(LNT_DMA_FIFO_PEAK, 0);
  const uint32_t cleared = read_peak(h);
  const uint64_t words = tb.axi.beats_stored(0) + tb.axi.beats_stored(1);

  note("DMA_FIFO_PEAK: %u with the memory held (%u rises), %u after a write with %" PRIu64
       " words taken, %u after the drain, %u after a write on the empty FIFO",
       held, rises, restarted, words, after_drain, cleared);
  if (words < kPeakTarget || words > LNT_DMA_RECFIFO_WORDS) {
    error("stimulus: %" PRIu64 " words went through the FIFO, planned %u to %u", words, kPeakTarget,
          LNT_DMA_RECFIFO_WORDS);
  }
  if (rises < 2) error("DMA_FIFO_PEAK rose %u times while records came in", rises);
  if (held < peak) error("DMA_FIFO_PEAK fell from %u to %u after the stops", peak, held);
  if (held > words || held + kReaderWords < words) {
    error("DMA_FIFO_PEAK reads %u with the memory held, but the FIFO took %" PRIu64
          " words and the reader holds at most %u",
          held, words, kReaderWords);
  }
  if (restarted > held || restarted + kReaderWords < words) {
    error("DMA_FIFO_PEAK reads %u after a write with %" PRIu64
          " words in the FIFO or its reader, expected the level, not 0",
          restarted, words);
  }
  if (after_drain != restarted) {
    error("DMA_FIFO_PEAK reads %u after the drain, expected it to hold %u", after_drain, restarted);
  }
  if (cleared != 0) error("DMA_FIFO_PEAK reads %u after a write on the empty FIFO", cleared);

  h.finish({});
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  uint64_t dumps = 0;
  for (unsigned c = 0; c < kPeakChannels; ++c) dumps += h.replay.matched_dumps(c);
  if (dumps == 0) error("stimulus: no dump record matched the replay");
}

}  // namespace

LNT_TEST(full_load, 40000000) {
  FullLoadRun run;
  run_full_load(tb, run);
}

// The same run with the shortest dwells and a window of 2 epochs, which fits
// CI. A B1I symbol takes 20 epochs, so the window need not hold one.
LNT_TEST(full_load_ci, 12000000) {
  FullLoadRun run;
  run.dwell_pullin = 2;
  run.dwell_pll = 1;
  run.window_epochs = 2;
  run.require_symbols = false;
  run.name = "full_load_ci";
  run_full_load(tb, run);
}

LNT_TEST(psum_loss, 10000000) { run_psum_loss(tb); }

LNT_TEST(recfifo_peak, 4000000) { run_recfifo_peak(tb); }

}  // namespace lnt_tb
