// Joint mode in closed loop at both ends of the Doppler range, under a fast vehicle's Doppler rate
#include <algorithm>
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_doppler_ends.h"

namespace lnt_tb {

namespace {

constexpr double kB1cEdgeHz = 49900.0;
constexpr double kB1cRateHzS = 300.0;
constexpr double kT0 = 1.0e-3;
constexpr double kTwoTo32 = 4294967296.0;

constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePullIn = 2;
constexpr unsigned kStatePllLock = 3;
constexpr unsigned kStateScEnable = 4;
constexpr unsigned kStateAmbiguity = 5;
constexpr unsigned kStateCoherent = 6;
constexpr unsigned kStateFallback = 7;
constexpr unsigned kStateReacq = 8;
constexpr unsigned kEventsAll = 0xFF;

// Signal, handoff errors, dwells and profiles of joint_coherent_fast
constexpr double kCn0 = 60.0;
constexpr double kDopplerErrorHz = 2.0;
constexpr double kCodeErrorTicks = 0.005;
constexpr double kCarrierErrorCycles = 0.05;
constexpr unsigned kDwellPullin = 3;
constexpr unsigned kCoherentEpochs = 10;
constexpr uint64_t kMaxEpochs = 40;
constexpr double kDelayLimitTs = 0.25;

// The wipe-off table read under its two-step dither lies 1/32 cycle ahead of
// the NCO phase on average, and the staged phases leave that out, so each
// replica starts 0.05 + 1/32 cycle ahead of its carrier
constexpr double kTableLeadCycles = 1.0 / 32.0;

struct Bandwidths {
  double pull_pll_hz = 40.0;
  double pull_fll_hz = 15.0;
  double pull_dll_hz = 5.0;
  double lock_pll_hz = 30.0;
};

// Noise-free carrier loop of the specification's loop filters, in Hz and
// cycles, against a signal whose Doppler moves at rate_hz_s from the start
// sample. Integration k runs from edges[k] to edges[k + 1] (seconds after the
// start sample). The handoff word is doppler_error_hz off and the replica
// phase carrier_error_cycles ahead. The first dwell integrations run the
// pull-in profile (second-order PLL and first-order FLL on e_f), the rest
// the third-order PLL of LOCK and COHERENT. Entry k is the word in force over
// integration k, less the signal's Doppler at the start sample.
//
// The acceleration state a is still zero when PLL_LOCK begins, because the
// pull-in profile has PLL_K3 = 0 and FLL_K2 = 0, so the ramp reaches the
// third-order loop as a step of acceleration. Its response, and not the
// noise, sets the frequency error over the first 100 ms of lock.
std::vector<double> noise_free_words(const Bandwidths &bw, double rate_hz_s, double doppler_error_hz,
                                     double carrier_error_cycles, unsigned dwell,
                                     const std::vector<double> &edges) {
  const double wp = bw.pull_pll_hz / 0.53;
  const double wf = bw.pull_fll_hz / 0.53;
  const double wl = bw.lock_pll_hz / 0.7845;
  const size_t count = edges.size() - 1;
  std::vector<double> word(count + 2, doppler_error_hz);
  double v = doppler_error_hz;
  double a = 0.0;
  // Replica phase at the start of the integration, against the signal's
  // phase less its ramp
  double replica = carrier_error_cycles;
  for (size_t k = 0; k < count; ++k) {
    const double begin = edges[k];
    // Mean of signal minus replica phase over a span, in cycles
    const auto mean_error = [&](double from, double to) {
      const double ramp = rate_hz_s * (to * to * to - from * from * from) / (6.0 * (to - from));
      return ramp - (replica + word[k] * (0.5 * (from + to) - begin));
    };
    const double middle = 0.5 * (begin + edges[k + 1]);
    const double e_p = mean_error(begin, edges[k + 1]);
    const double e_f = mean_error(middle, edges[k + 1]) - mean_error(begin, middle);
    const double ehat = e_p + (v - word[k]) * kT0 / 2 + (v - word[k + 1]) * kT0;
    if (k < dwell) {
      v += wp * wp * kT0 * ehat + 2000.0 * 1.414 * wf * kT0 * e_f;
      word[k + 2] = v + 1.414 * wp * ehat;
    } else {
      a += wl * wl * wl * kT0 * kT0 * ehat;
      v += 1.1 * wl * wl * kT0 * ehat + a;
      word[k + 2] = v + 2.4 * wl * ehat;
    }
    replica += word[k] * (edges[k + 1] - begin);
  }
  word.resize(count);
  return word;
}

struct ChannelRun {
  unsigned satellite = 0;
  double sign = 1.0;
  uint64_t start = 0;
  unsigned state = kStateIdle;
  uint32_t value = 0;
  uint64_t coherent_from = 0;
  bool coherent = false;
  std::vector<std::pair<unsigned, uint64_t>> path;
};

uint32_t raw_read(LoopHarness &h, uint32_t addr) {
  uint32_t value = 0;
  if (h.tb.raw_read(addr, value) != kRespOkay) error("read 0x%05x refused", addr);
  return value;
}

bool poll(LoopHarness &h, unsigned channel, ChannelRun &run) {
  run.value = h.seq_state(channel);
  const unsigned state = run.value & LNT_SEQ_CH_STATE_STATE_MASK;
  if (state != run.state) {
    note("channel %u enters state %u at sample %" PRIu64 ", %.2f epochs from its start (SEQ_CH_STATE 0x%08x)",
         channel, state, h.last_index(), (double(h.last_index()) - double(run.start)) / kEpochSampleCount,
         run.value);
    run.state = state;
    run.path.emplace_back(state, h.last_index());
    if (state == kStateCoherent && !run.coherent) {
      run.coherent = true;
      run.coherent_from = h.last_index();
    }
  }
  if (state == kStateIdle || state == kStateReacq || state == kStateFallback) {
    error("channel %u left the lock sequence: SEQ_CH_STATE 0x%08x", channel, run.value);
    return false;
  }
  return true;
}

// 1-sigma noise of the two-quadrant PLL discriminator on a 1 ms prompt at
// cn0_dbhz, in cycles, for a high signal-to-noise ratio
double pll_sigma_cycles(double cn0_dbhz) {
  const double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return 1.0 / (2.0 * M_PI * std::sqrt(2.0 * cn0 * kT0));
}

// 1-sigma code jitter of a coherent early-minus-late DLL with spacing d chips
double dll_sigma_chips(double cn0_dbhz, double bandwidth_hz, double d) {
  const double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return std::sqrt(bandwidth_hz * d / (2.0 * cn0));
}

}  // namespace

// Mode 5 at +49.9 kHz and -49.9 kHz apparent B1C Doppler, the carrier its
// loop controls, each moving outward at 300 Hz/s as in b1i_doppler_ends. The
// B1I carrier, which PULL_IN tracks on its prompt, then sits at 109/110 of
// that less the subcarrier. PULL_IN runs the carrier loop of b1i_doppler_ends
// on the B1I prompt, so the run lasts 60 epochs for the same reason, and the
// bound on the B1C word is that test's, scaled by 110/109 (the reference
// channel of the model on this stimulus was within 8.1 Hz at epoch 60 in 400
// of 400 starts).
LNT_TEST(joint_doppler_ends, 40000000) {
  constexpr double kPullInCn0 = 55.0;
  constexpr double kHandoffErrorHz = 40.0;
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int sign : {1, -1}) {
    lnt::SatelliteParams satellite = random_satellite(tb.rng, kPullInCn0, -1.0);
    satellite.doppler_hz = sign * kB1cEdgeHz;
    satellite.doppler_rate_hz_s = sign * kB1cRateHzS;
    satellites.push_back(satellite);
  }
  std::vector<TrackCase> cases(2);
  for (unsigned c = 0; c < 2; ++c) {
    cases[c].mode = lnt::kModeJoint;
    cases[c].satellite = c;
    cases[c].doppler_error_hz = c == 0 ? kHandoffErrorHz : -kHandoffErrorHz;
    cases[c].code_error_ticks = c == 0 ? 0.1 : -0.1;
  }
  const double freq_bound_hz = 5.0 * pullin_word_sigma_hz(kPullInCn0) * 110.0 / 109.0;
  note("carrier bound %.2f Hz, 5 sigma of the pull-in loop's word noise at %.0f dB-Hz", freq_bound_hz, kPullInCn0);
  TrackLimits limits;
  limits.epochs = 60.0;
  limits.freq_shrink = freq_bound_hz / kHandoffErrorHz;
  limits.code_limit_ticks = 0.06;

  // Nothing of a running channel's own generation may be dropped, so
  // STALE_DROP must still read 0 before the stops at the end
  limits.at_end = [&h] {
    for (unsigned c = 0; c < 2; ++c) {
      note("channel %u: SEQ_CH_STATE 0x%08x at the end", c, h.seq_state(c));
      for (const lnt::MeasRecord &record : h.meas[c]) {
        const TruthError e = truth_error(h, record, c);
        note("channel %u record at sample %llu: state %u, PLL_LOCKED %d, %.2f Hz and %.4f tick off", c,
             static_cast<unsigned long long>(record.index), record.state, record.pll_locked, e.freq_hz,
             e.code_ticks);
      }
    }
    const uint32_t stale = h.counter(LNT_CNT_STALE_DROP);
    if (stale != 0) error("STALE_DROP reads %u before the channels are stopped", stale);
  };
  run_track_cases(h, satellites, cases, limits);
}

// Both channels of joint_doppler_ends taken on from PULL_IN through PLL_LOCK,
// SC_ENABLE and AMBIGUITY to COHERENT at +49.9 kHz and -49.9 kHz apparent B1C
// Doppler, still moving outward at 300 Hz/s, on the handoff errors, dwells and
// profiles of joint_coherent_fast. The run ends once both have held COHERENT
// for 10 epochs with the pilot polarity confirmed.
//
// The carrier error of every record in COHERENT is checked against the
// noise-free carrier loop of the specification for the test's bandwidths
// (noise_free_words), within 6 sigma of the word noise that the lock PLL's
// proportional path gives on P_C. P_C is taken 3 dB below the signal's C/N0
// for its 86% share of the B1C power, the BOC(6,1) noise it carries and the
// quantization loss. The code error of the last record must stay within the
// handoff error plus 6 sigma of the pull-in DLL's jitter, because the
// carrier-aided DLL sees no ramp and the 2 Hz lock DLL closes only part of
// the handoff error within the run.
LNT_TEST(joint_doppler_ends_coherent, 30000000) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int sign : {1, -1}) {
    lnt::SatelliteParams satellite = random_satellite(tb.rng, kCn0, -1.0);
    satellite.doppler_hz = sign * kB1cEdgeHz;
    satellite.doppler_rate_hz_s = sign * kB1cRateHzS;
    satellites.push_back(satellite);
  }
  h.start_signal(satellites, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < satellites.size(); ++k) h.load_satellite(k);

  // Profiles of the joint tests: pull-in, LOCK with the 25 Hz subcarrier
  // branch, COHERENT with the 10 Hz one
  const unsigned spacing_b1i = 8;
  const double dll_gain = (32.0 - double(spacing_b1i)) / 32.0;
  write_mode_profiles(h, lnt::kModeJoint, spacing_b1i, 4, 2);
  const Bandwidths bw;
  LoopProfile lock;
  lock.pll_hz = bw.lock_pll_hz;
  lock.dll_hz = 2.0;
  lock.sc_hz = 25.0;
  h.write_profile(kLockProfile, lock, dll_gain);

  SequencerPlan plan;
  plan.dwell_pullin = kDwellPullin;
  plan.dwell_pll = 1;
  plan.loss_count = 40;
  plan.pll_lock_thr = 13107;
  plan.lock_filter = 2;
  plan.dwell_sc = 1;
  plan.ambig_epochs = 1;
  plan.fallback_dwell = 15;
  plan.retry_limit = 0x302;
  h.write_sequencer(plan);
  tb.axi.aw_stall = StallConfig{2500, 800, 10};
  tb.axi.w_stall = StallConfig{2500, 800, 10};
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  // Staging epochs equal the signal's, so both wipe-off phases are 0, and
  // both carrier phases are off by the same amount, so the B1I phase stays
  // tied to the B1C phase as in the signal
  const uint64_t s0 = h.last_index() + 8000 + 2000 * satellites.size();
  std::vector<ChannelRun> runs(2);
  for (unsigned c = 0; c < 2; ++c) {
    ChannelRun &run = runs[c];
    run.satellite = c;
    run.sign = c == 0 ? 1.0 : -1.0;
    run.start = s0 + 37 * c;
    LoopChannel setup;
    setup.mode = lnt::kModeJoint;
    setup.sym = true;
    setup.spacing_b1i = spacing_b1i;
    setup.satellite = c;
    setup.tag = 0x70 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    setup.profile_coherent = kCoherentProfile;
    h.configure(c, setup);
    h.write(LNT_SEQ_CH_EVENT_EN(c), kEventsAll);
    h.set_sec_phase(c, true, 0);
    h.set_nh_phase(c, true, 0);
    h.watch_phases(c);
    lnt::Staging staging = h.handoff(c, setup.mode, run.start, run.sign * kDopplerErrorHz,
                                     run.sign * kCodeErrorTicks);
    const lnt::Staging exact = h.truth(c, setup.mode, run.start);
    const uint32_t phase_error = uint32_t(std::llround(kCarrierErrorCycles * kTwoTo32));
    staging.b1c_phase = exact.b1c_phase + phase_error;
    staging.b1i_phase = exact.b1i_phase + phase_error;
    h.start(c, staging);
    note("channel %u: mode 5 from %.1f Hz, %.3f tick and %.2f cycle off, Doppler %.1f Hz, rate %.0f Hz/s", c,
         run.sign * kDopplerErrorHz, run.sign * kCodeErrorTicks, kCarrierErrorCycles,
         h.truth_doppler(c, run.start), run.sign * kB1cRateHzS);
  }

  // Both channels through the lock sequence, then COHERENT held with the
  // pilot polarity confirmed
  const uint64_t limit = s0 + kMaxEpochs * kEpochSampleCount;
  bool done = false;
  bool tracking = true;
  while (tracking && !done && h.last_index() < limit) {
    h.wait_samples(kEpochSampleCount / 4);
    done = true;
    for (unsigned c = 0; c < 2; ++c) {
      ChannelRun &run = runs[c];
      if (!poll(h, c, run)) tracking = false;
      const bool pilot = (run.value & LNT_SEQ_CH_STATE_PILOT_CONFIRMED) != 0;
      const bool held = run.state == kStateCoherent &&
                        h.last_index() >= run.coherent_from + kCoherentEpochs * kEpochSampleCount;
      done = done && held && pilot;
    }
  }
  if (!done) error("the channels did not both hold COHERENT for %u epochs within %" PRIu64 " epochs", kCoherentEpochs,
                   kMaxEpochs);
  note("end at sample %" PRIu64 ", %.1f epochs after the start sample", h.last_index(),
       double(h.last_index() - s0) / kEpochSampleCount);
  h.wait_samples(kEpochSampleCount / 2);
  h.service();

  // Every state of the lock sequence in order
  const unsigned sequence[] = {kStatePullIn, kStatePllLock, kStateScEnable, kStateAmbiguity, kStateCoherent};
  for (unsigned c = 0; c < 2; ++c) {
    std::vector<unsigned> seen;
    for (const lnt::MeasRecord &record : h.meas[c]) {
      if (seen.empty() || seen.back() != record.state) seen.push_back(record.state);
    }
    for (const auto &step : runs[c].path) {
      if (step.first >= kStatePullIn && std::find(seen.begin(), seen.end(), step.first) == seen.end()) {
        seen.push_back(step.first);
      }
    }
    std::sort(seen.begin(), seen.end());
    for (unsigned state : sequence) {
      if (std::find(seen.begin(), seen.end(), state) == seen.end()) {
        error("channel %u: state %u seen neither in SEQ_CH_STATE nor in a measurement record", c, state);
      }
    }
  }

  // Records against the signal
  const double sigma_f = 2.4 * (bw.lock_pll_hz / 0.7845) * pll_sigma_cycles(kCn0 - 3.0);
  const double freq_margin = 6.0 * sigma_f;
  const double code_bound = kCodeErrorTicks + 6.0 * dll_sigma_chips(kCn0 - 3.0, bw.pull_dll_hz, spacing_b1i / 16.0);
  for (unsigned c = 0; c < 2; ++c) {
    const ChannelRun &run = runs[c];
    const std::vector<lnt::MeasRecord> &records = h.meas[c];
    // Integration edges of a channel on the truth's words
    std::vector<double> edges{0.0};
    for (uint64_t n = run.start; n < h.last_index();) {
      n = next_epoch_edge(h, run.satellite, n + 1);
      edges.push_back(double(n - run.start) / lnt::kSampleRate);
    }
    const double rate = run.sign * kB1cRateHzS;
    const std::vector<double> words = noise_free_words(bw, rate, run.sign * kDopplerErrorHz,
                                                       kCarrierErrorCycles + kTableLeadCycles, kDwellPullin, edges);
    const auto predicted = [&](uint64_t index) {
      const double t = double(index - run.start) / lnt::kSampleRate;
      const size_t k = std::upper_bound(edges.begin(), edges.end(), t) - edges.begin() - 1;
      return words[std::min(k, words.size() - 1)] - rate * t;
    };
    unsigned previous = 0;
    unsigned coherent = 0;
    double worst_delay = 0.0;
    double worst_freq = 0.0;
    // Prompt angles of the first integrations, two-quadrant, in cycles
    const std::vector<lnt::DumpRecord> &dumps = h.replay.dumps(c);
    for (size_t i = 0; i < dumps.size() && i < 6; ++i) {
      const lnt::DumpRecord &d = dumps[i];
      const auto angle = [](double re, double im) { return re == 0.0 ? 0.0 : std::atan(im / re) / (2.0 * M_PI); };
      note("channel %u dump %zu epoch %u: B1I prompt %.4f cycle, pilot prompt %.4f cycle", c, i, d.header.epoch,
           angle(d.re[lnt::kB1iP], d.im[lnt::kB1iP]), angle(d.re[lnt::kPilotP], d.im[lnt::kPilotP]));
    }
    for (const lnt::MeasRecord &record : records) {
      const std::string what = lnt::describe(record);
      if (record.index >= run.start) {
        const TruthError e = truth_error(h, record, run.satellite);
        note("channel %u record at %.2f epochs: state %u, carrier %.2f Hz off (noise-free loop %.2f Hz), code %.4f tick",
             c, double(record.index - run.start) / kEpochSampleCount, record.state, e.freq_hz,
             predicted(record.index), e.code_ticks);
      }
      if (record.state < previous) error("%s: state %u after state %u", what.c_str(), record.state, previous);
      previous = record.state;
      if (record.comb_valid != (record.state == kStateCoherent)) {
        error("%s: COMB_VALID %d in state %u", what.c_str(), record.comb_valid, record.state);
      }
      if (record.code_locked != (record.cn0 >= plan.code_lock_thr)) {
        error("%s: CODE_LOCKED disagrees with C/N0 against threshold %u", what.c_str(), plan.code_lock_thr);
      }
      const unsigned __int128 cd = spec_combined_delay(record);
      if (record.delay_int != uint32_t(cd >> 32) || record.delay_frac != uint32_t(cd)) {
        error("%s: combined delay differs from the formula on the latched fields", what.c_str());
      }
      if (record.state != kStateCoherent || record.index < run.start) continue;

      // Combined delay against the signal's code delay, in T_s
      ++coherent;
      const double truth_ts = 14.0 * h.truth_ticks(run.satellite, record.index + 1);
      const double delay_ts = double(record.delay_int) + double(record.delay_frac) / kTwoTo32;
      double error_ts = std::fmod(delay_ts - truth_ts, double(kFrameTs));
      if (error_ts > double(kFrameTs) / 2) error_ts -= double(kFrameTs);
      if (error_ts < -double(kFrameTs) / 2) error_ts += double(kFrameTs);
      worst_delay = std::max(worst_delay, std::fabs(error_ts));
      if (std::fabs(error_ts) > kDelayLimitTs) {
        error("%s: combined delay %.4f T_s off the signal's code delay", what.c_str(), error_ts);
      }

      // Carrier word against the noise-free loop
      const TruthError e = truth_error(h, record, run.satellite);
      const double deviation = e.freq_hz - predicted(record.index);
      worst_freq = std::max(worst_freq, std::fabs(deviation));
      if (std::fabs(deviation) > freq_margin) {
        error("%s: carrier %.2f Hz off the signal, the noise-free loop %.2f Hz, more than %.2f Hz apart",
              what.c_str(), e.freq_hz, predicted(record.index), freq_margin);
      }
    }
    note("channel %u: %u measurement records in COHERENT, combined delay at most %.4f T_s off the signal, carrier "
         "at most %.2f Hz from the noise-free loop",
         c, coherent, worst_delay, worst_freq);
    if (coherent < kCoherentEpochs / 2) error("stimulus: channel %u has %u measurement records in COHERENT", c, coherent);
    if (records.empty()) {
      error("stimulus: channel %u has no measurement record", c);
      continue;
    }
    const lnt::MeasRecord &last = records.back();
    const TruthError e = truth_error(h, last, run.satellite);
    note("channel %u: last record %.2f Hz and %.4f tick off the signal, the noise-free loop %.2f Hz (%s)", c,
         e.freq_hz, e.code_ticks, predicted(last.index), lnt::describe(last).c_str());
    if (std::fabs(e.code_ticks) > code_bound) {
      error("channel %u: code %.4f tick off the signal at the end, bound %.4f", c, e.code_ticks, code_bound);
    }
    if (std::fabs(e.freq_hz - predicted(last.index)) > freq_margin) {
      error("channel %u: carrier %.2f Hz off at the end, %.2f Hz from the noise-free loop, bound %.2f", c, e.freq_hz,
            e.freq_hz - predicted(last.index), freq_margin);
    }
  }
  note("bounds: carrier within %.2f Hz of the noise-free loop, code within %.4f tick", freq_margin, code_bound);

  // Events, then the interrupt they raised
  for (unsigned c = 0; c < 2; ++c) {
    const uint32_t events = raw_read(h, LNT_SEQ_CH_EVENT(c));
    note("channel %u: SEQ_CH_EVENT 0x%02x, SEQ_CH_STATE 0x%08x", c, events, runs[c].value);
    if (!(events & LNT_SEQ_CH_EVENT_STATE)) error("channel %u: SEQ_CH_EVENT 0x%02x without STATE", c, events);
    if (events & (LNT_SEQ_CH_EVENT_CODE_LOSS | LNT_SEQ_CH_EVENT_CARRIER_LOSS | LNT_SEQ_CH_EVENT_SC_LOSS)) {
      error("channel %u: SEQ_CH_EVENT 0x%02x reports a loss", c, events);
    }
    if (done && !(events & LNT_SEQ_CH_EVENT_PILOT)) error("channel %u: SEQ_CH_EVENT 0x%02x without PILOT", c, events);
    h.write(LNT_SEQ_CH_EVENT_EN(c), 0);
    h.write(LNT_SEQ_CH_EVENT(c), kEventsAll);
  }
  h.clear_irq(LNT_IRQ_CHAN_EVENT);

  // Nothing of a running channel's own generation may be dropped
  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  const uint32_t stale = h.counter(LNT_CNT_STALE_DROP);
  if (stale != 0) error("STALE_DROP reads %u before the channels are stopped", stale);
  h.finish({});
  for (unsigned c = 0; c < 2; ++c) {
    note("channel %u: %" PRIu64 " dump and %" PRIu64 " measurement records matched the replay", c,
         h.replay.matched_dumps(c), h.replay.matched_meas(c));
    if (h.replay.matched_dumps(c) < 12) error("stimulus: only %" PRIu64 " dump records of channel %u matched", h.replay.matched_dumps(c), c);
    if (h.replay.matched_meas(c) < 10) error("stimulus: only %" PRIu64 " measurement records of channel %u matched", h.replay.matched_meas(c), c);
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace lnt_tb
