// Host writes to code words that running channels are using
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_corr.h"

namespace lnt_tb {

namespace {

constexpr uint64_t kStartLead = 6000;
constexpr uint64_t kEpochSamples = 40000;
constexpr unsigned kWordChips = 32;

// A refill read that follows the write sees the new word, and the buffer
// holds 32 chips, so a word whose first chip is at least this far ahead of
// every replica is used new from its first chip. E leads P by at most 3/4
// chip, and the write itself takes a few samples.
constexpr double kAheadMin = 40.0;
constexpr double kAheadMax = 72.0;
// A word every replica has left behind is next read a code period later
constexpr double kBehindMin = 3.0;
constexpr double kBehindMax = 35.0;

constexpr unsigned kWrites = 8;

struct CodeUse {
  unsigned channel;
  bool pilot;  // pilot chips are two ticks long, B1I chips one
};

// Code position of a channel's prompt in chips of one code, as far ahead as
// the latest delivered sample
double prompt_chip(const CorrPath &corr, const CodeUse &use) {
  const lnt::NcoContext &context = corr.model().context(use.channel);
  const double ahead = double(corr.last_index() + 1 - corr.model().next_index());
  const double rate = double(context.code_freq) / 4294967296.0;
  double ticks = double(context.tick) + double(context.frac) / 4294967296.0 + ahead * rate;
  if (use.pilot) return std::fmod(ticks / 2.0, double(lnt::kB1cChips));
  return std::fmod(ticks, double(lnt::kB1iChips));
}

// Chips from a to b going forward along a code of the given length
double forward(double a, double b, double length) {
  double d = std::fmod(b - a, length);
  if (d < 0) d += length;
  return d;
}

}  // namespace

// Words of the B1I and pilot codes inverted while three channels use them,
// once just ahead of the replicas and once just behind. The spec places the
// new chips within 32 chips of the write, so these words change over exactly
// and every dump stays bit-exact to the model with the write applied.
LNT_TEST(code_write_live, 5000000) {
  CorrPath corr(tb);
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 52.0;
  satellite.doppler_hz = (2.0 * tb.rng.uniform() - 1.0) * 3000.0;
  satellite.doppler_rate_hz_s = (2.0 * tb.rng.uniform() - 1.0) * 20.0;
  satellite.start_tick = tb.rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = tb.rng.uniform();
  SignalPlan signal = signal_plan(tb, {satellite}, 2000, 4000);
  start_signal(tb, corr, signal);
  corr.enable_tracking();

  constexpr unsigned kWordBase = 2048;
  const CodeEntries codes = load_codes(corr, signal.codes[0], 0, kWordBase, 0, 0);
  const unsigned b1i_base = kWordBase;
  const unsigned pilot_base = kWordBase + (lnt::kB1iChips + 31) / 32;

  // Channel 0 in legacy B1I, 1 on the pilot, 2 joint on both, 3 joint with
  // its start a third of an epoch later
  const unsigned modes[] = {lnt::kModeB1iLegacy, lnt::kModeB1cPilot, lnt::kModeJoint,
                            lnt::kModeJoint};
  const uint64_t s0 = corr.last_index() + kStartLead;
  for (unsigned c = 0; c < 4; ++c) {
    ChannelPlan plan = plan_for(codes, modes[c], 1);
    plan.nh_valid = true;
    plan.sec_valid = true;
    plan.tag = c;
    plan.staging = follow(signal, 0, modes[c], s0 + (c == 3 ? kEpochSamples / 3 : 7 * c));
    start_channel(corr, c, plan);
  }
  corr.wait_for_index(s0 + kEpochSamples + kEpochSamples / 2);

  const std::vector<CodeUse> b1i_users{{0, false}, {2, false}, {3, false}};
  const std::vector<CodeUse> pilot_users{{1, true}, {2, true}, {3, true}};
  std::vector<uint32_t> b1i_words = lnt::pack_chips(signal.codes[0].b1i);
  std::vector<uint32_t> pilot_words = lnt::pack_chips(signal.codes[0].b1c_pilot);

  unsigned done = 0;
  unsigned ahead_writes = 0;
  unsigned behind_writes = 0;
  uint64_t polls = 0;
  while (done < kWrites) {
    if (++polls > 400000) fail_now("testbench: found no place for code write %u", done);
    const bool pilot = done % 2 == 1;
    const bool ahead = (done / 2) % 2 == 0;
    const std::vector<CodeUse> &users = pilot ? pilot_users : b1i_users;
    const double length = pilot ? double(lnt::kB1cChips) : double(lnt::kB1iChips);
    const unsigned words = pilot ? unsigned(pilot_words.size()) : unsigned(b1i_words.size());

    // The word next ahead of (or last behind) the first user, if it suits all
    const double chip = prompt_chip(corr, users[0]);
    unsigned word = 0;
    if (ahead) {
      word = unsigned(std::ceil((chip + kAheadMin) / kWordChips)) % words;
    } else {
      word = (unsigned(std::floor((chip - kBehindMin) / kWordChips)) + words - 1) % words;
    }
    const double first = double(word * kWordChips);
    const double last = std::min(first + kWordChips, length) - 1.0;
    bool fits = true;
    for (const CodeUse &use : users) {
      const double p = prompt_chip(corr, use);
      if (ahead) {
        const double gap = forward(p, first, length);
        fits &= gap >= kAheadMin && gap <= kAheadMax;
      } else {
        const double gap = forward(last + 1.0, p, length);
        fits &= gap >= kBehindMin && gap <= kBehindMax;
      }
    }
    if (!fits) {
      tb.wait_cycles(20);
      continue;
    }

    std::vector<uint32_t> &copy = pilot ? pilot_words : b1i_words;
    copy[word] = ~copy[word];
    const unsigned address = (pilot ? pilot_base : b1i_base) + word;
    note("code write %u: %s word %u (chips %.0f to %.0f) %s, prompts at %.1f chips", done,
         pilot ? "pilot" : "B1I", word, first, last, ahead ? "ahead" : "behind", chip);
    if (corr.write(LNT_CODE_RAM(address), copy[word]) != kRespOkay) {
      error("write of a code word in use refused");
    }
    ++done;
    (ahead ? ahead_writes : behind_writes) += 1;
    // Let the replicas pass over the changed word before the next write
    corr.wait_for_index(corr.last_index() + kEpochSamples / 2);
  }
  corr.read(LNT_CODE_RAM(b1i_base));
  corr.read(LNT_CODE_RAM(pilot_base + 7));

  corr.wait_for_index(corr.last_index() + 2 * kEpochSamples);
  finish_corr(corr, 0, 0);
  for (unsigned c = 0; c < 4; ++c) {
    if (corr.matched_integrations(c) < 6) {
      error("stimulus: channel %u gave %" PRIu64 " matched integrations", c,
            corr.matched_integrations(c));
    }
  }
  note("%u writes ahead of the replicas and %u behind them", ahead_writes, behind_writes);
}

}  // namespace lnt_tb
