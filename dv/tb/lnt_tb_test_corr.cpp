// Correlator-path tests on synthesized satellites: modes, engine starts, spacings, 0 Hz, bit edges
#include <algorithm>
#include <cinttypes>

#include "lnt_tb_test_corr.h"

namespace lnt_tb {

namespace {

// Never written, so its length stays 0 and the correlators it feeds are inactive
constexpr unsigned kUnusedEntry = 63;
constexpr uint64_t kStartLead = 6000;
constexpr uint64_t kEpochSamples = 40000;

lnt::SatelliteParams random_satellite(lnt::Rng &rng, double cn0) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = cn0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 4000.0;
  satellite.doppler_rate_hz_s = (2.0 * rng.uniform() - 1.0) * 50.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

// Satellite k takes code entries 4k to 4k + 2 from word 1024 k, and secondary entry k
CodeEntries load_satellite(CorrPath &corr, const SignalPlan &plan, unsigned k) {
  return load_codes(corr, plan.codes.at(k), 4 * k, 1024 * k, k, 64 * k);
}

// Moves a staged code phase by a number of ticks, keeping the epoch count with it
void shift_ticks(lnt::Staging &staging, unsigned mode, unsigned ticks) {
  const unsigned length = mode == lnt::kModeB1iLegacy ? lnt::kB1iChips : lnt::kB1cTicks;
  const unsigned in_epoch = staging.code_tick % lnt::kTicksPerEpoch + ticks;
  staging.epoch = (staging.epoch + in_epoch / lnt::kTicksPerEpoch) % lnt::kEpochsPerFrame;
  staging.code_tick = (staging.code_tick + ticks) % length;
}

void expect_integrations(const CorrPath &corr, unsigned channel, uint64_t minimum) {
  if (corr.matched_integrations(channel) < minimum) {
    error("stimulus: channel %u gave %" PRIu64 " matched integrations, fewer than %" PRIu64,
          channel, corr.matched_integrations(channel), minimum);
  }
}

}  // namespace

// All 24 channels over the five modes, several satellites, 5 ms of signal
LNT_TEST(corr_all_modes, 4000000) {
  CorrPath corr(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int k = 0; k < 4; ++k) {
    satellites.push_back(random_satellite(tb.rng, 46.0 + 4.0 * tb.rng.uniform()));
  }
  SignalPlan signal = signal_plan(tb, satellites, 1500, 3000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();

  std::vector<CodeEntries> entries;
  for (unsigned k = 0; k < satellites.size(); ++k) {
    entries.push_back(load_satellite(corr, signal, k));
  }

  const unsigned b1i_lengths[] = {1, 2, 4, 5, 10, 20};
  const uint64_t base = corr.last_index() + kStartLead;
  uint64_t last_start = 0;
  std::vector<uint64_t> wanted(kCorrChannels, 1);
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    const unsigned satellite = c % 4;
    const unsigned mode = 1 + c % 5;
    const bool b1i_data = lnt::mode_has_b1i_data(mode);
    const unsigned epochs = b1i_data ? b1i_lengths[tb.rng.below(c < 12 ? 4 : 6)]
                                     : 1 + unsigned(tb.rng.below(20));
    ChannelPlan plan = plan_for(entries[satellite], mode, epochs);
    if (epochs <= 2) wanted[c] = 3;
    plan.spacing_b1i = 1 + unsigned(tb.rng.below(24));
    plan.spacing_b1c = 1 + unsigned(tb.rng.below(8));
    if (!b1i_data && c % 3 == 0) plan.code_b1i = kUnusedEntry;
    plan.tag = 0x40 + c;
    plan.nh_valid = (c / 5) % 2 == 0;
    plan.sec_valid = c % 2 == 0;
    const uint64_t s0 = base + tb.rng.below(2000);
    last_start = std::max(last_start, s0);
    plan.staging = follow(signal, satellite, mode, s0);
    start_channel(corr, c, plan);
  }

  corr.wait_for_index(last_start + 5 * kEpochSamples);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < kCorrChannels; ++c) expect_integrations(corr, c, wanted[c]);
  if (corr.matched_latch_sets() < 20) {
    error("stimulus: only %" PRIu64 " epoch latch sets compared", corr.matched_latch_sets());
  }
}

// All eight slots of engine 0 start in the same sample, first from stopped and
// then as a restart under traffic of the other engines
LNT_TEST(start_all_engine, 2500000) {
  CorrPath corr(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int k = 0; k < 2; ++k) satellites.push_back(random_satellite(tb.rng, 48.0));
  SignalPlan signal = signal_plan(tb, satellites, 2000, 4000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();
  std::vector<CodeEntries> entries;
  for (unsigned k = 0; k < satellites.size(); ++k) {
    entries.push_back(load_satellite(corr, signal, k));
  }

  // Traffic on engines 1 and 2
  uint64_t s0 = corr.last_index() + kStartLead;
  for (unsigned c = 8; c < kCorrChannels; ++c) {
    const unsigned mode = c % 2 ? lnt::kModeB1cPilot : lnt::kModeJoint;
    ChannelPlan plan = plan_for(entries[c % 2], mode, 1);
    plan.tag = c;
    plan.staging = follow(signal, c % 2, mode, s0 + c);
    start_channel(corr, c, plan);
  }
  corr.wait_for_index(s0 + 1000);

  // Engine 0, every slot at one start sample, twice
  for (unsigned round = 0; round < 2; ++round) {
    s0 = corr.last_index() + kStartLead;
    for (unsigned c = 0; c < 8; ++c) {
      const unsigned mode = (c + round) % 2 ? lnt::kModeB1cDataPilot : lnt::kModeJoint;
      const unsigned satellite = (c + round) % 2;
      ChannelPlan plan = plan_for(entries[satellite], mode, 1);
      plan.tag = 0x80 + c;
      plan.staging = follow(signal, satellite, mode, s0);
      configure_channel(corr, c, plan);
    }
    for (unsigned c = 0; c < 8; ++c) {
      if (go(corr, c) != kRespOkay) error("stimulus: GO of channel %u refused", c);
    }
    for (unsigned c = 0; c < 8; ++c) corr.read(nco_reg(c, LNT_NCO_STATUS));
    corr.wait_for_index(s0 + 40);
    for (unsigned c = 0; c < 8; ++c) corr.read(nco_reg(c, LNT_NCO_STATUS));
    corr.wait_for_index(s0 + kEpochSamples + kEpochSamples / 2);
  }

  finish_corr(corr, 0, 64);
  for (unsigned c = 0; c < 8; ++c) expect_integrations(corr, c, 2);
}

// Smallest and largest E-L spacings of both signals, and the refused values
LNT_TEST(spacing_limits, 2000000) {
  CorrPath corr(tb);
  const std::vector<lnt::SatelliteParams> satellites{random_satellite(tb.rng, 52.0)};
  SignalPlan signal = signal_plan(tb, satellites, 2000, 4000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();
  const CodeEntries codes = load_satellite(corr, signal, 0);

  const uint32_t refused[][2] = {{0, 4}, {25, 4}, {31, 4}, {8, 0}, {8, 9}, {8, 16}};
  for (const auto &spacing : refused) {
    corr.write(LNT_CH_SPACING(0), spacing[0] | (spacing[1] << LNT_CH_SPACING_B1C_SHIFT));
    corr.read(LNT_CH_SPACING(0));
  }

  struct Case {
    unsigned mode;
    unsigned b1i;
    unsigned b1c;
  };
  const Case cases[] = {{1, 1, 4},  {1, 24, 4}, {3, 8, 1},  {3, 8, 8},  {5, 1, 8},
                        {5, 24, 1}, {2, 24, 1}, {4, 1, 8},  {5, 16, 8}, {3, 24, 1}};
  const uint64_t s0 = corr.last_index() + kStartLead;
  unsigned channel = 0;
  for (const Case &spacing : cases) {
    ChannelPlan plan = plan_for(codes, spacing.mode, 1);
    plan.spacing_b1i = spacing.b1i;
    plan.spacing_b1c = spacing.b1c;
    plan.tag = channel;
    plan.staging = follow(signal, 0, spacing.mode, s0 + channel);
    start_channel(corr, channel, plan);
    corr.read(LNT_CH_SPACING(channel));
    ++channel;
  }

  corr.wait_for_index(s0 + 3 * kEpochSamples);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < channel; ++c) expect_integrations(corr, c, 2);
}

// Joint and B1C channels parked at 0 Hz apparent Doppler, where only the
// carrier dither keeps the table phase error from settling
LNT_TEST(zero_doppler, 2000000) {
  CorrPath corr(tb);
  lnt::SatelliteParams satellite = random_satellite(tb.rng, 50.0);
  satellite.doppler_hz = 0.0;
  satellite.doppler_rate_hz_s = 0.0;
  SignalPlan signal = signal_plan(tb, {satellite}, 2000, 4000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();
  const CodeEntries codes = load_satellite(corr, signal, 0);

  struct Case {
    unsigned mode;
    unsigned epochs;
    bool exact_phase;
    uint32_t b1c_phase;
  };
  const Case cases[] = {
      {5, 1, false, 0},         {5, 1, true, 0},          {5, 2, true, 3u << 27},
      {5, 1, true, (5u << 27) - 1}, {3, 2, false, 0},      {2, 4, false, 0},
      {4, 5, false, 0},         {1, 1, false, 0},         {3, 1, true, 17u << 27},
  };
  const uint64_t s0 = corr.last_index() + kStartLead;
  unsigned channel = 0;
  for (const Case &item : cases) {
    ChannelPlan plan = plan_for(codes, item.mode, item.epochs);
    plan.nh_valid = true;
    plan.sec_valid = true;
    plan.tag = channel;
    plan.staging = follow(signal, 0, item.mode, s0 + 3 * channel);
    plan.staging.b1c_freq = 0;
    plan.staging.b1i_freq = b1i_word_for(0);
    if (item.exact_phase) plan.staging.b1c_phase = item.b1c_phase;
    start_channel(corr, channel, plan);
    ++channel;
  }

  corr.wait_for_index(s0 + 3 * kEpochSamples);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < channel; ++c) expect_integrations(corr, c, 1);
}

// A B1I data bit changes in the middle of an integration: one epoch long
// without NH sync, and inside integrations of a 20-epoch grid after it
LNT_TEST(bit_edge, 3000000) {
  CorrPath corr(tb);
  lnt::SatelliteParams satellite = random_satellite(tb.rng, 50.0);
  satellite.doppler_hz = 1200.0;
  satellite.doppler_rate_hz_s = 0.0;
  SignalPlan signal = signal_plan(tb, {satellite}, 2000, 4000);

  // The edge of bit b, placed at synthesizer sample 56,000
  const lnt::Chips &bits = signal.codes[0].b1i_bits;
  unsigned bit = 1 + unsigned(tb.rng.below(lnt::kB1iBitsPerFrame - 2));
  while (bits[bit] == bits[bit - 1]) bit = 1 + bit % (lnt::kB1iBitsPerFrame - 2);
  constexpr uint64_t kEdgeSample = 56000;
  const double ticks_per_sample = lnt::kTickRate / lnt::kSampleRate;
  const double edge_tick = double(bit) * lnt::kEpochsPerB1iBit * lnt::kTicksPerEpoch;
  signal.source.satellites[0].start_tick = edge_tick - double(kEdgeSample) * ticks_per_sample;
  start_signal(tb, corr, signal);
  const uint64_t edge = uint64_t(signal.offset) + kEdgeSample;

  corr.enable_tracking();
  const CodeEntries codes = load_satellite(corr, signal, 0);

  // The first epoch boundary of every channel comes one epoch before the edge
  const uint64_t s0 = edge - kEpochSamples - kEpochSamples / 5;
  if (s0 < corr.last_index() + kStartLead) {
    error("stimulus: the setup took too long to start before the edge");
  }

  struct Case {
    unsigned mode;
    unsigned epochs;
    bool nh_valid;
    unsigned nh_offset;
    unsigned shift;
  };
  // Grid offset 0 closes an integration on the edge, and offset 18 two epochs
  // after it, as does offset 2 with N = 4. A shift of half an epoch puts the
  // edge inside a one-epoch integration.
  const Case cases[] = {{1, 1, false, 0, 1023}, {1, 20, true, 0, 0},  {1, 20, true, 18, 0},
                        {5, 20, true, 0, 0},    {5, 20, true, 18, 0}, {2, 4, true, 2, 0},
                        {5, 1, false, 0, 0},    {2, 1, false, 0, 1023}};
  unsigned channel = 0;
  for (const Case &item : cases) {
    ChannelPlan plan = plan_for(codes, item.mode, item.epochs);
    plan.nh_valid = item.nh_valid;
    plan.nh_offset = item.nh_offset;
    plan.sec_valid = true;
    plan.tag = channel;
    plan.staging = follow(signal, 0, item.mode, s0);
    if (item.shift) shift_ticks(plan.staging, item.mode, item.shift);
    start_channel(corr, channel, plan);
    ++channel;
  }

  corr.wait_for_index(edge + 2 * kEpochSamples + 8000);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < channel; ++c) expect_integrations(corr, c, 2);
}

}  // namespace lnt_tb
