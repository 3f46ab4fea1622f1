// Front-end quantizer with gain, DC offset and pulse bursts
#include <cmath>
#include <stdexcept>

#include "lnt_model.h"

namespace lnt {

namespace {

bool burst_active(const PulseBurst &burst, uint64_t n) {
  if (burst.length == 0 || n < burst.start) return false;
  const uint64_t offset = n - burst.start;
  const uint64_t number = burst.period ? offset / burst.period : 0;
  const uint64_t position = burst.period ? offset % burst.period : offset;
  if (burst.count != 0 && number >= burst.count) return false;
  return position < burst.length;
}

}  // namespace

Quantizer::Quantizer(const QuantizerConfig &config) : config_(config), rng_(config.upper_seed) {
  if (config.bits < 2 || config.bits > 8) throw std::invalid_argument("quantizer width must be 2 to 8 bits");
}

// Levels are on the 8-bit scale of the converted sample, so the same gain
// gives the same signal level at every width
uint8_t Quantizer::code_of(double x, unsigned bits, bool sign_mag) {
  const double step = double(1u << (8 - bits));
  const int top = (1 << (bits - 1)) - 1;
  const unsigned mask = (1u << bits) - 1;

  if (!sign_mag) {
    double level = std::floor(x / step + 0.5);
    if (level > top) level = top;
    if (level < -top - 1) level = -top - 1;
    return uint8_t(unsigned(int(level)) & mask);
  }

  // Midrise levels (m + 1/2) step, except at 8 bits where they are whole
  const bool negative = x < 0.0;
  const double magnitude = std::fabs(x) / step;
  double m = bits < 8 ? std::floor(magnitude) : std::floor(magnitude + 0.5);
  if (m > top) m = top;
  return uint8_t(((negative ? 1u : 0u) << (bits - 1)) | unsigned(m));
}

bool Quantizer::in_burst(uint64_t n) const {
  for (const auto &burst : config_.bursts) {
    if (burst_active(burst, n)) return true;
  }
  return false;
}

uint8_t Quantizer::finish(uint8_t code) {
  const unsigned bits = config_.bits;
  if (bits >= 8) return code;
  const unsigned upper = 0xFFu & ~((1u << bits) - 1);
  switch (config_.upper) {
    case UpperBits::kSignExtend:
      return uint8_t(((code >> (bits - 1)) & 1) ? (code | upper) : code);
    case UpperBits::kRandom:
      return uint8_t(code | (rng_.next_u32() & upper));
    default:
      return code;
  }
}

RawSample Quantizer::quantize(std::complex<double> x, uint64_t n) {
  std::complex<double> level = x * config_.gain + std::complex<double>(config_.dc_i, config_.dc_q);
  for (const auto &burst : config_.bursts) {
    if (burst_active(burst, n)) level += phasor(burst.phase_cycles) * burst.amplitude;
  }

  RawSample raw;
  raw.i = finish(code_of(level.real(), config_.bits, config_.sign_mag));
  raw.q = finish(code_of(level.imag(), config_.bits, config_.sign_mag));
  return raw;
}

}  // namespace lnt
