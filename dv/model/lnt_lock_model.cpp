// Lock sequence of the floating-point loop model
#include "lnt_lock_model.h"

#include <algorithm>
#include <cmath>

namespace lnt {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kT0 = 1.0e-3;
constexpr double kSamplesPerEpoch = 40000.0;
constexpr double kTsPerTick = 14.0;

// Slews of the sequence run at 1/1024 tick per sample, so a count resolves
// 1/1024 tick and half a tick takes 512 samples
constexpr int32_t kSlewRate = 1 << 22;
constexpr double kSlewTicksPerSample = 1.0 / 1024.0;

double wrap_cycle(double x) { return x - std::floor(x + 0.5); }

// z with 2 Q(z) = rate, by bisection on erfc
double two_sided_z(double rate) {
  double lo = 0.0;
  double hi = 10.0;
  for (int k = 0; k < 60; ++k) {
    const double mid = (lo + hi) / 2.0;
    if (std::erfc(mid / std::sqrt(2.0)) > rate) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  return (lo + hi) / 2.0;
}

double slew_ticks(const ForceWords &f) {
  return double(f.slew_rate) * double(f.slew_count) / kAngleScale;
}

}  // namespace

LockSettings lock_settings() {
  LockSettings s;
  s.freq.fll_hz = 20.0;
  s.freq.fll_second_order = false;
  s.freq.dll_hz = 5.0;
  s.pull.pll_hz = 40.0;
  s.pull.pll_second_order = true;
  s.pull.fll_hz = 20.0;
  s.pull.fll_second_order = false;
  s.pull.fll_long = true;
  s.pull.dll_hz = 5.0;
  s.lock.pll_hz = 30.0;
  s.lock.fll_hz = 2.0;
  s.lock.fll_second_order = false;
  s.lock.fll_long = true;
  s.lock.dll_hz = 2.0;
  s.lock.sc_hz = 20.0;
  s.coherent.pll_hz = 15.0;
  s.coherent.pll_second_order = true;
  s.coherent.dll_hz = 0.1;
  s.coherent.sc_hz = 5.0;
  s.pull_weak.pll_hz = 25.0;
  s.pull_weak.pll_second_order = true;
  s.pull_weak.dll_hz = 2.0;
  s.lock_weak.pll_hz = 10.0;
  s.lock_weak.pll_second_order = true;
  s.lock_weak.dll_hz = 1.0;
  s.lock_weak.sc_hz = 2.0;
  s.coherent_weak.pll_hz = 10.0;
  s.coherent_weak.pll_second_order = true;
  s.coherent_weak.dll_hz = 0.1;
  s.coherent_weak.sc_hz = 2.0;
  return s;
}

double MeanEstimate::error() const {
  if (count < 2) return INFINITY;
  const double m = mean();
  const double variance = std::max(sum_sq / count - m * m, 0.0) * count / (count - 1);
  return std::sqrt(variance / count);
}

double PowerCodeEstimate::error(double gain) const {
  const double c = scale(gain);
  if (count < 2 || c == 0.0) return INFINITY;
  const double m = mean(gain);
  const double sum_y2 = c * c * sum_a2 + 2.0 * c * sum_am + sum_m2;
  const double variance = std::max(sum_y2 / count - m * m, 0.0) * count / (count - 1);
  return std::sqrt(variance / count);
}

void LockWindow::add(double re, double im, double noise, double declare, double lose) {
  in_phase += re * re - im * im;
  power += re * re + im * im - noise;
  ++records;
  closed = false;
  if (records < length) return;
  last = power > 0.0 ? in_phase / power : 0.0;
  closed = true;
  passes = last >= declare ? passes + 1 : 0;
  fails = last < lose ? fails + 1 : 0;
  records = 0;
  in_phase = 0.0;
  power = 0.0;
}

// Channel

LockChannel::LockChannel(const ChannelSetup &setup, const LockSettings &settings)
    : setup_(setup), settings_(settings), generator_(setup.truth, setup.noise_sigma) {
  const unsigned mode = setup_.config.mode;
  joint_ = mode == kModeJoint;
  handover_ = mode == kModeJoint || mode == kModeB1iBpskLike;
  result_.mode = mode;
  gain_ = mode_has_b1i_data(mode) ? dll_gain_b1i(setup_.config.spacing_b1i) : dll_gain_pilot(setup_.config.spacing_b1c);
  pilot_gain_ = dll_gain_pilot(setup_.config.spacing_b1c);
  v_ = double(int32_t(mode == kModeB1iLegacy ? setup_.start.b1i_freq : setup_.start.b1c_freq));
  NcoStart start = setup_.start;
  start.mode = mode;
  nco_.set_phase_registers(Wipe{});
  nco_.start(start, 1);
  generator_.start(nco_, setup_.config.spacing_b1i, setup_.config.spacing_b1c);
  disc_.reset();
  measure_ = settings_.freq;
  measure_.fll_hz = 0.0;
  // The pilot modes keep the present profiles, because after one coarse
  // correction the BOC(1,1) prompt still reads some 40 dB-Hz channels as weak
  chosen_ = !mode_has_b1i_data(mode);
  carrier_.restart(settings_.window_min);
  subcarrier_.restart(settings_.window_min);
  enter(kStatePullIn);
}

void LockChannel::enter(unsigned state) {
  state_ = state;
  in_state_ = 0;
  longest_window_ = settings_.window_min;
}

void LockChannel::lose(const char *reason) {
  ++result_.losses;
  result_.loss_reason = reason;
  enter(kStateReacq);
  running_ = false;
}

const LoopBandwidths &LockChannel::bandwidths() const {
  if (state_ == kStatePullIn) {
    if (!chosen_ && settings_.hold_fll) return measure_;
    if (!freq_done_) return settings_.freq;
    return weak_ ? settings_.pull_weak : settings_.pull;
  }
  if (state_ == kStateCoherent) return weak_ ? settings_.coherent_weak : settings_.coherent;
  return weak_ ? settings_.lock_weak : settings_.lock;
}

// After PULL_IN the weak-signal profiles follow the C/N0 estimate with
// hysteresis. In PULL_IN a frequency error lowers the estimate (by 3.9 dB at
// 500 Hz), so PULL_IN keeps the profiles of its first choice.
void LockChannel::choose_profiles() {
  if (!chosen_ || state_ == kStatePullIn || !mode_has_b1i_data(setup_.config.mode)) return;
  if (!weak_ && disc_cn0_ < settings_.weak_cn0 - settings_.weak_hysteresis) weak_ = true;
  if (weak_ && disc_cn0_ > settings_.weak_cn0 + settings_.weak_hysteresis) weak_ = false;
}

// A weak channel's windows are longer, and each bound leaves room for the
// windows its test needs beyond the bound set for strong signals
unsigned LockChannel::bound_margin() const {
  return (settings_.pass_windows + 1) * (longest_window_ - settings_.window_min);
}

unsigned LockChannel::window_length() const {
  // The indicator's spread over a window of W records is about sqrt(3 / W) / rho
  // for a prompt SNR rho per record, so W follows the C/N0 estimate
  const double cn0 = disc_cn0_;
  const double rho = std::pow(10.0, (cn0 - 30.0) / 10.0);
  if (!(rho > 0.0)) return settings_.window_max;
  const double records = 3.0 / (rho * rho * settings_.metric_sigma * settings_.metric_sigma);
  return unsigned(std::clamp(std::ceil(records), double(settings_.window_min), double(settings_.window_max)));
}

double LockChannel::code_estimate() const {
  const double pending = slew_issued_ - slew_seen_;
  const double e_b1i = code_b1i_.mean(gain_) - moved_ - pending;
  if (!settings_.pilot_code || !joint_ || code_pilot_.count < 2) return e_b1i;
  const double e_pilot = code_pilot_.mean(pilot_gain_) - moved_ - pending;
  const double wi = 1.0 / std::pow(code_b1i_.error(gain_), 2.0);
  const double wp = 1.0 / std::pow(code_pilot_.error(pilot_gain_), 2.0);
  if (!std::isfinite(wi) || !std::isfinite(wp)) return e_b1i;
  return (wi * e_b1i + wp * e_pilot) / (wi + wp);
}

double LockChannel::code_estimate_error() const {
  const double si = code_b1i_.error(gain_);
  if (!settings_.pilot_code || !joint_ || code_pilot_.count < 2) return si;
  const double sp = code_pilot_.error(pilot_gain_);
  return 1.0 / std::sqrt(1.0 / (si * si) + 1.0 / (sp * sp));
}

double LockChannel::code_error_after_slews() const {
  return generator_.code_error_ticks(nco_) - (slew_issued_ - slew_seen_);
}

void LockChannel::issue_slew(double ticks) {
  const double count = std::min(std::floor(std::fabs(ticks) / kSlewTicksPerSample + 0.5), 65535.0);
  if (count == 0.0) return;
  const double actual = (ticks >= 0.0 ? 1.0 : -1.0) * count * kSlewTicksPerSample;
  Correction c;
  c.epoch = epochs_;
  c.before = code_error_after_slews();
  c.slew = actual;
  corrections_.push_back(c);
  slew_issued_ += actual;
  pending_slew_rate_ = ticks >= 0.0 ? kSlewRate : -kSlewRate;
  pending_slew_count_ = uint32_t(count);
  resid_count_ = 0;
}

bool LockChannel::step() {
  if (!running_) return false;
  const unsigned mode = setup_.config.mode;
  const bool single_epoch = state_ == kStateHandoff || state_ == kStatePullIn;
  nco_.set_levels(single_epoch, false);
  nco_.set_epochs(setup_.config.epochs);
  Record record;
  record.intg = generator_.integrate(nco_, setup_.channel, single_epoch);
  record.x = disc_.compute(record.intg, single_epoch, false, setup_.disc);
  disc_cn0_ = record.x.cn0_db;
  const unsigned n = record.intg.epochs;
  epochs_ += n;
  in_state_ += n;
  result_.state_epochs[state_ % 9] += n;
  if (weak_) result_.weak_epochs += n;
  ++record_index_;

  // Code moved against the aided rate in this integration: its slew and the DLL
  const ForceWords &f = record.intg.force;
  double aided;
  if (mode == kModeB1iLegacy) {
    aided = double(setup_.constants.f_tick) + double(int32_t(f.b1i_freq + setup_.constants.f_sc)) / 763.0;
  } else {
    aided = double(setup_.constants.f_tick) + double(int32_t(f.b1c_freq)) / 770.0;
  }
  const double dll_word = double(f.code_freq) - aided;
  const double slew = slew_ticks(f);
  record.move = slew + dll_word * kSamplesPerEpoch * n / kAngleScale;
  slew_seen_ += slew;
  moved_ += record.move;

  pending_slew_rate_ = 0;
  pending_slew_count_ = 0;
  pending_phase_c_ = 0.0;
  pending_phase_i_ = 0.0;
  choose_profiles();
  sequence(record);
  longest_window_ = std::max(longest_window_, carrier_.length);
  if (!running_) {
    result_.final_state = state_;
    result_.epochs = epochs_;
    return false;
  }
  update_loops(record);
  result_.final_state = state_;
  result_.epochs = epochs_;
  return true;
}

void LockChannel::sequence(const Record &record) {
  const DiscExpect &x = record.x;
  const IntgRecord &intg = record.intg;
  const double noise = double(intg.re[kNoise]) * intg.re[kNoise] + double(intg.im[kNoise]) * intg.im[kNoise];
  const double noise_c = noise * 73.0 / 64.0;
  const double pll_re = x.pref_pilot ? double(x.prompt_c_re) : double(x.prompt_i_re);
  const double pll_im = x.pref_pilot ? double(x.prompt_c_im) : double(x.prompt_i_im);
  const double pll_noise = x.pref_pilot ? noise_c : noise;
  const bool spoiled = int(record_index_) == pending_step_record_;
  hold_carrier_ = spoiled ? 1 : 0;
  hold_fll_ = int(record_index_) == pending_step_record_ + 1 ? 1 : 0;

  // Power E-L of both codes and their power above the noise
  const auto power = [&](unsigned k) { return double(intg.re[k]) * intg.re[k] + double(intg.im[k]) * intg.im[k]; };
  const double el_b1i = power(kB1iE) - power(kB1iL);
  const double sum_b1i = power(kB1iE) + power(kB1iL) - 2.0 * noise;
  const double el_pilot = power(kPilotE) - power(kPilotL);
  const double sum_pilot = power(kPilotE) + power(kPilotL) - 2.0 * noise;

  switch (state_) {
    case kStatePullIn: {
      // Frequency pull on e_f until its window mean is small
      // The FLL's cross and dot summed over a window read the frequency to
      // plus or minus 1 kHz, which also tells a false lock 500 Hz off
      freq_cross_ += double(intg.fll_cross);
      freq_dot_ += double(intg.fll_dot);
      ++freq_count_;

      // First profile choice, on the records after the first coarse correction
      // landed. Each record's cross and dot form h2 conj(h1) over E, P and L of
      // its two half-epoch sums, whose mean is (A/2)^2 w, and the noise
      // correlator's |N|^2 has the mean 2 sigma^2, so
      // C/N0 = 10 log10(4 |sum(dot + j cross)| / (w sum(|N|^2))) + 30 dB-Hz.
      // A frequency error of 500 Hz lowers it by 0.9 dB, where it lowers the
      // prompt's C/N0 estimate by 3.9 dB.
      if (!chosen_ && coarse_done_ >= 1 && code_landed()) {
        choice_cross_ += double(intg.fll_cross);
        choice_dot_ += double(intg.fll_dot);
        choice_noise_ += noise;
        if (++choice_count_ >= settings_.choice_records) {
          const double ratio =
              4.0 * std::hypot(choice_cross_, choice_dot_) / (settings_.choice_share * choice_noise_);
          result_.choice_cn0 = ratio > 0.0 ? 10.0 * std::log10(ratio) + 30.0 : -INFINITY;
          result_.choice_epoch = int(epochs_);
          chosen_ = true;
          weak_ = result_.choice_cn0 < settings_.weak_cn0;
          result_.weak_choice = weak_;
          skip_freq_ = weak_;
        }
      }
      // The frequency pull starts once the profiles are chosen. A weak channel,
      // whose FLL would add more frequency noise than its PLL can take, closes
      // the PLL at once instead.
      if (settings_.hold_fll && !chosen_) {
        freq_start_ = in_state_;
        freq_count_ = 0;
        freq_cross_ = freq_dot_ = 0.0;
      } else if (!freq_done_) {
        if (skip_freq_) freq_done_ = true;
        if (freq_count_ >= settings_.freq_records) {
          const double hz = std::fabs(std::atan2(freq_cross_, freq_dot_)) / (2.0 * kPi) * 2000.0;
          freq_passes_ = hz < settings_.freq_exit_hz ? freq_passes_ + 1 : 0;
          if (freq_passes_ >= settings_.pass_windows) freq_done_ = true;
          freq_count_ = 0;
          freq_cross_ = freq_dot_ = 0.0;
        }
        if (in_state_ >= freq_start_ + settings_.freq_bound) freq_done_ = true;
        if (freq_done_) {
          skip_freq_ = false;
          carrier_.restart(window_length());
          freq_count_ = 0;
          freq_cross_ = freq_dot_ = 0.0;
          sum_c_re_ = sum_c_im_ = sum_i_re_ = sum_i_im_ = 0.0;
        }
      }

      // Coarse code corrections, the DLL's own moves referred out
      if (!coarse_settled_ && code_landed()) {
        coarse_.add(gain_ * x.dll + moved_);
        if (coarse_.count >= (1u << settings_.coarse_log2)) {
          const double correction = coarse_.mean() - moved_;
          issue_slew(correction);
          clear_dll_ = true;
          ++coarse_done_;
          coarse_.clear();
          // Corrections made during the frequency pull see a weak prompt, so
          // the rounds settle only on one made after it
          coarse_settled_ = coarse_done_ >= settings_.coarse_max ||
                            (freq_done_ && coarse_done_ >= settings_.coarse_rounds &&
                             std::fabs(correction) < settings_.coarse_stop);
        }
      }

      if (freq_done_) {
        carrier_.add(pll_re, pll_im, pll_noise, settings_.lock_declare, settings_.lock_lose);
        sum_c_re_ += double(x.prompt_c_re) * x.prompt_c_re - double(x.prompt_c_im) * x.prompt_c_im;
        sum_c_im_ += 2.0 * double(x.prompt_c_re) * x.prompt_c_im;
        sum_i_re_ += double(x.prompt_i_re) * x.prompt_i_re - double(x.prompt_i_im) * x.prompt_i_im;
        sum_i_im_ += 2.0 * double(x.prompt_i_re) * x.prompt_i_im;
        if (carrier_.closed) {
          const double hz = std::fabs(std::atan2(freq_cross_, freq_dot_)) / (2.0 * kPi) * 2000.0;
          freq_count_ = 0;
          freq_cross_ = freq_dot_ = 0.0;
          if (carrier_.passes > 0 && hz >= settings_.false_lock_hz) {
            // Phase lock with the frequency off: a false lock, so the frequency pull runs again
            ++result_.false_locks;
            freq_done_ = false;
            freq_passes_ = 0;
            freq_start_ = in_state_;
            carrier_.restart(window_length());
            sum_c_re_ = sum_c_im_ = sum_i_re_ = sum_i_im_ = 0.0;
            return;
          }
          const bool ready = carrier_.passes >= settings_.pass_windows && coarse_settled_ && code_landed();
          if (ready) {
            result_.exit_frequency_hz =
                generator_.truth().doppler_hz - double(int32_t(nco_.b1c_word())) / kHzToWord;
            if (setup_.config.mode == kModeB1iLegacy) {
              result_.exit_frequency_hz = generator_.truth().doppler_hz * 109.0 / 110.0 - kFSc -
                                          double(int32_t(nco_.b1i_word())) / kHzToWord;
            }
            result_.exit_code_ticks = code_error_after_slews();
            if (handover_) {
              // Each NCO steps by its own prompt's offset, measured over the
              // window that passed, at one dump
              pending_phase_c_ = std::atan2(sum_c_im_, sum_c_re_) / (4.0 * kPi);
              pending_phase_i_ = std::atan2(sum_i_im_, sum_i_re_) / (4.0 * kPi);
              pending_step_record_ = int(record_index_) + 1;
            }
            if (joint_) {
              dll_open_ = true;
              clear_dll_ = true;
              fine_ = true;
              code_b1i_.clear();
              code_pilot_.clear();
            }
            enter(kStatePllLock);
            carrier_.restart(window_length());
            subcarrier_.restart(window_length());
          }
          sum_c_re_ = sum_c_im_ = sum_i_re_ = sum_i_im_ = 0.0;
          if (ready) return;
        }
        carrier_.length = window_length();
      }
      if (in_state_ >= settings_.bound_pullin + bound_margin()) lose("PULL_IN bound");
      return;
    }

    case kStatePllLock:
    case kStateScEnable:
    case kStateAmbiguity:
    case kStateCoherent:
    case kStateFallback:
      break;
    default:
      return;
  }

  // Fine code estimate in mode 5 from the hand-over to COHERENT
  if (fine_ && state_ != kStateCoherent) {
    code_b1i_.add(el_b1i, sum_b1i, moved_);
    code_pilot_.add(el_pilot, sum_pilot, moved_);
    const double error = code_estimate_error();
    const double estimate = code_estimate();
    if (code_b1i_.count >= settings_.code_min_records && code_landed() && std::fabs(estimate) > 3.0 * error) {
      issue_slew(estimate);
    }
  }

  // Records measured before a step landed are left out of every test
  if (spoiled) return;
  if (handover_ && int(record_index_) == pending_step_record_ + 1) {
    const double carrier = generator_.carrier_error_cycles(nco_);
    result_.handover_carrier_cycles = carrier - std::floor(2.0 * carrier + 0.5) / 2.0;
    result_.handover_subcarrier_ts = wrap_cycle(generator_.combined_error(nco_));
  }

  carrier_.add(pll_re, pll_im, pll_noise, settings_.lock_declare, settings_.lock_lose);
  carrier_.length = window_length();
  if (joint_) {
    subcarrier_.add(double(x.prompt_i_re), double(x.prompt_i_im), noise, settings_.lock_declare,
                    settings_.lock_lose);
    subcarrier_.length = window_length();
  }

  // Loss tests over consecutive windows
  if (declared_ && carrier_.fails >= settings_.lose_windows) {
    lose("carrier loss");
    return;
  }
  const bool sc_states = state_ == kStateAmbiguity || state_ == kStateCoherent;
  if (sc_states && subcarrier_.fails >= settings_.lose_windows) {
    enter(kStateFallback);
    return;
  }

  switch (state_) {
    case kStatePllLock:
      if (!declared_ && carrier_.passes >= settings_.pass_windows) {
        declared_ = true;
        result_.lock_epoch = int(epochs_);
        if (!joint_) result_.goal_epoch = int(epochs_);
        if (joint_) enter(kStateScEnable);
      } else if (!declared_ && in_state_ >= settings_.bound_pll + bound_margin()) {
        lose("PLL_LOCK bound");
      }
      break;
    case kStateScEnable:
      if (subcarrier_.passes >= settings_.pass_windows) {
        enter(kStateAmbiguity);
      } else if (in_state_ >= settings_.bound_sc + bound_margin()) {
        enter(kStateFallback);
      }
      break;
    case kStateAmbiguity: {
      // COHERENT begins once the chip slew has landed, so that no record of
      // COHERENT carries the chip from before the decision
      if (decided_) {
        if (code_landed()) {
          decided_ = false;
          dll_open_ = false;
          clear_dll_ = true;
          enter(kStateCoherent);
          if (result_.goal_epoch < 0) result_.goal_epoch = int(epochs_);
        }
        break;
      }
      // Residual window while the code stands still
      const double r = double(intg.force.delay_resid) / kAngleScale;
      if (code_landed() && intg.force.slew_count == 0) {
        if (resid_count_ == 0) {
          resid_first_ = r;
          resid_sum_ = 0.0;
        }
        resid_sum_ += wrap_cycle(r - resid_first_);
        ++resid_count_;
      } else {
        resid_count_ = 0;
      }
      const double limit = 0.5 / kTsPerTick / (two_sided_z(settings_.wrong_chip) * settings_.spread_margin);
      const double error = code_estimate_error();
      const unsigned residuals = weak_ ? settings_.residual_records_weak : settings_.residual_records;
      if (resid_count_ >= residuals && code_b1i_.count >= settings_.code_min_records &&
          error <= limit) {
        const double mean_resid = resid_first_ + resid_sum_ / resid_count_;
        const double estimate_ts = code_estimate() * kTsPerTick;
        const double slew_ts = -mean_resid + std::floor(estimate_ts + mean_resid + 0.5);
        AmbiguityDecision d;
        d.epoch = epochs_;
        d.slew_ts = slew_ts;
        d.error_ts = code_error_after_slews() * kTsPerTick;
        d.estimate_error_ts = error * kTsPerTick;
        d.chip_error = int(std::floor(d.error_ts - slew_ts + 0.5));
        result_.decisions.push_back(d);
        issue_slew(slew_ts / kTsPerTick);
        fine_ = false;
        decided_ = true;
      } else if (in_state_ >= settings_.bound_ambiguity + bound_margin()) {
        enter(kStateFallback);
      }
      break;
    }
    case kStateFallback:
      // The subcarrier branch opens and SC_ENABLE is tried again
      subcarrier_.restart(window_length());
      enter(kStateScEnable);
      break;
    default:
      break;
  }
}

void LockChannel::update_loops(const Record &record) {
  const DiscExpect &x = record.x;
  const IntgRecord &intg = record.intg;
  const LoopBandwidths &bw = bandwidths();
  const unsigned mode = setup_.config.mode;
  const double n = intg.epochs;
  const bool b1i_carrier = mode == kModeB1iLegacy;
  const double f_k = double(int32_t(b1i_carrier ? intg.force.b1i_freq : intg.force.b1c_freq));
  const double f_k1 = double(int32_t(b1i_carrier ? intg.force.next_b1i_freq : intg.force.next_b1c_freq));
  double ehat = x.e_pll + (v_ - f_k) / kAngleScale * 20000.0 * intg.epochs +
                (v_ - f_k1) / kAngleScale * 40000.0 * intg.force.next_epochs;
  ehat -= std::floor(ehat + 0.5);
  double e_fll = bw.fll_long ? x.e_fll_long : x.e_fll;
  if (hold_carrier_) ehat = 0.0;
  if (hold_carrier_ || hold_fll_) e_fll = 0.0;

  double k1 = 0.0, k2 = 0.0, k3 = 0.0, f1 = 0.0, f2 = 0.0, d1 = 0.0, d2 = 0.0, s1 = 0.0, s2 = 0.0;
  if (bw.pll_hz > 0.0 && bw.pll_second_order) {
    const double w = bw.pll_hz / 0.53;
    k1 = 1.414 * w;
    k2 = w * w * kT0;
  } else if (bw.pll_hz > 0.0) {
    const double w = bw.pll_hz / 0.7845;
    k1 = 2.4 * w;
    k2 = 1.1 * w * w * kT0;
    k3 = w * w * w * kT0 * kT0;
  }
  if (bw.fll_hz > 0.0) {
    const double w = bw.fll_hz / 0.53;
    f1 = 2000.0 * 1.414 * w * kT0;
    f2 = bw.fll_second_order ? 2000.0 * w * w * kT0 * kT0 : 0.0;
  }
  if (bw.dll_hz > 0.0) {
    const double w = bw.dll_hz / 0.53;
    d1 = 1.414 * w * gain_;
    d2 = w * w * kT0 * gain_;
  }
  if (bw.sc_hz > 0.0) {
    const double w = bw.sc_hz / 0.53;
    s1 = 1.414 * w;
    s2 = w * w * kT0;
  }
  // A profile without a rate term drops the rate state of the one before, which
  // it would otherwise add to v at every update without ever correcting it
  if (k3 == 0.0 && f2 == 0.0) a_ = 0.0;
  a_ += n * n * (k3 * ehat + f2 * e_fll) * kHzToWord;
  v_ += n * (k2 * ehat + f1 * e_fll) * kHzToWord + a_;
  const double word = v_ + k1 * ehat * kHzToWord;

  if (clear_dll_) u_ = 0.0;
  clear_dll_ = false;
  double code = 0.0;
  if (!dll_open_) {
    u_ += n * d2 * x.dll * kHzToWord;
    code = u_ + d1 * x.dll * kHzToWord;
  }

  // Subcarrier branch in mode 5 from the record after the hand-over step landed
  double sc = 0.0;
  const bool sc_closed = joint_ && state_ != kStatePullIn && state_ != kStateFallback &&
                         int(record_index_) > pending_step_record_;
  if (sc_closed && !hold_carrier_) {
    const double e_sc = state_ == kStateCoherent ? x.e_sc_coherent : x.e_sc_noncoherent;
    z_ += n * s2 * e_sc * kHzToWord;
    sc = z_ + s1 * e_sc * kHzToWord;
  } else if (sc_closed) {
    sc = z_;
  } else {
    z_ = 0.0;
  }

  LoopCommit out;
  out.channel = setup_.channel;
  out.gen = nco_.gen();
  out.tag = intg.epoch;
  const auto to_word = [](double value) { return uint32_t(int64_t(std::floor(value + 0.5))); };
  const double f_sc = double(setup_.constants.f_sc);
  const double f_tick = double(setup_.constants.f_tick);
  if (mode == kModeB1iLegacy) {
    out.b1i_freq = to_word(word);
    out.code_freq = to_word(f_tick + (word + f_sc) / 763.0 + code);
    out.fields = kFieldB1iFreq | kFieldCodeFreq;
  } else {
    out.b1c_freq = to_word(word);
    out.code_freq = to_word(f_tick + word / 770.0 + code);
    out.fields = kFieldB1cFreq | kFieldCodeFreq;
    if (mode == kModeB1iBpskLike || mode == kModeJoint) {
      out.b1i_freq = to_word(word * 109.0 / 110.0 - f_sc + sc);
      out.fields |= kFieldB1iFreq;
    }
  }
  if (pending_slew_count_ != 0) {
    out.slew_rate = pending_slew_rate_;
    out.slew_count = pending_slew_count_;
    out.fields |= kFieldSlew;
  }
  nco_.commit(out, int(intg.epoch));
  if (pending_phase_c_ != 0.0 || pending_phase_i_ != 0.0) {
    nco_.commit_phase_step(int32_t(int64_t(std::floor(pending_phase_c_ * kAngleScale + 0.5))),
                           int32_t(int64_t(std::floor(pending_phase_i_ * kAngleScale + 0.5))));
  }
}

// Trials

ChannelSetup lock_trial_setup(unsigned mode, unsigned trial, uint64_t base_seed, double cn0, double error_hz,
                              double code_ticks, double doppler_hz) {
  (void)trial;
  ChannelSetup s;
  s.channel = 0;
  s.config.mode = mode;
  s.config.epochs = 1;
  s.config.spacing_b1i = 8;
  s.config.spacing_b1c = 4;
  Rng draw(base_seed);
  s.truth.cn0_dbhz = cn0;
  s.truth.doppler_hz = doppler_hz;
  s.truth.carrier_phase_cycles = draw.uniform();
  s.truth.code_offset_ticks = code_ticks;
  s.truth.seed = draw.next();
  const double f = doppler_hz + error_hz;
  const uint32_t wc = uint32_t(int32_t(std::floor(f * kHzToWord + 0.5)));
  const uint32_t wi = uint32_t(int32_t(std::floor((f * 109.0 / 110.0 - kFSc) * kHzToWord + 0.5)));
  const unsigned epoch = 10 * unsigned(draw.below(1700));
  const uint32_t phase = uint32_t(draw.next());
  s.start.mode = mode;
  s.start.b1c_freq = wc;
  s.start.b1c_phase = phase;
  s.start.b1i_freq = wi;
  s.start.b1i_phase = phase ^ 0x5A5A5A5Au;
  if (mode == kModeB1iLegacy) {
    s.start.code_freq = kLoopFTickReset + uint32_t(q763(wi + kLoopFScReset));
  } else {
    s.start.code_freq = kLoopFTickReset + uint32_t(q770(wc));
  }
  s.start.epoch = epoch;
  s.start.code_tick = mode == kModeB1iLegacy ? 0 : (epoch % 10) * kTicksPerEpoch;
  s.start.code_frac = 0;
  s.truth.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(s.truth, s.start);
  return s;
}

LockTrial run_lock_trial(unsigned mode, unsigned trial, uint64_t base_seed, double cn0,
                         const LockSettings &settings, unsigned epoch_limit) {
  LockTrial t;
  t.trial = trial;
  t.seed = base_seed + 0x9E3779B97F4A7C15ull * (trial + 1);
  Rng draw(t.seed);
  t.doppler_hz = 6000.0 * draw.uniform() - 3000.0;
  t.error_hz = (trial & 1) ? 500.0 : -500.0;
  t.code_ticks = (trial & 2) ? 0.5 : -0.5;
  const ChannelSetup setup = lock_trial_setup(mode, trial, draw.next(), cn0, t.error_hz, t.code_ticks, t.doppler_hz);
  LockChannel channel(setup, settings);
  while (channel.epochs() < epoch_limit && channel.result().goal_epoch < 0 && channel.step()) {
  }
  t.result = channel.result();
  return t;
}

}  // namespace lnt
