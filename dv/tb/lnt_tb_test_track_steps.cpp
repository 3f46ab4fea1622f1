// Short closed-loop runs of several channels from host handoffs
#include "lnt_tb_test_track_steps.h"

#include <cinttypes>
#include <cmath>

namespace lnt_tb {

namespace {

constexpr unsigned kStatePullIn = 2;
constexpr unsigned kStatePllLock = 3;
constexpr unsigned kNhPeriod = 20;

// The dwells of loop_b1c_track: the channels stay in PULL_IN for the run
SequencerPlan track_plan() {
  SequencerPlan plan;
  plan.dwell_pullin = 70;
  plan.dwell_pll = 6;
  plan.loss_count = 40;
  plan.pll_lock_thr = 13107;
  plan.code_lock_thr = 0x1A00;
  plan.lock_filter = 2;
  return plan;
}

bool uses_b1i_dll(unsigned mode) {
  return mode == lnt::kModeB1iLegacy || mode == lnt::kModeB1iBpskLike || mode == lnt::kModeJoint;
}

void write_case_profiles(LoopHarness &h, unsigned channel, const TrackCase &item) {
  const double gain = uses_b1i_dll(item.mode) ? (32.0 - double(item.spacing_b1i)) / 32.0
                                              : (32.0 - 3.0 * double(item.spacing_b1c)) / 48.0;
  LoopProfile pullin;
  pullin.pll_hz = 40.0;
  pullin.pll_second_order = true;
  pullin.fll_hz = 15.0;
  pullin.fll_second_order = false;
  pullin.dll_hz = 5.0;
  pullin.pullin_log2 = 2;
  h.write_profile(2 * channel, pullin, gain);
  LoopProfile lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  h.write_profile(2 * channel + 1, lock, gain);
}

}  // namespace

void run_track_cases(LoopHarness &h, const std::vector<lnt::SatelliteParams> &satellites,
                     const std::vector<TrackCase> &cases, const TrackLimits &limits) {
  Bench &tb = h.tb;
  if (cases.size() > 4) fail_now("testbench: at most four cases, for eight profiles");
  h.start_signal(satellites, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < satellites.size(); ++k) h.load_satellite(k);
  const SequencerPlan plan = track_plan();
  h.write_sequencer(plan);
  tb.axi.aw_stall = StallConfig{2500, 400, 10};
  tb.axi.w_stall = StallConfig{2500, 400, 10};
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  // Staging epochs equal the signal's, so both wipe-off phases are 0
  const uint64_t s0 = h.last_index() + 8000 + 2000 * cases.size();
  for (unsigned c = 0; c < cases.size(); ++c) {
    const TrackCase &item = cases[c];
    write_case_profiles(h, c, item);
    LoopChannel setup;
    setup.mode = item.mode;
    setup.spacing_b1i = item.spacing_b1i;
    setup.spacing_b1c = item.spacing_b1c;
    setup.satellite = item.satellite;
    setup.tag = 0x60 + c;
    setup.profile_pullin = 2 * c;
    setup.profile_lock = 2 * c + 1;
    setup.profile_coherent = 2 * c + 1;
    h.configure(c, setup);
    if (item.mode != lnt::kModeB1iLegacy) h.set_sec_phase(c, true, 0);
    if (uses_b1i_dll(item.mode)) h.set_nh_phase(c, true, 0 % kNhPeriod);
    h.watch_phases(c);
    h.start(c, h.handoff(item.satellite, item.mode, s0 + 37 * c, item.doppler_error_hz,
                         item.code_error_ticks));
    note("channel %u: mode %u, spacings %u/16 B1I and %u/16 B1C chip, handoff %.1f Hz and "
         "%.3f tick off, Doppler %.1f Hz",
         c, item.mode, item.spacing_b1i, item.spacing_b1c, item.doppler_error_hz,
         item.code_error_ticks, h.truth_doppler(item.satellite, s0));
  }
  for (unsigned c = 0; c < cases.size(); ++c) {
    h.wait_until([&] { return (h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & 3u) == 2u; },
                 2 * kEpochSampleCount, "the channels to run");
  }

  if (limits.during) limits.during(s0);
  const uint64_t end = s0 + uint64_t(limits.epochs * double(kEpochSampleCount));
  while (h.last_index() < end) {
    h.wait_samples(kEpochSampleCount / 2);
    for (unsigned c = 0; c < cases.size(); ++c) {
      const uint32_t state = h.seq_state(c) & LNT_SEQ_CH_STATE_STATE_MASK;
      if (state != kStatePullIn && state != kStatePllLock) {
        fail_now("channel %u left tracking: state %u at sample %" PRIu64, c, state,
                 h.last_index());
      }
    }
  }
  h.service();

  for (unsigned c = 0; c < cases.size(); ++c) {
    const TrackCase &item = cases[c];
    const std::vector<lnt::MeasRecord> &records = h.meas[c];
    if (records.empty() || records.back().index < s0 + uint64_t((limits.epochs - 2.0) *
                                                                double(kEpochSampleCount))) {
      error("stimulus: channel %u has no measurement record near the end of the run", c);
      continue;
    }
    const TruthError first = truth_error(h, records.front(), item.satellite);
    const TruthError last = truth_error(h, records.back(), item.satellite);
    note("channel %u: first record %.2f Hz and %.4f tick off, last record %.2f Hz and %.4f tick "
         "off (%s)",
         c, first.freq_hz, first.code_ticks, last.freq_hz, last.code_ticks,
         lnt::describe(records.back()).c_str());
    if (std::fabs(last.freq_hz) > limits.freq_shrink * std::fabs(item.doppler_error_hz)) {
      error("channel %u: carrier %.2f Hz off after %.1f epochs, expected within %.0f%% of the "
            "%.1f Hz handoff error",
            c, last.freq_hz, limits.epochs, 100.0 * limits.freq_shrink, item.doppler_error_hz);
    }
    if (std::fabs(last.code_ticks) > limits.code_limit_ticks) {
      error("channel %u: code %.4f tick off after %.1f epochs, limit %.3f", c, last.code_ticks,
            limits.epochs, limits.code_limit_ticks);
    }
  }

  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  if (limits.at_end) limits.at_end();
  h.finish({});
  for (unsigned c = 0; c < cases.size(); ++c) {
    const uint64_t wanted = uint64_t(limits.epochs) - 3;
    if (h.replay.matched_dumps(c) < wanted) {
      error("stimulus: only %" PRIu64 " dump records of channel %u matched the replay",
            h.replay.matched_dumps(c), c);
    }
    if (h.replay.matched_meas(c) < wanted / 2) {
      error("stimulus: only %" PRIu64 " measurement records of channel %u matched the replay",
            h.replay.matched_meas(c), c);
    }
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

}  // namespace lnt_tb
