// Lock held at the ends of the Doppler range under a 300 Hz/s Doppler rate, on
// the reference channel with the settings of joint_doppler_ends_coherent
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "lnt_loop_model.h"

namespace {

constexpr double kEdgeHz = 49900.0;
constexpr double kRateHzS = 300.0;
constexpr double kLockPllHz = 30.0;
constexpr double kCn0 = 60.0;
constexpr double kDopplerErrorHz = 2.0;
constexpr double kCodeErrorTicks = 0.005;
constexpr double kCarrierErrorCycles = 0.05;
constexpr unsigned kEpochs = 300;
constexpr unsigned kTrials = 50;
constexpr double kDelayLimitTs = 0.25;

double signed_draw(lnt::Rng &rng, double magnitude) { return (2.0 * rng.uniform() - 1.0) * magnitude; }

// Other rates and lock PLL bandwidths, for a study from the command line
struct Options {
  bool verbose = false;
  double rate_hz_s = kRateHzS;
  double lock_pll_hz = kLockPllHz;
};

// Mode 5 at B1C Doppler sign x 49.9 kHz, or mode 1 at B1I Doppler sign x
// 49.9 kHz, moving outward, with handoff errors drawn up to those of the
// top-level test and the dwells of joint_coherent_fast
lnt::ChannelSetup ramp_setup(lnt::Rng &rng, unsigned mode, double sign, const Options &options) {
  const bool legacy = mode == lnt::kModeB1iLegacy;
  const double to_b1c = legacy ? 110.0 / 109.0 : 1.0;
  lnt::ChannelSetup s;
  s.config.mode = mode;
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
  lock.pll_hz = options.lock_pll_hz;
  lock.dll_hz = 2.0;
  lock.sc_hz = legacy ? 0.0 : 25.0;
  lnt::LoopBandwidths coherent = lock;
  coherent.sc_hz = legacy ? 0.0 : 10.0;
  s.bandwidths[0] = pull;
  s.bandwidths[1] = lock;
  s.bandwidths[2] = coherent;
  for (unsigned p = 0; p < 3; ++p) s.profiles[p] = lnt::design_profile(s.bandwidths[p], lnt::dll_gain_b1i(8));

  s.seq.pll_thr = 0x3333;
  s.seq.dwell_pullin = 3;
  s.seq.dwell_pll = 1;
  s.seq.loss_count = 40;
  s.seq.dwell_sc = 1;
  s.seq.ambig_epochs = 1;
  s.seq.fallback_dwell = 15;
  s.seq.retry_sc = 2;
  s.disc.shift = 2;
  s.phases.nh_valid = true;
  s.phases.sec_valid = !legacy;

  s.truth.cn0_dbhz = kCn0;
  s.truth.doppler_hz = sign * kEdgeHz * to_b1c;
  s.truth.doppler_rate_hz_s = sign * options.rate_hz_s * to_b1c;
  s.truth.carrier_phase_cycles = rng.uniform();
  s.truth.code_offset_ticks = signed_draw(rng, kCodeErrorTicks);
  s.truth.seed = rng.next();

  // Handoff words
  const double error_hz = signed_draw(rng, kDopplerErrorHz);
  s.start.mode = mode;
  s.start.epoch = 10 * unsigned(rng.below(1700));
  if (legacy) {
    const double f = s.truth.doppler_hz * 109.0 / 110.0 + error_hz;
    s.start.b1i_freq = uint32_t(int32_t(std::floor((f - lnt::kFSc) * lnt::kHzToWord + 0.5)));
    s.start.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q763(s.start.b1i_freq + lnt::kLoopFScReset));
    s.start.code_tick = 0;
  } else {
    const double f = s.truth.doppler_hz + error_hz;
    const uint32_t wc = uint32_t(int32_t(std::floor(f * lnt::kHzToWord + 0.5)));
    s.start.b1c_freq = wc;
    s.start.b1i_freq = uint32_t(int32_t(std::floor((f * 109.0 / 110.0 - lnt::kFSc) * lnt::kHzToWord + 0.5)));
    s.start.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(wc));
    s.start.code_tick = (s.start.epoch % 10) * lnt::kTicksPerEpoch;
  }
  s.truth.b1i_phase_cycles = lnt::CorrelatorGenerator::tied_b1i_phase(s.truth, s.start);

  // Both carrier phases off by the same error, the B1I one tied to B1C
  const double error = signed_draw(rng, kCarrierErrorCycles);
  const double b1c = s.truth.carrier_phase_cycles + 0.25 - 1.0 / 64.0 + error;
  const double b1i = s.truth.b1i_phase_cycles - 1.0 / 64.0 + error;
  s.start.b1c_phase = uint32_t(int64_t(std::floor(b1c * lnt::kAngleScale)));
  s.start.b1i_phase = uint32_t(int64_t(std::floor(b1i * lnt::kAngleScale)));
  return s;
}

struct Outcome {
  bool held = false;
  unsigned final_from = 0;
  unsigned left_at = 0;
  unsigned events = 0;
  double worst_carrier = 0.0;
  double worst_delay = 0.0;
};

// Runs to kEpochs; the channel must reach its final state (COHERENT in mode
// 5, PLL lock declared in mode 1) and keep it to the end
Outcome run(const lnt::ChannelSetup &setup) {
  lnt::ReferenceChannel channel(setup);
  const bool joint = setup.config.mode == lnt::kModeJoint;
  Outcome out;
  while (channel.epochs() < kEpochs && channel.step()) {
    const bool final_state = joint ? channel.state() == lnt::kStateCoherent : channel.lock_epoch() >= 0;
    if (final_state && out.final_from == 0) out.final_from = channel.epochs();
    if (out.final_from == 0) continue;
    if (!final_state || channel.state() == lnt::kStateReacq) break;
    out.worst_carrier = std::max(out.worst_carrier, std::fabs(channel.generator().carrier_error_cycles(channel.nco())));
    if (joint) {
      out.worst_delay = std::max(out.worst_delay, std::fabs(channel.generator().combined_error(channel.nco())));
    }
  }
  const bool final_state = joint ? channel.state() == lnt::kStateCoherent : channel.state() == lnt::kStatePllLock;
  out.held = out.final_from != 0 && final_state && channel.epochs() >= kEpochs && out.worst_delay <= kDelayLimitTs;
  if (!out.held) out.left_at = channel.epochs();
  out.events = channel.events();
  return out;
}

}  // namespace

// Usage: test_doppler_ramp [-v] [rate in Hz/s] [lock PLL bandwidth in Hz]
int main(int argc, char **argv) {
  Options options;
  int arg = 1;
  if (arg < argc && std::string(argv[arg]) == "-v") {
    options.verbose = true;
    ++arg;
  }
  if (arg < argc) options.rate_hz_s = std::atof(argv[arg++]);
  if (arg < argc) options.lock_pll_hz = std::atof(argv[arg++]);
  lnt::Rng rng(0xD0CC1E5ull);
  int failed = 0;
  int passed = 0;
  for (unsigned mode : {unsigned(lnt::kModeJoint), unsigned(lnt::kModeB1iLegacy)}) {
    for (double sign : {1.0, -1.0}) {
      unsigned held = 0;
      unsigned first_left = kEpochs;
      double worst_carrier = 0.0;
      double worst_delay = 0.0;
      for (unsigned t = 0; t < kTrials; ++t) {
        const Outcome out = run(ramp_setup(rng, mode, sign, options));
        held += out.held ? 1 : 0;
        if (!out.held) first_left = std::min(first_left, out.left_at);
        worst_carrier = std::max(worst_carrier, out.worst_carrier);
        worst_delay = std::max(worst_delay, out.worst_delay);
        if (options.verbose && !out.held) {
          std::printf("mode %u %+.0f Hz trial %u: final state from epoch %u, left at epoch %u, events 0x%02x\n", mode,
                      sign * kEdgeHz, t, out.final_from, out.left_at, out.events);
        }
      }
      std::printf("mode %u at %+.1f kHz, %+.0f Hz/s, %.0f Hz lock PLL: %u of %u starts hold the final state to "
                  "epoch %u",
                  mode, sign * kEdgeHz / 1000.0, sign * options.rate_hz_s, options.lock_pll_hz, held, kTrials, kEpochs);
      if (held != kTrials) std::printf(", the first to lose it at epoch %u", first_left);
      std::printf("; carrier error at most %.4f cycle in the final state", worst_carrier);
      if (mode == lnt::kModeJoint) std::printf(", combined delay at most %.4f T_s off", worst_delay);
      std::printf("\n");
      if (held == kTrials) {
        ++passed;
      } else {
        std::printf("FAIL mode %u at %+.1f kHz: %u starts lost the final state\n", mode, sign * kEdgeHz / 1000.0,
                    kTrials - held);
        ++failed;
      }
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
