// Mode 5 from a host start to COHERENT on the reference channel, with the
// settings of the top-level test joint_coherent_fast
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lnt_loop_model.h"

namespace {

// joint_coherent_fast: signal, handoff errors and sequencer settings
constexpr double kCn0 = 60.0;
constexpr double kDopplerErrorHz = 2.0;
constexpr double kCodeErrorTicks = 0.005;
constexpr double kCarrierErrorCycles = 0.05;
constexpr unsigned kDwellPullin = 3;
constexpr unsigned kDwellPll = 1;
constexpr unsigned kDwellSc = 1;
constexpr unsigned kAmbigEpochs = 1;
constexpr unsigned kCoherentEpochs = 4;
constexpr unsigned kMaxEpochs = 30;
constexpr double kDelayLimitTs = 0.25;

// Each handoff error is drawn up to this many times the test's, with either
// sign, to leave a margin over the one start the test makes
constexpr double kErrorMargin = 2.0;
constexpr unsigned kTrials = 1000;

struct Outcome {
  bool done = false;
  unsigned coherent_epoch = 0;
  unsigned end_epoch = 0;
  double worst_delay_ts = 0.0;
  bool left = false;
};

double signed_draw(lnt::Rng &rng, double magnitude) { return (2.0 * rng.uniform() - 1.0) * magnitude; }

lnt::ChannelSetup joint_setup(lnt::Rng &rng) {
  lnt::ChannelSetup s;
  s.config.mode = lnt::kModeJoint;
  s.config.profile = 0u | (1u << 4) | (2u << 8);

  // Profiles of the joint tests: pull-in, LOCK with the 25 Hz subcarrier
  // branch, COHERENT with the 10 Hz one
  lnt::LoopBandwidths pull;
  pull.pll_hz = 40.0;
  pull.pll_second_order = true;
  pull.fll_hz = 15.0;
  pull.fll_second_order = false;
  pull.dll_hz = 5.0;
  pull.pullin_log2 = 2;
  lnt::LoopBandwidths lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  lock.sc_hz = 25.0;
  lnt::LoopBandwidths coherent = lock;
  coherent.sc_hz = 10.0;
  s.bandwidths[0] = pull;
  s.bandwidths[1] = lock;
  s.bandwidths[2] = coherent;
  for (unsigned p = 0; p < 3; ++p) s.profiles[p] = lnt::design_profile(s.bandwidths[p], lnt::dll_gain_b1i(8));

  s.seq.pll_thr = 0x3333;
  s.seq.dwell_pullin = kDwellPullin;
  s.seq.dwell_pll = kDwellPll;
  s.seq.loss_count = 40;
  s.seq.dwell_sc = kDwellSc;
  s.seq.ambig_epochs = kAmbigEpochs;
  s.seq.fallback_dwell = 15;
  s.seq.retry_sc = 2;
  s.disc.shift = 2;
  s.phases.nh_valid = true;
  s.phases.sec_valid = true;

  // Signal as random_satellite draws it
  s.truth.cn0_dbhz = kCn0;
  s.truth.doppler_hz = signed_draw(rng, 3000.0);
  s.truth.doppler_rate_hz_s = signed_draw(rng, 20.0);
  s.truth.carrier_phase_cycles = rng.uniform();
  s.truth.code_offset_ticks = signed_draw(rng, kErrorMargin * kCodeErrorTicks);
  s.truth.seed = rng.next();

  // Handoff words
  const double f = s.truth.doppler_hz + signed_draw(rng, kErrorMargin * kDopplerErrorHz);
  const uint32_t wc = uint32_t(int32_t(std::floor(f * lnt::kHzToWord + 0.5)));
  s.start.mode = lnt::kModeJoint;
  s.start.b1c_freq = wc;
  s.start.b1i_freq = uint32_t(int32_t(std::floor((f * 109.0 / 110.0 - lnt::kFSc) * lnt::kHzToWord + 0.5)));
  s.start.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(wc));
  s.start.epoch = 10 * unsigned(rng.below(1700));
  s.start.code_tick = (s.start.epoch % 10) * lnt::kTicksPerEpoch;
  s.truth.b1i_phase_cycles = lnt::CorrelatorGenerator::tied_b1i_phase(s.truth, s.start);

  // Both carrier phases off by the same error, the B1I one tied to B1C
  const double error = signed_draw(rng, kErrorMargin * kCarrierErrorCycles);
  const double b1c = s.truth.carrier_phase_cycles + 0.25 - 1.0 / 64.0 + error;
  const double b1i = s.truth.b1i_phase_cycles - 1.0 / 64.0 + error;
  s.start.b1c_phase = uint32_t(int64_t(std::floor(b1c * lnt::kAngleScale)));
  s.start.b1i_phase = uint32_t(int64_t(std::floor(b1i * lnt::kAngleScale)));
  return s;
}

// The test's end: COHERENT held kCoherentEpochs with the pilot polarity
// confirmed. The reference channel has no pilot check, so its confirmation
// is taken as the specification times it: the integrations that cover
// kPilotEpochs epochs after PLL_LOCKED, counted here from the lock
// declaration, which is no earlier.
constexpr unsigned kPilotEpochs = 10;

Outcome run(const lnt::ChannelSetup &setup) {
  lnt::ReferenceChannel channel(setup);
  Outcome out;
  while (channel.epochs() < kMaxEpochs && channel.step()) {
    const bool coherent = channel.state() == lnt::kStateCoherent;
    if (coherent && out.coherent_epoch == 0) out.coherent_epoch = channel.epochs();
    if (out.coherent_epoch != 0 && !coherent) {
      out.left = true;
      break;
    }
    if (!coherent) continue;
    const double delay = std::fabs(channel.generator().combined_error(channel.nco()));
    out.worst_delay_ts = std::max(out.worst_delay_ts, delay);
    const unsigned pilot_epoch = unsigned(channel.lock_epoch()) + kPilotEpochs + 1;
    if (channel.epochs() >= out.coherent_epoch + kCoherentEpochs && channel.epochs() >= pilot_epoch) {
      out.done = true;
      out.end_epoch = channel.epochs();
      break;
    }
  }
  return out;
}

}  // namespace

int main(int argc, char **argv) {
  const bool verbose = argc > 1 && std::string(argv[1]) == "-v";
  lnt::Rng rng(0x4A0C0FA57ull);
  unsigned done = 0;
  unsigned within_delay = 0;
  std::vector<unsigned> coherent;
  std::vector<unsigned> ends;
  double worst = 0.0;
  for (unsigned t = 0; t < kTrials; ++t) {
    const Outcome out = run(joint_setup(rng));
    if (out.done) {
      ++done;
      coherent.push_back(out.coherent_epoch);
      ends.push_back(out.end_epoch);
    } else if (verbose) {
      std::printf("trial %u: no end within %u epochs, COHERENT at %u%s\n", t, kMaxEpochs, out.coherent_epoch,
                  out.left ? ", then left" : "");
    }
    worst = std::max(worst, out.worst_delay_ts);
    if (out.worst_delay_ts <= kDelayLimitTs) ++within_delay;
  }
  std::sort(coherent.begin(), coherent.end());
  std::sort(ends.begin(), ends.end());
  const auto median = [](const std::vector<unsigned> &v) { return v.empty() ? 0u : v[v.size() / 2]; };
  const auto last = [](const std::vector<unsigned> &v) { return v.empty() ? 0u : v.back(); };
  std::printf("joint start: %u of %u random starts reached COHERENT, held %u epochs with the pilot confirmed, "
              "within %u epochs: COHERENT at epoch %u (median) to %u, end at epoch %u (median) to %u; "
              "combined delay at most %.3f T_s off the signal\n",
              done, kTrials, kCoherentEpochs, kMaxEpochs, median(coherent), last(coherent), median(ends), last(ends),
              worst);

  int failed = 0;
  if (done != kTrials) {
    std::printf("FAIL %u starts did not reach the end within %u epochs\n", kTrials - done, kMaxEpochs);
    ++failed;
  }
  if (within_delay != kTrials) {
    std::printf("FAIL %u starts had a combined delay over %.2f T_s off in COHERENT\n", kTrials - within_delay,
                kDelayLimitTs);
    ++failed;
  }
  std::printf("%d passed, %d failed\n", 2 - failed, failed);
  return failed == 0 ? 0 : 1;
}
