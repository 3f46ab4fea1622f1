// Coefficient formats at the ends of the loop bandwidth ranges, and the drift they leave over 20 minutes
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "lnt_loop_model.h"

namespace {

constexpr double kT0 = 1.0e-3;
constexpr double kPi = 3.14159265358979323846;
constexpr double kTwo31 = 2147483648.0;
constexpr double kTwo32 = 4294967296.0;
constexpr double kRunSeconds = 1200.0;
constexpr double kSampleRate = 40.0e6;
// One LSB of a carrier or code word: Hz of carrier, or ticks per second of code
constexpr double kWordHz = kSampleRate / kTwo32;
constexpr double kTsPerTick = 14.0;
constexpr double kMetresPerTick = 299792458.0 / lnt::kTickRate;

// The strongest signal of target 3, whose jitter sets the scale of a visible bias
constexpr double kReferenceCn0 = 50.0;
// A bias counts as unseen below this fraction of the loop's thermal jitter
constexpr double kBiasFraction = 0.01;
// B1I E-L spacing of the DLL rows in chips (8/16 chip)
constexpr double kSpacingChips = 0.5;

unsigned failures = 0;

int64_t round_word(int64_t x) { return int64_t(uint64_t(x) + (uint64_t(1) << 31)) >> 32; }

// Peak and RMS of an error over the last 10 minutes
struct Spread {
  double peak = 0.0;
  double sum_sq = 0.0;
  unsigned count = 0;
  void add(double error) {
    peak = std::fmax(peak, std::fabs(error));
    sum_sq += error * error;
    ++count;
  }
  double rms() const { return count ? std::sqrt(sum_sq / count) : 0.0; }
};

int32_t port(double value, double scale) {
  const double q = std::floor(value * scale + 0.5);
  return int32_t(std::fmin(std::fmax(q, -kTwo31), kTwo31 - 1.0));
}

// Quantization

struct Design {
  const char *name;
  double exact;  // K U
  lnt::Coef coef;
};

void print_design(const char *loop, double hz, const std::vector<Design> &designs) {
  for (const Design &d : designs) {
    const double value = d.coef.value();
    const double relative = d.exact != 0.0 ? (value - d.exact) / d.exact : 0.0;
    const bool full = d.coef.mantissa >= (1 << 22) || d.coef.mantissa < -(1 << 22);
    const lnt::Coef back = lnt::Coef::from_reg(d.coef.reg());
    const bool fits = back.mantissa == d.coef.mantissa && back.shift == d.coef.shift;
    const bool ok = full && fits && std::fabs(relative) <= std::ldexp(1.0, -23);
    if (!ok) ++failures;
    std::printf("  %s %6.2f Hz %-7s K U %.9e  M %9d  S %2u  M 2^-S %.9e  relative error %+.2e%s\n", loop, hz,
                d.name, d.exact, d.coef.mantissa, d.coef.shift, value, relative,
                ok ? "" : "  MISS (M or S outside the register, mantissa not full, or error above 2^-23)");
  }
}

void quantization_table() {
  std::printf("coefficients of the range ends, M = round(K U 2^S) with S as large as keeps M in 24 signed bits\n");
  for (double hz : {1.0, 40.0}) {
    const double w = hz / 0.7845;
    print_design("PLL", hz, {
        {"K1", 2.4 * w * lnt::kHzToWord, lnt::design_coef(2.4 * w * lnt::kHzToWord)},
        {"K2", 1.1 * w * w * kT0 * lnt::kHzToWord, lnt::design_coef(1.1 * w * w * kT0 * lnt::kHzToWord)},
        {"K3", w * w * w * kT0 * kT0 * lnt::kHzToWord, lnt::design_coef(w * w * w * kT0 * kT0 * lnt::kHzToWord)},
    });
  }
  for (double hz : {1.0, 20.0}) {
    const double w = hz / 0.53;
    const double k1 = 2000.0 * 1.414 * w * kT0 * lnt::kHzToWord;
    const double k2 = 2000.0 * w * w * kT0 * kT0 * lnt::kHzToWord;
    print_design("FLL", hz, {{"K1", k1, lnt::design_coef(k1)}, {"K2", k2, lnt::design_coef(k2)}});
  }
  for (double hz : {0.05, 5.0}) {
    const double w = hz / 0.53;
    for (const double g : {lnt::dll_gain_b1i(8), lnt::dll_gain_pilot(4)}) {
      const double k1 = 1.414 * w * g * lnt::kDllUnit;
      const double k2 = w * w * kT0 * g * lnt::kDllUnit;
      const std::string n1 = g == lnt::dll_gain_b1i(8) ? "K1 B1I" : "K1 B1C";
      const std::string n2 = g == lnt::dll_gain_b1i(8) ? "K2 B1I" : "K2 B1C";
      print_design("DLL", hz, {{n1.c_str(), k1, lnt::design_coef(k1)}, {n2.c_str(), k2, lnt::design_coef(k2)}});
    }
  }
}

// Closed loops over 20 minutes
//
// Each loop runs twice on the same noise-free input: once in exact arithmetic
// with the exact coefficients, and once with the register coefficients, the
// 64-bit states in 2^-32 word and the truncating products of the
// specification. Both keep the output word unrounded, so that the difference
// is that of the coefficient formats alone. The word applies from the next
// update, and the errors are linear.

struct Drift {
  double mean_exact = 0.0;  // error over the last 10 minutes
  double mean_register = 0.0;
  double max_difference = 0.0;  // over the whole run
  double end_difference = 0.0;
  double open_loop = 0.0;  // the truncation bias integrated without the loop
};

// Second-order DLL on a code error in ticks. The carrier aiding leaves a third
// of a word of code rate, and the start is 0.02 tick off.
Drift run_dll(double hz, unsigned n) {
  const double g = lnt::dll_gain_b1i(8);
  const double w = hz / 0.53;
  const double k1 = 1.414 * w * g * lnt::kDllUnit;
  const double k2 = w * w * kT0 * g * lnt::kDllUnit;
  const lnt::Coef c1 = lnt::design_coef(k1);
  const lnt::Coef c2 = lnt::design_coef(k2);
  const double aiding = 1.0 / 3.0;  // word
  const double t = n * kT0;
  const unsigned updates = unsigned(kRunSeconds / t);
  double e_exact = 0.02;
  double e_register = 0.02;
  double u_exact = 0.0;  // word
  int64_t u_register = 0;  // 2^-32 word
  Drift d;
  unsigned counted = 0;
  for (unsigned k = 0; k < updates; ++k) {
    const double d_exact = e_exact / g;
    u_exact += n * k2 * d_exact / 2.0;
    const double word_exact = u_exact + k1 * d_exact / 2.0;

    const int32_t d_port = port(e_register / g, kTwo31);
    u_register += int64_t(n) * c2.apply(d_port);
    const double word_register = double(u_register + c1.apply(d_port)) / kTwo32;

    e_exact += (aiding - word_exact) * kWordHz * t;
    e_register += (aiding - word_register) * kWordHz * t;
    const double difference = e_register - e_exact;
    d.max_difference = std::fmax(d.max_difference, std::fabs(difference));
    if (k >= updates / 2) {
      d.mean_exact += e_exact;
      d.mean_register += e_register;
      ++counted;
    }
    d.end_difference = difference;
  }
  d.mean_exact /= counted;
  d.mean_register /= counted;
  // Half an LSB of 2^-32 word lost at each update of u, integrated twice
  d.open_loop = 0.5 / kTwo32 * kWordHz * t * 0.5 * double(updates) * double(updates);
  return d;
}

// Third-order PLL on a carrier phase error in cycles, with 0.3 Hz of
// frequency and 0.05 Hz/s of rate left at the start
Drift run_pll(double hz, unsigned n) {
  const double w = hz / 0.7845;
  const double k1 = 2.4 * w * lnt::kHzToWord;
  const double k2 = 1.1 * w * w * kT0 * lnt::kHzToWord;
  const double k3 = w * w * w * kT0 * kT0 * lnt::kHzToWord;
  const lnt::Coef c1 = lnt::design_coef(k1);
  const lnt::Coef c2 = lnt::design_coef(k2);
  const lnt::Coef c3 = lnt::design_coef(k3);
  const double t = n * kT0;
  const unsigned updates = unsigned(kRunSeconds / t);
  const double rate_hz_s = 0.05;
  double f_true = 0.3 * lnt::kHzToWord;  // word
  double e_exact = 0.0;
  double e_register = 0.0;
  double v_exact = 0.0, a_exact = 0.0;
  int64_t v_register = 0, a_register = 0;
  Drift d;
  unsigned counted = 0;
  for (unsigned k = 0; k < updates; ++k) {
    a_exact += double(n) * n * k3 * e_exact;
    v_exact += n * k2 * e_exact + a_exact;
    const double word_exact = v_exact + k1 * e_exact;

    const int32_t e_port = port(e_register, kTwo32);
    a_register += int64_t(n) * n * c3.apply(e_port);
    v_register += int64_t(n) * c2.apply(e_port) + a_register;
    const double word_register = double(v_register + c1.apply(e_port)) / kTwo32;

    e_exact += (f_true - word_exact) * kWordHz * t;
    e_register += (f_true - word_register) * kWordHz * t;
    f_true += rate_hz_s * t * lnt::kHzToWord;
    const double difference = e_register - e_exact;
    d.max_difference = std::fmax(d.max_difference, std::fabs(difference));
    if (k >= updates / 2) {
      d.mean_exact += e_exact;
      d.mean_register += e_register;
      ++counted;
    }
    d.end_difference = difference;
  }
  d.mean_exact /= counted;
  d.mean_register /= counted;
  // Half an LSB lost at each update of a, integrated three times
  const double m = double(updates);
  d.open_loop = 0.5 / kTwo32 * kWordHz * t * m * m * m / 6.0;
  return d;
}

// Second-order FLL alone on a frequency error in Hz, the angle per half-epoch
// at its port, with 2.3 Hz and 0.05 Hz/s left at the start. The drift is the
// carrier phase the frequency difference adds up to.
Drift run_fll(double hz, unsigned n) {
  const double w = hz / 0.53;
  const double k1 = 2000.0 * 1.414 * w * kT0 * lnt::kHzToWord;
  const double k2 = 2000.0 * w * w * kT0 * kT0 * lnt::kHzToWord;
  const lnt::Coef c1 = lnt::design_coef(k1);
  const lnt::Coef c2 = lnt::design_coef(k2);
  const double t = n * kT0;
  const unsigned updates = unsigned(kRunSeconds / t);
  const double rate_hz_s = 0.05;
  double f_true = 2.3 * lnt::kHzToWord;
  double v_exact = 0.0, a_exact = 0.0;
  int64_t v_register = 0, a_register = 0;
  double phase_difference = 0.0;
  Drift d;
  unsigned counted = 0;
  double e_exact = f_true * kWordHz;  // Hz
  double e_register = e_exact;
  for (unsigned k = 0; k < updates; ++k) {
    const double x_exact = e_exact * 0.5e-3;  // cycles per half-epoch
    a_exact += double(n) * n * k2 * x_exact;
    v_exact += n * k1 * x_exact + a_exact;

    const int32_t x_port = port(e_register * 0.5e-3, kTwo32);
    a_register += int64_t(n) * n * c2.apply(x_port);
    v_register += int64_t(n) * c1.apply(x_port) + a_register;

    f_true += rate_hz_s * t * lnt::kHzToWord;
    e_exact = (f_true - v_exact) * kWordHz;
    e_register = (f_true - double(v_register) / kTwo32) * kWordHz;
    const double difference = e_register - e_exact;
    phase_difference += difference * t;
    d.max_difference = std::fmax(d.max_difference, std::fabs(difference));
    if (k >= updates / 2) {
      d.mean_exact += e_exact;
      d.mean_register += e_register;
      ++counted;
    }
  }
  d.mean_exact /= counted;
  d.mean_register /= counted;
  d.end_difference = phase_difference;
  const double m = double(updates);
  d.open_loop = 0.5 / kTwo32 * kWordHz * t * m * m / 2.0;
  return d;
}

void check_drift(const char *loop, double hz, unsigned n, const Drift &d, double jitter, const char *unit,
                 const char *drift_unit) {
  const double limit = kBiasFraction * jitter;
  const double bias = std::fabs(d.mean_register - d.mean_exact);
  const bool ok = std::isfinite(bias) && bias <= limit && d.max_difference <= limit;
  if (!ok) ++failures;
  std::printf("  %s %5.2f Hz N %2u: mean error of the last 10 minutes %+.3e %s exact and %+.3e %s with the "
              "registers, bias %.3e %s, largest difference %.3e %s (limit %.3e %s, 1%% of the jitter at %.0f "
              "dB-Hz); drift after 20 minutes %+.3e %s, where the truncation alone would drift %.3e %s without "
              "the loop%s\n",
              loop, hz, n, d.mean_exact, unit, d.mean_register, unit, bias, unit, d.max_difference, unit, limit,
              unit, kReferenceCn0, d.end_difference, drift_unit, d.open_loop, drift_unit, ok ? "" : "  MISS");
}

void drift_table() {
  const double cn0 = std::pow(10.0, kReferenceCn0 / 10.0);
  std::printf("closed loops at the low ends of the ranges over 20 minutes, register against exact arithmetic, "
              "words unrounded\n");
  for (unsigned n : {1u, 20u}) {
    const double t = n * kT0;
    const double b = 0.05;
    const double dll_jitter = std::sqrt(b * kSpacingChips / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - kSpacingChips) * t * cn0)));
    check_drift("DLL", b, n, run_dll(b, n), dll_jitter, "tick", "tick");
    const double bp = 1.0;
    const double pll_jitter = std::sqrt(bp / cn0 * (1.0 + 1.0 / (2.0 * t * cn0))) / (2.0 * kPi);
    check_drift("PLL", bp, n, run_pll(bp, n), pll_jitter, "cycle", "cycle");
    const double bf = 1.0;
    const double fll_jitter = std::sqrt(4.0 * bf / cn0 * (1.0 + 1.0 / (t * cn0))) / (2.0 * kPi * t);
    check_drift("FLL", bf, n, run_fll(bf, n), fll_jitter, "Hz", "cycle");
  }
  std::printf("  (a code error of 1 tick is %.0f T_s and %.1f m)\n", kTsPerTick, kMetresPerTick);
}

// The DLL at 0.05 Hz again, now with its code word rounded to whole LSBs as
// the NCO takes it, in exact arithmetic and with the registers alike. The
// proportional path moves the word by one LSB only for an error of about
// 0.035 tick, so this shows whether the integrator settles on the rounding
// edge or leaves the error cycling. It is printed, not checked, because the
// floating-point loop rounds its words the same way.
void word_table() {
  std::printf("DLL at the low end with the code word rounded to whole LSBs (%.4f tick/s), last 10 minutes\n",
              kWordHz);
  const double g = lnt::dll_gain_b1i(8);
  for (unsigned n : {1u, 20u}) {
    for (double aiding : {0.0, 1.0 / 3.0, 0.5}) {
      const double hz = 0.05;
      const double w = hz / 0.53;
      const double k1 = 1.414 * w * g * lnt::kDllUnit;
      const double k2 = w * w * kT0 * g * lnt::kDllUnit;
      const lnt::Coef c1 = lnt::design_coef(k1);
      const lnt::Coef c2 = lnt::design_coef(k2);
      const double t = n * kT0;
      const unsigned updates = unsigned(kRunSeconds / t);
      double e_exact = 0.02;
      double e_register = 0.02;
      double u_exact = 0.0;
      int64_t u_register = 0;
      Spread exact;
      Spread registers;
      for (unsigned k = 0; k < updates; ++k) {
        const double d_exact = e_exact / g;
        u_exact += n * k2 * d_exact / 2.0;
        const double word_exact = std::floor(u_exact + k1 * d_exact / 2.0 + 0.5);
        const int32_t d_port = port(e_register / g, kTwo31);
        u_register += int64_t(n) * c2.apply(d_port);
        const double word_register = double(round_word(u_register + c1.apply(d_port)));
        e_exact += (aiding - word_exact) * kWordHz * t;
        e_register += (aiding - word_register) * kWordHz * t;
        if (k >= updates / 2) {
          exact.add(e_exact);
          registers.add(e_register);
        }
      }
      std::printf("  N %2u, aiding residual %.3f word: code error RMS %.2e tick (%.2e T_s), peak %.2e tick exact; "
                  "RMS %.2e tick (%.2e T_s), peak %.2e tick with the registers\n",
                  n, aiding, exact.rms(), exact.rms() * kTsPerTick, exact.peak, registers.rms(),
                  registers.rms() * kTsPerTick, registers.peak);
    }
  }
}

// The DLL at 0.05 Hz and 1 ms with white noise on D (0.15 a record, about
// 40 dB-Hz) and on the carrier word (100 LSB). The loop reference adds the
// carrier aiding and the DLL word after rounding each, the floating-point
// model rounds their sum once. A third loop in exact arithmetic rounds as the
// reference does. The RMS code error of 3 s windows after 42 s shows how far
// the rounding alone moves the ratio that the loop-end rows measure.
void rounding_table() {
  std::printf("DLL at 0.05 Hz and 1 ms with noise, code error RMS of 3 s windows, the reference's two roundings "
              "against one rounding of their sum and against two roundings in exact arithmetic\n");
  const double g = lnt::dll_gain_b1i(8);
  const double w = 0.05 / 0.53;
  const double k1 = 1.414 * w * g * lnt::kDllUnit;
  const double k2 = w * w * kT0 * g * lnt::kDllUnit;
  const lnt::Coef c1 = lnt::design_coef(k1);
  const lnt::Coef c2 = lnt::design_coef(k2);
  std::mt19937_64 draw(1);
  std::normal_distribution<double> normal(0.0, 1.0);
  const double carrier_word = 123456789.0;
  const double rate = carrier_word / 770.0;
  double e_ref = 0.01, e_once = 0.01, e_twice = 0.01;
  int64_t u_ref = 0;
  double u_once = 0.0, u_twice = 0.0;
  const unsigned window = 3000;
  for (unsigned block = 0; block < 20; ++block) {
    double sq_ref = 0.0, sq_once = 0.0, sq_twice = 0.0;
    for (unsigned k = 0; k < window; ++k) {
      const double noise = 0.15 * normal(draw);
      const double word = std::floor(carrier_word + 100.0 * normal(draw) + 0.5);
      const double aiding = std::floor(word / 770.0 + 0.5);

      const int32_t d_port = port(e_ref / g + noise, kTwo31);
      u_ref += c2.apply(d_port);
      const double rate_ref = aiding + double(round_word(u_ref + c1.apply(d_port)));

      const double d_once = e_once / g + noise;
      u_once += k2 * d_once / 2.0;
      const double rate_once = std::floor(word / 770.0 + u_once + k1 * d_once / 2.0 + 0.5);

      const double d_twice = e_twice / g + noise;
      u_twice += k2 * d_twice / 2.0;
      const double rate_twice = aiding + std::floor(u_twice + k1 * d_twice / 2.0 + 0.5);

      e_ref += (rate - rate_ref) * kWordHz * kT0;
      e_once += (rate - rate_once) * kWordHz * kT0;
      e_twice += (rate - rate_twice) * kWordHz * kT0;
      sq_ref += e_ref * e_ref;
      sq_once += e_once * e_once;
      sq_twice += e_twice * e_twice;
    }
    if (block < 14) continue;
    std::printf("  window %2u: reference %.2e tick, one rounding %.2e tick (ratio %.3f), two roundings exact %.2e "
                "tick (ratio %.3f)\n",
                block, std::sqrt(sq_ref / window), std::sqrt(sq_once / window), std::sqrt(sq_ref / sq_once),
                std::sqrt(sq_twice / window), std::sqrt(sq_ref / sq_twice));
  }
}

}  // namespace

int main() {
  quantization_table();
  drift_table();
  word_table();
  rounding_table();
  if (failures != 0) {
    std::printf("FAIL: loop coefficients, %u row(s) missed\n", failures);
    return 1;
  }
  std::printf("PASS: loop coefficients\n");
  return 0;
}
