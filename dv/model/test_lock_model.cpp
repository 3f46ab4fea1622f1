// Self-test of the lock sequence, one case for each finding of the lock
// sequence review (L1 to L5)
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>

#include "lnt_lock_model.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string &name, const std::string &detail = "") {
  if (condition) {
    ++passed;
    std::printf("ok   %s %s\n", name.c_str(), detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string fmt(const char *format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

constexpr uint64_t kSeed = 0x5EC0E5CEull;

// Runs a channel until COHERENT (mode 5) or PLL lock, or the epoch limit
lnt::LockResult run_to_goal(lnt::LockChannel &channel, unsigned limit) {
  while (channel.epochs() < limit && channel.result().goal_epoch < 0 && channel.step()) {
  }
  return channel.result();
}

// L1: at several kHz the subcarrier delay wraps every few epochs, so c - s
// steps by a chip that often. Every AMBIGUITY decision must pick the right chip.
void test_l1_wrap_free_residual() {
  const double dopplers[] = {3000.0, -3000.0, 4000.0, -4000.0, 5000.0, -5000.0};
  const lnt::LockSettings settings = lnt::lock_settings();
  unsigned decisions = 0;
  unsigned wrong = 0;
  unsigned reached = 0;
  unsigned runs = 0;
  for (unsigned k = 0; k < 12; ++k) {
    const double doppler = dopplers[k % 6];
    const lnt::ChannelSetup setup = lnt::lock_trial_setup(lnt::kModeJoint, k, kSeed + k, 40.0, (k & 1) ? 500.0 : -500.0,
                                                          (k & 2) ? 0.5 : -0.5, doppler);
    lnt::LockChannel channel(setup, settings);
    const lnt::LockResult r = run_to_goal(channel, 400);
    ++runs;
    if (r.goal_epoch >= 0) ++reached;
    for (const lnt::AmbiguityDecision &d : r.decisions) {
      ++decisions;
      if (d.chip_error != 0) ++wrong;
      std::printf("     L1 Doppler %+5.0f Hz: decision at epoch %u, code error %+.3f T_s, slew %+.3f T_s, chip %s\n",
                  doppler, d.epoch, d.error_ts, d.slew_ts, d.chip_error == 0 ? "right" : "wrong");
    }
  }
  check(decisions >= runs - 1 && wrong == 0, "L1 AMBIGUITY picks the right chip at 3 to 5 kHz of both signs",
        fmt("%u decisions in %u runs, %u wrong, %u reached COHERENT", decisions, runs, wrong, reached));
}

// L2: a code correction refers out what the closed DLL moved during its
// window. A long window with the 5 Hz DLL closed, from an error inside the
// linear range of E-L, shows a correction counted twice as an overshoot of
// about what the DLL moved.
void test_l2_no_double_count() {
  lnt::LockSettings settings = lnt::lock_settings();
  settings.coarse_log2 = 7;
  settings.coarse_rounds = 1;
  settings.coarse_max = 1;
  unsigned bad = 0;
  unsigned corrections = 0;
  for (unsigned k = 0; k < 4; ++k) {
    const double start = (k & 1) ? 0.2 : -0.2;
    const lnt::ChannelSetup setup =
        lnt::lock_trial_setup(lnt::kModeJoint, k, kSeed + 100 + k, 40.0, (k & 2) ? 20.0 : -20.0, start, 1500.0);
    lnt::LockChannel channel(setup, settings);
    while (channel.epochs() < 300 && channel.corrections().empty() && channel.step()) {
    }
    // The correction lands two records after it is issued
    for (unsigned r = 0; r < 3 && channel.step(); ++r) {
    }
    for (const lnt::LockChannel::Correction &c : channel.corrections()) {
      const double after = c.before - c.slew;
      ++corrections;
      if (std::fabs(after) > 0.05) ++bad;
      std::printf("     L2 start %+.1f tick: correction at epoch %u, code error %+.4f tick before, %+.4f after\n",
                  start, c.epoch, c.before, after);
    }
  }
  check(corrections == 4 && bad == 0, "L2 a 128-record correction with the DLL closed is not counted twice",
        fmt("%u corrections, %u left more than 0.05 tick", corrections, bad));
}

// L3: exit tests pass on consecutive windows, so PULL_IN never ends with the
// frequency or code still off, and a long run sees no spurious loss
void test_l3_consecutive_windows() {
  const lnt::LockSettings settings = lnt::lock_settings();
  unsigned early = 0;
  unsigned exits = 0;
  double worst_hz = 0.0;
  double worst_code = 0.0;
  for (unsigned k = 0; k < 24; ++k) {
    const lnt::LockTrial t = lnt::run_lock_trial(lnt::kModeJoint, k, kSeed + 200, 40.0, settings, 400);
    if (t.result.state_epochs[lnt::kStatePllLock] == 0) continue;
    ++exits;
    worst_hz = std::max(worst_hz, std::fabs(t.result.exit_frequency_hz));
    worst_code = std::max(worst_code, std::fabs(t.result.exit_code_ticks));
    if (std::fabs(t.result.exit_frequency_hz) > 25.0 || std::fabs(t.result.exit_code_ticks) > 0.1) ++early;
  }
  check(exits >= 23 && early == 0, "L3 no early PULL_IN exit in 24 trials at 40 dB-Hz",
        fmt("%u exits, %u with more than 25 Hz or 0.1 tick left, worst %.1f Hz and %.3f tick", exits, early,
            worst_hz, worst_code));

  const lnt::ChannelSetup setup = lnt::lock_trial_setup(lnt::kModeJoint, 0, kSeed + 300, 40.0, 200.0, 0.3, -1200.0);
  lnt::LockChannel channel(setup, settings);
  unsigned left = 0;
  unsigned coherent = 0;
  unsigned previous = channel.state();
  while (channel.epochs() < 10000 && channel.step()) {
    if (previous == lnt::kStateCoherent && channel.state() != lnt::kStateCoherent) ++left;
    if (channel.state() == lnt::kStateCoherent) ++coherent;
    previous = channel.state();
  }
  check(channel.epochs() >= 10000 && left == 0 && channel.result().losses == 0 && coherent > 9000,
        "L3 no spurious loss in 10,000 epochs at 40 dB-Hz",
        fmt("%u epochs, %u in COHERENT, left COHERENT %u times, %u losses", channel.epochs(), coherent, left,
            channel.result().losses));
}

// L4: at 30 dB-Hz the channel takes the weak-signal profiles, its windows
// grow with the C/N0 estimate, and lock is declared and COHERENT reached on
// the right chip and held for 3,000 epochs. The RMS errors over those epochs
// are printed against the half width of a subcarrier chip, T_s / 2.
void test_l4_weak_signal() {
  const lnt::LockSettings settings = lnt::lock_settings();
  constexpr unsigned kHold = 3000;
  unsigned declared = 0;
  unsigned right = 0;
  unsigned held = 0;
  unsigned weak = 0;
  for (unsigned k = 0; k < 2; ++k) {
    const lnt::ChannelSetup setup =
        lnt::lock_trial_setup(lnt::kModeJoint, k, kSeed + 400 + k, 30.0, k ? 5.0 : -5.0, k ? 0.05 : -0.05, 800.0);
    lnt::LockChannel channel(setup, settings);
    const lnt::LockResult r = run_to_goal(channel, 8000);
    if (r.lock_epoch >= 0) ++declared;
    if (r.weak_choice) ++weak;
    if (r.goal_epoch >= 0 && !r.decisions.empty() && r.decisions.back().chip_error == 0) ++right;
    unsigned outside = 0;
    unsigned on_chip = 0;
    unsigned samples = 0;
    double carrier_sq = 0.0;
    double code_sq = 0.0;
    double combined_sq = 0.0;
    const unsigned until = channel.epochs() + kHold;
    while (r.goal_epoch >= 0 && channel.epochs() < until && channel.step()) {
      if (channel.state() != lnt::kStateCoherent) ++outside;
      const double combined = channel.generator().combined_error(channel.nco());
      if (std::fabs(combined) < 0.5) ++on_chip;
      double carrier = channel.generator().carrier_error_cycles(channel.nco());
      carrier -= std::floor(2.0 * carrier + 0.5) / 2.0;
      const double code = channel.generator().code_error_ticks(channel.nco());
      ++samples;
      carrier_sq += carrier * carrier;
      code_sq += code * code;
      combined_sq += combined * combined;
    }
    if (r.goal_epoch >= 0 && channel.epochs() >= until && outside == 0 && on_chip == samples) ++held;
    const double n = samples ? double(samples) : 1.0;
    std::printf("     L4 run %u at 30 dB-Hz: weak-signal profiles %s (choice at %.1f dB-Hz), PLL lock at epoch %d, "
                "COHERENT at epoch %d, then %u of %u epochs on the right chip and %u records outside COHERENT, "
                "final state %s\n",
                k, r.weak_choice ? "chosen" : "not chosen", r.choice_cn0, r.lock_epoch, r.goal_epoch, on_chip, kHold,
                outside, lnt::state_name(channel.state()));
    std::printf("     L4 run %u RMS in COHERENT: carrier %.4f cycle, code %.4f tick (%.3f T_s), combined delay %.3f T_s, "
                "against a chip half width of 0.5 T_s\n",
                k, std::sqrt(carrier_sq / n), std::sqrt(code_sq / n), 14.0 * std::sqrt(code_sq / n),
                std::sqrt(combined_sq / n));
  }
  check(weak == 2 && declared == 2 && right == 2 && held == 2,
        "L4 lock, the right chip and COHERENT held at 30 dB-Hz",
        fmt("%u on weak-signal profiles, %u declared, %u right chips, %u held for %u epochs of 2", weak, declared,
            right, held, kHold));
}

// L5: each NCO steps by its own prompt's offset, so after the hand-over both
// the carrier and the subcarrier start near zero error whatever the pilot
// offset was
void test_l5_own_offsets() {
  const lnt::LockSettings settings = lnt::lock_settings();
  unsigned bad = 0;
  double worst_carrier = 0.0;
  double worst_subcarrier = 0.0;
  for (int k = 0; k < 10; ++k) {
    const double offset = -0.25 + 0.05 * k;
    lnt::ChannelSetup setup = lnt::lock_trial_setup(lnt::kModeJoint, unsigned(k), kSeed + 500 + unsigned(k), 40.0,
                                                    0.0, 0.0, 600.0);
    // Both replicas on the signal, then the B1C replica moved by the offset
    const lnt::SignalTruth &t = setup.truth;
    setup.start.b1c_phase =
        uint32_t(int64_t(std::floor((t.carrier_phase_cycles + 0.25 - 1.0 / 64.0 + offset) * lnt::kAngleScale)));
    setup.start.b1i_phase = uint32_t(int64_t(std::floor((t.b1i_phase_cycles - 1.0 / 64.0) * lnt::kAngleScale)));
    lnt::LockChannel channel(setup, settings);
    while (channel.epochs() < 300 && channel.state() == lnt::kStatePullIn && channel.step()) {
    }
    for (unsigned r = 0; r < 3 && channel.step(); ++r) {
    }
    const lnt::LockResult &r = channel.result();
    const double carrier = std::fabs(r.handover_carrier_cycles);
    const double subcarrier = std::fabs(r.handover_subcarrier_ts);
    worst_carrier = std::max(worst_carrier, carrier);
    worst_subcarrier = std::max(worst_subcarrier, subcarrier);
    if (carrier > 0.08 || subcarrier > 0.15) ++bad;
    std::printf("     L5 pilot offset %+.2f cycle: carrier %+.3f cycle and subcarrier %+.3f T_s after the step\n",
                offset, r.handover_carrier_cycles, r.handover_subcarrier_ts);
  }
  check(bad == 0, "L5 hand-over leaves carrier and subcarrier near zero over the half cycle",
        fmt("worst carrier %.3f cycle, worst subcarrier %.3f T_s", worst_carrier, worst_subcarrier));
}

}  // namespace

int main() {
  test_l1_wrap_free_residual();
  test_l2_no_double_count();
  test_l3_consecutive_windows();
  test_l4_weak_signal();
  test_l5_own_offsets();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
