// Loop path of the reference model
#include "lnt_loop_model.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <complex>
#include <cstdio>

namespace lnt {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kT0 = 1.0e-3;
constexpr int64_t kHalfWord = int64_t(1) << 31;

// Ticks per sample at the nominal code rate, and subcarrier cycles per tick
constexpr double kTicksPerSample = 1023.0 / 20000.0;
constexpr double kSubcarrierPerTick = 7.0;

// Segments per half-epoch in the correlator generator
constexpr unsigned kSegments = 16;

// Correlation tables: offsets from -2 to +2 ticks in steps of 1/kTableSteps
constexpr int kTableSteps = 384;
constexpr int kTableSpan = 2 * kTableSteps;

int64_t wrap_add(int64_t x, int64_t y) { return int64_t(uint64_t(x) + uint64_t(y)); }
int64_t wrap_mul(int64_t x, int64_t y) { return int64_t(uint64_t(x) * uint64_t(y)); }

// (x + 2^31) >>> 32
int64_t round_word(int64_t x) { return wrap_add(x, kHalfWord) >> 32; }

double sinc(double cycles) {
  if (std::fabs(cycles) < 1e-9) return 1.0;
  return sin_cycles(cycles / 2.0) / (kPi * cycles);
}

unsigned positive_mod(int64_t x, unsigned m) {
  const int64_t r = x % int64_t(m);
  return unsigned(r < 0 ? r + int64_t(m) : r);
}

int32_t wrap26(int64_t x) {
  const uint32_t low = uint32_t(x) & 0x3FFFFFFu;
  return (low & 0x2000000u) ? int32_t(low | 0xFC000000u) : int32_t(low);
}

int table_cos(unsigned k) { return Track::table_cos(k); }
int table_sin(unsigned k) { return Track::table_sin(k); }

// Chip pulse of a received or replica waveform at u ticks into its chip
int pulse_value(int pulse, double u) {
  switch (pulse) {
    case CorrelatorGenerator::kPulseBpsk:
      return (u >= 0.0 && u < 1.0) ? 1 : 0;
    case CorrelatorGenerator::kPulseBoc11:
      if (u < 0.0 || u >= 2.0) return 0;
      return u < 1.0 ? 1 : -1;
    default: {
      if (u < 0.0 || u >= 2.0) return 0;
      const double fraction = u - std::floor(u);
      return (int(std::floor(6.0 * fraction)) & 1) ? -1 : 1;
    }
  }
}

struct CorrelationTables {
  std::array<std::array<std::array<double, kTableSpan + 1>, 3>, 3> value{};
  CorrelationTables() {
    // 72 points per sub-chip of the BOC(6,1) pulse keep the integral exact
    // for offsets on the table grid
    constexpr int kPoints = 2 * 6 * 64;
    for (int rx = 0; rx < 3; ++rx) {
      for (int rep = 0; rep < 3; ++rep) {
        const double period = (rx == CorrelatorGenerator::kPulseBpsk && rep == CorrelatorGenerator::kPulseBpsk) ? 1.0 : 2.0;
        for (int i = 0; i <= kTableSpan; ++i) {
          const double offset = double(i - kTableSteps) / kTableSteps;
          double sum = 0.0;
          for (int k = 0; k < kPoints; ++k) {
            const double u = (k + 0.5) * 2.0 / kPoints;
            sum += pulse_value(rx, u) * pulse_value(rep, u - offset);
          }
          value[rx][rep][i] = sum * (2.0 / kPoints) / period;
        }
      }
    }
  }
};

const CorrelationTables &tables() {
  static const CorrelationTables instance;
  return instance;
}

// Cholesky factor of a small covariance matrix, lower triangular
template <size_t N>
std::array<std::array<double, N>, N> cholesky(const std::array<std::array<double, N>, N> &c) {
  std::array<std::array<double, N>, N> l{};
  for (size_t i = 0; i < N; ++i) {
    for (size_t j = 0; j <= i; ++j) {
      double sum = c[i][j];
      for (size_t k = 0; k < j; ++k) sum -= l[i][k] * l[j][k];
      if (i == j) {
        l[i][j] = std::sqrt(std::max(sum, 0.0));
      } else {
        l[i][j] = l[j][j] > 0.0 ? sum / l[j][j] : 0.0;
      }
    }
  }
  return l;
}

bool divides(unsigned n, unsigned m) { return n != 0 && m % n == 0; }

}  // namespace

const char *state_name(unsigned state) {
  static const char *const kNames[] = {"IDLE",      "HANDOFF",  "PULL_IN",  "PLL_LOCK", "SC_ENABLE",
                                       "AMBIGUITY", "COHERENT", "FALLBACK", "REACQ"};
  return state < 9 ? kNames[state] : "?";
}

// Coefficients

uint32_t Coef::reg() const { return ((uint32_t(mantissa) & 0x00FFFFFFu) << 8) | (shift & 0x3Fu); }

Coef Coef::from_reg(uint32_t value) {
  Coef c;
  c.mantissa = int32_t(value) >> 8;
  c.shift = value & 0x3Fu;
  return c;
}

int64_t Coef::apply(int32_t x) const { return (int64_t(mantissa) * int64_t(x)) >> shift; }

double Coef::value() const { return std::ldexp(double(mantissa), -int(shift)); }

uint32_t LoopProfile::pullin_reg() const {
  return (pullin_log2 & 7u) | (uint32_t(fll_long) << 8) | ((rounds & 3u) << 12);
}

Coef design_coef(double value) {
  Coef c;
  if (value == 0.0) return c;
  for (int s = 63; s >= 0; --s) {
    const double m = std::floor(std::ldexp(value, s) + 0.5);
    if (m >= -8388608.0 && m <= 8388607.0) {
      c.mantissa = int32_t(m);
      c.shift = unsigned(s);
      return c;
    }
  }
  c.mantissa = value > 0 ? 8388607 : -8388608;
  return c;
}

LoopProfile design_profile(const LoopBandwidths &bw, double dll_gain) {
  LoopProfile p;
  if (bw.pll_hz > 0.0 && bw.pll_second_order) {
    const double w = bw.pll_hz / 0.53;
    p.pll_k1 = design_coef(1.414 * w * kHzToWord);
    p.pll_k2 = design_coef(w * w * kT0 * kHzToWord);
  } else if (bw.pll_hz > 0.0) {
    const double w = bw.pll_hz / 0.7845;
    p.pll_k1 = design_coef(2.4 * w * kHzToWord);
    p.pll_k2 = design_coef(1.1 * w * w * kT0 * kHzToWord);
    p.pll_k3 = design_coef(w * w * w * kT0 * kT0 * kHzToWord);
  }
  if (bw.fll_hz > 0.0) {
    const double w = bw.fll_hz / 0.53;
    p.fll_k1 = design_coef(2000.0 * 1.414 * w * kT0 * kHzToWord);
    if (bw.fll_second_order) p.fll_k2 = design_coef(2000.0 * w * w * kT0 * kT0 * kHzToWord);
  }
  if (bw.dll_hz > 0.0) {
    const double w = bw.dll_hz / 0.53;
    p.dll_k1 = design_coef(1.414 * w * dll_gain * kDllUnit);
    p.dll_k2 = design_coef(w * w * kT0 * dll_gain * kDllUnit);
  }
  if (bw.sc_hz > 0.0) {
    const double w = bw.sc_hz / 0.53;
    p.sc_k1 = design_coef(1.414 * w * kHzToWord);
    p.sc_k2 = design_coef(w * w * kT0 * kHzToWord);
  }
  p.pullin_log2 = bw.pullin_log2 & 7u;
  p.fll_long = bw.fll_long;
  p.rounds = bw.rounds & 3u;
  return p;
}

double dll_gain_b1i(unsigned spacing) { return (32.0 - double(spacing)) / 32.0; }
double dll_gain_pilot(unsigned spacing) { return (32.0 - 3.0 * double(spacing)) / 48.0; }
int32_t pullin_gain_b1i(unsigned spacing) { return (32 - int32_t(spacing)) * 1024; }
int32_t pullin_gain_pilot(unsigned spacing) {
  return int32_t(std::floor((32.0 - 3.0 * double(spacing)) * 32768.0 / 48.0 + 0.5));
}

int32_t q110(uint32_t word) { return int32_t(round_word(int64_t(int32_t(word)) * int64_t(kRecip110))); }
int32_t q770(uint32_t word) { return int32_t(round_word(int64_t(int32_t(word)) * int64_t(kRecip770))); }
int32_t q763(uint32_t word) { return int32_t(round_word(int64_t(int32_t(word)) * int64_t(kRecip763))); }

// Angles

double angle_four_quadrant(double re, double im) {
  if (re == 0.0 && im == 0.0) return 0.0;
  double a = std::atan2(im, re) / (2.0 * kPi);
  if (a >= 0.5) a -= 1.0;
  return a;
}

double angle_two_quadrant(double re, double im) {
  if (re == 0.0 && im == 0.0) return 0.0;
  if (re == 0.0) return im > 0.0 ? 0.25 : -0.25;
  return std::atan(im / re) / (2.0 * kPi);
}

double wrap_quarter(double cycles) { return cycles - std::floor(2.0 * cycles + 0.5) / 2.0; }

void pilot_prompt(int64_t pilot_re, int64_t pilot_im, int64_t boc6_re, int64_t boc6_im, int64_t &re,
                  int64_t &im) {
  re = pilot_re - ((3 * boc6_im) >> 3);
  im = pilot_im + ((3 * boc6_re) >> 3);
}

void fll_triple(const CorrelatorSums &re, const CorrelatorSums &im, bool pilot, std::array<int64_t, 3> &out_re,
                std::array<int64_t, 3> &out_im) {
  if (pilot) {
    out_re = {re[kPilotE], 0, re[kPilotL]};
    out_im = {im[kPilotE], 0, im[kPilotL]};
    pilot_prompt(re[kPilotP], im[kPilotP], re[kBoc6P], im[kBoc6P], out_re[1], out_im[1]);
  } else {
    out_re = {re[kB1iE], re[kB1iP], re[kB1iL]};
    out_im = {im[kB1iE], im[kB1iP], im[kB1iL]};
  }
}

// Discriminator reference

DiscReference::DiscReference() { reset(); }

void DiscReference::reset() {
  smooth_.fill(Smooth{});
  previous_.fill(Previous{});
}

DiscExpect DiscReference::compute(const IntgRecord &intg, bool single_epoch, bool pilot_confirmed,
                                  const DiscSettings &settings) {
  DiscExpect x;
  const unsigned mode = intg.mode;
  x.prompt_i_re = intg.re[kB1iP];
  x.prompt_i_im = intg.im[kB1iP];
  pilot_prompt(intg.re[kPilotP], intg.im[kPilotP], intg.re[kBoc6P], intg.im[kBoc6P], x.prompt_c_re,
               x.prompt_c_im);

  if (mode == kModeB1iLegacy) {
    x.pref_pilot = false;
  } else if (mode == kModeB1iBpskLike || mode == kModeJoint) {
    x.pref_pilot = !single_epoch;
  } else {
    x.pref_pilot = true;
  }
  x.four_quadrant = x.pref_pilot && pilot_confirmed;
  const int64_t p_re = x.pref_pilot ? x.prompt_c_re : x.prompt_i_re;
  const int64_t p_im = x.pref_pilot ? x.prompt_c_im : x.prompt_i_im;

  x.e_pll = x.four_quadrant ? angle_four_quadrant(double(p_re), double(p_im))
                            : angle_two_quadrant(double(p_re), double(p_im));
  x.e_fll = angle_four_quadrant(double(intg.fll_dot), double(intg.fll_cross));

  // One-epoch FLL over E, P and L of the FLL code. The sums carry the
  // secondary wipe-off, which flips all three of an integration alike, so the
  // two-quadrant angle is the one of the unwiped sums.
  Previous &prev = previous_[intg.channel % kChannels];
  std::array<int64_t, 3> x_re{};
  std::array<int64_t, 3> x_im{};
  fll_triple(intg.re, intg.im, x.pref_pilot, x_re, x_im);
  const bool consecutive = prev.valid && !intg.first && prev.gen == intg.gen && prev.pilot == x.pref_pilot &&
                           prev.epochs == 1 && intg.epochs == 1 &&
                           intg.epoch == (prev.epoch + 1) % kEpochsPerFrame;
  x.e_fll_long = 0.0;
  if (consecutive) {
    __int128 s_re = 0;
    __int128 s_im = 0;
    for (unsigned k = 0; k < 3; ++k) {
      s_re += __int128(x_re[k]) * prev.re[k] + __int128(x_im[k]) * prev.im[k];
      s_im += __int128(x_im[k]) * prev.re[k] - __int128(x_re[k]) * prev.im[k];
    }
    x.e_fll_long = angle_two_quadrant(double(s_re), double(s_im)) / 2.0;
  }
  prev.valid = true;
  prev.pilot = x.pref_pilot;
  prev.gen = intg.gen;
  prev.epoch = intg.epoch;
  prev.epochs = intg.epochs;
  prev.re = x_re;
  prev.im = x_im;

  const bool b1i_dll = mode_has_b1i_data(mode);
  const unsigned early = b1i_dll ? kB1iE : kPilotE;
  const unsigned late = b1i_dll ? kB1iL : kPilotL;
  const double mag_e = std::hypot(double(intg.re[early]), double(intg.im[early]));
  const double mag_l = std::hypot(double(intg.re[late]), double(intg.im[late]));
  x.dll = (mag_e + mag_l) > 0.0 ? (mag_e - mag_l) / (mag_e + mag_l) : 0.0;

  x.e_sc_coherent = angle_two_quadrant(double(x.prompt_i_re), double(x.prompt_i_im));
  x.e_sc_noncoherent =
      wrap_quarter(angle_four_quadrant(double(x.prompt_i_re), double(x.prompt_i_im)) -
                   angle_four_quadrant(double(x.prompt_c_re), double(x.prompt_c_im)));

  // Smoothing in exact integers
  const __int128 pr = p_re;
  const __int128 pi = p_im;
  const __int128 ir = x.prompt_i_re;
  const __int128 ii = x.prompt_i_im;
  const __int128 nr = intg.re[kNoise];
  const __int128 ni = intg.im[kNoise];
  const __int128 p = pr * pr + pi * pi;
  __int128 n = nr * nr + ni * ni;
  if (x.pref_pilot) n = (73 * n) >> 6;
  const __int128 i_in = pr * pr - pi * pi;
  const __int128 j_in = ir * ir - ii * ii;
  Smooth &s = smooth_[intg.channel % kChannels];
  const unsigned sh = settings.shift;
  if (intg.first) {
    s.p = p;
    s.n = n;
    s.i = i_in;
    s.j = j_in;
  } else {
    s.p += (p - s.p) >> sh;
    s.n += (n - s.n) >> sh;
    s.i += (i_in - s.i) >> sh;
    s.j += (j_in - s.j) >> sh;
  }

  if (s.p <= s.n) {
    x.cn0_db = -INFINITY;
  } else if (s.n == 0) {
    x.cn0_db = INFINITY;
  } else {
    const double ratio = double(s.p - s.n) / double(s.n);
    x.cn0_db = 10.0 * std::log10(ratio) + 30.0 - 10.0 * std::log10(double(intg.epochs)) +
               double(settings.cn0_scale) / 256.0;
  }
  x.pll_metric = s.p != 0 ? double(s.i) / double(s.p) : 0.0;
  // In-phase B1I power against the prompt's signal power, so that a loss of
  // B1I power is not hidden by a denominator that falls with it
  x.sc_metric = s.p > s.n ? double(s.j) / double(s.p - s.n) : 0.0;
  return x;
}

unsigned DiscReference::cn0_code(double cn0_db) {
  if (std::isnan(cn0_db) || cn0_db == -INFINITY) return 0;
  const double code = std::floor(cn0_db * 256.0 + 0.5);
  if (code <= 0.0) return 0;
  if (code >= 65535.0) return 0xFFFFu;
  return unsigned(code);
}

int32_t DiscReference::metric_code(double ratio) {
  const double code = std::floor(ratio * 32768.0 + 0.5);
  return int32_t(std::clamp(code, -32768.0, 32767.0));
}

namespace {

int32_t angle_code(double cycles) {
  const double code = std::floor(cycles * kAngleScale + 0.5);
  return int32_t(uint32_t(int64_t(code)));
}

int32_t ratio_code(double ratio) {
  const double code = std::floor(ratio * kRatioScale + 0.5);
  return int32_t(std::clamp(code, -2147483648.0, 2147483647.0));
}

// Distance of two angles in 2^-32 cycle, modulo the given period
int64_t angle_distance(int32_t got, double expect, bool half_period) {
  const uint32_t diff = uint32_t(got) - uint32_t(angle_code(expect));
  if (half_period) {
    const int32_t d = int32_t(diff << 1) >> 1;
    return std::llabs(int64_t(d));
  }
  return std::llabs(int64_t(int32_t(diff)));
}

bool wipe_equal(const Wipe &a, const Wipe &b) {
  return a.nh_valid == b.nh_valid && a.nh_offset == b.nh_offset && a.sec_valid == b.sec_valid &&
         a.sec_offset == b.sec_offset;
}

bool force_equal(const ForceWords &a, const ForceWords &b) {
  return a.b1c_freq == b.b1c_freq && a.b1i_freq == b.b1i_freq && a.code_freq == b.code_freq &&
         a.slew_rate == b.slew_rate && a.slew_count == b.slew_count && a.step_b1c == b.step_b1c &&
         a.step_b1i == b.step_b1i && a.next_b1c_freq == b.next_b1c_freq &&
         a.next_b1i_freq == b.next_b1i_freq && a.next_epochs == b.next_epochs &&
         a.delay_resid == b.delay_resid;
}

std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char *pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

}  // namespace

std::string DiscReference::compare(const DiscExpect &x, const DiscRecord &got, const IntgRecord &intg) {
  // The tolerances of "Discriminators" and "C/N0 and lock metrics", plus
  // one count of rounding in the port format
  constexpr int64_t kAngleTolerance = (int64_t(1) << 16) + 1;
  constexpr int64_t kRatioTolerance = (int64_t(1) << 16) + 1;
  constexpr double kCn0ToleranceDb = 0.05;
  constexpr int32_t kMetricTolerance = 2;
  std::string out;
  auto add = [&out](const std::string &text) { out += (out.empty() ? "" : "; ") + text; };

  if (got.channel != intg.channel || got.gen != intg.gen || got.epoch != intg.epoch ||
      got.epochs != intg.epochs || got.mode != intg.mode || got.first != intg.first ||
      got.underrun != intg.underrun || got.lost != intg.lost) {
    add(format("pass-through header ch %u gen %u epoch %u N %u mode %u first %d, expected ch %u gen %u "
               "epoch %u N %u mode %u first %d",
               got.channel, got.gen, got.epoch, got.epochs, got.mode, got.first, intg.channel, intg.gen,
               intg.epoch, intg.epochs, intg.mode, intg.first));
  }
  if (!wipe_equal(got.wipe, intg.wipe)) add("wipe not passed through");
  if (!force_equal(got.force, intg.force)) add("force words not passed through");
  if (got.pref_pilot != x.pref_pilot) add(format("pref_pilot %d, expected %d", got.pref_pilot, x.pref_pilot));
  if (got.four_quadrant != x.four_quadrant) {
    add(format("pll_four_quadrant %d, expected %d", got.four_quadrant, x.four_quadrant));
  }
  if (got.prompt_i_re != int32_t(x.prompt_i_re) || got.prompt_i_im != int32_t(x.prompt_i_im)) {
    add(format("prompt_i (%d, %d), expected (%d, %d)", got.prompt_i_re, got.prompt_i_im,
               int32_t(x.prompt_i_re), int32_t(x.prompt_i_im)));
  }
  const bool c_fits = x.prompt_c_re == int64_t(int32_t(x.prompt_c_re)) &&
                      x.prompt_c_im == int64_t(int32_t(x.prompt_c_im));
  if (c_fits && (got.prompt_c_re != int32_t(x.prompt_c_re) || got.prompt_c_im != int32_t(x.prompt_c_im))) {
    add(format("prompt_c (%d, %d), expected (%lld, %lld)", got.prompt_c_re, got.prompt_c_im,
               (long long)x.prompt_c_re, (long long)x.prompt_c_im));
  }

  const int64_t d_pll = angle_distance(got.e_pll, x.e_pll, !x.four_quadrant);
  if (d_pll > kAngleTolerance) {
    add(format("e_pll %.9f, expected %.9f cycle (%s)", got.e_pll / kAngleScale, x.e_pll,
               x.four_quadrant ? "four-quadrant" : "two-quadrant"));
  }
  if (angle_distance(got.e_fll, x.e_fll, false) > kAngleTolerance) {
    add(format("e_fll %.9f, expected %.9f cycle", got.e_fll / kAngleScale, x.e_fll));
  }
  if (angle_distance(got.e_fll_long, x.e_fll_long, false) > kAngleTolerance) {
    add(format("e_fll_long %.9f, expected %.9f cycle", got.e_fll_long / kAngleScale, x.e_fll_long));
  }
  if (std::llabs(int64_t(got.dll) - int64_t(ratio_code(x.dll))) > kRatioTolerance) {
    add(format("dll %.9f, expected %.9f", got.dll / kRatioScale, x.dll));
  }
  if (angle_distance(got.e_sc_coherent, x.e_sc_coherent, true) > kAngleTolerance) {
    add(format("e_sc_coherent %.9f, expected %.9f cycle", got.e_sc_coherent / kAngleScale, x.e_sc_coherent));
  }
  if (angle_distance(got.e_sc_noncoherent, x.e_sc_noncoherent, true) > kAngleTolerance) {
    add(format("e_sc_noncoherent %.9f, expected %.9f cycle", got.e_sc_noncoherent / kAngleScale,
               x.e_sc_noncoherent));
  }

  const unsigned lo = cn0_code(x.cn0_db - kCn0ToleranceDb) > 0 ? cn0_code(x.cn0_db - kCn0ToleranceDb) - 1 : 0;
  const unsigned hi = std::min(cn0_code(x.cn0_db + kCn0ToleranceDb) + 1, 0xFFFFu);
  if (got.cn0 < lo || got.cn0 > hi) {
    add(format("cn0 %u (%.3f dB-Hz), expected %.3f dB-Hz", got.cn0, got.cn0 / 256.0, x.cn0_db));
  }
  if (std::abs(got.pll_metric - metric_code(x.pll_metric)) > kMetricTolerance) {
    add(format("pll_metric %d, expected %d", got.pll_metric, metric_code(x.pll_metric)));
  }
  if (std::abs(got.sc_metric - metric_code(x.sc_metric)) > kMetricTolerance) {
    add(format("sc_metric %d, expected %d", got.sc_metric, metric_code(x.sc_metric)));
  }
  return out;
}

DiscRecord DiscReference::quantize(const DiscExpect &x, const IntgRecord &intg) {
  DiscRecord d;
  d.channel = intg.channel;
  d.gen = intg.gen;
  d.epoch = intg.epoch;
  d.epochs = intg.epochs;
  d.mode = intg.mode;
  d.first = intg.first;
  d.underrun = intg.underrun;
  d.lost = intg.lost;
  d.wipe = intg.wipe;
  d.force = intg.force;
  d.pref_pilot = x.pref_pilot;
  d.four_quadrant = x.four_quadrant;
  d.e_pll = angle_code(x.e_pll);
  d.e_fll = angle_code(x.e_fll);
  d.e_fll_long = angle_code(2.0 * x.e_fll_long) >> 1;
  d.dll = ratio_code(x.dll);
  d.e_sc_coherent = angle_code(x.e_sc_coherent);
  d.e_sc_noncoherent = angle_code(x.e_sc_noncoherent);
  d.cn0 = cn0_code(x.cn0_db);
  d.pll_metric = metric_code(x.pll_metric);
  d.sc_metric = metric_code(x.sc_metric);
  d.prompt_i_re = int32_t(x.prompt_i_re);
  d.prompt_i_im = int32_t(x.prompt_i_im);
  d.prompt_c_re = int32_t(x.prompt_c_re);
  d.prompt_c_im = int32_t(x.prompt_c_im);
  return d;
}

// Integer loop reference

LoopReference::LoopReference() = default;

void LoopReference::start(unsigned channel, unsigned gen, unsigned mode, uint32_t b1c_freq,
                          uint32_t b1i_freq, uint32_t code_freq, const ChannelConfig &config) {
  (void)code_freq;
  Channel &ch = channels_[channel];
  ch = Channel{};
  ch.gen = gen & 0xFFu;
  ch.mode = mode;
  ch.spacing_b1i = config.spacing_b1i;
  ch.spacing_b1c = config.spacing_b1c;
  ch.profile_pullin = config.profile & 7u;
  ch.profile_lock = (config.profile >> 4) & 7u;
  ch.profile_coherent = (config.profile >> 8) & 7u;
  ch.profile_freq = (config.profile >> 12) & 7u;
  const uint32_t word = mode == kModeB1iLegacy ? b1i_freq : b1c_freq;
  ch.v = int64_t(uint64_t(int64_t(int32_t(word))) << 32);
}

LoopReference::Outcome LoopReference::update(const LoopRequest &req,
                                             const std::array<LoopProfile, kProfiles> &profiles,
                                             const LoopConstants &constants, LoopCommit &out) {
  Channel &ch = channels_[req.channel % kChannels];
  if ((req.gen & 0xFFu) != ch.gen) {
    ++stale_drops_;
    return Outcome::kStale;
  }
  if (!req.commit) return Outcome::kHeld;

  unsigned index = ch.profile_lock;
  if (req.state == kStatePullIn) index = req.freq_pull ? ch.profile_freq : ch.profile_pullin;
  if (req.state == kStateCoherent) index = ch.profile_coherent;
  const LoopProfile &p = profiles[index];
  const int32_t e_fll = p.fll_long ? req.e_fll_long : req.e_fll;
  const int64_t n = req.epochs;
  const unsigned mode = ch.mode;

  // Carrier loop
  const bool b1i_carrier = mode == kModeB1iLegacy;
  const uint32_t f_k = b1i_carrier ? req.force.b1i_freq : req.force.b1c_freq;
  const uint32_t f_k1 = b1i_carrier ? req.force.next_b1i_freq : req.force.next_b1c_freq;
  const uint32_t v_w = uint32_t(round_word(ch.v));
  const uint32_t ehat_word = uint32_t(req.e_pll) + (v_w - f_k) * 20000u * uint32_t(req.epochs) +
                             (v_w - f_k1) * 40000u * uint32_t(req.force.next_epochs);
  const int32_t ehat = int32_t(ehat_word);
  ch.a = wrap_add(ch.a, wrap_mul(n * n, wrap_add(p.pll_k3.apply(ehat), p.fll_k2.apply(e_fll))));
  ch.v = wrap_add(wrap_add(ch.v, wrap_mul(n, wrap_add(p.pll_k2.apply(ehat), p.fll_k1.apply(e_fll)))), ch.a);
  const uint32_t word = uint32_t(round_word(wrap_add(ch.v, p.pll_k1.apply(ehat))));

  // Code loop
  ch.u = wrap_add(ch.u, wrap_mul(n, p.dll_k2.apply(req.dll)));
  const uint32_t dll = uint32_t(round_word(wrap_add(ch.u, p.dll_k1.apply(req.dll))));

  // Subcarrier branch
  uint32_t sc = 0;
  if (mode == kModeJoint && req.sc_closed) {
    ch.z = wrap_add(ch.z, wrap_mul(n, p.sc_k2.apply(req.e_sc)));
    sc = uint32_t(round_word(wrap_add(ch.z, p.sc_k1.apply(req.e_sc))));
  } else {
    ch.z = 0;
  }

  out = LoopCommit{};
  out.channel = req.channel;
  out.gen = req.gen & 0xFFu;
  out.tag = req.epoch;
  switch (mode) {
    case kModeB1iLegacy:
      out.b1i_freq = word;
      out.code_freq = constants.f_tick + uint32_t(q763(word + constants.f_sc)) + dll;
      out.fields = kFieldB1iFreq | kFieldCodeFreq;
      break;
    case kModeB1iBpskLike:
    case kModeJoint:
      out.b1c_freq = word;
      out.b1i_freq = word - uint32_t(q110(word)) - constants.f_sc + sc;
      out.code_freq = constants.f_tick + uint32_t(q770(word)) + dll;
      out.fields = kFieldB1cFreq | kFieldB1iFreq | kFieldCodeFreq;
      break;
    default:
      out.b1c_freq = word;
      out.code_freq = constants.f_tick + uint32_t(q770(word)) + dll;
      out.fields = kFieldB1cFreq | kFieldCodeFreq;
      break;
  }

  // Pull-in code corrections, ROUNDS of them, each over 2^G committed
  // integrations counted from the start of PULL_IN
  if (req.state == kStatePullIn) {
    const LoopProfile &pullin = profiles[ch.profile_pullin];
    const unsigned g = pullin.pullin_log2 & 7u;
    const unsigned count = 1u << g;
    if (ch.pullin_rounds < pullin.rounds) {
      ch.pullin_sum += req.dll;
      ++ch.pullin_count;
      if (ch.pullin_count >= count) {
        ch.pullin_count = 0;
        ++ch.pullin_rounds;
        const int64_t average = ch.pullin_sum >> g;
        const int64_t gain = mode_has_b1i_data(mode) ? pullin_gain_b1i(ch.spacing_b1i)
                                                      : pullin_gain_pilot(ch.spacing_b1c);
        const int64_t delta = (average * gain) >> 14;
        const uint64_t magnitude = uint64_t(delta < 0 ? -delta : delta);
        const uint64_t samples = std::min<uint64_t>((magnitude + (uint64_t(1) << 25)) >> 26, 65535u);
        if (samples != 0) {
          out.slew_rate = delta >= 0 ? (1 << 26) : -(1 << 26);
          out.slew_count = uint32_t(samples);
          out.fields |= kFieldSlew;
        }
        ch.pullin_sum = 0;
      }
    }
  }

  if (req.step_b1c) {
    out.step = 1u;
    out.fields |= kFieldStep;
  }
  return Outcome::kCommit;
}

// Floating-point loop

unsigned profile_index(uint32_t profile_word, const LoopRequest &req) {
  if (req.state == kStatePullIn) return (profile_word >> (req.freq_pull ? 12 : 0)) & 7u;
  if (req.state == kStateCoherent) return (profile_word >> 8) & 7u;
  return (profile_word >> 4) & 7u;
}

void FloatLoop::start(unsigned mode, uint32_t b1c_freq, uint32_t b1i_freq, uint32_t code_freq,
                      const ChannelConfig &config) {
  (void)code_freq;
  mode_ = mode;
  profile_word_ = config.profile;
  gain_ = mode_has_b1i_data(mode) ? dll_gain_b1i(config.spacing_b1i) : dll_gain_pilot(config.spacing_b1c);
  v_ = double(int32_t(mode == kModeB1iLegacy ? b1i_freq : b1c_freq));
  a_ = 0.0;
  u_ = 0.0;
  z_ = 0.0;
  pullin_count_ = 0;
  pullin_rounds_ = 0;
  pullin_sum_ = 0.0;
}

unsigned FloatLoop::update(const LoopRequest &req, const DiscExpect &x,
                           const std::array<LoopBandwidths, kProfiles> &profiles,
                           const LoopConstants &constants, LoopCommit &out) {
  if (!req.commit) return 0;
  const LoopBandwidths &bw = profiles[profile_index(profile_word_, req)];
  const double n = req.epochs;
  const bool b1i_carrier = mode_ == kModeB1iLegacy;
  const double f_k = double(int32_t(b1i_carrier ? req.force.b1i_freq : req.force.b1c_freq));
  const double f_k1 = double(int32_t(b1i_carrier ? req.force.next_b1i_freq : req.force.next_b1c_freq));
  double ehat = x.e_pll + (v_ - f_k) / kAngleScale * 20000.0 * req.epochs +
                (v_ - f_k1) / kAngleScale * 40000.0 * req.force.next_epochs;
  ehat -= std::floor(ehat + 0.5);
  const double e_fll = bw.fll_long ? x.e_fll_long : x.e_fll;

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
  a_ += n * n * (k3 * ehat + f2 * e_fll) * kHzToWord;
  v_ += n * (k2 * ehat + f1 * e_fll) * kHzToWord + a_;
  const double word = v_ + k1 * ehat * kHzToWord;
  // D is a ratio here and 2^31 per unit at the port, so the DLL's unit factor halves
  u_ += n * d2 * x.dll * kHzToWord;
  const double code = u_ + d1 * x.dll * kHzToWord;

  // Subcarrier branch: non-coherent error before COHERENT, coherent in it
  double sc = 0.0;
  if (mode_ == kModeJoint && req.sc_closed) {
    const double e_sc = req.state == kStateCoherent ? x.e_sc_coherent : x.e_sc_noncoherent;
    z_ += n * s2 * e_sc * kHzToWord;
    sc = z_ + s1 * e_sc * kHzToWord;
  } else {
    z_ = 0.0;
  }

  out = LoopCommit{};
  out.channel = req.channel;
  out.gen = req.gen;
  out.tag = req.epoch;
  const auto to_word = [](double value) { return uint32_t(int64_t(std::floor(value + 0.5))); };
  const double f_sc = double(constants.f_sc);
  const double f_tick = double(constants.f_tick);
  if (mode_ == kModeB1iLegacy) {
    out.b1i_freq = to_word(word);
    out.code_freq = to_word(f_tick + (word + f_sc) / 763.0 + code);
    out.fields = kFieldB1iFreq | kFieldCodeFreq;
  } else {
    out.b1c_freq = to_word(word);
    out.code_freq = to_word(f_tick + word / 770.0 + code);
    out.fields = kFieldB1cFreq | kFieldCodeFreq;
    if (mode_ == kModeB1iBpskLike || mode_ == kModeJoint) {
      out.b1i_freq = to_word(word * 109.0 / 110.0 - f_sc + sc);
      out.fields |= kFieldB1iFreq;
    }
  }

  if (req.state == kStatePullIn) {
    const LoopBandwidths &pullin = profiles[profile_word_ & 7u];
    const unsigned count = 1u << (pullin.pullin_log2 & 7u);
    if (pullin_rounds_ < (pullin.rounds & 3u)) {
      pullin_sum_ += x.dll;
      if (++pullin_count_ >= count) {
        pullin_count_ = 0;
        ++pullin_rounds_;
        const double ticks = pullin_sum_ / count * gain_;
        pullin_sum_ = 0.0;
        const double samples = std::min(std::floor(std::fabs(ticks) * 64.0 + 0.5), 65535.0);
        if (samples > 0.0) {
          out.slew_rate = ticks >= 0.0 ? (1 << 26) : -(1 << 26);
          out.slew_count = uint32_t(samples);
          out.fields |= kFieldSlew;
        }
      }
    }
  }
  if (req.step_b1c) {
    out.step = 1u;
    out.fields |= kFieldStep;
  }
  return out.fields;
}

// Integration-level NCO

void ModelNco::start(const NcoStart &s, unsigned gen) {
  running_ = true;
  gen_ = gen & 0xFFu;
  mode_ = s.mode;
  length_ = s.mode == kModeB1iLegacy ? kTicksPerEpoch : kB1cTicks;
  phi_c_ = s.b1c_phase;
  phi_i_ = s.b1i_phase;
  w_c_ = s.b1c_freq;
  w_i_ = s.b1i_freq;
  w_k_ = s.code_freq;
  tick_ = s.code_tick % length_;
  frac_ = s.code_frac;
  position_ = 0;
  slew_rate_ = 0;
  slew_count_ = 0;
  epoch_ = s.epoch % kEpochsPerFrame;
  next_sample_ = s.start_sample;
  wipe_ = registers_;
  n_cur_ = 1;
  done_ = 0;
  boundary_seen_ = false;
  first_integration_ = true;
  pending_ = ShadowValues{};
  pending_fields_ = 0;
  pending_phase_c_ = 0;
  pending_phase_i_ = 0;
  integration_tag_ = -1;
  force_ = ForceWords{};
  force_.b1c_freq = w_c_;
  force_.b1i_freq = w_i_;
  force_.code_freq = w_k_;
}

bool ModelNco::commit(const LoopCommit &c, int tag) {
  if (!running_ || (c.gen & 0xFFu) != gen_ || c.fields == 0) return false;
  // A loop update is meant for the dump that ends the integration after the
  // one it was computed from; once that dump has passed it is late
  if (tag >= 0 && tag != integration_tag_) ++late_updates_;
  if (c.fields & kFieldB1cFreq) pending_.b1c_freq = c.b1c_freq;
  if (c.fields & kFieldB1iFreq) pending_.b1i_freq = c.b1i_freq;
  if (c.fields & kFieldCodeFreq) pending_.code_freq = c.code_freq;
  if (c.fields & kFieldSlew) {
    pending_.slew_rate = c.slew_rate;
    pending_.slew_count = c.slew_count;
  }
  if (c.fields & kFieldStep) pending_.step = c.step;
  pending_fields_ |= c.fields;
  return true;
}

void ModelNco::commit_phase_step(int32_t b1c, int32_t b1i) {
  pending_phase_c_ += b1c;
  pending_phase_i_ += b1i;
}

unsigned ModelNco::effective_length() const {
  const unsigned limit = std::min(std::max(epochs_, 1u), 20u);
  for (unsigned n = limit; n > 1; --n) {
    if (single_epoch_) break;
    if (mode_has_b1i_data(mode_) && !(wipe_.nh_valid && divides(n, 20))) continue;
    if (mode_has_b1c(mode_) && !pilot_confirmed_ && !divides(n, 10)) continue;
    return n;
  }
  return 1;
}

bool ModelNco::grid_closes(unsigned new_epoch) const {
  if (mode_has_b1i_data(mode_)) {
    if (!wipe_.nh_valid) return false;
    return (new_epoch + wipe_.nh_offset) % n_cur_ == 0;
  }
  if (!divides(n_cur_, 10)) return false;
  return new_epoch % n_cur_ == 0;
}

HalfEpoch ModelNco::advance() {
  HalfEpoch h;
  h.first_sample = next_sample_;
  h.epoch = epoch_;
  h.half = (tick_ % kTicksPerEpoch) >= kHalfEpochTicks;
  h.code_position = position_;
  h.code_word = w_k_;
  h.slew_rate = slew_rate_;
  h.slew_count = slew_count_;
  h.b1c_phase = phi_c_;
  h.b1i_phase = phi_i_;
  h.b1c_freq = w_c_;
  h.b1i_freq = w_i_;
  h.wipe = wipe_;

  // Samples to the end of the half-epoch
  const uint64_t x = (uint64_t(tick_ % kHalfEpochTicks) << 32) | frac_;
  const uint64_t y = uint64_t(kHalfEpochTicks) << 32;
  const uint64_t need = y - x;
  const uint64_t slewed = uint32_t(w_k_ + uint32_t(slew_rate_));
  const uint64_t plain = w_k_;
  uint64_t samples = 0;
  uint64_t moved = 0;
  if (slew_count_ > 0 && uint64_t(slew_count_) * slewed >= need) {
    samples = (need + slewed - 1) / slewed;
    moved = samples * slewed;
  } else {
    const uint64_t head = uint64_t(slew_count_) * slewed;
    const uint64_t rest = need - head;
    samples = slew_count_ + (rest + plain - 1) / plain;
    moved = head + (samples - slew_count_) * plain;
  }
  h.samples = uint32_t(samples);

  const uint64_t over = x + moved - y;
  const uint32_t base = tick_ - (tick_ % kHalfEpochTicks);
  tick_ = (base + kHalfEpochTicks + uint32_t(over >> 32)) % length_;
  frac_ = uint32_t(over);
  position_ += moved;
  slew_count_ = samples >= slew_count_ ? 0 : slew_count_ - uint32_t(samples);
  phi_c_ += uint64_t(int64_t(int32_t(w_c_))) * samples;
  phi_i_ += uint64_t(int64_t(int32_t(w_i_))) * samples;
  next_sample_ += samples;

  if (tick_ % kTicksPerEpoch == 0) {
    epoch_ = (epoch_ + 1) % kEpochsPerFrame;
    ++done_;
    const bool ends = !boundary_seen_ || done_ >= n_cur_ || grid_closes(epoch_);
    boundary_seen_ = true;
    if (ends) {
      h.last = true;
      dump();
    }
  }
  return h;
}

void ModelNco::dump() {
  closed_force_ = force_;
  closed_epochs_ = done_;
  closed_first_ = first_integration_;

  // Pending fields apply after the update of the dump sample
  ForceWords next;
  if (pending_fields_ & kFieldB1cFreq) w_c_ = pending_.b1c_freq;
  if (pending_fields_ & kFieldB1iFreq) w_i_ = pending_.b1i_freq;
  if (pending_fields_ & kFieldCodeFreq) w_k_ = pending_.code_freq;
  if (pending_fields_ & kFieldSlew) {
    slew_rate_ = pending_.slew_rate;
    slew_count_ = pending_.slew_count & 0xFFFFu;
    next.slew_rate = slew_rate_;
    next.slew_count = slew_count_;
  }
  if (pending_fields_ & kFieldStep) {
    if (pending_.step & 1u) phi_c_ += uint64_t(1) << 31;
    if (pending_.step & 2u) phi_i_ += uint64_t(1) << 31;
    next.step_b1c = (pending_.step & 1u) != 0;
    next.step_b1i = (pending_.step & 2u) != 0;
  }
  pending_fields_ = 0;
  pending_ = ShadowValues{};
  phi_c_ += uint64_t(pending_phase_c_);
  phi_i_ += uint64_t(pending_phase_i_);
  pending_phase_c_ = 0;
  pending_phase_i_ = 0;

  wipe_ = registers_;
  n_cur_ = effective_length();
  done_ = 0;
  first_integration_ = false;
  integration_tag_ = int(epoch_);

  next.b1c_freq = w_c_;
  next.b1i_freq = w_i_;
  next.code_freq = w_k_;
  closed_force_.next_b1c_freq = w_c_;
  closed_force_.next_b1i_freq = w_i_;
  closed_force_.next_epochs = n_cur_;
  closed_force_.delay_resid = delay_resid();
  force_ = next;
}

double ModelNco::code_delay() const {
  return 14.0 * (double(kTicksPerEpoch) * epoch_ + double(tick_ % kTicksPerEpoch) + double(frac_) / kAngleScale);
}

int32_t ModelNco::delay_resid() const {
  const uint32_t s = 2u * (uint32_t(phi_c_) - uint32_t(phi_i_)) - 0x80000000u;
  return int32_t(14u * frac_ - s);
}

// Correlator generator

CorrelatorGenerator::CorrelatorGenerator(const SignalTruth &truth, double noise_sigma)
    : truth_(truth), noise_sigma_(noise_sigma), rng_(truth.seed) {
  Rng codes(rng_.next());
  secondary_ = random_chips(codes, kSecondaryChips);
  b1i_bits_ = random_chips(codes, kB1iBitsPerFrame);
  b1c_symbols_ = random_chips(codes, kB1cSymbolsPerFrame);

  // Mean wipe-off of the dithered table against the ideal carrier
  std::complex<double> sum(0.0, 0.0);
  double power = 0.0;
  constexpr int kPhases = 2048;
  constexpr int kDithers = 64;
  const double span = std::ldexp(1.0, int(kDitherShift) - 16);
  for (int i = 0; i < kPhases; ++i) {
    const double phase = (i + 0.5) / kPhases;
    for (int m = 0; m < kDithers; ++m) {
      const double dithered = phase + (m + 0.5) / kDithers * span;
      const unsigned k = unsigned(std::floor((dithered - std::floor(dithered)) * 32.0)) & 31u;
      const std::complex<double> entry(table_cos(k), -table_sin(k));
      sum += entry * phasor(phase + span / 2.0);
    }
  }
  for (unsigned k = 0; k < 32; ++k) power += table_cos(k) * table_cos(k) + table_sin(k) * table_sin(k);
  table_gain_ = sum.real() / double(kPhases * kDithers);
  noise_per_sample_ = power / 32.0;

  set_cn0(truth.cn0_dbhz);
}

void CorrelatorGenerator::set_cn0(double dbhz) {
  truth_.cn0_dbhz = dbhz;
  const double n0 = 2.0 * noise_sigma_ * noise_sigma_ / kSampleRate;
  amp_b1c_ = std::sqrt(db_to_ratio(dbhz) * n0);
  amp_b1i_ = amp_b1c_ * std::sqrt(db_to_ratio(truth_.b1i_to_b1c_db));
}

void CorrelatorGenerator::set_b1i_to_b1c(double db) {
  truth_.b1i_to_b1c_db = db;
  set_cn0(truth_.cn0_dbhz);
}

uint32_t CorrelatorGenerator::nh_code() const {
  uint32_t code = 0;
  for (unsigned k = 0; k < kNhChips; ++k) code |= uint32_t(kNhCode[k]) << k;
  return code;
}

double CorrelatorGenerator::correlation(int received, int replica, double offset) {
  const double position = offset * kTableSteps + kTableSteps;
  if (position <= 0.0 || position >= kTableSpan) return 0.0;
  const int i = int(std::floor(position));
  const double w = position - i;
  const auto &row = tables().value[received][replica];
  return row[i] * (1.0 - w) + row[std::min(i + 1, kTableSpan)] * w;
}

void CorrelatorGenerator::start(const ModelNco &nco, unsigned spacing_b1i, unsigned spacing_b1c) {
  start_sample_ = nco.next_sample();
  start_code_ = double(nco.epoch()) * kTicksPerEpoch + double(nco.tick() % kTicksPerEpoch) +
                double(nco.frac()) / kAngleScale;
  spacing_b1i_ = spacing_b1i;
  spacing_b1c_ = spacing_b1c;
}

double CorrelatorGenerator::elapsed(uint64_t sample) const { return double(int64_t(sample - start_sample_)); }

double CorrelatorGenerator::true_b1c_cycles(double elapsed) const {
  const double t = elapsed / kSampleRate;
  return truth_.carrier_phase_cycles + carrier_jump_ +
         t * (truth_.doppler_hz + t * truth_.doppler_rate_hz_s / 2.0);
}

double CorrelatorGenerator::true_code_ticks(double elapsed) const {
  const double t = elapsed / kSampleRate;
  const double doppler_cycles = t * (truth_.doppler_hz + t * truth_.doppler_rate_hz_s / 2.0);
  return start_code_ + truth_.code_offset_ticks + elapsed * kTicksPerSample + doppler_cycles / 770.0;
}

double CorrelatorGenerator::true_b1i_cycles(double elapsed) const {
  const double t = elapsed / kSampleRate;
  const double doppler_cycles = t * (truth_.doppler_hz + t * truth_.doppler_rate_hz_s / 2.0);
  const double ticks = elapsed * kTicksPerSample + doppler_cycles / 770.0;
  return truth_.b1i_phase_cycles + doppler_cycles - kSubcarrierPerTick * ticks;
}

int CorrelatorGenerator::true_epoch(double code_ticks) const {
  const int64_t epoch = int64_t(std::floor(code_ticks / kTicksPerEpoch)) + truth_.epoch_offset;
  return int(positive_mod(epoch, kEpochsPerFrame));
}

double CorrelatorGenerator::code_error_ticks(const ModelNco &nco) const {
  return true_code_ticks(elapsed(nco.next_sample())) - (start_code_ + nco.code_ticks());
}

double CorrelatorGenerator::combined_error(const ModelNco &nco) const {
  return -double(nco.delay_resid()) / kAngleScale - 14.0 * code_error_ticks(nco);
}

double CorrelatorGenerator::tied_b1i_phase(const SignalTruth &truth, const NcoStart &start) {
  const unsigned length = start.mode == kModeB1iLegacy ? kTicksPerEpoch : kB1cTicks;
  const double code = double(start.epoch % kEpochsPerFrame) * kTicksPerEpoch +
                      double((start.code_tick % length) % kTicksPerEpoch) + double(start.code_frac) / kAngleScale +
                      truth.code_offset_ticks;
  const double subcarrier = kSubcarrierPerTick * code;
  const double phase = truth.carrier_phase_cycles - (subcarrier - std::floor(subcarrier));
  return phase - std::floor(phase);
}

double CorrelatorGenerator::carrier_error_cycles(const ModelNco &nco) const {
  const double t = elapsed(nco.next_sample());
  double error;
  if (nco.mode() == kModeB1iLegacy) {
    error = true_b1i_cycles(t) - 1.0 / 64.0 - double(uint32_t(nco.b1i_phase())) / kAngleScale;
  } else {
    error = true_b1c_cycles(t) + 0.25 - 1.0 / 64.0 - double(uint32_t(nco.b1c_phase())) / kAngleScale;
  }
  return error - std::floor(error + 0.5);
}

void CorrelatorGenerator::half_sums(const HalfEpoch &half, std::array<double, kCorrelators> &re,
                                    std::array<double, kCorrelators> &im) {
  re.fill(0.0);
  im.fill(0.0);
  const double offset_b1i = spacing_b1i_ / 32.0;
  const double offset_b1c = spacing_b1c_ / 16.0;
  const double boc11 = amp_b1c_ * std::sqrt(kB1cPilotBoc11Share) * table_gain_;
  const double boc61 = amp_b1c_ * std::sqrt(kB1cPilotBoc61Share) * table_gain_;
  const double data = amp_b1c_ * std::sqrt(kB1cDataShare) * table_gain_;
  const double b1i = amp_b1i_ * table_gain_;
  const double slewed = double(uint32_t(half.code_word + uint32_t(half.slew_rate))) / kAngleScale;
  const double plain = double(half.code_word) / kAngleScale;
  const double phase_c0 = double(uint32_t(half.b1c_phase)) / kAngleScale;
  const double phase_i0 = double(uint32_t(half.b1i_phase)) / kAngleScale;
  const double rate_c = double(int32_t(half.b1c_freq)) / kAngleScale;
  const double rate_i = double(int32_t(half.b1i_freq)) / kAngleScale;
  const double position0 = start_code_ + double(half.code_position) / kAngleScale;

  for (unsigned s = 0; s < kSegments; ++s) {
    const uint32_t j0 = uint32_t(uint64_t(half.samples) * s / kSegments);
    const uint32_t j1 = uint32_t(uint64_t(half.samples) * (s + 1) / kSegments);
    if (j1 <= j0) continue;
    const double count = double(j1 - j0);
    const double jm = (double(j0) + double(j1) - 1.0) / 2.0;
    const double at = elapsed(half.first_sample) + jm;

    // Replica at the middle of the segment
    const double slewed_samples = std::min(jm, double(half.slew_count));
    const double replica = position0 + slewed_samples * slewed + (jm - slewed_samples) * plain;
    const double replica_c = phase_c0 + jm * rate_c;
    const double replica_i = phase_i0 + jm * rate_i;

    // Truth at the same sample
    const double code = true_code_ticks(at);
    const double delta = code - replica;
    const double truth_c = true_b1c_cycles(at);
    const double truth_i = true_b1i_cycles(at);
    const double t = at / kSampleRate;
    const double doppler = truth_.doppler_hz + t * truth_.doppler_rate_hz_s;
    const double span_c = (doppler / kSampleRate - rate_c) * count;
    const double span_i = ((doppler * 109.0 / 110.0 - kFSc) / kSampleRate - rate_i) * count;
    const std::complex<double> rot_c =
        phasor(truth_c - replica_c - 1.0 / 64.0) * sinc(span_c) * count;
    const std::complex<double> rot_i =
        phasor(truth_i - replica_i - 1.0 / 64.0) * sinc(span_i) * count;

    // Data, NH and secondary chips of the true epoch
    const int epoch = true_epoch(code);
    int sign_i = chip_sign(kNhCode[epoch % kNhChips]);
    if (truth_.data_bits) sign_i *= chip_sign(b1i_bits_[(epoch / kEpochsPerB1iBit) % kB1iBitsPerFrame]);
    const int sign_pilot = chip_sign(secondary_[(epoch / kEpochsPerB1cSymbol) % kSecondaryChips]);
    int sign_data = 1;
    if (truth_.b1c_symbols) {
      sign_data = chip_sign(b1c_symbols_[(epoch / kEpochsPerB1cSymbol) % kB1cSymbolsPerFrame]);
    }

    const std::complex<double> j(0.0, 1.0);
    const auto add = [&](unsigned k, std::complex<double> v) {
      re[k] += v.real();
      im[k] += v.imag();
    };
    add(kB1iE, rot_i * (b1i * sign_i * correlation(kPulseBpsk, kPulseBpsk, delta - offset_b1i)));
    add(kB1iP, rot_i * (b1i * sign_i * correlation(kPulseBpsk, kPulseBpsk, delta)));
    add(kB1iL, rot_i * (b1i * sign_i * correlation(kPulseBpsk, kPulseBpsk, delta + offset_b1i)));
    const double pilot_offsets[3] = {0.0, offset_b1c, -offset_b1c};
    const unsigned pilot_index[3] = {kPilotP, kPilotE, kPilotL};
    for (int k = 0; k < 3; ++k) {
      const double d = delta - pilot_offsets[k];
      add(pilot_index[k], rot_c * (j * (boc11 * sign_pilot * correlation(kPulseBoc11, kPulseBoc11, d)) +
                                   boc61 * sign_pilot * correlation(kPulseBoc61, kPulseBoc11, d)));
    }
    add(kBoc6P, rot_c * (j * (boc11 * sign_pilot * correlation(kPulseBoc11, kPulseBoc61, delta)) +
                         boc61 * sign_pilot * correlation(kPulseBoc61, kPulseBoc61, delta)));
    add(kDataP, rot_c * (data * sign_data * correlation(kPulseBoc11, kPulseBoc11, delta)));
  }

  // Noise, correlated across the correlators that share a carrier and a code
  const double sigma = std::sqrt(double(half.samples) * noise_per_sample_) * noise_sigma_;
  std::array<std::array<double, 3>, 3> c_b1i{};
  const double r_b1i[3] = {offset_b1i, 0.0, -offset_b1i};
  for (int a = 0; a < 3; ++a) {
    for (int b = 0; b < 3; ++b) c_b1i[a][b] = correlation(kPulseBpsk, kPulseBpsk, r_b1i[a] - r_b1i[b]);
  }
  std::array<std::array<double, 4>, 4> c_b1c{};
  const double r_b1c[4] = {0.0, offset_b1c, -offset_b1c, 0.0};
  const int pulse[4] = {kPulseBoc11, kPulseBoc11, kPulseBoc11, kPulseBoc61};
  for (int a = 0; a < 4; ++a) {
    for (int b = 0; b < 4; ++b) c_b1c[a][b] = correlation(pulse[a], pulse[b], r_b1c[a] - r_b1c[b]);
  }
  const auto l_b1i = cholesky(c_b1i);
  const auto l_b1c = cholesky(c_b1c);
  const unsigned b1i_index[3] = {kB1iE, kB1iP, kB1iL};
  const unsigned b1c_index[4] = {kPilotP, kPilotE, kPilotL, kBoc6P};
  for (int part = 0; part < 2; ++part) {
    auto &out = part == 0 ? re : im;
    double u[4];
    for (double &x : u) x = rng_.gaussian();
    for (int a = 0; a < 3; ++a) {
      double v = 0.0;
      for (int b = 0; b <= a; ++b) v += l_b1i[a][b] * u[b];
      out[b1i_index[a]] += sigma * v;
    }
    for (double &x : u) x = rng_.gaussian();
    for (int a = 0; a < 4; ++a) {
      double v = 0.0;
      for (int b = 0; b <= a; ++b) v += l_b1c[a][b] * u[b];
      out[b1c_index[a]] += sigma * v;
    }
    out[kDataP] += sigma * rng_.gaussian();
    out[kNoise] += sigma * rng_.gaussian();
  }
}

IntgRecord CorrelatorGenerator::integrate(ModelNco &nco, unsigned channel, bool single_epoch) {
  IntgRecord r;
  r.channel = channel;
  r.mode = nco.mode();
  std::array<uint32_t, kCorrelators> sum_re{};
  std::array<uint32_t, kCorrelators> sum_im{};
  uint64_t cross = 0;
  uint64_t dot = 0;
  bool have_h1 = false;
  bool h1_pilot = false;
  std::array<int64_t, 3> h1_re{};
  std::array<int64_t, 3> h1_im{};
  const uint32_t nh = nh_code();
  const unsigned mode = nco.mode();

  for (;;) {
    const HalfEpoch half = nco.advance();
    std::array<double, kCorrelators> re_d;
    std::array<double, kCorrelators> im_d;
    half_sums(half, re_d, im_d);
    CorrelatorSums re{};
    CorrelatorSums im{};
    for (unsigned k = 0; k < kCorrelators; ++k) {
      re[k] = wrap26(int64_t(std::floor(re_d[k] + 0.5)));
      im[k] = wrap26(int64_t(std::floor(im_d[k] + 0.5)));
    }

    // FLL half-sums of E, P and L of the FLL prompt's code, before secondary
    // wipe-off. The prompt is chosen once per epoch, with its first half.
    const bool pilot_level = mode == kModeB1cPilot || mode == kModeB1cDataPilot ||
                             ((mode == kModeB1iBpskLike || mode == kModeJoint) && !single_epoch);
    const bool pilot_fll = (half.half && have_h1) ? h1_pilot : pilot_level;
    std::array<int64_t, 3> f_re{};
    std::array<int64_t, 3> f_im{};
    fll_triple(re, im, pilot_fll, f_re, f_im);
    if (!half.half) {
      have_h1 = true;
      h1_pilot = pilot_fll;
      h1_re = f_re;
      h1_im = f_im;
    } else {
      if (have_h1) {
        for (unsigned k = 0; k < 3; ++k) {
          cross += uint64_t(f_im[k] * h1_re[k] - f_re[k] * h1_im[k]);
          dot += uint64_t(f_re[k] * h1_re[k] + f_im[k] * h1_im[k]);
        }
      }
      have_h1 = false;
    }

    // Secondary wipe-off
    if (mode_has_b1i_data(mode) && half.wipe.nh_valid) {
      const unsigned chip = (nh >> ((half.epoch + half.wipe.nh_offset) % kNhChips)) & 1u;
      if (chip) {
        for (unsigned k : {kB1iE, kB1iP, kB1iL}) {
          re[k] = -re[k];
          im[k] = -im[k];
        }
      }
    }
    if (mode_has_b1c(mode) && half.wipe.sec_valid) {
      const unsigned chip = secondary_[(half.epoch / kEpochsPerB1cSymbol + half.wipe.sec_offset) % kSecondaryChips];
      if (chip) {
        for (unsigned k : {kPilotP, kPilotE, kPilotL, kBoc6P}) {
          re[k] = -re[k];
          im[k] = -im[k];
        }
      }
    }
    for (unsigned k = 0; k < kCorrelators; ++k) {
      sum_re[k] += uint32_t(re[k]);
      sum_im[k] += uint32_t(im[k]);
    }
    if (half.last) {
      r.wipe = half.wipe;
      break;
    }
  }

  r.gen = nco.gen();
  r.epoch = nco.epoch();
  r.epochs = nco.closed_epochs();
  r.first = nco.closed_first();
  r.force = nco.closed_force();
  for (unsigned k = 0; k < kCorrelators; ++k) {
    r.re[k] = int32_t(sum_re[k]);
    r.im[k] = int32_t(sum_im[k]);
  }
  r.fll_cross = int64_t(cross);
  r.fll_dot = int64_t(dot);
  return r;
}

// Reference channel

ReferenceChannel::ReferenceChannel(const ChannelSetup &setup)
    : setup_(setup), generator_(setup.truth, setup.noise_sigma) {
  const unsigned c = setup_.channel;
  const unsigned gen = 1;
  seq_.reset();
  seq_.on_run(c, 1, false);
  loop_.start(c, gen, setup_.config.mode, setup_.start.b1c_freq, setup_.start.b1i_freq,
              setup_.start.code_freq, setup_.config);
  float_loop_.start(setup_.config.mode, setup_.start.b1c_freq, setup_.start.b1i_freq,
                    setup_.start.code_freq, setup_.config);
  NcoStart start = setup_.start;
  start.mode = setup_.config.mode;
  nco_.set_phase_registers(setup_.phases);
  nco_.start(start, gen);
  seq_.on_run(c, 2, false);
  generator_.start(nco_, setup_.config.spacing_b1i, setup_.config.spacing_b1c);
}

bool ReferenceChannel::step() {
  if (!running_) return false;
  const unsigned c = setup_.channel;
  const unsigned state = seq_.state(c);
  const bool single_epoch = state == kStateHandoff || state == kStatePullIn;
  nco_.set_levels(single_epoch, false);
  nco_.set_epochs(setup_.config.epochs);
  last_intg_ = generator_.integrate(nco_, c, single_epoch);
  const DiscExpect x = disc_.compute(last_intg_, single_epoch, false, setup_.disc);
  last_disc_ = DiscReference::quantize(x, last_intg_);
  SeqStep s = seq_.on_disc(last_disc_, nco_.gen(), setup_.seq);
  epochs_ += last_intg_.epochs;
  if (s.declared && lock_epoch_ < 0) lock_epoch_ = int(epochs_);
  if (s.stop) {
    nco_.stop();
    running_ = false;
    return false;
  }

  const LoopRequest &r = s.request;
  LoopCommit commit;
  if (setup_.float_loop) {
    if (float_loop_.update(r, x, setup_.bandwidths, setup_.constants, commit)) {
      nco_.commit(commit, int(r.epoch));
    }
  } else if (loop_.update(r, setup_.profiles, setup_.constants, commit) == LoopReference::Outcome::kCommit) {
    nco_.commit(commit, int(r.epoch));
  }
  return true;
}

}  // namespace lnt
