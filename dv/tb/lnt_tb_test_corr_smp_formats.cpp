// Samples of 2 to 8 bits in both formats through the correlators, against the model
#include <algorithm>
#include <cinttypes>

#include "lnt_tb_test_corr.h"

namespace lnt_tb {

namespace {

constexpr uint64_t kStartLead = 6000;
constexpr uint64_t kEpochSamples = 40000;
constexpr unsigned kChannels = 3;

}  // namespace

// For each width and format the source is quantized to it and SMP_CFG set to
// match, then a legacy B1I, a B1C pilot and a joint channel start on the
// satellite and run a little over an epoch. The sample path is checked
// sample by sample against its model, and every integration against the
// correlator model fed with the delivered samples.
LNT_TEST(corr_smp_formats, 12000000) {
  CorrPath corr(tb);
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 54.0;
  satellite.doppler_hz = (2.0 * tb.rng.uniform() - 1.0) * 3000.0;
  satellite.doppler_rate_hz_s = 0.0;
  satellite.start_tick = tb.rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = tb.rng.uniform();
  SignalPlan signal = signal_plan(tb, {satellite}, 2000, 4000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();
  const CodeEntries codes = load_codes(corr, signal.codes[0], 0, 0, 0, 0);

  const unsigned modes[kChannels] = {lnt::kModeB1iLegacy, lnt::kModeB1cPilot, lnt::kModeJoint};
  std::vector<uint64_t> matched_before(kChannels, 0);
  unsigned segments = 0;
  for (unsigned bits = LNT_SMP_CFG_BITS_MIN; bits <= LNT_SMP_CFG_BITS_MAX; ++bits) {
    for (bool sign_mag : {false, true}) {
      // The quantizer scales the noise to fill about the same share of the
      // range at every width, and sets the unused upper bits at random
      SignalPlan plan = signal;
      plan.source.quantizer.bits = bits;
      plan.source.quantizer.sign_mag = sign_mag;
      plan.source.quantizer.gain = std::max(24.0, 1.6 * double(1u << (8 - bits)));
      plan.source.quantizer.upper = lnt::UpperBits::kRandom;
      plan.source.quantizer.upper_seed = tb.rng.next();
      tb.write(LNT_SMP_CFG, smp_cfg_value(bits, sign_mag, false, false, 8));
      start_signal(tb, corr, plan);

      const uint64_t s0 = corr.last_index() + kStartLead;
      for (unsigned c = 0; c < kChannels; ++c) {
        ChannelPlan channel = plan_for(codes, modes[c], 1);
        channel.nh_valid = true;
        channel.sec_valid = true;
        channel.tag = 16 * bits + (sign_mag ? 8 : 0) + c;
        channel.staging = follow(plan, 0, modes[c], s0 + 5 * c);
        start_channel(corr, c, channel);
      }
      corr.wait_for_index(s0 + kEpochSamples + kEpochSamples / 4);
      for (unsigned c = 0; c < kChannels; ++c) {
        if (corr.write(nco_reg(c, LNT_NCO_START), LNT_NCO_START_STOP) != kRespOkay) {
          error("STOP of channel %u refused", c);
        }
      }
      corr.wait_for_index(corr.last_index() + 400);
      for (unsigned c = 0; c < kChannels; ++c) {
        const uint64_t now = corr.matched_integrations(c);
        note("%u bits, %s: channel %u (mode %u) %" PRIu64 " integrations matched", bits,
             sign_mag ? "sign-magnitude" : "two's complement", c, modes[c],
             now - matched_before[c]);
        matched_before[c] = now;
      }
      ++segments;
    }
  }
  tb.write(LNT_SMP_CFG, LNT_SMP_CFG_RESET);
  finish_corr(corr, 0, 64);
  for (unsigned c = 0; c < kChannels; ++c) {
    if (corr.matched_integrations(c) < segments) {
      error("stimulus: channel %u matched %" PRIu64 " integrations over %u formats", c,
            corr.matched_integrations(c), segments);
    }
  }
}

}  // namespace lnt_tb
