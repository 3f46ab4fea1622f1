// Lock sequence of the floating-point loop model: convergence tests, the
// phase-continuous prompt hand-over and the code estimate behind AMBIGUITY
#ifndef LNT_LOCK_MODEL_H
#define LNT_LOCK_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "lnt_loop_model.h"

namespace lnt {

struct LockSettings {
  // Loop bandwidths of the frequency pull, the rest of PULL_IN, the tracking
  // states up to AMBIGUITY and COHERENT
  LoopBandwidths freq;
  LoopBandwidths pull;
  LoopBandwidths lock;
  LoopBandwidths coherent;

  // Weak-signal profiles, chosen while the C/N0 estimate is under weak_cn0, in
  // the modes that pull in on the B1I prompt (1, 2 and 5). The first choice
  // is made on choice_records records of PULL_IN after the first coarse code
  // correction, with the FLL held, and a weak channel then closes its PLL
  // without a frequency pull.
  LoopBandwidths pull_weak;
  LoopBandwidths lock_weak;
  LoopBandwidths coherent_weak;
  double weak_cn0 = 34.5;
  double weak_hysteresis = 1.0;
  unsigned choice_records = 28;
  // Signal share w of the FLL's E, P and L products, (A/2)^2 w for a prompt
  // amplitude A, measured in the model at 40 dB-Hz with the code and carrier
  // on the truth for B1I at S_I = 8 (1 + 2 R^2 = 2.125 for an ideal chip)
  double choice_share = 1.93;
  bool hold_fll = true;

  // PULL_IN: frequency test, then coarse code corrections over 2^G records
  double freq_exit_hz = 100.0;
  double false_lock_hz = 250.0;
  unsigned freq_records = 8;
  unsigned freq_bound = 60;
  unsigned coarse_log2 = 3;
  unsigned coarse_rounds = 2;
  unsigned coarse_max = 12;
  double coarse_stop = 0.03;

  // Phase-lock tests on a window whose length follows the C/N0 estimate
  double lock_declare = 0.6;
  double lock_lose = 0.2;
  unsigned pass_windows = 2;
  unsigned lose_windows = 3;
  double metric_sigma = 0.08;
  unsigned window_min = 8;
  unsigned window_max = 400;

  // AMBIGUITY: wrong-chip rate of a decision and the residual window
  double wrong_chip = 1.0e-3;
  // The estimate decides on the first record whose sample spread is under the
  // limit, which favours a spread that reads low, so the limit keeps a margin
  double spread_margin = 1.3;
  unsigned residual_records = 6;
  // The subcarrier error of a weak channel wanders over some 100 ms, so its
  // residual window is longer
  unsigned residual_records_weak = 100;
  unsigned code_min_records = 20;
  bool pilot_code = true;

  // Upper bounds in epochs
  unsigned bound_pullin = 200;
  unsigned bound_pll = 120;
  unsigned bound_sc = 120;
  unsigned bound_ambiguity = 400;
};

// The recommended settings of the model
LockSettings lock_settings();

// Running sums of a constant estimated from noisy samples
struct MeanEstimate {
  unsigned count = 0;
  double sum = 0.0;
  double sum_sq = 0.0;
  void clear() { *this = MeanEstimate{}; }
  void add(double y) {
    ++count;
    sum += y;
    sum_sq += y * y;
  }
  double mean() const { return count ? sum / count : 0.0; }
  // Standard error of the mean, infinite below two samples
  double error() const;
};

// Code error from the power E-L of records, a = |E|^2 - |L|^2, over their power
// with the noise taken out, b = |E|^2 + |L|^2 - 2 |N|^2, moves referred out.
// The samples are y_k = c a_k + M_k with c = (g / 2) / mean(b) over the whole
// window, so the slope of the estimate does not fall with the C/N0 as that of
// the normalized E-L does (to about 0.37 of it for B1I at 30 dB-Hz).
struct PowerCodeEstimate {
  unsigned count = 0;
  double sum_a = 0.0;
  double sum_a2 = 0.0;
  double sum_am = 0.0;
  double sum_m = 0.0;
  double sum_m2 = 0.0;
  double sum_b = 0.0;
  void clear() { *this = PowerCodeEstimate{}; }
  void add(double a, double b, double moved) {
    ++count;
    sum_a += a;
    sum_a2 += a * a;
    sum_am += a * moved;
    sum_m += moved;
    sum_m2 += moved * moved;
    sum_b += b;
  }
  // c for an E-L slope g (ticks per unit of the normalized E-L), 0 while the
  // window's power is not above its noise
  double scale(double gain) const { return sum_b > 0.0 ? gain / 2.0 * count / sum_b : 0.0; }
  double mean(double gain) const { return count ? (scale(gain) * sum_a + sum_m) / count : 0.0; }
  // Standard error of the mean of y, infinite below two samples or without power
  double error(double gain) const;
};

// Phase-lock indicator sum(Re^2 - Im^2) / sum(|P|^2 - |N|^2) over windows of
// records, with counts of consecutive passing and failing windows
struct LockWindow {
  unsigned length = 10;
  unsigned records = 0;
  double in_phase = 0.0;
  double power = 0.0;
  unsigned passes = 0;
  unsigned fails = 0;
  double last = 0.0;
  bool closed = false;  // a window ended with the last record
  void restart(unsigned window_length) {
    *this = LockWindow{};
    length = window_length;
  }
  void add(double re, double im, double noise, double declare, double lose);
};

struct AmbiguityDecision {
  unsigned epoch = 0;
  double slew_ts = 0.0;         // code slew of the decision
  double error_ts = 0.0;        // true code error before the slew, truth minus replica
  double estimate_error_ts = 0.0;  // standard error of the code estimate
  int chip_error = 0;           // whole T_s left after the slew
};

struct LockResult {
  unsigned mode = 0;
  int goal_epoch = -1;  // COHERENT in mode 5, PLL lock declared in the others
  int lock_epoch = -1;
  unsigned final_state = kStateIdle;
  unsigned epochs = 0;
  // Epochs spent in each state until the goal or the end of the run
  std::array<unsigned, 9> state_epochs{};
  std::vector<AmbiguityDecision> decisions;
  // Errors at the PULL_IN exit and after the hand-over step
  double exit_frequency_hz = 0.0;
  double exit_code_ticks = 0.0;
  double handover_carrier_cycles = 0.0;
  double handover_subcarrier_ts = 0.0;
  unsigned losses = 0;
  unsigned false_locks = 0;
  int choice_epoch = -1;      // epoch of the first profile choice
  bool weak_choice = false;   // it took the weak-signal profiles
  double choice_cn0 = 0.0;    // C/N0 it was made on
  unsigned weak_epochs = 0;    // epochs run on them
  std::string loss_reason;
};

class LockChannel {
 public:
  LockChannel(const ChannelSetup &setup, const LockSettings &settings);
  // One integration through the sequence and the loops; false once the
  // channel has left tracking
  bool step();
  unsigned epochs() const { return epochs_; }
  unsigned state() const { return state_; }
  const LockResult &result() const { return result_; }
  CorrelatorGenerator &generator() { return generator_; }
  ModelNco &nco() { return nco_; }
  // Code error of the estimate behind the corrections, in ticks, and its
  // standard error
  double code_estimate() const;
  double code_estimate_error() const;
  // Code error truth minus replica in ticks once the issued slews have landed
  double code_error_after_slews() const;
  // Corrections made so far: code error before and after each, in ticks
  struct Correction {
    unsigned epoch = 0;
    double before = 0.0;
    double slew = 0.0;
  };
  const std::vector<Correction> &corrections() const { return corrections_; }

 private:
  struct Record {
    IntgRecord intg;
    DiscExpect x;
    double move = 0.0;  // code moved against the aided rate during the integration, ticks
  };
  void enter(unsigned state);
  void lose(const char *reason);
  void sequence(const Record &record);
  void update_loops(const Record &record);
  void issue_slew(double ticks);
  unsigned window_length() const;
  unsigned bound_margin() const;
  bool code_landed() const { return slew_issued_ == slew_seen_; }
  const LoopBandwidths &bandwidths() const;
  void choose_profiles();

  ChannelSetup setup_;
  LockSettings settings_;
  CorrelatorGenerator generator_;
  ModelNco nco_;
  DiscReference disc_;
  LoopBandwidths measure_;  // the FREQ profile with its FLL held
  LockResult result_;
  unsigned state_ = kStatePullIn;
  unsigned in_state_ = 0;
  unsigned longest_window_ = 8;
  unsigned epochs_ = 0;
  bool running_ = true;
  bool joint_ = false;
  bool handover_ = false;  // modes 2 and 5 move the PLL from P_I to P_C
  bool chosen_ = false;    // the first profile choice of PULL_IN is made
  bool weak_ = false;      // weak-signal profiles in use
  bool skip_freq_ = false;  // the first choice was weak, so no frequency pull
  // C/N0 of the first choice from the FLL's cross and dot over the noise
  unsigned choice_count_ = 0;
  double choice_cross_ = 0.0;
  double choice_dot_ = 0.0;
  double choice_noise_ = 0.0;

  // PULL_IN progress
  bool freq_done_ = false;
  unsigned freq_count_ = 0;
  unsigned freq_passes_ = 0;
  unsigned freq_start_ = 0;
  double freq_cross_ = 0.0;
  double freq_dot_ = 0.0;
  unsigned coarse_done_ = 0;
  bool coarse_settled_ = false;
  MeanEstimate coarse_;

  // Tests
  LockWindow carrier_;
  LockWindow subcarrier_;
  bool declared_ = false;

  // Hand-over offsets from one set of integrations
  double sum_c_re_ = 0.0, sum_c_im_ = 0.0, sum_i_re_ = 0.0, sum_i_im_ = 0.0;

  // Steps and slews in flight, and the records they spoil
  unsigned hold_carrier_ = 0;
  unsigned hold_fll_ = 0;
  int pending_step_record_ = -1;
  double slew_issued_ = 0.0;
  double slew_seen_ = 0.0;
  double moved_ = 0.0;  // code moved against the aided rate since the start, ticks

  // Code estimate from B1I and pilot E-L, moves referred out
  PowerCodeEstimate code_b1i_;
  PowerCodeEstimate code_pilot_;
  bool fine_ = false;
  bool decided_ = false;  // the AMBIGUITY slew is issued and not yet landed
  // Residual window referred to its first sample
  unsigned resid_count_ = 0;
  double resid_first_ = 0.0;
  double resid_sum_ = 0.0;

  // Actions of the present record for the loop update
  int32_t pending_slew_rate_ = 0;
  uint32_t pending_slew_count_ = 0;
  double pending_phase_c_ = 0.0;
  double pending_phase_i_ = 0.0;
  bool clear_dll_ = false;
  double disc_cn0_ = 0.0;

  // Loop state in double precision
  bool dll_open_ = false;
  double v_ = 0.0;
  double a_ = 0.0;
  double u_ = 0.0;
  double z_ = 0.0;
  double gain_ = 1.0;
  double pilot_gain_ = 1.0;
  std::vector<Correction> corrections_;
  unsigned record_index_ = 0;
};

// One target 4 trial: the truth and the handoff of trial number `trial` from
// `base_seed`, run in `mode` at `cn0` until the goal or `epoch_limit`
struct LockTrial {
  unsigned trial = 0;
  uint64_t seed = 0;
  double doppler_hz = 0.0;
  double error_hz = 0.0;
  double code_ticks = 0.0;
  LockResult result;
};
ChannelSetup lock_trial_setup(unsigned mode, unsigned trial, uint64_t base_seed, double cn0,
                              double error_hz, double code_ticks, double doppler_hz);
LockTrial run_lock_trial(unsigned mode, unsigned trial, uint64_t base_seed, double cn0,
                         const LockSettings &settings, unsigned epoch_limit);

}  // namespace lnt

#endif
