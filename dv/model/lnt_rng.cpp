// Seeded generator and portable phase functions
#include <cmath>

#include "lnt_model.h"

namespace lnt {

namespace {

uint64_t splitmix64(uint64_t &state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

constexpr double kTwoPi = 6.283185307179586;
constexpr double kLn2 = 0.6931471805599453;

// Taylor series on [-pi/4, pi/4]; the last terms are below 1e-17
void sincos_octant(double a, double &s, double &c) {
  const double a_squared = a * a;
  double sine_poly = 1.0 / 355687428096000.0;  // 1/17!
  sine_poly = sine_poly * a_squared - 1.0 / 1307674368000.0;
  sine_poly = sine_poly * a_squared + 1.0 / 6227020800.0;
  sine_poly = sine_poly * a_squared - 1.0 / 39916800.0;
  sine_poly = sine_poly * a_squared + 1.0 / 362880.0;
  sine_poly = sine_poly * a_squared - 1.0 / 5040.0;
  sine_poly = sine_poly * a_squared + 1.0 / 120.0;
  sine_poly = sine_poly * a_squared - 1.0 / 6.0;
  s = a + a * a_squared * sine_poly;

  double cosine_poly = 1.0 / 6402373705728000.0;  // 1/18!
  cosine_poly = cosine_poly * a_squared - 1.0 / 20922789888000.0;
  cosine_poly = cosine_poly * a_squared + 1.0 / 87178291200.0;
  cosine_poly = cosine_poly * a_squared - 1.0 / 479001600.0;
  cosine_poly = cosine_poly * a_squared + 1.0 / 3628800.0;
  cosine_poly = cosine_poly * a_squared - 1.0 / 40320.0;
  cosine_poly = cosine_poly * a_squared + 1.0 / 720.0;
  cosine_poly = cosine_poly * a_squared - 1.0 / 24.0;
  cosine_poly = cosine_poly * a_squared + 0.5;
  c = 1.0 - a_squared * cosine_poly;
}

// Split x cycles into a quarter-cycle quadrant and an angle of at most pi/4
void sincos_cycles(double x, double &s, double &c) {
  const double r = x - std::floor(x);
  const double y = 4.0 * r;
  const double nearest = std::floor(y + 0.5);
  const int quadrant = int(nearest) & 3;
  const double a = (y - nearest) * (kTwoPi / 4.0);
  double sine;
  double cosine;
  sincos_octant(a, sine, cosine);
  switch (quadrant) {
    case 0:
      s = sine;
      c = cosine;
      break;
    case 1:
      s = cosine;
      c = -sine;
      break;
    case 2:
      s = -sine;
      c = -cosine;
      break;
    default:
      s = -cosine;
      c = sine;
      break;
  }
}

}  // namespace

Rng::Rng(uint64_t seed) { this->seed(seed); }

void Rng::seed(uint64_t seed) {
  uint64_t state = seed;
  for (auto &word : state_) word = splitmix64(state);
  has_spare_ = false;
  spare_ = 0.0;
}

uint64_t Rng::next() {
  const uint64_t result = rotl(state_[1] * 5, 7) * 9;
  const uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

double Rng::uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

uint64_t Rng::below(uint64_t bound) {
  if (bound == 0) return 0;
  const uint64_t threshold = (0 - bound) % bound;
  for (;;) {
    const uint64_t r = next();
    if (r >= threshold) return r % bound;
  }
}

double Rng::gaussian() {
  if (has_spare_) {
    has_spare_ = false;
    return spare_;
  }
  const double u1 = 1.0 - uniform();
  const double u2 = uniform();
  const double radius = std::sqrt(-2.0 * log_portable(u1));
  double s;
  double c;
  sincos_cycles(u2, s, c);
  spare_ = radius * s;
  has_spare_ = true;
  return radius * c;
}

double cos_cycles(double cycles) {
  double s;
  double c;
  sincos_cycles(cycles, s, c);
  return c;
}

double sin_cycles(double cycles) {
  double s;
  double c;
  sincos_cycles(cycles, s, c);
  return s;
}

std::complex<double> phasor(double cycles) {
  double s;
  double c;
  sincos_cycles(cycles, s, c);
  return {c, s};
}

double log_portable(double x) {
  if (!(x > 0.0)) return -HUGE_VAL;
  int exponent;
  double m = std::frexp(x, &exponent);
  if (m < 0.70710678118654752) {
    m *= 2.0;
    exponent -= 1;
  }

  // log(m) = 2 atanh(s) with |s| below 0.172
  const double s = (m - 1.0) / (m + 1.0);
  const double s2 = s * s;
  double series = 1.0 / 25.0;
  for (int k = 23; k >= 1; k -= 2) series = series * s2 + 1.0 / k;
  return 2.0 * s * series + exponent * kLn2;
}

double exp_portable(double x) {
  if (x > 709.0) return HUGE_VAL;
  if (x < -745.0) return 0.0;

  // x = k ln2 + r with |r| at most ln2/2, ln2 split so k ln2 is exact
  const double k = std::floor(x / kLn2 + 0.5);
  const double r = (x - k * 0.693147180369123816490) - k * 1.90821492927058770002e-10;
  double series = 1.0;
  for (int n = 20; n >= 1; --n) series = 1.0 + series * r / n;
  return std::ldexp(series, int(k));
}

double db_to_ratio(double db) { return exp_portable(db * (2.302585092994046 / 10.0)); }

}  // namespace lnt
