// Closed-loop runs of each mode from a host start to its final state
#include <algorithm>
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePllLock = 3;
constexpr unsigned kStateScEnable = 4;
constexpr unsigned kStateAmbiguity = 5;
constexpr unsigned kStateCoherent = 6;
constexpr unsigned kStateFallback = 7;
constexpr unsigned kStateReacq = 8;
constexpr unsigned kEventsAll = 0xFF;
constexpr unsigned kNhPeriod = 20;
constexpr double kTwoTo32 = 4294967296.0;

// A strong signal and small handoff errors, so lock is certain and short
// dwells keep the runs within a simulation
constexpr double kSignalCn0 = 60.0;
constexpr double kDopplerErrorHz = 40.0;
constexpr double kCodeErrorTicks = 0.1;
constexpr double kFreqLimitHz = 10.0;
constexpr double kCodeLimitTicks = 0.1;
// Combined delay against the signal's code delay, in T_s
constexpr double kDelayLimitTs = 0.25;
constexpr unsigned kCoherentEpochs = 10;

// Subcarrier branch of the LOCK profile in mode 5. The B1I replica phase
// against the B1C one is left anywhere by the start sample and the pull-in
// code corrections, so SC_ENABLE may begin with e_s at the quarter-cycle edge
// of the non-coherent discriminator. With a 10 Hz branch the C++ reference
// channel then failed to hold SC_LOCKED within SEQ_DWELL_SC + SEQ_LOSS_COUNT
// epochs in 38 of 100 random stimuli at 60 dB-Hz.
constexpr double kScEnableHz = 25.0;

// Epochs from the start sample to 10 epochs in COHERENT. The C++ reference
// channel on these settings, at 60 dB-Hz from random start phases, entered
// COHERENT within 120 epochs of the start in 999 of 1,000 stimuli (median 92),
// and the other one fell back from SC_ENABLE.
constexpr uint64_t kJointMaxEpochs = 150;

struct ModeCase {
  unsigned mode = lnt::kModeB1cPilot;
  // NH phase from the host before the start, or found by bit sync
  bool host_nh = true;
  // Staging epoch minus the signal's, a multiple of 10 in modes 2 to 5 (E mod
  // 10 follows the tick). Bit sync must find the NH phase -shift mod 20, and
  // the secondary phase is -shift/10 mod 1800.
  unsigned epoch_shift = 0;
  bool sec_phase = true;
  // Satellite start in the frame, in epochs, or -1 for a random one
  double start_epoch = -1.0;
  // EPOCHS written once the pilot is confirmed, 0 to keep 1
  unsigned epochs_after_pilot = 0;
  // After COHERENT: subcarrier loss by threshold, with the retries, or by a
  // short loss of B1I power
  enum class Fallback { kNone, kRetries, kB1iPower } fallback = Fallback::kNone;
  uint64_t max_epochs = 200;
  // Handoff errors and the dwells that depend on them. A negative carrier
  // error leaves both carrier phases of the handoff at 0, anywhere against
  // the signal.
  double doppler_error_hz = kDopplerErrorHz;
  double code_error_ticks = kCodeErrorTicks;
  double carrier_error_cycles = -1.0;
  unsigned dwell_pullin = 50;
  unsigned dwell_pll = 6;
  unsigned dwell_sc = 10;
  unsigned ambig_epochs = 10;
  unsigned coherent_epochs = kCoherentEpochs;
  // Records the run must give at least
  unsigned min_dumps = 20;
  unsigned min_meas = 10;
};

// Short dwells keep the runs short, except PULL_IN: the 40 Hz second-order
// pull-in PLL settles in about 19 ms, so PULL_IN must last several of those to
// leave the carrier phase-locked from a 40 Hz handoff error. With 20 epochs the
// lock loop entered PLL_LOCK 10 to 15 Hz off and rang until it lost lock.
SequencerPlan mode_plan(const ModeCase &mc) {
  SequencerPlan plan;
  plan.dwell_pullin = mc.dwell_pullin;
  plan.dwell_pll = mc.dwell_pll;
  plan.loss_count = 40;
  plan.pll_lock_thr = 13107;  // 0.4
  plan.lock_filter = 2;
  plan.dwell_sc = mc.dwell_sc;
  plan.ambig_epochs = mc.ambig_epochs;
  plan.fallback_dwell = 15;
  plan.retry_limit = 0x302;
  return plan;
}

bool has_b1i(unsigned mode) {
  return mode == lnt::kModeB1iLegacy || mode == lnt::kModeB1iBpskLike || mode == lnt::kModeJoint;
}

bool has_pilot(unsigned mode) { return mode != lnt::kModeB1iLegacy; }

const char *mode_name(unsigned mode) {
  static const char *const names[] = {"off", "legacy B1I", "BPSK-like B1I", "B1C pilot",
                                      "B1C data plus pilot", "joint coherent"};
  return mode < 6 ? names[mode] : "?";
}

struct Progress {
  unsigned state = kStateIdle;
  uint32_t value = 0;
  uint64_t entered = 0;
  uint64_t locked_from = 0;
  bool locked = false;
  std::vector<std::pair<unsigned, uint64_t>> path;
};

// Reads SEQ_CH_STATE and follows the state path; false once the channel has
// left tracking
bool poll(LoopHarness &h, unsigned channel, Progress &p) {
  p.value = h.seq_state(channel);
  const unsigned state = p.value & LNT_SEQ_CH_STATE_STATE_MASK;
  if (state != p.state) {
    note("channel %u enters state %u at sample %" PRIu64 " (SEQ_CH_STATE 0x%08x)", channel, state,
         h.last_index(), p.value);
    p.state = state;
    p.entered = h.last_index();
    p.path.emplace_back(state, h.last_index());
  }
  const bool locked = (p.value & LNT_SEQ_CH_STATE_PLL_LOCKED) && (p.value & LNT_SEQ_CH_STATE_CODE_LOCKED);
  if (locked && !p.locked) p.locked_from = h.last_index();
  p.locked = locked;
  if (state == kStateReacq || state == kStateIdle) {
    error("channel %u left tracking: SEQ_CH_STATE 0x%08x", channel, p.value);
    return false;
  }
  return true;
}

uint64_t epochs_since(LoopHarness &h, uint64_t index) {
  return h.last_index() > index ? (h.last_index() - index) / kEpochSampleCount : 0;
}

// Waits for a state, failing the test after max_epochs
bool wait_for_state(LoopHarness &h, Progress &p, unsigned state, uint64_t max_epochs) {
  const uint64_t limit = h.last_index() + max_epochs * kEpochSampleCount;
  while (h.last_index() < limit) {
    if (!poll(h, 0, p)) return false;
    if (p.state == state) return true;
    h.wait_samples(kEpochSampleCount / 4);
  }
  error("channel 0 did not reach state %u within %" PRIu64 " epochs (SEQ_CH_STATE 0x%08x)", state,
        max_epochs, p.value);
  return false;
}

uint32_t raw(LoopHarness &h, uint32_t addr) {
  uint32_t value = 0;
  if (h.tb.raw_read(addr, value) != kRespOkay) error("read 0x%05x refused", addr);
  return value;
}

// B1I power dropped by 35 dB or back. The retry tests lose the subcarrier this
// way, because SC_LOCK_THR cannot hold the metric out of lock: the metric
// saturates at 32767, the largest threshold, when B1I is about as strong as B1C.
void set_b1i_drop(LoopHarness &h, bool dropped) {
  const double db = dropped ? -35.0 : 0.0;
  h.change_satellite(0, [db](lnt::SatelliteParams &s) { s.b1i_to_b1c_db = db; });
}

// Subcarrier loss: FALLBACK with SC_LOSS, a retry that times out, a retry that
// reaches COHERENT again, and no retry beyond RETRY_LIMIT.SC
void run_fallback(LoopHarness &h, Progress &p, const SequencerPlan &plan) {
  const uint32_t loss_count = 10;
  h.write(LNT_SEQ_LOSS_COUNT, loss_count);
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);
  set_b1i_drop(h, true);
  if (!wait_for_state(h, p, kStateFallback, loss_count + 8)) return;
  uint32_t events = raw(h, LNT_SEQ_CH_EVENT(0));
  if (!(events & LNT_SEQ_CH_EVENT_SC_LOSS)) {
    error("SEQ_CH_EVENT 0x%02x after the subcarrier loss in COHERENT, expected SC_LOSS", events);
  }
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);

  // First retry, with B1I still lost
  if (!wait_for_state(h, p, kStateScEnable, plan.fallback_dwell + 3)) return;
  const uint32_t retries = (p.value >> LNT_SEQ_CH_STATE_SC_RETRIES_SHIFT) & LNT_SEQ_CH_STATE_SC_RETRIES_MASK;
  if (retries != 1) error("SC_RETRIES %u on the first retry", retries);
  if (!wait_for_state(h, p, kStateFallback, plan.dwell_sc + loss_count + 3)) return;
  events = raw(h, LNT_SEQ_CH_EVENT(0));
  if (events & LNT_SEQ_CH_EVENT_SC_LOSS) {
    error("SEQ_CH_EVENT 0x%02x: SC_LOSS from SC_ENABLE, where it is set only in COHERENT", events);
  }

  // Second retry with B1I back reaches COHERENT
  set_b1i_drop(h, false);
  if (!wait_for_state(h, p, kStateScEnable, plan.fallback_dwell + 3)) return;
  if (!wait_for_state(h, p, kStateCoherent, plan.dwell_sc + 2 * plan.ambig_epochs + 6)) return;
  h.wait_samples(3 * kEpochSampleCount);

  // No third retry
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);
  set_b1i_drop(h, true);
  if (!wait_for_state(h, p, kStateFallback, loss_count + 8)) return;
  const uint64_t entered = h.last_index();
  while (h.last_index() < entered + (plan.fallback_dwell + 8) * kEpochSampleCount) {
    if (!poll(h, 0, p)) return;
    if (p.state != kStateFallback) {
      error("state %u after RETRY_LIMIT.SC retries, expected FALLBACK to hold", p.state);
      return;
    }
    h.wait_samples(kEpochSampleCount / 2);
  }
  const uint32_t final_retries =
      (p.value >> LNT_SEQ_CH_STATE_SC_RETRIES_SHIFT) & LNT_SEQ_CH_STATE_SC_RETRIES_MASK;
  if (final_retries != 2) error("SC_RETRIES %u at the end, expected 2", final_retries);
  set_b1i_drop(h, false);
}

double b1i_prompt_db(const lnt::DumpRecord &d) {
  const double re = d.re[lnt::kB1iP];
  const double im = d.im[lnt::kB1iP];
  return 10.0 * std::log10(re * re + im * im + 1.0);
}

// B1I prompt power of the dump records around a change of the signal, the
// first from_dump of them taken before it. The drop must reach the correlators:
// the records after the first two that follow it average at least 20 dB below
// the ten before it (35 dB less B1I leaves about 29 dB less prompt power at 60
// dB-Hz, where the noise of 1 ms is 30 dB under the signal).
void check_b1i_drop(LoopHarness &h, size_t from_dump) {
  h.service();
  const std::vector<lnt::DumpRecord> &dumps = h.replay.dumps(0);
  constexpr size_t kBefore = 10;
  constexpr size_t kSettle = 2;
  if (from_dump < kBefore || dumps.size() < from_dump + kSettle + 3) {
    error("stimulus: %zu dump records, %zu before the B1I drop, too few to see it", dumps.size(), from_dump);
    return;
  }
  double before = 0.0;
  for (size_t i = from_dump - kBefore; i < from_dump; ++i) before += b1i_prompt_db(dumps[i]) / kBefore;
  double after = 0.0;
  for (size_t i = from_dump + kSettle; i < dumps.size(); ++i) after += b1i_prompt_db(dumps[i]);
  after /= double(dumps.size() - from_dump - kSettle);
  for (size_t i = from_dump - 3; i < dumps.size(); ++i) {
    note("dump %zu epoch %u: B1I prompt power %.1f dB%s", i, dumps[i].header.epoch, b1i_prompt_db(dumps[i]),
         i == from_dump ? " (first after the change)" : "");
  }
  note("B1I prompt power %.1f dB before the drop, %.1f dB after it", before, after);
  if (before - after < 20.0) error("stimulus: the B1I prompt power fell by only %.1f dB", before - after);
}

// B1I power drops by 35 dB for long enough to lose subcarrier lock and comes
// back at once, so the code loop, which runs on B1I E-L, has not drifted when
// the retry closes the branch again
void run_b1i_loss(LoopHarness &h, Progress &p, const SequencerPlan &plan) {
  const uint32_t loss_count = 10;
  h.write(LNT_SEQ_LOSS_COUNT, loss_count);
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);
  h.service();
  const size_t dumps_before = h.replay.dumps(0).size();
  h.change_satellite(0, [](lnt::SatelliteParams &s) { s.b1i_to_b1c_db = -35.0; });
  const bool fell_back = wait_for_state(h, p, kStateFallback, loss_count + 8);
  check_b1i_drop(h, dumps_before);
  if (!fell_back) return;
  h.change_satellite(0, [](lnt::SatelliteParams &s) { s.b1i_to_b1c_db = 0.0; });
  const uint32_t events = raw(h, LNT_SEQ_CH_EVENT(0));
  if (!(events & LNT_SEQ_CH_EVENT_SC_LOSS)) {
    error("SEQ_CH_EVENT 0x%02x after the B1I power loss in COHERENT, expected SC_LOSS", events);
  }
  if (events & (LNT_SEQ_CH_EVENT_CODE_LOSS | LNT_SEQ_CH_EVENT_CARRIER_LOSS)) {
    error("SEQ_CH_EVENT 0x%02x: the B1I power loss took code or carrier lock", events);
  }
  if (!wait_for_state(h, p, kStateScEnable, plan.fallback_dwell + 3)) return;
  const uint32_t retries = (p.value >> LNT_SEQ_CH_STATE_SC_RETRIES_SHIFT) & LNT_SEQ_CH_STATE_SC_RETRIES_MASK;
  if (retries != 1) error("SC_RETRIES %u on the retry", retries);
  if (!wait_for_state(h, p, kStateCoherent, plan.dwell_sc + 2 * plan.ambig_epochs + 10)) return;
  h.wait_samples(4 * kEpochSampleCount);
  poll(h, 0, p);
  if (p.state != kStateCoherent) error("state %u after the return to COHERENT", p.state);
}

// Records of the run: states the mode may show, flags against C/N0, the
// combined delay against the formula, and in COHERENT against the signal
void check_records(LoopHarness &h, const ModeCase &mc, const SequencerPlan &plan) {
  unsigned previous = 0;
  unsigned coherent = 0;
  unsigned wraps = 0;
  unsigned last_epoch = 0;
  double worst_delay = 0.0;
  for (const lnt::MeasRecord &record : h.meas[0]) {
    const std::string what = lnt::describe(record);
    if (record.code_locked != (record.cn0 >= plan.code_lock_thr)) {
      error("%s: CODE_LOCKED disagrees with C/N0 against threshold %u", what.c_str(), plan.code_lock_thr);
    }
    if (!has_b1i(mc.mode) && record.sc_locked) error("%s: SC_LOCKED without B1I", what.c_str());
    const bool joint_state = record.state >= kStateScEnable && record.state <= kStateFallback;
    if (record.state > kStatePllLock && (mc.mode != lnt::kModeJoint || !joint_state)) {
      error("%s: state %u in mode %u", what.c_str(), record.state, mc.mode);
    }
    if (mc.fallback == ModeCase::Fallback::kNone && record.state < previous) {
      error("%s: state %u after state %u", what.c_str(), record.state, previous);
    }
    previous = record.state;
    if (record.comb_valid != (record.state == kStateCoherent)) {
      error("%s: COMB_VALID %d in state %u", what.c_str(), record.comb_valid, record.state);
    }
    const unsigned __int128 cd = spec_combined_delay(record);
    if (record.delay_int != uint32_t(cd >> 32) || record.delay_frac != uint32_t(cd)) {
      error("%s: combined delay differs from the formula on the latched fields", what.c_str());
    }
    if (record.header.epoch < last_epoch) ++wraps;
    last_epoch = record.header.epoch;
    if (record.state != kStateCoherent || !record.comb_valid) continue;

    // In COHERENT the combined delay is the signal's code delay in T_s
    ++coherent;
    const double truth_ts = 14.0 * h.truth_ticks(0, record.index + 1);
    const double delay_ts = double(record.delay_int) + double(record.delay_frac) / 4294967296.0;
    double error_ts = std::fmod(delay_ts - truth_ts, double(kFrameTs));
    if (error_ts > double(kFrameTs) / 2) error_ts -= double(kFrameTs);
    if (error_ts < -double(kFrameTs) / 2) error_ts += double(kFrameTs);
    worst_delay = std::max(worst_delay, std::fabs(error_ts));
    if (std::fabs(error_ts) > kDelayLimitTs) {
      error("%s: combined delay %.3f T_s off the signal's code delay", what.c_str(), error_ts);
    }
  }
  if (mc.mode == lnt::kModeJoint) {
    note("%u measurement records in COHERENT, combined delay at most %.4f T_s off the signal", coherent,
         worst_delay);
    if (coherent < 3) error("stimulus: %u measurement records in COHERENT", coherent);
  }
  if (mc.start_epoch >= 0.0 && wraps == 0) error("stimulus: the records never crossed the frame wrap");
}

void check_tracking(LoopHarness &h) {
  if (h.meas[0].empty()) {
    error("channel 0: no measurement record");
    return;
  }
  const lnt::MeasRecord &last = h.meas[0].back();
  const TruthError e = truth_error(h, last, 0);
  note("last %s: %.2f Hz and %.4f tick off the signal", lnt::describe(last).c_str(), e.freq_hz, e.code_ticks);
  if (std::fabs(e.freq_hz) > kFreqLimitHz) error("channel 0 tracks %.2f Hz off the signal", e.freq_hz);
  if (std::fabs(e.code_ticks) > kCodeLimitTicks) {
    error("channel 0 code phase is %.4f tick off the signal", e.code_ticks);
  }
}

void run_mode(Bench &tb, const ModeCase &mc) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, kSignalCn0, mc.start_epoch)};
  if (mc.epoch_shift != 0) params[0].b1i_phase_offset_cycles = tb.rng.uniform();
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  LoopChannel setup;
  setup.mode = mc.mode;
  setup.sym = mc.mode != lnt::kModeB1cPilot;
  setup.tag = 0x50 + mc.mode;
  setup.profile_pullin = kPullinProfile;
  setup.profile_lock = kLockProfile;
  setup.profile_coherent = kCoherentProfile;
  write_mode_profiles(h, mc.mode, setup.spacing_b1i, setup.spacing_b1c, 2);
  if (mc.mode == lnt::kModeJoint) {
    LoopProfile lock;
    lock.pll_hz = 30.0;
    lock.dll_hz = 2.0;
    lock.sc_hz = kScEnableHz;
    h.write_profile(kLockProfile, lock, (32.0 - double(setup.spacing_b1i)) / 32.0);
  }
  const SequencerPlan plan = mode_plan(mc);
  h.write_sequencer(plan);
  tb.axi.aw_stall = StallConfig{2500, 800, 10};
  tb.axi.w_stall = StallConfig{2500, 800, 10};
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);
  h.configure(0, setup);
  h.write(LNT_SEQ_CH_EVENT_EN(0), kEventsAll);

  // The staging epoch equals the signal's, so both phases are 0 unless shifted
  const bool sec = has_pilot(mc.mode) && mc.sec_phase;
  const bool nh = has_b1i(mc.mode) && mc.host_nh;
  const unsigned sec_periods = lnt::kEpochsPerFrame / 10;
  if (sec) h.set_sec_phase(0, true, (sec_periods - mc.epoch_shift / 10 % sec_periods) % sec_periods);
  if (nh) h.set_nh_phase(0, true, (kNhPeriod - mc.epoch_shift % kNhPeriod) % kNhPeriod);
  h.watch_phases(0);
  const uint64_t s0 = h.last_index() + 8000;
  lnt::Staging staging = h.handoff(0, mc.mode, s0, mc.doppler_error_hz, mc.code_error_ticks);
  staging.epoch = (staging.epoch + mc.epoch_shift) % lnt::kEpochsPerFrame;

  // Both carriers off the signal by the same phase, so the B1I phase is tied
  // to the B1C phase as in the signal, up to the subcarrier phase of the code
  // error
  if (mc.carrier_error_cycles >= 0.0) {
    const lnt::Staging exact = h.truth(0, mc.mode, s0);
    const uint32_t error = uint32_t(std::llround(mc.carrier_error_cycles * kTwoTo32));
    staging.b1c_phase = exact.b1c_phase + error;
    staging.b1i_phase = exact.b1i_phase + error;
  }
  h.start(0, staging);
  note("mode %u (%s) from %.0f Hz and %.3f tick, staging epoch %u", mc.mode, mode_name(mc.mode),
       mc.doppler_error_hz, mc.code_error_ticks, staging.epoch);

  // Final state: PLL lock held, with the pilot confirmed where it is checked
  // and the NH phase found where it is searched; COHERENT in mode 5
  Progress p;
  const uint64_t limit = s0 + mc.max_epochs * kEpochSampleCount;
  const bool want_pilot = sec;
  const bool want_bit_sync = has_b1i(mc.mode) && !mc.host_nh;
  bool epochs_written = false;
  uint64_t epochs_written_at = 0;
  bool done = false;
  while (!done && h.last_index() < limit) {
    h.wait_samples(kEpochSampleCount / 4);
    if (!poll(h, 0, p)) break;
    const bool pilot = (p.value & LNT_SEQ_CH_STATE_PILOT_CONFIRMED) != 0;
    const bool nh_valid = (p.value & LNT_SEQ_CH_STATE_NH_VALID) != 0;
    if (mc.epochs_after_pilot != 0 && pilot && !epochs_written) {
      const uint32_t value = (mc.mode << LNT_CH_MODE_MODE_SHIFT) |
                             (mc.epochs_after_pilot << LNT_CH_MODE_EPOCHS_SHIFT) |
                             LNT_CH_MODE_DUMP_REC_EN | (setup.sym ? LNT_CH_MODE_SYM_EN : 0u);
      h.write(LNT_CH_MODE(0), value);
      h.replay.at(h.last_index() + 1, [value](lnt::Track &model) { model.write(LNT_CH_MODE(0), value); });
      epochs_written = true;
      epochs_written_at = h.last_index();
      note("EPOCHS %u written at sample %" PRIu64, mc.epochs_after_pilot, h.last_index());
    }
    if (mc.mode == lnt::kModeJoint) {
      done = p.state == kStateCoherent && epochs_since(h, p.entered) >= mc.coherent_epochs &&
             (!want_pilot || pilot);
    } else {
      done = p.state == kStatePllLock && p.locked && epochs_since(h, p.locked_from) >= plan.dwell_pll + 2 &&
             (!want_pilot || pilot) && (!want_bit_sync || nh_valid);
    }
    if (epochs_written) {
      const bool wrapped = !h.meas[0].empty() && h.meas[0].back().header.epoch < 100;
      done = done && wrapped && epochs_since(h, epochs_written_at) >= 30;
    }
  }
  if (!done) error("channel 0 did not reach its final state within %" PRIu64 " epochs", mc.max_epochs);
  note("final state %u at sample %" PRIu64 ", %.1f epochs after the start sample", p.state, h.last_index(),
       double(h.last_index() - s0) / kEpochSampleCount);
  // The fallback phases clear the events as they go, so those of the run so
  // far are kept for the checks at the end
  const uint32_t events_before = mc.fallback != ModeCase::Fallback::kNone ? raw(h, LNT_SEQ_CH_EVENT(0)) : 0u;
  if (done && mc.fallback == ModeCase::Fallback::kRetries) run_fallback(h, p, plan);
  if (done && mc.fallback == ModeCase::Fallback::kB1iPower) run_b1i_loss(h, p, plan);

  h.wait_samples(kEpochSampleCount / 2);
  h.service();
  if (done && mc.fallback != ModeCase::Fallback::kRetries) check_tracking(h);
  check_records(h, mc, plan);

  // Events of the run, then the interrupt they raised
  const uint32_t events = raw(h, LNT_SEQ_CH_EVENT(0)) | events_before;
  note("SEQ_CH_EVENT 0x%02x, SEQ_CH_STATE 0x%08x", events, p.value);
  if (!(events & LNT_SEQ_CH_EVENT_STATE)) error("SEQ_CH_EVENT 0x%02x without STATE", events);
  if (events & (LNT_SEQ_CH_EVENT_CODE_LOSS | LNT_SEQ_CH_EVENT_CARRIER_LOSS)) {
    error("SEQ_CH_EVENT 0x%02x reports a loss of lock", events);
  }
  if (done && want_pilot && !(events & LNT_SEQ_CH_EVENT_PILOT)) error("SEQ_CH_EVENT 0x%02x without PILOT", events);
  if (want_bit_sync != bool(events & LNT_SEQ_CH_EVENT_BIT_SYNC) && (done || !want_bit_sync)) {
    error("SEQ_CH_EVENT 0x%02x: BIT_SYNC %s expected", events, want_bit_sync ? "is" : "is not");
  }
  if (mc.fallback == ModeCase::Fallback::kNone && (events & LNT_SEQ_CH_EVENT_SC_LOSS)) {
    error("SEQ_CH_EVENT 0x%02x with SC_LOSS", events);
  }
  if (want_bit_sync && done) {
    const uint32_t expected = LNT_DUMP_PHASE_VALID | ((kNhPeriod - mc.epoch_shift % kNhPeriod) % kNhPeriod);
    const uint32_t seen = h.read(LNT_DUMP_NH_PHASE(0));
    if (seen != expected) {
      error("DUMP_NH_PHASE 0x%08x after bit sync, expected 0x%08x for a staging epoch %u ahead of the signal",
            seen, expected, mc.epoch_shift);
    }
    unsigned nh_writes = 0;
    for (const LoopHarness::PhaseWrite &w : h.phase_writes) nh_writes += w.nh ? 1 : 0;
    if (nh_writes != 1) error("%u NH phase writes by the sequencer, expected 1", nh_writes);
  }
  if (!(raw(h, LNT_SEQ_EVENT_SUMMARY) & 1u)) error("SEQ_EVENT_SUMMARY bit 0 clear with events enabled and set");
  if (!(raw(h, LNT_IRQ_STATUS) & LNT_IRQ_CHAN_EVENT)) error("IRQ_STATUS.CHAN_EVENT clear after enabled events");
  h.write(LNT_SEQ_CH_EVENT_EN(0), 0);
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);
  h.clear_irq(LNT_IRQ_CHAN_EVENT);

  if (mc.epochs_after_pilot != 0) {
    unsigned long_dumps = 0;
    for (const lnt::DumpRecord &d : h.replay.dumps(0)) long_dumps += d.epochs == mc.epochs_after_pilot ? 1 : 0;
    note("%u dump records of %u epochs", long_dumps, mc.epochs_after_pilot);
    if (long_dumps < 3) error("stimulus: %u integrations of %u epochs", long_dumps, mc.epochs_after_pilot);
  }
  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  // With N = 7 a symbol can end between the last dump and the stop. The
  // channel is in PLL_LOCK with the pilot confirmed, where no slew or step is
  // committed, so the words read after the stop let the replay check it.
  if (done && mc.epochs_after_pilot != 0) h.stop(0, true);
  h.finish({});
  if (h.replay.matched_dumps(0) < mc.min_dumps) {
    error("stimulus: only %" PRIu64 " dump records matched", h.replay.matched_dumps(0));
  }
  if (h.replay.matched_meas(0) < mc.min_meas) {
    error("stimulus: only %" PRIu64 " measurement records matched", h.replay.matched_meas(0));
  }
  if (mc.mode == lnt::kModeB1cDataPilot && h.replay.matched_symbols() == 0) {
    error("stimulus: no symbol record matched");
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  note("%" PRIu64 " core cycles", tb.cycle);
}

// Epochs from a to b, both epoch counts, across the frame wrap
unsigned epochs_ahead(unsigned a, unsigned b) {
  return (b + lnt::kEpochsPerFrame - a) % lnt::kEpochsPerFrame;
}

// Signal epoch at the last delivered sample, which the channel's epoch count
// follows to within its code error
double truth_epoch(LoopHarness &h) {
  return h.truth_ticks(0, h.last_index()) / double(lnt::kTicksPerEpoch);
}

// Mode 4 with N = 7 after the pilot is confirmed, stopped half an epoch after
// a B1C data symbol that ended after the last dump
void run_symbol_stop(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, kSignalCn0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  LoopChannel setup;
  setup.mode = lnt::kModeB1cDataPilot;
  setup.sym = true;
  setup.tag = 0x64;
  setup.profile_pullin = kPullinProfile;
  setup.profile_lock = kLockProfile;
  setup.profile_coherent = kCoherentProfile;
  write_mode_profiles(h, setup.mode, setup.spacing_b1i, setup.spacing_b1c, 2);
  ModeCase mc;
  mc.mode = setup.mode;
  mc.dwell_pullin = 16;
  const SequencerPlan plan = mode_plan(mc);
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);
  h.configure(0, setup);
  h.set_sec_phase(0, true, 0);
  h.watch_phases(0);
  const uint64_t s0 = h.last_index() + 8000;
  h.start(0, h.handoff(0, setup.mode, s0, 5.0, 0.02));

  // EPOCHS 7 once the pilot is confirmed
  Progress p;
  const uint64_t limit = s0 + 90 * kEpochSampleCount;
  bool pilot = false;
  while (!pilot && h.last_index() < limit) {
    h.wait_samples(kEpochSampleCount / 4);
    if (!poll(h, 0, p)) return;
    pilot = (p.value & LNT_SEQ_CH_STATE_PILOT_CONFIRMED) != 0;
  }
  if (!pilot) {
    error("stimulus: the pilot was not confirmed within 90 epochs (SEQ_CH_STATE 0x%08x)", p.value);
    return;
  }
  const uint32_t ch_mode = (setup.mode << LNT_CH_MODE_MODE_SHIFT) | (7u << LNT_CH_MODE_EPOCHS_SHIFT) |
                           LNT_CH_MODE_DUMP_REC_EN | LNT_CH_MODE_SYM_EN;
  h.write(LNT_CH_MODE(0), ch_mode);
  h.replay.at(h.last_index() + 1, [ch_mode](lnt::Track &model) { model.write(LNT_CH_MODE(0), ch_mode); });
  note("EPOCHS 7 written at sample %" PRIu64 " in state %u", h.last_index(), p.state);

  // A 7-epoch dump after which a symbol edge comes before the next dump
  unsigned last_dump = 0;
  unsigned edge = 0;
  size_t seen = h.replay.dumps(0).size();
  bool found = false;
  while (!found && h.last_index() < limit + 40 * kEpochSampleCount) {
    h.wait_samples(kEpochSampleCount / 4);
    if (!poll(h, 0, p)) return;
    const std::vector<lnt::DumpRecord> &dumps = h.replay.dumps(0);
    for (; seen < dumps.size(); ++seen) {
      if (dumps[seen].epochs != 7) continue;
      last_dump = dumps[seen].header.epoch;
      const unsigned to_edge = (lnt::kEpochsPerB1cSymbol - last_dump % lnt::kEpochsPerB1cSymbol) %
                               lnt::kEpochsPerB1cSymbol;
      if (to_edge >= 1 && to_edge <= 6) {
        edge = (last_dump + to_edge) % lnt::kEpochsPerFrame;
        found = true;
      }
    }
  }
  if (!found) {
    error("stimulus: no 7-epoch dump with a symbol edge before the next dump");
    return;
  }
  const double stop_at = double(epochs_ahead(last_dump, edge)) + 0.5;
  const double frame = lnt::kEpochsPerFrame;
  while (std::fmod(truth_epoch(h) - double(last_dump) + 1.5 * frame, frame) - 0.5 * frame < stop_at) {
    h.wait_samples(kEpochSampleCount / 8);
  }
  note("stop at sample %" PRIu64 ", signal epoch %.2f, after the dump at epoch %u and the symbol edge at %u",
       h.last_index(), std::fmod(truth_epoch(h), lnt::kEpochsPerFrame), last_dump, edge);
  // PLL_LOCK with the pilot confirmed commits no slew and no step, so the
  // words read after the stop are all the last dump applied
  h.stop(0, true);
  h.finish({});

  // The stop cut the integration after that dump, and the symbol ending at
  // the edge was written
  const lnt::DumpRecord &last = h.replay.dumps(0).back();
  if (last.header.epoch != last_dump || last.epochs != 7) {
    error("stimulus: the last dump record ends at epoch %u after %u epochs, expected %u after 7",
          last.header.epoch, last.epochs, last_dump);
  }
  bool edge_symbol = false;
  for (const RingRecord &record : h.received) {
    const lnt::RecordHeader header = lnt::parse_header(record.words.at(0));
    if (header.type == lnt::kRecordSymbol && header.epoch == edge) edge_symbol = true;
  }
  if (!edge_symbol) error("stimulus: no symbol record ends at epoch %u", edge);

  // Words in force after the last dump, against those the last record gave
  const uint32_t block = LNT_NCO_REG(0, 0);
  h.read(block + LNT_NCO_B1C_PHASE);
  const uint32_t b1c_freq = h.read(block + LNT_NCO_B1C_FREQ);
  const uint32_t code_freq = h.read(block + LNT_NCO_CODE_FREQ);
  note("words after the dump at epoch %u: B1C 0x%08x, code 0x%08x; in the last record: B1C 0x%08x, code 0x%08x",
       last_dump, b1c_freq, code_freq, last.b1c_freq, last.code_freq);
  if (b1c_freq == last.b1c_freq && code_freq == last.code_freq) {
    error("stimulus: the dump at epoch %u left the words unchanged", last_dump);
  }
  if (h.replay.matched_symbols() < 2) error("stimulus: %" PRIu64 " symbols matched", h.replay.matched_symbols());
  if (h.replay.unchecked_symbols() != 0) {
    error("%" PRIu64 " symbols matched without their sums, although the words after the last dump were read",
          h.replay.unchecked_symbols());
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

// Mode 1 to PLL lock with the NH phase found by bit sync
LNT_TEST(joint_b1i_legacy, 90000000) {
  ModeCase mc;
  mc.mode = lnt::kModeB1iLegacy;
  mc.host_nh = false;
  run_mode(tb, mc);
}

// Mode 2 to PLL lock and a confirmed pilot, with the NH phase from the host
LNT_TEST(joint_bpsk_like, 40000000) {
  ModeCase mc;
  mc.mode = lnt::kModeB1iBpskLike;
  mc.max_epochs = 80;
  run_mode(tb, mc);
}

// Mode 2 bit sync with the staging epoch 10 ahead of the signal, so the NH
// phase is 10, and a random B1I carrier phase offset
LNT_TEST(joint_bpsk_bit_sync, 90000000) {
  ModeCase mc;
  mc.mode = lnt::kModeB1iBpskLike;
  mc.host_nh = false;
  mc.epoch_shift = 10;
  run_mode(tb, mc);
}

// Mode 4 to a confirmed pilot, then N = 7 across the frame wrap with symbols
LNT_TEST(joint_b1c_data_wrap, 50000000) {
  ModeCase mc;
  mc.mode = lnt::kModeB1cDataPilot;
  mc.start_epoch = 17950.3;
  mc.epochs_after_pilot = 7;
  mc.max_epochs = 110;
  run_mode(tb, mc);
}

// Mode 5 to COHERENT, with the combined delay valid in the records
LNT_TEST(joint_coherent, 70000000) {
  ModeCase mc;
  mc.mode = lnt::kModeJoint;
  mc.max_epochs = kJointMaxEpochs;
  run_mode(tb, mc);
}

// Mode 5 from a host start to COHERENT with the combined delay checked against
// the signal, from a smaller handoff error with short dwells, so that it runs
// in CI. The C++ reference channel on the same settings reached COHERENT within
// 80 epochs of the start in 998 of 1,000 random stimuli (median 54).
LNT_TEST(joint_coherent_ci, 45000000) {
  ModeCase mc;
  mc.mode = lnt::kModeJoint;
  mc.doppler_error_hz = 10.0;
  mc.code_error_ticks = 0.02;
  mc.dwell_pullin = 20;
  mc.dwell_sc = 5;
  mc.ambig_epochs = 5;
  mc.coherent_epochs = 5;
  mc.max_epochs = 90;
  run_mode(tb, mc);
}

// Mode 5 from a host start to COHERENT with the combined delay checked against
// the signal, short enough for make test. The handoff is 2 Hz, 0.005 tick and
// 0.05 cycle of carrier phase off, with the B1I phase tied to the B1C phase,
// and every dwell but PULL_IN is the shortest the registers take. The run ends
// once COHERENT has held 4 epochs and the pilot polarity is confirmed, which
// takes 10 epochs of PLL lock. The reference channel of the model, on these
// settings with each handoff error drawn up to twice as large, reached that
// end in 1,000 of 1,000 random starts, at most 18 epochs after the start
// (median 15), with COHERENT entered after 6 to 11 epochs and the combined
// delay within 0.023 T_s of the signal (model test test_joint_start).
LNT_TEST(joint_coherent_fast, 16000000) {
  ModeCase mc;
  mc.mode = lnt::kModeJoint;
  mc.doppler_error_hz = 2.0;
  mc.code_error_ticks = 0.005;
  mc.carrier_error_cycles = 0.05;
  mc.dwell_pullin = 3;
  mc.dwell_pll = 1;
  mc.dwell_sc = 1;
  mc.ambig_epochs = 1;
  mc.coherent_epochs = 4;
  mc.max_epochs = 30;
  mc.min_dumps = 10;
  mc.min_meas = 8;
  run_mode(tb, mc);
}

// Mode 5 to COHERENT, then subcarrier losses by B1I power drops, fallback and the
// retries up to RETRY_LIMIT.SC
LNT_TEST(joint_fallback, 130000000) {
  ModeCase mc;
  mc.mode = lnt::kModeJoint;
  mc.max_epochs = kJointMaxEpochs;
  mc.fallback = ModeCase::Fallback::kRetries;
  run_mode(tb, mc);
}

// Mode 5 to COHERENT, a short loss of B1I power, fallback and a retry back to COHERENT
LNT_TEST(joint_b1i_loss, 100000000) {
  ModeCase mc;
  mc.mode = lnt::kModeJoint;
  mc.max_epochs = kJointMaxEpochs;
  mc.fallback = ModeCase::Fallback::kB1iPower;
  run_mode(tb, mc);
}

// Mode 4 with N = 7, stopped just after a B1C data symbol that ended after
// the last dump, so part of that symbol ran on the words the last dump applied
LNT_TEST(b1c_symbol_stop, 30000000) { run_symbol_stop(tb); }

}  // namespace lnt_tb
