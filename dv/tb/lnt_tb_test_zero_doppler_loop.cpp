// Joint mode in closed loop at 0 Hz apparent B1C Doppler, with the carrier started off its true phase
#include <algorithm>
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kStateReacq = 8;
constexpr unsigned kStateIdle = 0;
constexpr unsigned kStateCoherent = 6;
constexpr double kCarrierOffsetCycles = 0.06;
constexpr double kSignalCn0 = 50.0;
constexpr uint64_t kRunEpochs = 100;
constexpr uint64_t kMeanEpochs = 50;
constexpr uint64_t kMaxEpochs = 100;
// S1: a carrier parked off its phase would bias the subcarrier delay by up
// to T_s/8. The mean over the last 50 epochs must stay below T_s/32.
constexpr double kMeanLimitTs = 1.0 / 32.0;

// The channel starts on the true words, so a short pull-in dwell is enough
SequencerPlan zero_plan() {
  SequencerPlan plan;
  plan.dwell_pullin = 20;
  plan.dwell_pll = 6;
  plan.loss_count = 40;
  plan.pll_lock_thr = 13107;
  plan.lock_filter = 2;
  plan.dwell_sc = 10;
  plan.ambig_epochs = 10;
  plan.fallback_dwell = 15;
  plan.retry_limit = 0x302;
  return plan;
}

double delay_error_ts(LoopHarness &h, const lnt::MeasRecord &record) {
  const double truth_ts = 14.0 * h.truth_ticks(0, record.index + 1);
  const double delay_ts = double(record.delay_int) + double(record.delay_frac) / 4294967296.0;
  double error_ts = std::fmod(delay_ts - truth_ts, double(kFrameTs));
  if (error_ts > double(kFrameTs) / 2) error_ts -= double(kFrameTs);
  if (error_ts < -double(kFrameTs) / 2) error_ts += double(kFrameTs);
  return error_ts;
}

}  // namespace

LNT_TEST(zero_doppler_loop, 90000000) {
  LoopHarness h(tb);
  lnt::SatelliteParams satellite = random_satellite(tb.rng, kSignalCn0, -1.0);
  satellite.doppler_hz = 0.0;
  satellite.doppler_rate_hz_s = 0.0;
  h.start_signal({satellite}, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  LoopChannel setup;
  setup.mode = lnt::kModeJoint;
  setup.sym = true;
  setup.tag = 0x55;
  setup.profile_pullin = kPullinProfile;
  setup.profile_lock = kLockProfile;
  setup.profile_coherent = kCoherentProfile;
  write_mode_profiles(h, setup.mode, setup.spacing_b1i, setup.spacing_b1c, 2);
  const SequencerPlan plan = zero_plan();
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);
  h.configure(0, setup);
  h.set_sec_phase(0, true, 0);
  h.set_nh_phase(0, true, 0);
  h.watch_phases(0);

  // The true words and code phase, with the B1C carrier 0.06 cycle ahead
  const uint64_t s0 = h.last_index() + 8000;
  lnt::Staging staging = h.truth(0, setup.mode, s0);
  staging.b1c_phase += uint32_t(std::llround(kCarrierOffsetCycles * 4294967296.0));
  h.start(0, staging);
  note("joint mode at 0 Hz, B1C word 0x%08x, B1I word 0x%08x, carrier %.2f cycle off", 
       staging.b1c_freq, staging.b1i_freq, kCarrierOffsetCycles);

  uint64_t coherent_at = 0;
  unsigned last_state = 0;
  uint64_t end = s0 + kRunEpochs * kEpochSampleCount;
  while (h.last_index() < end) {
    h.wait_samples(kEpochSampleCount / 4);
    const uint32_t value = h.seq_state(0);
    const unsigned state = value & LNT_SEQ_CH_STATE_STATE_MASK;
    if (state != last_state) {
      note("channel 0 enters state %u at sample %" PRIu64 " (SEQ_CH_STATE 0x%08x)", state,
           h.last_index(), value);
      last_state = state;
    }
    if (state == kStateReacq || state == kStateIdle) {
      error("channel 0 left tracking: SEQ_CH_STATE 0x%08x", value);
      break;
    }
    if (state == kStateCoherent && coherent_at == 0) {
      coherent_at = h.last_index();
      end = std::max(end, coherent_at + kMeanEpochs * kEpochSampleCount);
    }
    if (coherent_at == 0 && h.last_index() > s0 + kMaxEpochs * kEpochSampleCount) break;
  }
  h.service();

  // The last 50 epochs, all of them in COHERENT
  const uint64_t from = h.last_index() - kMeanEpochs * kEpochSampleCount;
  double sum = 0.0;
  double worst = 0.0;
  unsigned count = 0;
  for (const lnt::MeasRecord &record : h.meas[0]) {
    if (record.index < from) continue;
    if (record.state != kStateCoherent || !record.comb_valid) {
      error("%s: not COHERENT with a valid combined delay in the last %" PRIu64 " epochs",
            lnt::describe(record).c_str(), kMeanEpochs);
      continue;
    }
    const unsigned __int128 cd = spec_combined_delay(record);
    if (record.delay_int != uint32_t(cd >> 32) || record.delay_frac != uint32_t(cd)) {
      error("%s: combined delay differs from the formula on the latched fields",
            lnt::describe(record).c_str());
    }
    const double e = delay_error_ts(h, record);
    sum += e;
    worst = std::max(worst, std::fabs(e));
    ++count;
  }
  if (coherent_at == 0) error("channel 0 never reached COHERENT");
  if (count < 20) {
    error("stimulus: only %u measurement records in the last %" PRIu64 " epochs", count,
          kMeanEpochs);
  } else {
    const double mean = sum / count;
    note("%u records in the last %" PRIu64 " epochs: mean combined delay error %.5f T_s, worst "
         "%.4f T_s",
         count, kMeanEpochs, mean, worst);
    if (std::fabs(mean) >= kMeanLimitTs) {
      error("mean combined delay error %.5f T_s over the last %" PRIu64 " epochs, limit %.5f T_s",
            mean, kMeanEpochs, kMeanLimitTs);
    }
  }

  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  h.finish({});
  if (h.replay.matched_dumps(0) < kRunEpochs - 5) {
    error("stimulus: only %" PRIu64 " dump records matched the replay", h.replay.matched_dumps(0));
  }
  if (h.replay.matched_meas(0) < 40) {
    error("stimulus: only %" PRIu64 " measurement records matched", h.replay.matched_meas(0));
  }
}

}  // namespace lnt_tb
