// Correlator-path tests of timing: commits at dumps, torn updates, epoch coincidence, slews,
// restarts and the frame wrap
#include <algorithm>
#include <cinttypes>
#include <map>

#include "lnt_tb_test_corr.h"

namespace lnt_tb {

namespace {

constexpr uint64_t kStartLead = 6000;
constexpr uint64_t kFastEpoch = 2 * lnt::kTicksPerEpoch;
constexpr uint64_t kNominalEpoch = 40000;
constexpr int32_t kSlewLimit = int32_t(LNT_LOOP_F_TICK_RESET >> 1);
constexpr unsigned kAllFields = 0x1Fu;

// Uniform random samples, with measurement epochs at the given spacing (0 turns them off)
void start_noise(Bench &tb, CorrPath &corr, unsigned epoch_min, unsigned epoch_max) {
  corr.wait_for_index(corr.last_index() + 1);
  tb.smp.set_source(uniform_source(epoch_min, epoch_max), tb.rng.next());
}

std::vector<CodeEntries> load_random_codes(Bench &tb, CorrPath &corr, unsigned sets) {
  std::vector<CodeEntries> entries;
  for (unsigned k = 0; k < sets; ++k) {
    entries.push_back(load_codes(corr, lnt::make_codes(tb.rng.next()), 4 * k, 1024 * k, k, 64 * k));
  }
  return entries;
}

// At the fast code word a tick takes two samples. The staged fraction picks
// the parity of the carry samples, so the first epoch ends exactly at
// first_end, 0 to 4,091 samples after s0, and the epoch count becomes epoch_after.
lnt::Staging fast_staging(lnt::Rng &rng, unsigned mode, uint64_t s0, uint64_t first_end,
                          unsigned epoch_after) {
  const uint64_t distance = first_end - s0;
  if (first_end < s0 || distance >= kFastEpoch) {
    fail_now("stimulus: first epoch end %" PRIu64 " is not within an epoch of %" PRIu64, first_end,
             s0);
  }
  const unsigned in_epoch = lnt::kTicksPerEpoch - 1 - unsigned(distance / 2);
  lnt::Staging staging;
  staging.code_frac = (distance % 2) ? 0u : (1u << 31);
  staging.epoch = (epoch_after + lnt::kEpochsPerFrame - 1) % lnt::kEpochsPerFrame;
  staging.code_tick = mode == lnt::kModeB1iLegacy
                          ? in_epoch
                          : (staging.epoch % 10) * lnt::kTicksPerEpoch + in_epoch;
  staging.code_freq = kCodeWordFast;
  staging.b1c_freq = carrier_word((2.0 * rng.uniform() - 1.0) * 5000.0);
  staging.b1i_freq = b1i_word_for(staging.b1c_freq);
  staging.b1c_phase = rng.next_u32();
  staging.b1i_phase = rng.next_u32();
  staging.start = s0;
  return staging;
}

lnt::ShadowValues random_shadow(lnt::Rng &rng) {
  lnt::ShadowValues values;
  values.b1c_freq = carrier_word((2.0 * rng.uniform() - 1.0) * 6000.0);
  values.b1i_freq = b1i_word_for(values.b1c_freq) + uint32_t(rng.below(4096));
  values.code_freq = kCodeWordFast + uint32_t(rng.below(4096)) - 2048u;
  values.slew_rate = int32_t(rng.below(1u << 17)) - (1 << 16);
  values.slew_count = 200 + uint32_t(rng.below(4000));
  values.step = 1 + unsigned(rng.below(3));
  return values;
}

// An access placed against a sample: the write is accepted about `offset`
// cycles after that sample is delivered
struct TimedAccess {
  uint64_t id = 0;
  unsigned channel = 0;
  uint64_t sample = 0;
  int64_t accept = 0;
  int64_t response = 0;
  uint8_t resp = 0;
};

TimedAccess write_at(Bench &tb, CorrPath &corr, uint32_t addr, uint32_t value, unsigned channel,
                     uint64_t sample, int offset) {
  constexpr Cycle kIssueLead = 3;
  const auto target = [&] { return Cycle(int64_t(corr.estimate_delivery(sample)) + offset); };
  while (tb.cycle + 300 < target()) tb.wait_cycles(100);
  while (tb.cycle + kIssueLead < target()) tb.task.yield();
  const OpPtr op = corr.issue(addr, value);
  TimedAccess timed;
  timed.id = corr.last_access_id();
  timed.channel = channel;
  timed.sample = sample;
  timed.resp = corr.complete(op);
  corr.wait_for_index(sample);
  const int64_t delivered = int64_t(corr.estimate_delivery(sample));
  timed.accept = int64_t(op->t_accept) - delivered;
  timed.response = int64_t(op->t_resp) - delivered;
  return timed;
}

// First dump of any channel at least `ahead` samples after the newest delivered sample
bool next_dump(CorrPath &corr, uint64_t ahead, uint64_t span, uint32_t channels, DumpAt &dump) {
  for (const DumpAt &candidate : corr.upcoming_dumps(span)) {
    if (candidate.sample >= corr.last_index() + ahead && ((channels >> candidate.channel) & 1)) {
      dump = candidate;
      return true;
    }
  }
  return false;
}

// Where each timed commit applied, against the window the specification fixes
struct CommitOutcomes {
  unsigned at_dump = 0;
  unsigned after_dump = 0;
  unsigned either = 0;
  unsigned either_at_dump = 0;
  unsigned in_round = 0;
};

CommitOutcomes commit_outcomes(const CorrPath &corr, const std::vector<TimedAccess> &commits) {
  std::map<uint64_t, Placement> placed;
  for (const Placement &placement : corr.placements()) placed[placement.id] = placement;
  CommitOutcomes outcomes;
  for (const TimedAccess &commit : commits) {
    const auto found = placed.find(commit.id);
    if (found == placed.end()) {
      error("testbench: commit %" PRIu64 " was never placed", commit.id);
      continue;
    }
    const Placement &placement = found->second;
    const bool at_dump = placement.position <= commit.sample;
    if (placement.last <= commit.sample) {
      ++outcomes.at_dump;
    } else if (placement.first > commit.sample) {
      ++outcomes.after_dump;
    } else {
      ++outcomes.either;
      outcomes.either_at_dump += at_dump ? 1 : 0;
    }
    if (commit.accept >= 0 && commit.accept <= int64_t(CorrPath::kRoundCycles)) ++outcomes.in_round;
  }
  note("commits: %u certain at their dump, %u certain at the next, %u in between (%u of them at "
       "their dump), %u accepted in the round of the dump sample",
       outcomes.at_dump, outcomes.after_dump, outcomes.either, outcomes.either_at_dump,
       outcomes.in_round);
  return outcomes;
}

uint32_t commit_value(unsigned fields, unsigned gen) {
  return (fields << LNT_NCO_COMMIT_FIELDS_SHIFT) | ((gen & 0xFFu) << LNT_NCO_COMMIT_GEN_SHIFT);
}

uint32_t stale_drop_count(Bench &tb) {
  uint32_t value = 0;
  if (tb.raw_read(LNT_COUNTER(LNT_CNT_STALE_DROP), value) != kRespOkay) {
    error("COUNTER(STALE_DROP) read refused");
  }
  return value;
}

// Lets the model pass every access made so far
void wait_model(Bench &tb, CorrPath &corr) {
  tb.wait_until([&] { return corr.resolved(); }, 4000, "the model to place the accesses");
  tb.wait_cycles(unsigned(CorrPath::kStopReach + 40 * CorrPath::kRoundCycles));
}

}  // namespace

// Host commits against dumps of N = 5 and N = 20 integrations, from well
// before the dump to well after it, through the round of the dump sample
LNT_TEST(shadow_timing, 4500000) {
  CorrPath corr(tb);
  start_noise(tb, corr, 1000, 2500);
  corr.enable_tracking();
  const std::vector<CodeEntries> entries = load_random_codes(tb, corr, 2);

  const uint64_t s0 = corr.last_index() + kStartLead;
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    const unsigned mode = c < 8 ? lnt::kModeB1cPilot : lnt::kModeB1iLegacy;
    ChannelPlan plan = plan_for(entries[c % 2], mode, c < 16 ? 5 : 20);
    plan.nh_valid = mode == lnt::kModeB1iLegacy;
    plan.nh_offset = c % 20;
    plan.sec_valid = c % 2 == 0;
    plan.tag = c;
    plan.staging = fast_staging(tb.rng, mode, s0, s0 + 100 + 170 * c,
                                1 + unsigned(tb.rng.below(lnt::kEpochsPerFrame - 2)));
    start_channel(corr, c, plan);
  }

  const int offsets[] = {-80, -40, -30, -26, -24, -22, -20, -18, -16, -14, -12, -10,
                         -8,  -6,  -4,  -2,  0,   1,   2,   3,   4,   5,   6,   7,
                         8,   9,   10,  11,  12,  14,  16,  20,  30,  60};
  std::vector<TimedAccess> commits;
  const uint64_t end = s0 + 40 * kFastEpoch;
  size_t turn = 0;
  while (corr.last_index() < end) {
    tb.wait_until([&] { return corr.resolved() && corr.alternatives() <= 4; }, 200000,
                  "earlier commits to resolve");
    DumpAt dump;
    if (!next_dump(corr, 80, 3 * kFastEpoch, kAllChannels, dump)) {
      tb.wait_cycles(2000);
      continue;
    }
    const unsigned c = dump.channel;
    lnt::ShadowValues values = random_shadow(tb.rng);
    unsigned fields = lnt::kFieldB1cFreq | lnt::kFieldB1iFreq | lnt::kFieldCodeFreq;
    if (turn % 4 == 1) fields |= lnt::kFieldStep;
    if (turn % 4 == 3) fields |= lnt::kFieldSlew;
    write_shadows(corr, c, fields, values);
    const unsigned gen = corr.model().generation(c);
    const int offset = offsets[turn % (sizeof offsets / sizeof offsets[0])];
    commits.push_back(write_at(tb, corr, nco_reg(c, LNT_NCO_COMMIT), commit_value(fields, gen), c,
                               dump.sample, offset));
    if (turn % 5 == 0 || (fields & lnt::kFieldSlew)) corr.read(nco_reg(c, LNT_NCO_STATUS));
    ++turn;
  }

  finish_corr(corr, 0, 0);
  const CommitOutcomes outcomes = commit_outcomes(corr, commits);
  if (outcomes.at_dump < 5 || outcomes.after_dump < 5 || outcomes.either < 5 ||
      outcomes.in_round < 3) {
    error("stimulus: the commits did not cover every timing class");
  }
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    if (corr.matched_integrations(c) < 2) {
      error("stimulus: channel %u gave too few integrations", c);
    }
  }
  if (corr.matched_symbols() == 0) error("stimulus: no B1I symbol was compared");
}

// An update of all five shadow fields applies at one dump or not at all: its
// writes straddle a dump, or its commit meets the dump
LNT_TEST(torn_update, 3000000) {
  CorrPath corr(tb);
  start_noise(tb, corr, 800, 2000);
  corr.enable_tracking();
  const std::vector<CodeEntries> entries = load_random_codes(tb, corr, 2);

  const unsigned modes[] = {5, 3, 1, 4, 2, 5, 3, 1};
  const uint64_t s0 = corr.last_index() + kStartLead;
  for (unsigned c = 0; c < 8; ++c) {
    ChannelPlan plan = plan_for(entries[c % 2], modes[c], 1);
    plan.nh_valid = c % 3 == 0;
    plan.tag = c;
    plan.staging = fast_staging(tb.rng, modes[c], s0, s0 + 300 + 500 * c,
                                1 + unsigned(tb.rng.below(lnt::kEpochsPerFrame - 2)));
    start_channel(corr, c, plan);
  }
  corr.wait_for_index(s0 + kFastEpoch);

  const int offsets[] = {-40, -24, -20, -16, -12, -8, -4, -2, 0, 2, 4, 6, 8, 10, 12, 16};
  std::vector<TimedAccess> commits;
  for (unsigned turn = 0; turn < 32; ++turn) {
    tb.wait_until([&] { return corr.resolved() && corr.alternatives() <= 4; }, 200000,
                  "earlier commits to resolve");
    DumpAt dump;
    if (!next_dump(corr, 300, 2 * kFastEpoch, 0xFFu, dump)) fail_now("no dump ahead");
    const unsigned c = dump.channel;
    const unsigned gen = corr.model().generation(c);
    const lnt::ShadowValues values = random_shadow(tb.rng);
    if (turn % 2 == 0) {
      // One field before the dump, the rest and the commit after it
      corr.write(nco_reg(c, LNT_NCO_SHD_B1C_FREQ), values.b1c_freq);
      corr.read(nco_reg(c, LNT_NCO_STATUS));
      corr.wait_for_index(dump.sample + 4);
      write_shadows(corr, c, kAllFields & ~unsigned(lnt::kFieldB1cFreq), values);
      corr.write(nco_reg(c, LNT_NCO_COMMIT), commit_value(kAllFields, gen));
      corr.read(nco_reg(c, LNT_NCO_STATUS));
    } else {
      write_shadows(corr, c, kAllFields, values);
      const int offset = offsets[(turn / 2) % (sizeof offsets / sizeof offsets[0])];
      commits.push_back(write_at(tb, corr, nco_reg(c, LNT_NCO_COMMIT),
                                 commit_value(kAllFields, gen), c, dump.sample, offset));
      corr.read(nco_reg(c, LNT_NCO_STATUS));
    }

    // New shadow values after the commit must not reach the pending update
    write_shadows(corr, c, kAllFields, random_shadow(tb.rng));
    corr.read(nco_reg(c, LNT_NCO_SHD_CODE_FREQ));
    corr.read(nco_reg(c, LNT_NCO_SHD_STEP));
  }
  corr.wait_for_index(corr.last_index() + 2 * kFastEpoch);

  finish_corr(corr, 0, 0);
  const CommitOutcomes outcomes = commit_outcomes(corr, commits);
  if (outcomes.either < 3) error("stimulus: too few commits met their dump");
}

// A code epoch, a half-epoch, a dump with new words and a step, and the
// measurement epoch in one sample. The measurement epoch port is uncertain by
// a sample, so eleven samples around each aim point carry such events.
LNT_TEST(epoch_coincide, 2500000) {
  CorrPath corr(tb);
  start_noise(tb, corr, 0, 0);
  corr.enable_tracking();
  const std::vector<CodeEntries> entries = load_random_codes(tb, corr, 2);

  // Events of the flagged samples, seen by the model
  struct Flagged {
    unsigned dumps = 0;
    unsigned halves = 0;
  };
  std::map<uint64_t, Flagged> flagged;
  corr.on_step = [&](lnt::Track &model, const lnt::SmpOut &sample) {
    if (!sample.epoch) return;
    Flagged &entry = flagged[sample.index];
    for (const lnt::PartialSum &psum : model.partial_sums()) {
      if (psum.sample != sample.index) continue;
      if (psum.last) ++entry.dumps;
      if (!psum.half) ++entry.halves;
    }
  };

  // Channel 2w ends an epoch at anchor + w - 5, and channel 2w + 1 a half-epoch
  const unsigned modes[] = {1, 3, 5, 4, 2};
  const uint64_t s0 = corr.last_index() + kStartLead;
  const uint64_t anchor = s0 + 2000;
  std::vector<uint64_t> epoch_ends(kCorrChannels);
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    const int64_t offset = c < 22 ? int64_t(c / 2) - 5 : (c == 22 ? -6 : 6);
    const bool half = c < 22 && c % 2 == 1;
    epoch_ends[c] = uint64_t(int64_t(anchor) + offset) + (half ? kFastEpoch / 2 : 0);
    const unsigned mode = modes[c % 5];
    ChannelPlan plan = plan_for(entries[c % 2], mode, 1);
    plan.nh_valid = c % 4 == 0;
    plan.tag = c;
    plan.staging = fast_staging(tb.rng, mode, s0, epoch_ends[c],
                                1 + unsigned(tb.rng.below(lnt::kEpochsPerFrame - 2)));
    start_channel(corr, c, plan);
  }

  uint64_t latency = 5;
  unsigned trials = 0;
  for (unsigned trial = 1; trial <= 7; ++trial) {
    const uint64_t aim = anchor + trial * kFastEpoch;

    // New words and a step pending for every dump around the aim point
    corr.wait_for_index(aim - 1500);
    for (unsigned c = 0; c < kCorrChannels; ++c) {
      if (c < 22 && c % 2 == 1) continue;
      lnt::ShadowValues values = random_shadow(tb.rng);
      values.step = 1 + (c + trial) % 3;
      commit(corr, c, lnt::kFieldB1cFreq | lnt::kFieldB1iFreq | lnt::kFieldStep,
             corr.model().generation(c), values);
    }

    // One measurement epoch, fired to land on the aim point
    corr.wait_for_index(aim - latency);
    const size_t seen = corr.epoch_flags().size();
    const uint64_t fired = corr.last_index();
    tb.smp.set_source(uniform_source(3000, 3000), tb.rng.next());
    const uint64_t edge = tb.smp.edges();
    tb.wait_until([&] { return tb.smp.edges() >= edge + 8; }, 200, "sample clock edges");
    tb.smp.set_source(uniform_source(0, 0), tb.rng.next());
    tb.wait_until([&] { return corr.epoch_flags().size() > seen; }, 2000, "the measurement epoch");
    latency = corr.epoch_flags().back() - fired;
    ++trials;
  }
  corr.wait_for_index(anchor + 8 * kFastEpoch + 100);
  finish_corr(corr, 0, 0);

  unsigned coincident = 0;
  for (const auto &entry : flagged) {
    if (entry.second.dumps > 0 && entry.second.halves > 0) ++coincident;
  }
  note("%u of %u measurement epochs met a dump and a half-epoch in their sample", coincident,
       trials);
  if (coincident < 3) error("stimulus: too few measurement epochs met a dump and a half-epoch");
  if (corr.matched_latch_sets() < 3) error("stimulus: too few latch sets compared");
}

// Slews of both signs that run across epoch boundaries, one replacing another
LNT_TEST(slew, 3500000) {
  CorrPath corr(tb);
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 50.0;
  satellite.doppler_hz = -2300.0;
  satellite.start_tick = tb.rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = tb.rng.uniform();
  SignalPlan signal = signal_plan(tb, {satellite}, 1500, 3000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();
  const CodeEntries codes = load_codes(corr, signal.codes[0], 0, 0, 0, 0);

  // Rates at and beyond the limit
  const uint32_t rate_reg = nco_reg(0, LNT_NCO_SHD_SLEW_RATE);
  const int32_t rates[] = {kSlewLimit + 1, -kSlewLimit - 1, kSlewLimit, -kSlewLimit};
  for (const int32_t rate : rates) {
    corr.write(rate_reg, uint32_t(rate));
    corr.read(rate_reg);
  }

  struct Case {
    unsigned mode;
    unsigned epochs;
    bool fast;
    int32_t rate;
    uint32_t count;
  };
  // The nominal channels slew up, across the next epoch. A slew down at the
  // nominal rate cannot reach the next epoch within 65,535 samples, so the
  // fast channels take those.
  const Case cases[] = {{1, 1, false, kSlewLimit, 30000},  {3, 1, false, kSlewLimit, 30000},
                        {5, 2, false, kSlewLimit, 65535},  {1, 2, false, kSlewLimit / 2, 65535},
                        {3, 1, true, -kSlewLimit, 65535},  {1, 5, true, kSlewLimit, 20000},
                        {5, 2, true, -kSlewLimit, 30000},  {4, 1, true, -kSlewLimit / 3, 50000}};
  const uint64_t s0 = corr.last_index() + kStartLead;
  unsigned channel = 0;
  for (const Case &item : cases) {
    ChannelPlan plan = plan_for(codes, item.mode, item.epochs);
    plan.nh_valid = lnt::mode_has_b1i_data(item.mode);
    plan.tag = channel;
    plan.staging = item.fast ? fast_staging(tb.rng, item.mode, s0, s0 + 900 * (channel - 4) + 50,
                                            1 + unsigned(tb.rng.below(17000)))
                             : follow(signal, 0, item.mode, s0);
    start_channel(corr, channel, plan);
    ++channel;
  }

  corr.wait_for_index(s0 + 1000);
  for (unsigned c = 0; c < channel; ++c) {
    lnt::ShadowValues values;
    values.slew_rate = cases[c].rate;
    values.slew_count = cases[c].count;
    commit(corr, c, lnt::kFieldSlew, corr.model().generation(c), values);
    corr.read(nco_reg(c, LNT_NCO_STATUS));
  }

  // Replacements of running slews on the fast channels, with the other sign
  corr.wait_for_index(s0 + 3 * kFastEpoch);
  for (unsigned c = 4; c < channel; ++c) {
    corr.read(nco_reg(c, LNT_NCO_STATUS));
    lnt::ShadowValues values;
    values.slew_rate = -cases[c].rate / 2;
    values.slew_count = 40000;
    commit(corr, c, lnt::kFieldSlew, corr.model().generation(c), values);
  }

  for (int k = 0; k < 6; ++k) {
    corr.wait_for_index(corr.last_index() + kNominalEpoch / 2);
    for (unsigned c = 0; c < channel; ++c) corr.read(nco_reg(c, LNT_NCO_STATUS));
  }
  corr.wait_for_index(s0 + 4 * kNominalEpoch);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < channel; ++c) {
    const uint64_t wanted = cases[c].fast || cases[c].epochs == 1 ? 3 : 2;
    if (corr.matched_integrations(c) < wanted) {
      error("stimulus: channel %u gave too few integrations", c);
    }
  }
}

// Each slot of engine 0, and a few others, restarts on a new satellite while
// the rest carry traffic. The start meets a pending commit or an old partial
// sum in flight, and stale commits follow it.
LNT_TEST(restart, 4500000) {
  CorrPath corr(tb);
  start_noise(tb, corr, 1500, 3000);
  corr.enable_tracking();
  const std::vector<CodeEntries> entries = load_random_codes(tb, corr, 2);

  const unsigned modes[] = {3, 5, 1, 4, 2};
  const uint64_t s0 = corr.last_index() + kStartLead;
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    ChannelPlan plan = plan_for(entries[c % 2], modes[c % 5], 1);
    plan.nh_valid = c % 3 == 0;
    plan.tag = c;
    plan.staging = fast_staging(tb.rng, plan.mode, s0, s0 + 200 + 150 * c,
                                1 + unsigned(tb.rng.below(17000)));
    start_channel(corr, c, plan);
  }
  corr.wait_for_index(s0 + 2 * kFastEpoch);

  const unsigned targets[] = {0, 1, 2, 3, 4, 5, 6, 7, 9, 17, 22};
  const int offsets[] = {2, 6, 10, 14, 18, 24, 30, 40, 55, 70, 90};
  unsigned in_flight = 0;
  unsigned restarts = 0;
  for (unsigned k = 0; k < sizeof targets / sizeof targets[0]; ++k) {
    const unsigned c = targets[k];
    wait_model(tb, corr);
    const unsigned old_gen = corr.model().generation(c);
    DumpAt dump;
    if (!next_dump(corr, 2046 + 400, 2 * kFastEpoch, 1u << c, dump)) fail_now("no dump ahead");

    // Even turns aim at the mid-epoch end, with a commit still pending, and
    // odd turns at the dump itself
    const bool at_dump = k % 2 == 1;
    const uint64_t aim = at_dump ? dump.sample : dump.sample - kFastEpoch / 2;
    if (!at_dump) {
      commit(corr, c, lnt::kFieldB1cFreq | lnt::kFieldB1iFreq, old_gen, random_shadow(tb.rng));
    }

    // The new run: another mode, the other codes, a new code phase
    const uint64_t restart_s0 = aim + 4096 + 900;
    const unsigned mode = modes[(c + 2 + k) % 5];
    ChannelPlan plan = plan_for(entries[(c + 1) % 2], mode, 1);
    plan.nh_valid = k % 2 == 0;
    plan.spacing_b1i = 1 + unsigned(tb.rng.below(24));
    plan.spacing_b1c = 1 + unsigned(tb.rng.below(8));
    plan.tag = 0xC0 + c;
    plan.staging = fast_staging(tb.rng, mode, restart_s0, restart_s0 + 1 + tb.rng.below(4000),
                                1 + unsigned(tb.rng.below(17000)));
    configure_channel(corr, c, plan);

    wait_model(tb, corr);
    const uint64_t model_before = corr.stale_drops();
    const uint32_t dut_before = stale_drop_count(tb);
    const TimedAccess start = write_at(tb, corr, nco_reg(c, LNT_NCO_START), LNT_NCO_START_GO, c,
                                       aim, offsets[k % (sizeof offsets / sizeof offsets[0])]);
    if (start.resp != kRespOkay) error("stimulus: restart of channel %u refused", c);
    ++restarts;

    // While starting, a commit is refused whatever its generation
    corr.read(nco_reg(c, LNT_NCO_STATUS));
    corr.write(nco_reg(c, LNT_NCO_COMMIT), commit_value(lnt::kFieldB1cFreq, old_gen));

    // Once running, a commit of the old generation is dropped and counted,
    // and one of the new generation applies
    corr.wait_for_index(restart_s0 + 20);
    corr.read(nco_reg(c, LNT_NCO_STATUS));
    write_shadows(corr, c, lnt::kFieldB1cFreq, random_shadow(tb.rng));
    corr.write(nco_reg(c, LNT_NCO_COMMIT), commit_value(lnt::kFieldB1cFreq, old_gen));
    corr.write(nco_reg(c, LNT_NCO_COMMIT), commit_value(lnt::kFieldB1cFreq, old_gen + 1));

    wait_model(tb, corr);
    const uint64_t model_delta = corr.stale_drops() - model_before;
    const uint32_t dut_delta = stale_drop_count(tb) - dut_before;
    if (dut_delta < model_delta || dut_delta > model_delta + 4) {
      error("restart of channel %u: STALE_DROP rose by %u, expected %" PRIu64
            " stale commits plus at most 4 dropped items of the old run",
            c, dut_delta, model_delta);
    } else if (dut_delta > model_delta) {
      ++in_flight;
    }
  }

  // A stop, a quiet slot, then a start again
  const unsigned stopped = 12;
  wait_model(tb, corr);
  corr.write(nco_reg(stopped, LNT_NCO_START), LNT_NCO_START_STOP);
  corr.read(nco_reg(stopped, LNT_NCO_STATUS));
  corr.write(nco_reg(stopped, LNT_NCO_START), LNT_NCO_START_STOP);
  corr.wait_for_index(corr.last_index() + 2 * kFastEpoch);
  const uint64_t again = corr.last_index() + kStartLead;
  stage_channel(corr, stopped, fast_staging(tb.rng, lnt::kModeB1cPilot, again, again + 77, 4321));
  corr.write(LNT_CH_MODE(stopped), ch_mode_value(plan_for(entries[0], lnt::kModeB1cPilot, 1)));
  go(corr, stopped);
  corr.wait_for_index(again + 3 * kFastEpoch);

  // Channel 0 keeps its snapshot across snapshots of channel 9
  const unsigned kept = 0;
  const unsigned other = 9;
  uint32_t live[9];
  corr.read(nco_reg(kept, LNT_NCO_B1C_PHASE));
  corr.read(nco_reg(other, LNT_NCO_B1C_PHASE));
  for (unsigned r = 0; r < 9; ++r) live[r] = corr.read(nco_reg(kept, LNT_NCO_B1C_CYCLES + 4 * r));
  corr.read(nco_reg(other, LNT_NCO_B1C_PHASE));
  corr.read(nco_reg(other, LNT_NCO_CODE_FRAC));
  for (unsigned r = 0; r < 9; ++r) {
    const uint32_t again_read = corr.read(nco_reg(kept, LNT_NCO_B1C_CYCLES + 4 * r));
    if (again_read != live[r]) {
      error("live register 0x%02x of channel %u changed from 0x%08x to 0x%08x without a snapshot",
            unsigned(LNT_NCO_B1C_CYCLES + 4 * r), kept, live[r], again_read);
    }
  }

  wait_model(tb, corr);
  const uint64_t stale = corr.stale_drops();
  finish_corr(corr, stale, stale + 4 * (restarts + 1));
  note("%u of %u restarts dropped work of the old run in flight", in_flight, restarts);
  if (in_flight == 0) error("stimulus: no restart met work of the old run in flight");
  for (unsigned c : targets) {
    if (corr.matched_integrations(c) < 3) {
      error("stimulus: channel %u gave too few integrations", c);
    }
  }
}

// N = 7 on the B1C pilot across the 18,000-epoch frame wrap, and EPOCHS
// rewritten while an integration runs. The channels run in manual operation,
// where the pilot is never confirmed, so a B1C mode integrates over 5 epochs
// for N = 7 (N = 7 with a confirmed pilot is covered by joint_b1c_data_wrap).
// Channels 7 and 8 start inside the first half-epoch of a symbol, which is
// then cut and must not be written.
LNT_TEST(n7_wrap, 3200000) {
  CorrPath corr(tb);
  start_noise(tb, corr, 1500, 3000);
  corr.enable_tracking();
  const std::vector<CodeEntries> entries = load_random_codes(tb, corr, 2);

  // N = 7 is refused where the B1I data set the grid
  const ChannelPlan refused = plan_for(entries[0], lnt::kModeJoint, 7);
  corr.write(LNT_CH_MODE(5), ch_mode_value(refused));

  struct Case {
    unsigned mode;
    unsigned epochs;
    unsigned epoch_after;
    uint64_t first_end;
    bool nh_valid;
  };
  const Case cases[] = {{3, 7, 17990, 500, false},  {4, 7, 17993, 900, false},
                        {3, 7, 17985, 1300, false}, {3, 7, 17991, 1700, false},
                        {3, 7, 17995, 2100, false}, {2, 20, 17988, 2500, true},
                        {4, 3, 17999, 2900, false}, {4, 1, 17981, 3000, false},
                        {1, 1, 17961, 3000, true}};
  const uint64_t s0 = corr.last_index() + kStartLead;
  unsigned channel = 0;
  for (const Case &item : cases) {
    ChannelPlan plan = plan_for(entries[channel % 2], item.mode, item.epochs);
    plan.nh_valid = item.nh_valid;
    plan.nh_offset = item.mode == lnt::kModeB1iLegacy ? 0 : 3;
    plan.sec_valid = channel % 2 == 0;
    plan.tag = 0x70 + channel;
    plan.staging = fast_staging(tb.rng, item.mode, s0, s0 + item.first_end, item.epoch_after);
    start_channel(corr, channel, plan);
    ++channel;
  }

  // Channel 4 takes N = 3 and then 7 again, each write in mid-integration
  corr.wait_for_index(s0 + 12 * kFastEpoch + 900);
  ChannelPlan rewrite = plan_for(entries[0], lnt::kModeB1cPilot, 3);
  corr.write(LNT_CH_MODE(4), ch_mode_value(rewrite));
  corr.wait_for_index(s0 + 20 * kFastEpoch + 1700);
  rewrite.epochs = 7;
  corr.write(LNT_CH_MODE(4), ch_mode_value(rewrite));

  corr.wait_for_index(s0 + 42 * kFastEpoch);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < channel; ++c) {
    if (corr.matched_integrations(c) < 2) {
      error("stimulus: channel %u gave too few integrations", c);
    }
  }
  if (corr.matched_symbols() < 8) error("stimulus: too few symbols compared");
}

// Every mode against every integration length it can take without a
// confirmed pilot, one channel each, at the fast code word. The NH phase is
// valid in the modes with B1I data, and each channel starts on its grid, so
// the second integration runs the full N_eff epochs.
LNT_TEST(lengths_all_modes, 2500000) {
  CorrPath corr(tb);
  start_noise(tb, corr, 1500, 3000);
  corr.enable_tracking();
  const std::vector<CodeEntries> entries = load_random_codes(tb, corr, 2);

  struct Case {
    unsigned mode;
    unsigned epochs;
  };
  // N = 7 and N = 20 in modes 3 and 4 show the divisors of 10 that hold until
  // the pilot is confirmed
  const Case cases[] = {{1, 1},  {1, 2},  {1, 4},  {1, 5},  {1, 10}, {1, 20},
                        {2, 1},  {2, 2},  {2, 5},  {2, 10}, {3, 1},  {3, 2},
                        {3, 5},  {3, 10}, {4, 1},  {4, 2},  {4, 5},  {4, 10},
                        {5, 1},  {5, 2},  {5, 5},  {5, 10}, {3, 7},  {4, 20}};
  static_assert(sizeof(cases) / sizeof(cases[0]) == kCorrChannels, "one case per channel");

  // The largest allowed length up to N: divisors of 20 with B1I data, divisors
  // of 10 with an unconfirmed pilot
  const auto allowed = [](unsigned mode, unsigned epochs) {
    unsigned best = 1;
    for (unsigned n = 2; n <= epochs; ++n) {
      if (lnt::mode_has_b1i_data(mode) && 20 % n != 0) continue;
      if (lnt::mode_has_b1c(mode) && 10 % n != 0) continue;
      best = n;
    }
    return best;
  };

  // 24 channels take twice the usual lead to configure
  const uint64_t s0 = corr.last_index() + 2 * kStartLead;
  unsigned channel = 0;
  for (const Case &item : cases) {
    ChannelPlan plan = plan_for(entries[channel % 2], item.mode, item.epochs);
    plan.nh_valid = lnt::mode_has_b1i_data(item.mode);
    plan.nh_offset = item.mode == lnt::kModeB1iLegacy ? 0 : 3;
    plan.sec_valid = lnt::mode_has_b1c(item.mode) && channel % 2 == 0;
    plan.tag = 0x90 + channel;
    // The first epoch ends on a 20-epoch grid point of the channel
    const unsigned offset = plan.nh_valid ? plan.nh_offset : 0;
    const unsigned epoch_after = 20 * (channel + 1) - offset;
    plan.staging = fast_staging(tb.rng, item.mode, s0, s0 + 200 + 150 * channel, epoch_after);
    start_channel(corr, channel, plan);
    ++channel;
  }

  corr.wait_for_index(s0 + 23 * kFastEpoch);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < kCorrChannels; ++c) {
    const unsigned expected = allowed(cases[c].mode, cases[c].epochs);
    if (corr.model().integration_length(c) != expected) {
      error("channel %u, mode %u, N = %u: the model integrates %u epochs, the rule gives %u", c,
            cases[c].mode, cases[c].epochs, corr.model().integration_length(c), expected);
    }
    if (corr.matched_integrations(c) < 2) {
      error("stimulus: channel %u gave %" PRIu64 " matched integrations, fewer than 2", c,
            corr.matched_integrations(c));
    }
  }
}

}  // namespace lnt_tb
