// Target 4 in the floating-point loop model with the lock sequence
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "lnt_lock_model.h"

namespace {

constexpr unsigned kTrials = 200;
constexpr unsigned kEpochLimit = 400;
constexpr double kCn0 = 40.0;
constexpr uint64_t kBaseSeed = 0x4C4E5434ull;
// The model must carry this many of 200 before the RTL follows it; the
// requirement itself asks for 95%
constexpr unsigned kModelRequired = 194;
constexpr double kRateRequired = 0.95;

unsigned percentile(std::vector<unsigned> values, unsigned percent) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  return values[std::min<size_t>(values.size() - 1, values.size() * percent / 100)];
}

// Trials of one mode: one line per trial, then the summary
unsigned run_mode(unsigned mode, const lnt::LockSettings &settings, unsigned trials) {
  const bool joint = mode == lnt::kModeJoint;
  const char *goal = joint ? "COHERENT" : "PLL lock";
  std::printf("mode %u: %u trials at %.0f dB-Hz from +-500 Hz and +-0.5 tick, success is %s within %u epochs\n",
              mode, trials, kCn0, goal, kEpochLimit);
  unsigned hits = 0;
  unsigned decisions = 0;
  unsigned wrong = 0;
  unsigned false_locks = 0;
  std::vector<unsigned> to_goal;
  std::array<std::vector<unsigned>, 9> in_state;
  std::string misses;
  for (unsigned trial = 0; trial < trials; ++trial) {
    const lnt::LockTrial t = lnt::run_lock_trial(mode, trial, kBaseSeed, kCn0, settings, kEpochLimit);
    const lnt::LockResult &r = t.result;
    false_locks += r.false_locks;
    for (const lnt::AmbiguityDecision &d : r.decisions) {
      ++decisions;
      if (d.chip_error != 0) ++wrong;
    }
    const bool hit = r.goal_epoch >= 0 && unsigned(r.goal_epoch) <= kEpochLimit;
    if (hit) {
      ++hits;
      to_goal.push_back(unsigned(r.goal_epoch));
      for (unsigned s = lnt::kStatePullIn; s <= lnt::kStateAmbiguity; ++s) in_state[s].push_back(r.state_epochs[s]);
    }
    std::string decision;
    if (!r.decisions.empty()) {
      const lnt::AmbiguityDecision &d = r.decisions.back();
      char text[128];
      std::snprintf(text, sizeof text, ", chip %s (code error %+.3f T_s, estimate error %.3f T_s)",
                    d.chip_error == 0 ? "right" : "WRONG", d.error_ts, d.estimate_error_ts);
      decision = text;
    }
    std::printf("%s trial %3u seed 0x%016llx Doppler %+6.0f Hz, %+4.0f Hz %+4.1f tick: %s %4d, PULL_IN %3u "
                "PLL_LOCK %3u SC_ENABLE %3u AMBIGUITY %3u, ended in %s%s%s%s\n",
                hit ? "    " : "MISS", trial, static_cast<unsigned long long>(t.seed), t.doppler_hz, t.error_hz,
                t.code_ticks, goal, r.goal_epoch, r.state_epochs[lnt::kStatePullIn],
                r.state_epochs[lnt::kStatePllLock], r.state_epochs[lnt::kStateScEnable],
                r.state_epochs[lnt::kStateAmbiguity], lnt::state_name(r.final_state), decision.c_str(),
                r.loss_reason.empty() ? "" : ", ", r.loss_reason.c_str());
    if (!hit) misses += " " + std::to_string(trial) + " (" + lnt::state_name(r.final_state) + ")";
  }
  std::printf("mode %u summary: %u of %u reached %s within %u epochs (%.1f%%), median %u, 95th percentile %u "
              "epochs; false locks caught %u\n",
              mode, hits, trials, goal, kEpochLimit, 100.0 * hits / trials, percentile(to_goal, 50),
              percentile(to_goal, 95), false_locks);
  const unsigned last = joint ? lnt::kStateAmbiguity : lnt::kStatePllLock;
  for (unsigned s = lnt::kStatePullIn; s <= last; ++s) {
    std::printf("mode %u %-9s median %3u, 95th percentile %3u epochs\n", mode, lnt::state_name(s),
                percentile(in_state[s], 50), percentile(in_state[s], 95));
  }
  if (joint) std::printf("mode %u AMBIGUITY decisions: %u, wrong chip %u\n", mode, decisions, wrong);
  std::printf("mode %u misses:%s\n\n", mode, misses.empty() ? " none" : misses.c_str());
  return hits;
}

}  // namespace

int main(int argc, char **argv) {
  unsigned trials = kTrials;
  if (argc > 1) trials = unsigned(std::atoi(argv[1]));
  const lnt::LockSettings settings = lnt::lock_settings();
  const unsigned joint = run_mode(lnt::kModeJoint, settings, trials);
  for (unsigned mode = lnt::kModeB1iLegacy; mode <= lnt::kModeB1cDataPilot; ++mode) run_mode(mode, settings, trials);
  const unsigned required = trials == kTrials ? kModelRequired : unsigned(kRateRequired * trials + 0.999);
  const bool pass = joint >= required;
  std::printf("%s  target4-model: mode 5 %u of %u reach COHERENT within %u epochs, %u needed before the RTL "
              "follows (the requirement is %.0f%%)\n",
              pass ? "PASS" : "FAIL", joint, trials, kEpochLimit, required, 100.0 * kRateRequired);
  return pass ? 0 : 1;
}
