// Target 4 in the floating-point loop model with the lock sequence
#include <algorithm>
#include <array>
#include <cmath>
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
constexpr unsigned kWeakTrials = 50;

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
  unsigned weak = 0;
  double lowest_choice = INFINITY;
  std::vector<unsigned> to_goal;
  std::array<std::vector<unsigned>, 9> in_state;
  std::string misses;
  for (unsigned trial = 0; trial < trials; ++trial) {
    const lnt::LockTrial t = lnt::run_lock_trial(mode, trial, kBaseSeed, kCn0, settings, kEpochLimit);
    const lnt::LockResult &r = t.result;
    false_locks += r.false_locks;
    if (r.weak_choice) ++weak;
    if (r.choice_epoch >= 0) lowest_choice = std::min(lowest_choice, r.choice_cn0);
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
  if (lowest_choice < INFINITY) {
    std::printf("mode %u profile choice: %u of %u trials took the weak-signal profiles, lowest C/N0 of the choice "
                "%.1f dB-Hz\n", mode, weak, trials, lowest_choice);
  }
  std::printf("mode %u misses:%s\n\n", mode, misses.empty() ? " none" : misses.c_str());
  return hits;
}

// Weak-signal trials of mode 5 at 30 dB-Hz from a small handoff error: the
// goal is COHERENT within kWeakLimit epochs, then the channel must hold it on
// the right chip for kWeakHold epochs
constexpr double kWeakCn0 = 30.0;
constexpr unsigned kWeakLimit = 8000;
constexpr unsigned kWeakHold = 3000;

void run_weak(const lnt::LockSettings &settings, unsigned trials, double error_hz, double code_ticks) {
  std::printf("weak signal: %u trials in mode 5 at %.0f dB-Hz from +-%.0f Hz and +-%.2f tick, COHERENT within %u "
              "epochs, then %u epochs held\n",
              trials, kWeakCn0, error_hz, code_ticks, kWeakLimit, kWeakHold);
  unsigned weak = 0;
  double highest_choice = -INFINITY;
  unsigned declared = 0;
  unsigned coherent = 0;
  unsigned right = 0;
  unsigned held = 0;
  std::vector<unsigned> to_goal;
  double carrier_sq = 0.0;
  double code_sq = 0.0;
  double combined_sq = 0.0;
  unsigned samples = 0;
  std::string misses;
  for (unsigned trial = 0; trial < trials; ++trial) {
    const uint64_t seed = kBaseSeed + 0x9E3779B97F4A7C15ull * (trial + 1001);
    lnt::Rng draw(seed);
    const double doppler = 6000.0 * draw.uniform() - 3000.0;
    const lnt::ChannelSetup setup =
        lnt::lock_trial_setup(lnt::kModeJoint, trial, draw.next(), kWeakCn0, (trial & 1) ? error_hz : -error_hz,
                              (trial & 2) ? code_ticks : -code_ticks, doppler);
    lnt::LockChannel channel(setup, settings);
    while (channel.epochs() < kWeakLimit && channel.result().goal_epoch < 0 && channel.step()) {
    }
    const lnt::LockResult r = channel.result();
    if (r.weak_choice) ++weak;
    highest_choice = std::max(highest_choice, r.choice_cn0);
    if (r.lock_epoch >= 0) ++declared;
    const bool reached = r.goal_epoch >= 0;
    const bool chip = reached && !r.decisions.empty() && r.decisions.back().chip_error == 0;
    if (reached) {
      ++coherent;
      to_goal.push_back(unsigned(r.goal_epoch));
    }
    if (chip) ++right;
    unsigned outside = 0;
    unsigned on_chip = 0;
    unsigned steps = 0;
    const unsigned until = channel.epochs() + kWeakHold;
    while (reached && channel.epochs() < until && channel.step()) {
      if (channel.state() != lnt::kStateCoherent) ++outside;
      const double combined = channel.generator().combined_error(channel.nco());
      if (std::fabs(combined) < 0.5) ++on_chip;
      double carrier = channel.generator().carrier_error_cycles(channel.nco());
      carrier -= std::floor(2.0 * carrier + 0.5) / 2.0;
      const double code = channel.generator().code_error_ticks(channel.nco());
      ++steps;
      carrier_sq += carrier * carrier;
      code_sq += code * code;
      combined_sq += combined * combined;
    }
    samples += steps;
    const bool kept = reached && channel.epochs() >= until && outside == 0 && on_chip == steps;
    if (kept) ++held;
    if (!kept) {
      misses += " " + std::to_string(trial) + " (" +
                (reached ? (chip ? "left the chip or COHERENT" : "wrong chip") : lnt::state_name(r.final_state)) + ")";
    }
  }
  const double n = samples ? double(samples) : 1.0;
  std::printf("weak signal profile choice: highest C/N0 of the choice %.1f dB-Hz\n", highest_choice);
  std::printf("weak signal summary: %u of %u on weak-signal profiles, %u declared PLL lock, %u reached COHERENT "
              "(median %u epochs), %u on the right chip, %u held COHERENT on the right chip for %u epochs\n",
              weak, trials, declared, coherent, percentile(to_goal, 50), right, held, kWeakHold);
  std::printf("weak signal RMS over the %u epochs after COHERENT of the trials that reached it: carrier %.4f cycle, code %.4f tick (%.3f T_s), combined delay "
              "%.3f T_s, against a chip half width of 0.5 T_s\n",
              kWeakHold, std::sqrt(carrier_sq / n), std::sqrt(code_sq / n), 14.0 * std::sqrt(code_sq / n),
              std::sqrt(combined_sq / n));
  std::printf("weak signal misses:%s\n\n", misses.empty() ? " none" : misses.c_str());
}

}  // namespace

int main(int argc, char **argv) {
  unsigned trials = kTrials;
  if (argc > 1) trials = unsigned(std::atoi(argv[1]));
  const lnt::LockSettings settings = lnt::lock_settings();
  const unsigned joint = run_mode(lnt::kModeJoint, settings, trials);
  for (unsigned mode = lnt::kModeB1iLegacy; mode <= lnt::kModeB1cDataPilot; ++mode) run_mode(mode, settings, trials);
  const unsigned weak_trials = trials == kTrials ? kWeakTrials : trials;
  run_weak(settings, weak_trials, 5.0, 0.05);
  run_weak(settings, weak_trials, 10.0, 0.05);
  const unsigned required = trials == kTrials ? kModelRequired : unsigned(kRateRequired * trials + 0.999);
  const bool pass = joint >= required;
  std::printf("%s  target4-model: mode 5 %u of %u reach COHERENT within %u epochs, %u needed before the RTL "
              "follows (the requirement is %.0f%%)\n",
              pass ? "PASS" : "FAIL", joint, trials, kEpochLimit, required, 100.0 * kRateRequired);
  return pass ? 0 : 1;
}
