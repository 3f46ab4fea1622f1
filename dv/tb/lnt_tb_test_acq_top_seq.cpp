// Top-level acquisition: ACQUIRE commands, reacquisition after an outage and the handoff checks
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>

#include "lnt_tb_test_acq_top.h"

namespace lnt_tb {

namespace {

constexpr double kTwoTo32 = 4294967296.0;
constexpr uint32_t kSnapshotSamples = kAcqCaptureSamples;
constexpr uint32_t kConfirmSamples = kAcqConfirmBins * 32768 / 10;
constexpr unsigned kPollCycles = 2000;
constexpr uint64_t kEpochsPerFrame = 18000;
constexpr uint64_t kEpochTicks = lnt::kTicksPerEpoch;
constexpr double kLockFreqLimitHz = 10.0;
constexpr double kLockCodeLimitTicks = 0.3;
constexpr double kOutageCn0 = -100.0;
// A mode 1 handoff can be up to about 500 Hz off (an NH transition within a
// coherent block widens the peak). With these profiles such a handoff often
// has not settled enough for the PLL to declare lock after a pull-in of 70
// epochs, whether it is the channel's first run or not.
constexpr uint32_t kReacqDwellPullin = 140;
constexpr uint32_t kReacqLossCount = 40;
constexpr unsigned kAcqQueueDepth = 4;
// acq_reacq_all_queue: a quick loss, and a PULL_IN longer than the 24
// reacquisitions (about 3.7 million cycles, or 9 epochs, each)
constexpr uint32_t kQueueLossCount = 3;
constexpr uint32_t kQueueDwellPullin = 1000;

uint32_t hz_word(double hz) { return uint32_t(int32_t(std::llround(hz * kTwoTo32 / lnt::kSampleRate))); }

double word_hz(double word) { return word * lnt::kSampleRate / kTwoTo32; }

int64_t q_recip(uint32_t word, uint32_t recip) {
  return (int64_t(int32_t(word)) * int64_t(recip) + (int64_t(1) << 31)) >> 32;
}

uint64_t inverse_odd(uint64_t a) {
  uint64_t x = a;
  for (int k = 0; k < 6; ++k) x *= 2 - a * x;
  return x;
}

// The least x >= 0 with factor * x = value modulo 2^bits, and the period of
// the solutions
bool solve_linear(uint64_t value, uint64_t factor, unsigned bits, uint64_t &x, uint64_t &period) {
  const uint64_t mask = bits >= 64 ? ~uint64_t(0) : (uint64_t(1) << bits) - 1;
  value &= mask;
  factor &= mask;
  if (factor == 0) {
    x = 0;
    period = 0;
    return value == 0;
  }
  const unsigned k = unsigned(__builtin_ctzll(factor));
  if (value & ((uint64_t(1) << k) - 1)) return false;
  const unsigned rest_bits = bits - k;
  const uint64_t rest = rest_bits >= 64 ? ~uint64_t(0) : (uint64_t(1) << rest_bits) - 1;
  x = ((value >> k) * inverse_odd(factor >> k)) & rest;
  period = rest_bits >= 64 ? 0 : uint64_t(1) << rest_bits;
  return true;
}

// Carrier word of B1I in modes 2 and 5, from the B1C word
uint32_t b1i_word_of(uint32_t w_c) {
  return w_c - uint32_t(q_recip(w_c, LNT_LOOP_RECIP_110)) - LNT_LOOP_F_SC_RESET;
}

unsigned field(uint32_t value, unsigned shift, uint32_t mask) { return (value >> shift) & mask; }

}  // namespace

// The handoff's start context is not visible, so it is solved from the first
// measurement record of the run. Until the first loop update applies (at the
// second dump), the latched code position after sample n is
// h * 2^31 + (n - S0' - 1) * W_K and the carrier phase (n + 1 - S1) * W, which
// fixes S0', h and S1. Those must fit the capture and search times, the
// epoch count the start rules give, the truth and the model's confirmation.
Handoff AcqTop::check_handoff(unsigned channel, unsigned mode, unsigned satellite,
                              const SeqSearch &search, uint32_t dopp_start, const char *what) {
  Handoff out;
  const bool legacy = mode == lnt::kModeB1iLegacy;
  const Cycle limit = tb.cycle + 2000000;
  uint32_t run = 0;
  while (((run = run_status(channel)) & LNT_NCO_STATUS_RUN_MASK) != 2) {
    if (tb.cycle > limit) {
      error("%s: channel %u does not run after its handoff (NCO_STATUS 0x%08x)", what, channel, run);
      return out;
    }
    idle(500);
  }
  out.gen = field(run, LNT_NCO_STATUS_GEN_SHIFT, LNT_NCO_STATUS_GEN_MASK);
  h.read(LNT_NCO_REG(channel, LNT_NCO_B1C_PHASE));
  const uint32_t live_code = h.read(LNT_NCO_REG(channel, LNT_NCO_CODE_FREQ));
  const uint32_t seq = state(channel);
  const uint32_t nh = h.read(LNT_DUMP_NH_PHASE(channel));
  const uint32_t sec = h.read(LNT_DUMP_SEC_PHASE(channel));
  const unsigned seq_state = seq & LNT_SEQ_CH_STATE_STATE_MASK;
  if ((seq_state != kAcqStatePullIn && seq_state != kAcqStateHandoff) ||
      field(seq, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT, LNT_SEQ_CH_STATE_ACQ_TRIES_MASK) != 0 ||
      (seq & (LNT_SEQ_CH_STATE_REQ_PENDING | LNT_SEQ_CH_STATE_NH_VALID |
              LNT_SEQ_CH_STATE_SEC_VALID))) {
    error("%s: SEQ_CH_STATE 0x%08x once the handoff runs, expected PULL_IN with no tries, "
          "nothing pending and no phase",
          what, seq);
  }
  if ((nh | sec) & LNT_DUMP_PHASE_VALID) {
    error("%s: DUMP_NH_PHASE 0x%08x and DUMP_SEC_PHASE 0x%08x, the handoff must clear VALID", what,
          nh, sec);
  }

  // The first record of the new generation
  lnt::MeasRecord record;
  bool found = false;
  const uint64_t record_limit = index() + 3 * kEpochSampleCount;
  while (!found) {
    for (const lnt::MeasRecord &r : meas_[channel]) {
      if (r.header.gen == out.gen) {
        record = r;
        found = true;
        break;
      }
    }
    if (found) break;
    if (index() > record_limit) {
      error("%s: no measurement record of channel %u generation %u", what, channel, out.gen);
      return out;
    }
    idle(2000);
  }

  // Words of the handoff
  const uint32_t w_b = legacy ? record.b1i_freq + LNT_LOOP_F_SC_RESET : record.b1c_freq;
  const uint32_t w_k = uint32_t(int64_t(LNT_LOOP_F_TICK_RESET) +
                                (legacy ? q_recip(w_b, LNT_LOOP_RECIP_763)
                                        : q_recip(w_b, LNT_LOOP_RECIP_770)));
  uint32_t w_i = record.b1i_freq;
  if (mode == lnt::kModeB1cPilot || mode == lnt::kModeB1cDataPilot) w_i = 0;
  if (mode == lnt::kModeB1iBpskLike || mode == lnt::kModeJoint) w_i = b1i_word_of(w_b);
  if (record.b1i_freq != w_i || live_code != w_k) {
    error("%s: W_I 0x%08x and W_K 0x%08x after the handoff, the mode table gives 0x%08x and 0x%08x "
          "for W_b %d",
          what, record.b1i_freq, live_code, w_i, w_k, int32_t(w_b));
  }
  if (record.mode != mode || record.state != kAcqStatePullIn) {
    error("%s: %s, expected mode %u in PULL_IN", what, lnt::describe(record).c_str(), mode);
  }

  // Samples since S1 from the carrier phase, which starts at 0
  const uint32_t w_carrier = legacy ? record.b1i_freq : record.b1c_freq;
  const uint64_t phase = legacy ? (uint64_t(record.b1i_cycles) << 32) | record.b1i_phase
                                : (uint64_t(record.b1c_cycles) << 32) | record.b1c_phase;
  uint64_t e = 0;
  uint64_t e_period = 0;
  if (!solve_linear(phase, uint64_t(int64_t(int32_t(w_carrier))), 64, e, e_period) ||
      e == 0 || e > 3 * kEpochSampleCount) {
    error("%s: carrier phase 0x%016" PRIx64 " with word 0x%08x is not that of a start within "
          "three epochs of sample %" PRIu64,
          what, phase, w_carrier, record.index);
    return out;
  }

  // Samples since S0' from the code position, which leaves h * 2^31
  const uint64_t ticks = legacy ? lnt::kB1iChips : 10ull * lnt::kTicksPerEpoch;
  const uint64_t modulus = ticks << 32;
  const uint64_t position = (uint64_t(record.tick) << 32) | record.frac;
  uint64_t d = 0;
  uint64_t d_period = 0;
  const uint64_t d_low = e + kSnapshotSamples + LNT_START_LEAD_SAMPLES - 2;
  if (!solve_linear(position, w_k, 31, d, d_period)) {
    error("%s: code position 0x%012" PRIx64 " is not h / 2 ticks moved on by W_K 0x%08x", what,
          position, w_k);
    return out;
  }
  if (d_period != 0 && d < d_low) d += (d_low - d + d_period - 1) / d_period * d_period;
  const uint64_t n = record.index;
  const uint64_t s0 = n - 1 - d;
  const uint64_t s1 = n + 1 - e;
  const uint64_t s1_after = s1 - s0;
  const uint64_t s1_min = kSnapshotSamples + LNT_START_LEAD_SAMPLES;
  const uint64_t s1_max = s1_min + kConfirmSamples * 5 / 4 + LNT_START_LEAD_SAMPLES;
  const uint64_t base = (position + modulus - (d * uint64_t(w_k)) % modulus) % modulus;
  const uint32_t h_seen = uint32_t(base >> 31);
  out.code_phase = h_seen;
  out.doppler = w_b;
  out.confirm_index = s0;
  out.start = s1;
  note("%s: channel %u, S0' %" PRIu64 ", h %u, W_b %d (%.1f Hz), S1 = S0' + %" PRIu64
       ", record at S1 + %" PRIu64,
       what, channel, s0, h_seen, int32_t(w_b), word_hz(double(int32_t(w_b))), s1_after, e - 1);
  if (s1_after < s1_min || s1_after > s1_max) {
    error("%s: S1 lies %" PRIu64 " samples after S0', expected %" PRIu64 " to %" PRIu64
          " (capture, confirmation of 5 bins and the 4,096-sample lead)",
          what, s1_after, s1_min, s1_max);
    return out;
  }

  // Epoch count from the start rules, moved on by the epochs crossed since S1
  const uint64_t start_position = ((uint64_t(h_seen) << 31) + ((d - e) * uint64_t(w_k)) % modulus) % modulus;
  const uint64_t epoch_span = kEpochTicks << 32;
  const uint64_t crossed = (start_position + e * uint64_t(w_k)) / epoch_span - start_position / epoch_span;
  const uint64_t e0 = legacy ? 0 : (start_position >> 32) / kEpochTicks;
  if (crossed >= 2) {
    error("%s: the first record comes %" PRIu64 " epochs after S1, past the staged words", what,
          crossed);
  } else if (record.header.epoch != (e0 + crossed) % kEpochsPerFrame) {
    error("%s: epoch %u at sample %" PRIu64 ", the start rules give %" PRIu64, what,
          record.header.epoch, n, (e0 + crossed) % kEpochsPerFrame);
  }

  // The truth at S0'
  const lnt::Satellite &sat = satellites_.at(satellite);
  const double count = 2.0 * acq_model_code_ticks(!legacy);
  const double true_h = acq_model_true_hypothesis(sat, uint64_t(int64_t(s0) - h.signal.offset), !legacy);
  const double true_w = acq_model_true_doppler(sat, legacy);
  double h_error = std::fmod(std::fabs(double(h_seen) - true_h), count);
  h_error = std::min(h_error, count - h_error);
  const double w_error = std::fabs(double(int32_t(w_b)) - true_w);
  note("%s: handoff %.2f hypotheses and %.1f Hz from the truth", what, h_error, word_hz(w_error));

  // The handoff must fall within the half tick and 500 Hz that pull-in
  // absorbs. In mode 1 the 500 Hz may also count, as the specified 250 Hz
  // plus one bin step, from the grid word nearest the truth, when the truth
  // lies within half a confirmation step of the grid. When an NH change
  // splits all four blocks of a snapshot, the B1I power peaks 600 Hz or more
  // from the truth, so both searches end on the edge of their bins, and the
  // bins are placed from D_last or DOPP_START, not from the truth.
  bool w_ok = w_error <= double(hz_word(500.0));
  if (legacy) {
    const uint32_t half_step = search.dopp_step >> 1;
    double nearest = 0.0;
    double nearest_error = -1.0;
    for (unsigned b = 0; b < search.bins; ++b) {
      for (int k = -2; k <= 2; ++k) {
        const double word = double(int32_t(dopp_start + b * search.dopp_step)) + k * double(half_step);
        if (nearest_error < 0.0 || std::fabs(word - true_w) < nearest_error) {
          nearest = word;
          nearest_error = std::fabs(word - true_w);
        }
      }
    }
    const double moved = std::fabs(double(int32_t(w_b)) - nearest);
    const double reach = double(hz_word(250.0)) + double(search.dopp_step);
    const bool on_grid_truth = nearest_error <= double(half_step) / 2.0;
    if (on_grid_truth && moved <= reach) w_ok = true;
    note("%s: the truth %.1f Hz from the nearest grid word, the handoff %.1f Hz from it (at most %.1f Hz "
         "with the truth within half a confirmation step)",
         what, word_hz(nearest_error), word_hz(moved), word_hz(reach));
  }
  if (h_error > 1.0 || !w_ok) {
    error("%s: the handoff lies %.2f hypotheses and %.1f Hz from the truth", what, h_error,
          word_hz(w_error));
  }

  // The confirmation on the fresh snapshot, for each first-search bin whose
  // five confirmation bins hold W_b
  const unsigned entry = legacy ? 4 * satellite : 4 * satellite + 1;
  const uint32_t center = legacy ? uint32_t(-int64_t(LNT_LOOP_F_SC_RESET)) : 0u;
  const std::vector<AcqModelSample> samples = stream(s0, kSnapshotSamples);
  const uint32_t half = search.dopp_step >> 1;
  bool on_grid = false;
  bool matched = false;
  for (unsigned b = 0; b < search.bins && half != 0; ++b) {
    const uint32_t first = dopp_start + b * search.dopp_step;
    const uint32_t low = first - 2 * half;
    const uint32_t offset = w_b - low;
    if (offset % half != 0 || offset / half > 4) continue;
    on_grid = true;
    AcqModelGrid grid;
    grid.center = center;
    grid.dopp_start = low;
    grid.dopp_step = half;
    grid.bins = kAcqConfirmBins;
    grid.coh = search.coh;
    grid.boc = !legacy;
    grid.narrow = true;
    grid.centre_phase = h_seen;
    grid.ratio = search.ratio;
    const AcqModelResult model = acq_model_search(samples, s0, code(entry), grid);
    if (model.detected && model.code_phase == h_seen && model.doppler == w_b) {
      matched = true;
    } else {
      note("%s: first-search bin %u: the model confirms DETECTED %d h %u W_b %d (peak %u, second "
           "%u)",
           what, b, model.detected, model.code_phase, int32_t(model.doppler), model.peak,
           model.second);
    }
  }
  if (!on_grid) {
    error("%s: W_b %d lies on no confirmation grid of DOPP_START %d, step %u and %u bins", what,
          int32_t(w_b), int32_t(dopp_start), search.dopp_step, search.bins);
  } else if (!matched) {
    error("%s: the model's confirmation on the snapshot at S0' %" PRIu64 " does not give h %u and "
          "W_b %d",
          what, s0, h_seen, int32_t(w_b));
  }
  out.solved = true;
  return out;
}

namespace {

SequencerPlan short_plan(uint32_t dwell_pullin, uint32_t dwell_pll, uint32_t loss_count,
                         unsigned acq_retries) {
  SequencerPlan plan;
  plan.dwell_pullin = dwell_pullin;
  plan.dwell_pll = dwell_pll;
  plan.loss_count = loss_count;
  plan.pll_lock_thr = 13107;
  plan.code_lock_thr = 0x1A00;
  plan.lock_filter = 2;
  plan.retry_limit = (acq_retries << LNT_SEQ_RETRY_LIMIT_ACQ_SHIFT) | 3u;
  return plan;
}

unsigned state_of(uint32_t value) { return value & LNT_SEQ_CH_STATE_STATE_MASK; }

// Waits until SEQ_CH_STATE shows PLL_LOCK with both locks held over the
// dwell and two more epochs
// The last records of a channel against the truth, to tell a loop that never
// converged from one that lost a converged signal
void note_records(AcqTop &a, unsigned channel, unsigned satellite, const char *what) {
  const std::deque<lnt::MeasRecord> &records = a.records(channel);
  const size_t first = records.size() > 6 ? records.size() - 6 : 0;
  for (size_t k = first; k < records.size(); ++k) {
    const TruthError e = truth_error(a.h, records[k], satellite);
    note("%s: %s, C/N0 %.1f dB-Hz, %.2f Hz and %.4f tick from the truth", what,
         lnt::describe(records[k]).c_str(), records[k].cn0 / 256.0, e.freq_hz, e.code_ticks);
  }
}

bool wait_lock(AcqTop &a, unsigned channel, unsigned satellite, const SequencerPlan &plan,
               uint64_t max_epochs, const char *what) {
  const uint64_t limit = a.index() + max_epochs * kEpochSampleCount;
  uint64_t held_from = 0;
  bool held = false;
  unsigned last_state = 0;
  while (a.index() < limit) {
    const uint32_t value = a.state(channel);
    const unsigned s = state_of(value);
    if (s != last_state) {
      note("%s: channel %u enters state %u at sample %" PRIu64, what, channel, s, a.index());
      last_state = s;
    }
    if (s == kAcqStateReacq || s == kAcqStateIdle) {
      error("%s: channel %u left tracking (SEQ_CH_STATE 0x%08x) before PLL lock", what, channel,
            value);
      note_records(a, channel, satellite, what);
      return false;
    }
    const bool locked = s == kAcqStatePllLock && (value & LNT_SEQ_CH_STATE_PLL_LOCKED) &&
                        (value & LNT_SEQ_CH_STATE_CODE_LOCKED);
    if (locked && !held) held_from = a.index();
    held = locked;
    if (held && a.index() >= held_from + (plan.dwell_pll + 2) * kEpochSampleCount) {
      note("%s: channel %u holds PLL lock at sample %" PRIu64, what, channel, a.index());
      return true;
    }
    a.idle_samples(kEpochSampleCount / 4);
  }
  error("%s: channel %u did not hold PLL lock within %" PRIu64 " epochs", what, channel, max_epochs);
  note_records(a, channel, satellite, what);
  return false;
}

void check_tracking(AcqTop &a, unsigned channel, unsigned satellite, const char *what) {
  const std::deque<lnt::MeasRecord> &records = a.records(channel);
  if (records.empty()) {
    error("%s: channel %u has no measurement record", what, channel);
    return;
  }
  const lnt::MeasRecord &last = records.back();
  const TruthError e = truth_error(a.h, last, satellite);
  note("%s: %s, %.2f Hz and %.4f tick from the truth", what, lnt::describe(last).c_str(), e.freq_hz,
       e.code_ticks);
  if (std::fabs(e.freq_hz) > kLockFreqLimitHz || std::fabs(e.code_ticks) > kLockCodeLimitTicks) {
    error("%s: channel %u tracks %.2f Hz and %.4f tick off the signal", what, channel, e.freq_hz,
          e.code_ticks);
  }
  if (!last.pll_locked || !last.code_locked || last.state != kAcqStatePllLock) {
    error("%s: last %s, expected PLL_LOCK with both locks", what, lnt::describe(last).c_str());
  }
}

// Waits until the channel leaves REACQ for HANDOFF or PULL_IN
bool wait_handoff(AcqTop &a, unsigned channel, uint64_t max_cycles, const char *what) {
  const Cycle limit = a.tb.cycle + max_cycles;
  while (a.tb.cycle < limit) {
    const uint32_t value = a.state(channel);
    const unsigned s = state_of(value);
    if (s == kAcqStateHandoff || s == kAcqStatePullIn) return true;
    if (s != kAcqStateReacq) {
      error("%s: channel %u in state %u (SEQ_CH_STATE 0x%08x) while waiting for its handoff", what,
            channel, s, value);
      return false;
    }
    a.idle(kPollCycles);
  }
  error("%s: channel %u was not handed off within %" PRIu64 " cycles", what, channel, max_cycles);
  return false;
}

double random_magnitude(lnt::Rng &rng, double low, double high) {
  const double magnitude = low + (high - low) * rng.uniform();
  return rng.uniform() < 0.5 ? -magnitude : magnitude;
}

// One B1I channel and one B1C pilot channel acquired by ACQUIRE, handed off
// and tracked to PLL lock
void run_acquire_lock(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const double doppler0 = random_magnitude(tb.rng, 800.0, 2500.0);
  // The B1C signal lies in the same bins as the B1I one, because both
  // requests take DOPP_START from the register
  const double doppler1 = doppler0 * 109.0 / 110.0 + (tb.rng.uniform() - 0.5) * 100.0;
  const std::vector<lnt::SatelliteParams> params{acq_satellite(tb.rng, 60.0, doppler0),
                                                 acq_satellite(tb.rng, 60.0, doppler1)};
  a.begin_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.load_satellite(1);
  write_acq_profiles(h);
  // A B1I handoff can be a few hundred hertz off (an NH transition within a
  // coherent block widens the peak), which pull-in needs about 70 epochs for
  const SequencerPlan plan = short_plan(70, 6, 40, 3);
  h.write_sequencer(plan);
  a.enable_records(false);
  h.configure(0, acq_channel(lnt::kModeB1iLegacy, 0, 0x10));
  h.configure(1, acq_channel(lnt::kModeB1cPilot, 1, 0x11));

  SeqSearch search;
  search.bins = 1;
  const double offset = (tb.rng.uniform() - 0.5) * 0.5 * double(search.dopp_step);
  search.dopp_start = uint32_t(int64_t(hz_word(doppler0 * 109.0 / 110.0)) + int64_t(std::llround(offset)));
  a.write_search(search);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN);

  // Refused while the channel is off
  h.write_expect(LNT_SEQ_CH_CMD(2), LNT_CMD_ACQUIRE, kRespSlverr);
  h.write(LNT_SEQ_CH_CMD(0), LNT_CMD_ACQUIRE);
  h.write(LNT_SEQ_CH_CMD(1), LNT_CMD_ACQUIRE);
  for (unsigned c = 0; c < 2; ++c) {
    const uint32_t value = a.state(c);
    if (state_of(value) != kAcqStateReacq || (value & LNT_SEQ_CH_STATE_REQ_PENDING)) {
      error("SEQ_CH_STATE(%u) 0x%08x after ACQUIRE, expected REACQ with the request queued", c,
            value);
    }
  }

  if (wait_handoff(a, 0, 8000000, "B1I")) {
    a.check_handoff(0, lnt::kModeB1iLegacy, 0, search, search.dopp_start, "B1I handoff");
  }
  if (wait_handoff(a, 1, 16000000, "B1C")) {
    a.check_handoff(1, lnt::kModeB1cPilot, 1, search, search.dopp_start, "B1C handoff");
  }
  const bool locked0 = wait_lock(a, 0, 0, plan, 200, "B1I");
  const bool locked1 = wait_lock(a, 1, 1, plan, 150, "B1C");
  a.idle_samples(kEpochSampleCount / 2);
  if (locked0) check_tracking(a, 0, 0, "B1I");
  if (locked1) check_tracking(a, 1, 1, "B1C");
  a.finish(0);
}

// A mode 1 channel loses its signal, fails a search during the outage and is
// handed off again when the signal returns
void run_reacq(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  std::vector<lnt::SatelliteParams> params{
      acq_satellite(tb.rng, 60.0, random_magnitude(tb.rng, 800.0, 2500.0))};
  a.begin_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN);
  h.load_satellite(0);
  write_acq_profiles(h);
  const SequencerPlan plan = short_plan(10, 6, 8, 6);
  h.write_sequencer(plan);
  a.enable_records(false);
  const unsigned mode = lnt::kModeB1iLegacy;
  h.configure(0, acq_channel(mode, 0, 0x20));

  // DOPP_START of the register must not be used after a loss
  SeqSearch search;
  search.bins = 3;
  search.dopp_start = 0x00123457u;
  a.write_search(search);
  const uint32_t events = LNT_SEQ_CH_EVENT_STATE | LNT_SEQ_CH_EVENT_CODE_LOSS |
                          LNT_SEQ_CH_EVENT_CARRIER_LOSS | LNT_SEQ_CH_EVENT_ACQ_FAIL;
  h.write(LNT_SEQ_CH_EVENT_EN(0), events);
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_CHAN_EVENT);

  const uint64_t s0 = a.index() + 8000;
  lnt::Staging staging = h.truth(0, mode, s0);
  staging.start = s0;
  a.host_start(0, staging);
  const Cycle lock_limit = tb.cycle + 40 * kEpochSampleCount * 10;
  while (state_of(a.state(0)) != kAcqStatePllLock) {
    if (tb.cycle > lock_limit) fail_now("the channel did not reach PLL_LOCK from a start at the truth");
    a.idle(kPollCycles);
  }
  a.idle_samples(4 * kEpochSampleCount);
  h.write(LNT_SEQ_CH_EVENT(0), 0xFF);
  if (h.read(LNT_SEQ_CH_EVENT(0)) != 0) error("SEQ_CH_EVENT(0) not cleared");
  h.clear_irq(LNT_IRQ_CHAN_EVENT);

  // Outage
  std::vector<lnt::SatelliteParams> silent = params;
  silent[0].cn0_dbhz = kOutageCn0;
  a.switch_signal(silent);
  const uint64_t outage = a.index();
  const Cycle loss_limit = tb.cycle + 60 * kEpochSampleCount * 10;
  uint32_t value = 0;
  while (state_of(value = a.state(0)) != kAcqStateReacq) {
    if (tb.cycle > loss_limit) fail_now("no loss of lock 60 epochs into the outage");
    a.idle(kPollCycles);
  }
  const uint32_t d_last = a.live_doppler(0, mode);
  note("REACQ %.1f epochs into the outage, D_last %d (%.1f Hz)",
       double(a.index() - outage) / kEpochSampleCount, int32_t(d_last), word_hz(double(int32_t(d_last))));
  const uint32_t seen_events = h.read(LNT_SEQ_CH_EVENT(0));
  if (!(seen_events & LNT_SEQ_CH_EVENT_STATE) ||
      !(seen_events & (LNT_SEQ_CH_EVENT_CODE_LOSS | LNT_SEQ_CH_EVENT_CARRIER_LOSS)) ||
      (seen_events & LNT_SEQ_CH_EVENT_ACQ_FAIL)) {
    error("SEQ_CH_EVENT(0) 0x%02x at REACQ, expected STATE and a loss", seen_events);
  }
  if (!(h.read(LNT_SEQ_EVENT_SUMMARY) & 1u)) error("SEQ_EVENT_SUMMARY bit 0 clear with events set");
  if (!(h.read(LNT_IRQ_STATUS) & LNT_IRQ_CHAN_EVENT)) error("IRQ_STATUS without CHAN_EVENT");
  if (!tb.irq) error("irq is low with CHAN_EVENT set and enabled");
  if ((a.run_status(0) & LNT_NCO_STATUS_RUN_MASK) != 0) error("the slot runs in REACQ");

  // The first search sees noise only
  const Cycle tries_limit = tb.cycle + 8000000;
  while (field(value = a.state(0), LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT,
               LNT_SEQ_CH_STATE_ACQ_TRIES_MASK) == 0) {
    if (state_of(value) != kAcqStateReacq) {
      error("SEQ_CH_STATE 0x%08x during the outage, expected REACQ", value);
      break;
    }
    if (tb.cycle > tries_limit) fail_now("no failed attempt during the outage");
    a.idle(kPollCycles);
  }
  note("ACQ_TRIES %u at sample %" PRIu64, field(value, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT,
                                               LNT_SEQ_CH_STATE_ACQ_TRIES_MASK), a.index());

  // The signal returns with the same Doppler. Pull-in gets the time a B1I
  // handoff error of up to 500 Hz needs.
  h.write(LNT_SEQ_DWELL_PULLIN, kReacqDwellPullin);
  h.write(LNT_SEQ_LOSS_COUNT, kReacqLossCount);
  params[0].start_tick = tb.rng.uniform() * lnt::kTicksPerFrame;
  a.switch_signal(params);
  const uint32_t expected_start = d_last - uint32_t((search.bins - 1) / 2) * search.dopp_step;
  if (wait_handoff(a, 0, 16000000, "reacquisition")) {
    a.check_handoff(0, mode, 0, search, expected_start, "reacquisition");
  }
  SequencerPlan relock = plan;
  relock.dwell_pullin = kReacqDwellPullin;
  relock.loss_count = kReacqLossCount;
  wait_lock(a, 0, 0, relock, kReacqDwellPullin + 60, "reacquired");
  check_tracking(a, 0, 0, "reacquired");
  a.finish(0);
}

// All 24 channels lose their signal together, wait behind four host
// requests, and are reacquired in turn when the signal returns
void run_reacq_all(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const unsigned satellites = 4;
  const unsigned mode = lnt::kModeB1iLegacy;
  std::vector<lnt::SatelliteParams> params;
  for (unsigned k = 0; k < satellites; ++k) {
    params.push_back(acq_satellite(tb.rng, 60.0, random_magnitude(tb.rng, 800.0, 2500.0)));
  }
  a.begin_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < satellites; ++k) h.load_satellite(k);
  write_acq_profiles(h);
  const SequencerPlan plan = short_plan(8, 4, 6, 15);
  h.write_sequencer(plan);
  a.enable_records(false);
  SeqSearch search;
  search.bins = 1;
  a.write_search(search);

  const uint64_t s0 = a.index() + 10000;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    h.configure(c, acq_channel(mode, c % satellites, 0x40 + c));
    lnt::Staging staging = h.truth(c % satellites, mode, s0 + 41 * c);
    staging.start = s0 + 41 * c;
    a.host_start(c, staging);
  }
  const Cycle lock_limit = tb.cycle + 30 * kEpochSampleCount * 10;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    while (state_of(a.state(c)) != kAcqStatePllLock) {
      if (tb.cycle > lock_limit) fail_now("channel %u did not reach PLL_LOCK", c);
      a.idle(kPollCycles);
    }
  }

  // Four host requests fill the queue while the engine is off
  std::vector<HostRequest> host;
  for (unsigned k = 0; k < 4; ++k) {
    HostRequest r;
    r.center = uint32_t(-int64_t(LNT_LOOP_F_SC_RESET));
    r.entry = 4 * k;
    r.bins = 1;
    r.dopp_start = hz_word(params[k].doppler_hz * 109.0 / 110.0);
    r.tag = 0x70 + k;
    a.push(r, kRespOkay, "host request");
    host.push_back(r);
  }
  a.check_status(4, false, 0, 4, "four host requests queued");

  // Outage
  std::vector<lnt::SatelliteParams> silent = params;
  for (auto &p : silent) p.cn0_dbhz = kOutageCn0;
  a.switch_signal(silent);
  std::array<uint32_t, kLoopChannels> d_last{};
  std::array<bool, kLoopChannels> lost{};
  unsigned lost_count = 0;
  const Cycle loss_limit = tb.cycle + 60 * kEpochSampleCount * 10;
  while (lost_count < kLoopChannels) {
    if (tb.cycle > loss_limit) fail_now("only %u channels lost lock 60 epochs into the outage", lost_count);
    for (unsigned c = 0; c < kLoopChannels; ++c) {
      if (lost[c] || state_of(a.state(c)) != kAcqStateReacq) continue;
      d_last[c] = a.live_doppler(c, mode);
      lost[c] = true;
      ++lost_count;
    }
    a.idle(kPollCycles);
  }
  unsigned pending = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = a.state(c);
    if (state_of(value) == kAcqStateReacq && (value & LNT_SEQ_CH_STATE_REQ_PENDING)) ++pending;
  }
  note("%u channels in REACQ with REQ_PENDING", pending);
  if (pending != kLoopChannels) error("%u of 24 channels show REQ_PENDING behind a full queue", pending);
  a.check_status(4, false, 0, 4, "host requests ahead of 24 pending channels");

  // The signal returns with the same Dopplers
  h.write(LNT_SEQ_DWELL_PULLIN, kReacqDwellPullin);
  h.write(LNT_SEQ_LOSS_COUNT, kReacqLossCount);
  for (auto &p : params) p.start_tick = tb.rng.uniform() * lnt::kTicksPerFrame;
  a.switch_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN);
  a.wait_result(4, 4 * 2400000ull);
  for (unsigned k = 0; k < 4; ++k) {
    const ResultRegs r = a.read_result();
    a.check_result(host[k], r, int(k), "host request ahead of the channels");
    h.write_expect(LNT_ACQ_RES_POP, 1, kRespOkay);
  }
  h.clear_irq(LNT_IRQ_ACQ_DONE);

  std::vector<unsigned> order;
  std::array<bool, kLoopChannels> done{};
  bool retried = false;
  const Cycle all_limit = tb.cycle + uint64_t(kLoopChannels) * 5000000;
  while (order.size() < kLoopChannels) {
    if (tb.cycle > all_limit) {
      error("only %zu of 24 channels were handed off", order.size());
      break;
    }
    for (unsigned c = 0; c < kLoopChannels; ++c) {
      if (done[c]) continue;
      const uint32_t value = a.state(c);
      const unsigned s = state_of(value);
      if (field(value, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT, LNT_SEQ_CH_STATE_ACQ_TRIES_MASK) != 0) {
        retried = true;
      }
      if (s == kAcqStateReacq) continue;
      done[c] = true;
      order.push_back(c);
      if (s != kAcqStateHandoff && s != kAcqStatePullIn) {
        error("channel %u left REACQ for state %u", c, s);
        continue;
      }
      char what[48];
      std::snprintf(what, sizeof what, "channel %u reacquired", c);
      a.check_handoff(c, mode, c % satellites, search, d_last[c], what);
    }
    a.idle(kPollCycles);
  }
  std::string text;
  bool rotation = order.size() == kLoopChannels;
  for (size_t k = 0; k < order.size(); ++k) {
    text += " " + std::to_string(order[k]);
    if (k > 0 && order[k] != (order[k - 1] + 1) % kLoopChannels) rotation = false;
  }
  note("handoff order:%s", text.c_str());
  // A failed attempt sends its request back to pending, out of turn
  if (!rotation && !retried) error("the handoffs did not follow round-robin channel order");
  if (retried) note("some searches failed and were retried, so the order is not checked");
  a.idle_samples(2 * kEpochSampleCount);
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = a.state(c);
    if (state_of(value) < kAcqStatePullIn || state_of(value) > kAcqStatePllLock) {
      error("channel %u: SEQ_CH_STATE 0x%08x after the reacquisitions", c, value);
    }
  }
  a.finish(0);
}

// All 24 channels lose their signal together while the engine is off, so four
// of their requests fill the queue and twenty wait as pending. When the signal
// returns, every channel must be handed off exactly once and stay in PULL_IN,
// which lasts past the last handoff, so no pull-in outcome sends a channel
// back to the queue.
void run_reacq_all_queue(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const unsigned satellites = 4;
  const unsigned mode = lnt::kModeB1iLegacy;
  std::vector<lnt::SatelliteParams> params;
  for (unsigned k = 0; k < satellites; ++k) {
    params.push_back(acq_satellite(tb.rng, 60.0, random_magnitude(tb.rng, 800.0, 2500.0)));
  }
  a.begin_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < satellites; ++k) h.load_satellite(k);
  write_acq_profiles(h);
  const SequencerPlan plan = short_plan(8, 4, kQueueLossCount, 15);
  h.write_sequencer(plan);
  a.enable_records(false);
  SeqSearch search;
  search.bins = 1;
  a.write_search(search);

  const uint64_t s0 = a.index() + 10000;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    h.configure(c, acq_channel(mode, c % satellites, 0x40 + c));
    h.write(LNT_SEQ_CH_EVENT_EN(c), LNT_SEQ_CH_EVENT_ACQ_FAIL);
    lnt::Staging staging = h.truth(c % satellites, mode, s0 + 41 * c);
    staging.start = s0 + 41 * c;
    a.host_start(c, staging);
  }
  // Every channel holds both locks in PLL_LOCK past SEQ_DWELL_PLL, so each
  // loss below is a loss of a declared lock
  const Cycle lock_limit = tb.cycle + 30 * kEpochSampleCount * 10;
  std::array<uint64_t, kLoopChannels> held_from{};
  std::array<bool, kLoopChannels> held{};
  unsigned declared = 0;
  while (declared < kLoopChannels) {
    if (tb.cycle > lock_limit) fail_now("only %u channels held PLL lock", declared);
    declared = 0;
    for (unsigned c = 0; c < kLoopChannels; ++c) {
      const uint32_t value = a.state(c);
      const bool locked = state_of(value) == kAcqStatePllLock && (value & LNT_SEQ_CH_STATE_PLL_LOCKED) &&
                          (value & LNT_SEQ_CH_STATE_CODE_LOCKED);
      if (locked && !held[c]) held_from[c] = a.index();
      held[c] = locked;
      if (held[c] && a.index() >= held_from[c] + (plan.dwell_pll + 2) * kEpochSampleCount) ++declared;
    }
    a.idle_samples(kEpochSampleCount / 4);
  }

  // Outage with CTRL.ACQ_EN clear
  std::vector<lnt::SatelliteParams> silent = params;
  for (auto &p : silent) p.cn0_dbhz = kOutageCn0;
  a.switch_signal(silent);
  const uint64_t outage = a.index();
  std::array<uint32_t, kLoopChannels> d_last{};
  std::array<bool, kLoopChannels> lost{};
  unsigned lost_count = 0;
  const Cycle loss_limit = tb.cycle + 60 * kEpochSampleCount * 10;
  while (lost_count < kLoopChannels) {
    if (tb.cycle > loss_limit) fail_now("only %u channels lost lock 60 epochs into the outage", lost_count);
    for (unsigned c = 0; c < kLoopChannels; ++c) {
      if (lost[c] || state_of(a.state(c)) != kAcqStateReacq) continue;
      d_last[c] = a.live_doppler(c, mode);
      lost[c] = true;
      ++lost_count;
    }
    a.idle(kPollCycles);
  }
  note("all 24 channels in REACQ %.1f epochs into the outage",
       double(a.index() - outage) / kEpochSampleCount);
  std::vector<unsigned> queued;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = a.state(c);
    if (state_of(value) != kAcqStateReacq) {
      error("channel %u: SEQ_CH_STATE 0x%08x in the outage, expected REACQ", c, value);
    } else if (!(value & LNT_SEQ_CH_STATE_REQ_PENDING)) {
      queued.push_back(c);
    }
  }
  if (queued.size() != kAcqQueueDepth) {
    error("%zu channels without REQ_PENDING behind a queue of %u entries", queued.size(), kAcqQueueDepth);
  }
  a.check_status(kAcqQueueDepth, false, 0, 0, "four channel requests queued, twenty pending");

  // The signal returns, and PULL_IN outlasts every handoff
  h.write(LNT_SEQ_DWELL_PULLIN, kQueueDwellPullin);
  for (auto &p : params) p.start_tick = tb.rng.uniform() * lnt::kTicksPerFrame;
  a.switch_signal(params);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN);

  std::vector<unsigned> order;
  std::array<bool, kLoopChannels> done{};
  std::array<unsigned, kLoopChannels> gen{};
  std::array<unsigned, kLoopChannels> tries{};
  bool retried = false;
  const Cycle all_limit = tb.cycle + uint64_t(kLoopChannels) * 5000000;
  while (order.size() < kLoopChannels) {
    if (tb.cycle > all_limit) {
      error("only %zu of 24 channels were handed off", order.size());
      break;
    }
    for (unsigned c = 0; c < kLoopChannels; ++c) {
      const uint32_t value = a.state(c);
      const unsigned s = state_of(value);
      if (done[c]) {
        if (s != kAcqStateHandoff && s != kAcqStatePullIn) {
          error("channel %u left PULL_IN after its handoff (SEQ_CH_STATE 0x%08x)", c, value);
          done[c] = false;
        }
        continue;
      }
      tries[c] = std::max(tries[c], field(value, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT,
                                          LNT_SEQ_CH_STATE_ACQ_TRIES_MASK));
      if (tries[c] != 0) retried = true;
      if (s == kAcqStateReacq) continue;
      if (std::find(order.begin(), order.end(), c) != order.end()) {
        error("channel %u handed off a second time", c);
        continue;
      }
      done[c] = true;
      order.push_back(c);
      if (s != kAcqStateHandoff && s != kAcqStatePullIn) {
        error("channel %u left REACQ for state %u", c, s);
        continue;
      }
      char what[48];
      std::snprintf(what, sizeof what, "channel %u reacquired", c);
      gen[c] = a.check_handoff(c, mode, c % satellites, search, d_last[c], what).gen;
    }
    a.idle(kPollCycles);
  }

  // The queued four first, in some order, then the pending twenty in turn.
  // A failed attempt sends its request back to pending, out of turn.
  std::string text;
  bool in_turn = order.size() == kLoopChannels;
  for (size_t k = 0; k < order.size(); ++k) {
    text += " " + std::to_string(order[k]);
    const bool first_four = std::find(queued.begin(), queued.end(), order[k]) != queued.end();
    if ((k < kAcqQueueDepth) != first_four) in_turn = false;
    if (k > kAcqQueueDepth) {
      unsigned next = (order[k - 1] + 1) % kLoopChannels;
      while (std::find(queued.begin(), queued.end(), next) != queued.end()) next = (next + 1) % kLoopChannels;
      if (order[k] != next) in_turn = false;
    }
  }
  note("handoff order:%s", text.c_str());
  std::string retries;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (tries[c] != 0) retries += " " + std::to_string(c) + ":" + std::to_string(tries[c]);
  }
  if (retried) note("failed attempts before the handoff (channel:ACQ_TRIES):%s, so the order is not checked", retries.c_str());
  if (!in_turn && !retried) error("the handoffs did not follow the queue and then round-robin channel order");

  // Every request served, none left, each channel on the run of its handoff
  a.idle_samples(2 * kEpochSampleCount);
  a.check_status(0, false, 0, 0, "after the reacquisitions");
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = a.state(c);
    const uint32_t run = a.run_status(c);
    const unsigned now_gen = field(run, LNT_NCO_STATUS_GEN_SHIFT, LNT_NCO_STATUS_GEN_MASK);
    if (state_of(value) != kAcqStatePullIn || (value & LNT_SEQ_CH_STATE_REQ_PENDING) ||
        (run & LNT_NCO_STATUS_RUN_MASK) != 2 || now_gen != gen[c]) {
      error("channel %u: SEQ_CH_STATE 0x%08x and NCO_STATUS 0x%08x after the reacquisitions, expected "
            "PULL_IN, running on generation %u of its handoff",
            c, value, run, gen[c]);
    }
    if (h.read(LNT_SEQ_CH_EVENT(c)) & LNT_SEQ_CH_EVENT_ACQ_FAIL) error("channel %u: ACQ_FAIL set", c);
    const std::deque<lnt::MeasRecord> &records = a.records(c);
    if (records.empty() || records.back().header.gen != gen[c] || records.back().state != kAcqStatePullIn) {
      error("channel %u: the last measurement record is not of the run of its handoff in PULL_IN", c);
    }
  }
  a.finish(0);
}

}  // namespace

LNT_TEST(acq_acquire_lock, 160000000) { run_acquire_lock(tb); }

LNT_TEST(acq_reacq, 150000000) { run_reacq(tb); }

LNT_TEST(acq_reacq_all, 300000000) { run_reacq_all(tb); }

LNT_TEST(acq_reacq_all_queue, 200000000) { run_reacq_all_queue(tb); }

}  // namespace lnt_tb
