// Composite B1 signal at 40 Msps complex zero-IF
#include <cmath>

#include "lnt_model.h"

namespace lnt {

namespace {

// A sample is exactly 1023/20000 tick and 7161/20000 subcarrier cycle
constexpr uint64_t kTickNumerator = 1023;
constexpr uint64_t kSubcarrierNumerator = 7161;
constexpr uint64_t kSampleDenominator = 20000;
constexpr uint64_t kFrameTicks = uint64_t(kTicksPerEpoch) * kEpochsPerFrame;
constexpr double kCarrierPerTick = kFB1 / kTickRate;  // 770
constexpr double kSubcarrierPerCarrier = kFSc / kFB1;         // 1/110

double wrap_unit(double x) { return x - std::floor(x); }

double wrap_frame(double ticks) {
  const double frame = double(kFrameTicks);
  return ticks - std::floor(ticks / frame) * frame;
}

}  // namespace

Satellite::Satellite(const SatelliteParams &params, const CodeSet &codes, double noise_sigma)
    : params_(params), codes_(codes) {
  const double n0 = 2.0 * noise_sigma * noise_sigma / kSampleRate;
  const double power_b1c = db_to_ratio(params.cn0_dbhz) * n0;
  amp_b1c_ = std::sqrt(power_b1c);
  amp_b1i_ = std::sqrt(power_b1c * db_to_ratio(params.b1i_to_b1c_db));
}

double Satellite::doppler_cycles(double t) const {
  return t * (params_.doppler_hz +
              t * (params_.doppler_rate_hz_s / 2.0 + t * (params_.doppler_accel_hz_s2 / 6.0)));
}

double Satellite::doppler(uint64_t n) const {
  const double t = time(n);
  return params_.doppler_hz + t * (params_.doppler_rate_hz_s + t * params_.doppler_accel_hz_s2 / 2.0);
}

double Satellite::carrier_cycles_b1c(uint64_t n) const {
  return params_.carrier_phase_cycles + doppler_cycles(time(n));
}

double Satellite::carrier_cycles_b1i(uint64_t n) const {
  const double doppler_phase = doppler_cycles(time(n));
  const double whole_ticks = double(n) * (double(kTickNumerator) / double(kSampleDenominator));
  const double ticks = params_.start_tick + whole_ticks + doppler_phase / kCarrierPerTick;
  return params_.carrier_phase_cycles + params_.b1i_phase_offset_cycles + doppler_phase - 7.0 * ticks;
}

double Satellite::tick_position(uint64_t n) const {
  const uint64_t scaled = n * kTickNumerator;
  const uint64_t whole = (scaled / kSampleDenominator) % kFrameTicks;
  const double fraction = double(scaled % kSampleDenominator) / double(kSampleDenominator);
  const double doppler_phase = doppler_cycles(time(n));
  return wrap_frame(double(whole) + fraction + params_.start_tick + doppler_phase / kCarrierPerTick);
}

// The received signal follows the reference paper on coherent BDS-3 B1I/B1C
// processing, Section 2.1 eq. (5), with the B1I subcarrier taken as the
// carrier offset e^(-j 2 pi f_sc t) and the B1C weights set to the power
// split above, because eq. (3) gives the pilot shares of the pilot alone.
// Everything follows the transmit time p in ticks: code Doppler moves p by
// one tick per 770 carrier cycles, and the B1I phase is the B1C phase minus
// 7 p, since the subcarrier turns 7 cycles a tick.
Components Satellite::components(uint64_t n) const {
  Components out{};
  const double doppler_phase = doppler_cycles(time(n));
  const double p = tick_position(n);

  // Phases, reduced to one cycle before the large terms can lose bits
  const double phase_b1c = wrap_unit(params_.carrier_phase_cycles) + wrap_unit(doppler_phase);
  const double subcarrier_whole = double((n * kSubcarrierNumerator) % kSampleDenominator) / double(kSampleDenominator);
  const double subcarrier_cycles =
      wrap_unit(7.0 * params_.start_tick) + subcarrier_whole + wrap_unit(doppler_phase * kSubcarrierPerCarrier);
  const double phase_b1i = phase_b1c + wrap_unit(params_.b1i_phase_offset_cycles) - subcarrier_cycles;

  // Code positions
  const uint64_t tick = uint64_t(p) % kFrameTicks;
  const double tick_fraction = p - std::floor(p);
  const uint64_t epoch = tick / kTicksPerEpoch;
  const uint64_t b1i_chip = tick % kTicksPerEpoch;
  const uint64_t b1c_chip = (tick / 2) % kB1cChips;
  const uint64_t b1c_period = tick / (2 * kB1cChips);

  // B1I, BPSK(2) with NH and data
  if (params_.b1i_enable) {
    int sign = chip_sign(codes_.b1i[b1i_chip]);
    if (params_.nh_enable) sign *= chip_sign(kNhCode[epoch % kNhChips]);
    if (params_.b1i_data_enable) sign *= chip_sign(codes_.b1i_bits[(epoch / kEpochsPerB1iBit) % kB1iBitsPerFrame]);
    out.b1i = phasor(phase_b1i) * (amp_b1i_ * sign);
  }

  // B1C subcarriers, sine-phased, so positive first
  const int boc11 = (tick & 1) ? -1 : 1;
  const int boc61 = (int(std::floor(6.0 * tick_fraction)) & 1) ? -1 : 1;
  const std::complex<double> carrier = phasor(phase_b1c);

  if (params_.b1c_data_enable) {
    int sign = chip_sign(codes_.b1c_data[b1c_chip]) * boc11;
    if (params_.b1c_data_symbols_enable) sign *= chip_sign(codes_.b1c_symbols[b1c_period % kB1cSymbolsPerFrame]);
    out.b1c_data = carrier * (amp_b1c_ * std::sqrt(kB1cDataShare) * sign);
  }

  int pilot = chip_sign(codes_.b1c_pilot[b1c_chip]);
  if (params_.secondary_enable) pilot *= chip_sign(codes_.secondary[b1c_period % kSecondaryChips]);

  // The BOC(1,1) pilot is in quadrature with the data and BOC(6,1) parts
  if (params_.pilot_boc11_enable) {
    const double amplitude = amp_b1c_ * std::sqrt(kB1cPilotBoc11Share) * pilot * boc11;
    out.pilot_boc11 = carrier * std::complex<double>(0.0, amplitude);
  }
  if (params_.pilot_boc61_enable) {
    out.pilot_boc61 = carrier * (amp_b1c_ * std::sqrt(kB1cPilotBoc61Share) * pilot * boc61);
  }
  return out;
}

Synthesizer::Synthesizer(uint64_t noise_seed, double noise_sigma) : rng_(noise_seed), noise_sigma_(noise_sigma) {}

void Synthesizer::add(const SatelliteParams &params, const CodeSet &codes) {
  satellites_.emplace_back(params, codes, noise_sigma_);
}

std::complex<double> Synthesizer::next() {
  std::complex<double> x(0.0, 0.0);
  for (const auto &satellite : satellites_) x += satellite.sample(index_);
  if (noise_enable_) {
    const double noise_i = rng_.gaussian();
    const double noise_q = rng_.gaussian();
    x += std::complex<double>(noise_i, noise_q) * noise_sigma_;
  }
  ++index_;
  return x;
}

}  // namespace lnt
