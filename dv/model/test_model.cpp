// Self-test of the reference model
#include <cmath>
#include <complex>
#include <cstdio>
#include <string>
#include <vector>

#include "lnt_model.h"
#include "lnt_regs.h"

using lnt::chip_sign;
using Complex = std::complex<double>;

namespace {

int passed = 0;
int failed = 0;
bool verbose = false;

void check(bool condition, const std::string &name, const std::string &detail = "") {
  if (condition) {
    ++passed;
    if (verbose) std::printf("ok   %s %s\n", name.c_str(), detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string fmt(const char *format, double a, double b = 0.0) {
  char text[160];
  std::snprintf(text, sizeof text, format, a, b);
  return text;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

constexpr double kPi = 3.14159265358979323846;

Complex expj(double cycles) {
  const double wrapped = cycles - std::floor(cycles);
  return {std::cos(2.0 * kPi * wrapped), std::sin(2.0 * kPi * wrapped)};
}

double db(double x) { return 10.0 * std::log10(x); }

// Replicas are built here from the code tables, apart from the synthesizer.
// Truth gives the transmit time in ticks for a start tick, Doppler and rate.
struct Truth {
  double start_tick = 0.0;
  double doppler = 0.0;
  double rate = 0.0;

  long double doppler_cycles(uint64_t n) const {
    const long double t = (long double)n / 40.0e6L;
    return doppler * t + 0.5L * rate * t * t;
  }
  long double ticks(uint64_t n) const {
    return start_tick + (long double)n * 2.046e6L / 40.0e6L + doppler_cycles(n) / 770.0L;
  }
  uint64_t tick(uint64_t n) const {
    const long double frame = 2046.0L * 18000.0L;
    long double p = ticks(n);
    p -= std::floor(p / frame) * frame;
    return uint64_t(p);
  }
  double tick_fraction(uint64_t n) const {
    const long double p = ticks(n);
    return double(p - std::floor(p));
  }
};

int b1i_sign(const lnt::CodeSet &codes, uint64_t tick, bool with_nh, bool with_bits) {
  const uint64_t epoch = tick / 2046;
  int sign = chip_sign(codes.b1i[tick % 2046]);
  if (with_nh) sign *= chip_sign(lnt::kNhCode[epoch % 20]);
  if (with_bits) sign *= chip_sign(codes.b1i_bits[(epoch / 20) % 900]);
  return sign;
}

int boc11_sign(uint64_t tick) { return (tick % 2 == 0) ? 1 : -1; }

// Pilot BOC(1,1) replica with its secondary chip
int pilot_sign(const lnt::CodeSet &codes, uint64_t tick) {
  const int chip = chip_sign(codes.b1c_pilot[(tick / 2) % 10230]);
  return chip * chip_sign(codes.secondary[(tick / 20460) % 1800]) * boc11_sign(tick);
}

int boc61_sign(double fraction) { return (int(fraction * 6.0) % 2 == 0) ? 1 : -1; }

// Phase slope of z[n] e^(-j 2 pi f n / fs) over blocks of 100 us, in Hz
double residual_frequency(const std::vector<Complex> &z, double frequency, uint64_t first) {
  const size_t block = 4000;
  std::vector<Complex> sums;
  for (size_t start = 0; start + block <= z.size(); start += block) {
    Complex sum(0.0, 0.0);
    for (size_t k = start; k < start + block; ++k) {
      const long double cycles = (long double)frequency * (long double)(first + k) / 40.0e6L;
      sum += z[k] * std::conj(expj(double(cycles - std::floor(cycles))));
    }
    sums.push_back(sum);
  }
  Complex turn(0.0, 0.0);
  for (size_t b = 1; b < sums.size(); ++b) turn += sums[b] * std::conj(sums[b - 1]);
  return std::arg(turn) / (2.0 * kPi * double(block) / 40.0e6);
}

void test_rng() {
  lnt::Rng a(42);
  lnt::Rng b(42);
  lnt::Rng c(43);
  bool same = true;
  bool differs = false;
  for (int k = 0; k < 1000; ++k) {
    const uint64_t x = a.next();
    same = same && (x == b.next());
    differs = differs || (x != c.next());
  }
  check(same, "rng.same_seed_same_stream");
  check(differs, "rng.other_seed_other_stream");

  // Moments of the uniform and Gaussian draws
  lnt::Rng rng(7);
  const int count = 1000000;
  double sum = 0.0;
  double square = 0.0;
  for (int k = 0; k < count; ++k) {
    const double u = rng.uniform();
    sum += u;
    square += u * u;
  }
  const double mean = sum / count;
  check(std::fabs(mean - 0.5) < 0.002, "rng.uniform_mean", fmt("%.5f", mean));
  check(std::fabs(square / count - mean * mean - 1.0 / 12.0) < 0.001, "rng.uniform_variance");

  double g1 = 0.0;
  double g2 = 0.0;
  double g4 = 0.0;
  int tail = 0;
  for (int k = 0; k < count; ++k) {
    const double g = rng.gaussian();
    g1 += g;
    g2 += g * g;
    g4 += g * g * g * g;
    if (std::fabs(g) > 2.0) ++tail;
  }
  const double variance = g2 / count;
  check(std::fabs(g1 / count) < 0.005, "rng.gaussian_mean", fmt("%.5f", g1 / count));
  check(std::fabs(variance - 1.0) < 0.01, "rng.gaussian_variance", fmt("%.5f", variance));
  check(std::fabs(g4 / count / (variance * variance) - 3.0) < 0.05, "rng.gaussian_kurtosis");
  check(std::fabs(double(tail) / count - 0.0455) < 0.0015, "rng.gaussian_two_sigma_tail",
        fmt("%.5f", double(tail) / count));

  bool in_range = true;
  for (int k = 0; k < 10000; ++k) in_range = in_range && rng.below(37) < 37;
  check(in_range, "rng.below_range");
}

void test_math() {
  lnt::Rng rng(11);
  double worst_trig = 0.0;
  for (int k = 0; k < 200000; ++k) {
    const double x = (rng.uniform() - 0.5) * 6.0;
    worst_trig = std::fmax(worst_trig, std::fabs(lnt::cos_cycles(x) - std::cos(2.0 * kPi * x)));
    worst_trig = std::fmax(worst_trig, std::fabs(lnt::sin_cycles(x) - std::sin(2.0 * kPi * x)));
  }
  check(worst_trig < 1e-14, "math.sin_cos_cycles", fmt("%.3g", worst_trig));
  check(lnt::cos_cycles(0.0) == 1.0 && lnt::sin_cycles(0.0) == 0.0, "math.zero_angle");
  check(lnt::sin_cycles(0.25) == 1.0 && lnt::cos_cycles(0.5) == -1.0 && lnt::sin_cycles(-0.25) == -1.0,
        "math.quarter_turns");

  double worst_log = 0.0;
  double worst_exp = 0.0;
  for (int k = 0; k < 200000; ++k) {
    const double x = std::ldexp(0.5 + rng.uniform(), int(rng.below(2000)) - 1000);
    const double log_error = std::fabs(lnt::log_portable(x) - std::log(x));
    worst_log = std::fmax(worst_log, log_error / std::fmax(1.0, std::fabs(std::log(x))));
    const double y = (rng.uniform() - 0.5) * 1000.0;
    worst_exp = std::fmax(worst_exp, std::fabs(lnt::exp_portable(y) / std::exp(y) - 1.0));
  }
  check(worst_log < 1e-15, "math.log", fmt("%.3g", worst_log));
  check(worst_exp < 1e-13, "math.exp", fmt("%.3g", worst_exp));
  check(std::fabs(lnt::db_to_ratio(30.0) - 1000.0) < 1e-9, "math.db_to_ratio");
}

void test_codes() {
  // The NH code read as a 20-bit number, first chip most significant
  uint32_t nh = 0;
  for (unsigned k = 0; k < 20; ++k) nh = (nh << 1) | lnt::kNhCode[k];
  check(nh == 0x04D4Eu, "codes.nh_sequence");

  const lnt::CodeSet a = lnt::make_codes(1);
  const lnt::CodeSet b = lnt::make_codes(1);
  const lnt::CodeSet c = lnt::make_codes(2);
  check(a.b1i.size() == 2046 && a.b1c_pilot.size() == 10230 && a.b1c_data.size() == 10230 &&
            a.secondary.size() == 1800 && a.b1i_bits.size() == 900 && a.b1c_symbols.size() == 1800,
        "codes.lengths");
  check(a.b1i == b.b1i && a.b1c_pilot == b.b1c_pilot && a.secondary == b.secondary && a.b1i_bits == b.b1i_bits,
        "codes.deterministic");
  check(a.b1i != c.b1i && a.b1c_pilot != c.b1c_pilot && a.b1c_data != c.b1c_data, "codes.seed_dependent");
  check(a.b1c_pilot != a.b1c_data, "codes.pilot_and_data_differ");

  // Balance within five sigma of a fair coin
  auto balanced = [](const lnt::Chips &chips) {
    long ones = 0;
    for (auto chip : chips) ones += chip;
    const double sigma = std::sqrt(double(chips.size())) / 2.0;
    return std::fabs(double(ones) - double(chips.size()) / 2.0) < 5.0 * sigma;
  };
  check(balanced(a.b1i) && balanced(a.b1c_pilot) && balanced(a.b1c_data) && balanced(a.secondary),
        "codes.balanced");

  // Packing: chip a at word a >> 5, bit a & 31
  lnt::Chips chips(2046, 0);
  chips[0] = 1;
  chips[31] = 1;
  chips[37] = 1;
  chips[2045] = 1;
  const auto words = lnt::pack_chips(chips);
  check(words.size() == 64, "pack.word_count");
  check(words[0] == 0x80000001u && words[1] == 0x00000020u, "pack.first_words");
  check(words[63] == 0x20000000u, "pack.last_chip");
  check(lnt::unpack_chips(lnt::pack_chips(a.b1c_pilot), 10230) == a.b1c_pilot, "pack.round_trip");
}

// Correlate the noiseless sum against replicas built here
void test_component_powers() {
  const lnt::CodeSet codes = lnt::make_codes(21);
  for (int variant = 0; variant < 2; ++variant) {
    lnt::SatelliteParams params;
    params.cn0_dbhz = 45.0;
    params.carrier_phase_cycles = variant ? 0.3 : 0.0;
    params.b1i_to_b1c_db = variant ? -3.0 : 0.0;
    params.start_tick = variant ? 2046.0 * 37.0 : 0.0;
    const lnt::Satellite satellite(params, codes, 1.0);
    const std::string tag = variant ? ".shifted" : ".plain";

    Truth truth;
    truth.start_tick = params.start_tick;
    const uint64_t count = 800000;  // 20 ms
    Complex data(0.0, 0.0);
    Complex boc11(0.0, 0.0);
    Complex boc61(0.0, 0.0);
    Complex b1i(0.0, 0.0);
    bool sum_matches = true;
    for (uint64_t n = 0; n < count; ++n) {
      const lnt::Components parts = satellite.components(n);
      const Complex x = satellite.sample(n);
      sum_matches = sum_matches && std::abs(parts.sum() - x) < 1e-15;
      const uint64_t tick = truth.tick(n);
      const uint64_t period = tick / 20460;
      const uint64_t b1c_chip = (tick / 2) % 10230;
      const int pilot = chip_sign(codes.b1c_pilot[b1c_chip]) * chip_sign(codes.secondary[period % 1800]);
      const int data_sign = chip_sign(codes.b1c_data[b1c_chip]) * chip_sign(codes.b1c_symbols[period % 1800]);
      const Complex carrier = expj(params.carrier_phase_cycles);
      data += x * std::conj(carrier) * double(data_sign * boc11_sign(tick));
      boc11 += x * std::conj(carrier) * double(pilot * boc11_sign(tick));
      boc61 += x * std::conj(carrier) * double(pilot * boc61_sign(truth.tick_fraction(n)));

      // B1I phase is the B1C phase minus 7 cycles a tick
      const long double subcarrier = 7.0L * truth.ticks(n);
      const Complex b1i_carrier = carrier * std::conj(expj(double(subcarrier - std::floor(subcarrier))));
      b1i += x * std::conj(b1i_carrier) * double(b1i_sign(codes, tick, true, true));
    }
    data /= double(count);
    boc11 /= double(count);
    boc61 /= double(count);
    b1i /= double(count);
    check(sum_matches, "synth.sum_of_components" + tag);

    const double amplitude = std::sqrt(std::pow(10.0, 4.5) * 2.0 / 40.0e6);
    const double amplitude_b1i = amplitude * std::pow(10.0, params.b1i_to_b1c_db / 20.0);
    check(std::fabs(data.real() / (amplitude * 0.5) - 1.0) < 0.03, "synth.data_amplitude" + tag,
          fmt("%.4f", data.real() / (amplitude * 0.5)));
    const double boc11_gain = boc11.imag() / (amplitude * std::sqrt(29.0 / 44.0));
    const double boc61_gain = boc61.real() / (amplitude * std::sqrt(1.0 / 11.0));
    check(std::fabs(boc11_gain - 1.0) < 0.03, "synth.pilot_boc11_amplitude" + tag, fmt("%.4f", boc11_gain));
    check(std::fabs(boc61_gain - 1.0) < 0.03, "synth.pilot_boc61_amplitude" + tag, fmt("%.4f", boc61_gain));
    check(std::fabs(b1i.real() / amplitude_b1i - 1.0) < 0.03, "synth.b1i_amplitude" + tag,
          fmt("%.4f", b1i.real() / amplitude_b1i));

    // Quadrature: the BOC(1,1) pilot sits on the imaginary axis, the rest on the real one
    check(std::fabs(data.imag()) < 0.03 * amplitude && std::fabs(boc61.imag()) < 0.03 * amplitude &&
              std::fabs(boc11.real()) < 0.03 * amplitude && std::fabs(b1i.imag()) < 0.03 * amplitude,
          "synth.quadrature" + tag);

    // Power split of B1C and the B1I to B1C ratio
    const double p_data = std::norm(data);
    const double p_boc11 = std::norm(boc11);
    const double p_boc61 = std::norm(boc61);
    const double p_b1c = p_data + p_boc11 + p_boc61;
    check(std::fabs(p_data / p_b1c - 0.25) < 0.015, "synth.split_data" + tag, fmt("%.4f", p_data / p_b1c));
    check(std::fabs(p_boc11 / p_b1c - 29.0 / 44.0) < 0.015, "synth.split_pilot_boc11" + tag,
          fmt("%.4f", p_boc11 / p_b1c));
    check(std::fabs(p_boc61 / p_b1c - 1.0 / 11.0) < 0.01, "synth.split_pilot_boc61" + tag,
          fmt("%.4f", p_boc61 / p_b1c));
    check(std::fabs(db(std::norm(b1i) / p_b1c) - params.b1i_to_b1c_db) < 0.25, "synth.b1i_to_b1c_ratio" + tag,
          fmt("%.3f dB", db(std::norm(b1i) / p_b1c)));
  }
}

std::vector<Complex> wiped(const lnt::Satellite &satellite, const Truth &truth, bool b1i, uint64_t first,
                           uint64_t count) {
  std::vector<Complex> z(count);
  for (uint64_t k = 0; k < count; ++k) {
    const uint64_t n = first + k;
    const uint64_t tick = truth.tick(n);
    int sign;
    if (b1i) {
      sign = b1i_sign(satellite.codes(), tick, true, true);
    } else {
      sign = pilot_sign(satellite.codes(), tick);
    }
    z[k] = satellite.sample(n) * double(sign);
  }
  return z;
}

// B1I at -f_sc + fD (1 - 1/110), B1C at fD, and the code rate tied to Doppler
void test_frequency_plan() {
  const lnt::CodeSet codes = lnt::make_codes(33);
  const double dopplers[] = {37000.0, -43000.0};
  for (double doppler : dopplers) {
    const std::string tag = doppler > 0 ? ".positive" : ".negative";
    lnt::SatelliteParams b1i_only;
    b1i_only.doppler_hz = doppler;
    b1i_only.b1c_data_enable = false;
    b1i_only.pilot_boc11_enable = false;
    b1i_only.pilot_boc61_enable = false;
    const lnt::Satellite b1i(b1i_only, codes);
    Truth truth;
    truth.doppler = doppler;

    const double expected_b1i = -14.322e6 + doppler * (1.0 - 1.0 / 110.0);
    const auto z = wiped(b1i, truth, true, 0, 80000);
    const double residual = residual_frequency(z, expected_b1i, 0);
    check(std::fabs(residual) < 2.0, "plan.b1i_frequency" + tag, fmt("%.2f Hz", residual));

    lnt::SatelliteParams pilot_only;
    pilot_only.doppler_hz = doppler;
    pilot_only.b1i_enable = false;
    pilot_only.b1c_data_enable = false;
    pilot_only.pilot_boc61_enable = false;
    const lnt::Satellite pilot(pilot_only, codes);
    const auto zc = wiped(pilot, truth, false, 0, 80000);
    const double residual_b1c = residual_frequency(zc, doppler, 0);
    check(std::fabs(residual_b1c) < 2.0, "plan.b1c_frequency" + tag, fmt("%.2f Hz", residual_b1c));

    // After 100 ms the code has moved fD x 0.1 / 770 ticks, about 5 ticks
    const uint64_t first = 4000000;
    const uint64_t count = 40000;
    Truth no_code_doppler;
    auto correlate = [&](const Truth &replica) {
      Complex sum(0.0, 0.0);
      for (uint64_t k = 0; k < count; ++k) {
        const uint64_t n = first + k;
        const long double cycles = (long double)expected_b1i * (long double)n / 40.0e6L;
        const int sign = b1i_sign(codes, replica.tick(n), true, true);
        sum += b1i.sample(n) * std::conj(expj(double(cycles - std::floor(cycles)))) * double(sign);
      }
      return std::abs(sum) / double(count) / b1i.amplitude_b1i();
    };
    const double aligned = correlate(truth);
    const double unaligned = correlate(no_code_doppler);
    check(aligned > 0.98, "plan.code_doppler_aligned" + tag, fmt("%.4f", aligned));
    check(unaligned < 0.1, "plan.code_doppler_needed" + tag, fmt("%.4f", unaligned));
  }

  // Doppler rate: 1 kHz + 2 kHz/s, so 1.1 kHz at 50 ms and 0.32 tick of extra code at 0.5 s
  lnt::SatelliteParams dynamic;
  dynamic.doppler_hz = 1000.0;
  dynamic.doppler_rate_hz_s = 2000.0;
  dynamic.b1i_enable = false;
  dynamic.b1c_data_enable = false;
  dynamic.pilot_boc61_enable = false;
  const lnt::Satellite moving(dynamic, codes);
  Truth truth;
  truth.doppler = 1000.0;
  truth.rate = 2000.0;
  const auto z = wiped(moving, truth, false, 1980000, 40000);
  const double residual = residual_frequency(z, 1100.0, 1980000);
  check(std::fabs(residual) < 3.0, "plan.doppler_rate_frequency", fmt("%.2f Hz", residual));
  check(std::fabs(moving.doppler(2000000) - 1100.0) < 1e-9, "plan.doppler_truth");

  Truth no_rate;
  no_rate.doppler = 1000.0;
  auto pilot_correlation = [&](const Truth &replica) {
    Complex sum(0.0, 0.0);
    for (uint64_t k = 0; k < 40000; ++k) {
      const uint64_t n = 20000000 + k;
      const uint64_t tick = replica.tick(n);
      const int sign = pilot_sign(codes, tick);
      sum += moving.sample(n) * std::conj(expj(moving.carrier_cycles_b1c(n) + 0.25)) * double(sign);
    }
    return std::abs(sum) / 40000.0 / (moving.amplitude_b1c() * std::sqrt(29.0 / 44.0));
  };
  check(pilot_correlation(truth) > 0.98, "plan.code_rate_with_dynamics", fmt("%.4f", pilot_correlation(truth)));
  check(pilot_correlation(no_rate) < 0.8, "plan.code_rate_needs_dynamics", fmt("%.4f", pilot_correlation(no_rate)));
}

// Truth readbacks against our own formulas, frame wrap and the data signs
void test_truth_and_frame() {
  const lnt::CodeSet codes = lnt::make_codes(44);
  lnt::SatelliteParams params;
  params.doppler_hz = -21000.0;
  params.doppler_rate_hz_s = 300.0;
  params.start_tick = 12345.678;
  params.carrier_phase_cycles = 0.125;
  const lnt::Satellite satellite(params, codes);
  Truth truth;
  truth.start_tick = params.start_tick;
  truth.doppler = params.doppler_hz;
  truth.rate = params.doppler_rate_hz_s;

  bool ticks_ok = true;
  bool carrier_ok = true;
  bool subcarrier_ok = true;
  bool b1i_phase_ok = true;
  const uint64_t samples[] = {0, 1, 777, 40000, 12345678, 400000000};
  for (uint64_t n : samples) {
    ticks_ok = ticks_ok && std::fabs(satellite.tick_position(n) - double(truth.ticks(n))) < 1e-6;
    const double carrier = satellite.carrier_cycles_b1c(n) - 0.125;
    carrier_ok = carrier_ok && std::fabs(carrier - double(truth.doppler_cycles(n))) < 1e-6;
    const double difference = satellite.carrier_cycles_b1c(n) - satellite.carrier_cycles_b1i(n);
    const double subcarrier = difference - 7.0 * double(truth.ticks(n));
    subcarrier_ok = subcarrier_ok && std::fabs(subcarrier - std::round(subcarrier)) < 1e-5;

    // The B1I component's own phase, with the chip signs taken off
    const lnt::Components parts = satellite.components(n);
    const Complex unit = parts.b1i * double(b1i_sign(codes, truth.tick(n), true, true)) / satellite.amplitude_b1i();
    const double error = std::arg(unit * std::conj(expj(satellite.carrier_cycles_b1i(n)))) / (2.0 * kPi);
    b1i_phase_ok = b1i_phase_ok && std::fabs(error) < 1e-6;
  }
  check(ticks_ok, "truth.tick_position");
  check(carrier_ok, "truth.b1c_carrier");
  check(subcarrier_ok, "truth.subcarrier_is_7_cycles_a_tick");
  check(b1i_phase_ok, "truth.b1i_phase_matches_signal");

  // NH chip 5 is a one and chip 4 a zero
  auto b1i_ratio = [&](double start_tick, bool nh, bool bits) {
    lnt::SatelliteParams with = lnt::SatelliteParams();
    with.start_tick = start_tick;
    lnt::SatelliteParams without = with;
    without.nh_enable = !nh;
    without.b1i_data_enable = !bits;
    const Complex a = lnt::Satellite(with, codes).components(0).b1i;
    const Complex b = lnt::Satellite(without, codes).components(0).b1i;
    return std::real(a / b);
  };
  check(std::fabs(b1i_ratio(2046.0 * 25 + 0.5, true, false) + 1.0) < 1e-12, "frame.nh_chip_5");
  check(std::fabs(b1i_ratio(2046.0 * 24 + 0.5, true, false) - 1.0) < 1e-12, "frame.nh_chip_4");
  const double bit_ratio = b1i_ratio(2046.0 * 45 + 0.5, false, true);
  check(std::fabs(bit_ratio - chip_sign(codes.b1i_bits[2])) < 1e-12, "frame.b1i_bit_index");

  // Secondary chip 1799 just before the frame ends, chip 0 after the wrap
  auto pilot_ratio = [&](double start_tick, uint64_t n) {
    lnt::SatelliteParams with;
    with.start_tick = start_tick;
    lnt::SatelliteParams without = with;
    without.secondary_enable = false;
    return std::real(lnt::Satellite(with, codes).components(n).pilot_boc11 /
                     lnt::Satellite(without, codes).components(n).pilot_boc11);
  };
  const double frame = 2046.0 * 18000.0;
  check(std::fabs(pilot_ratio(frame - 1.5, 0) - chip_sign(codes.secondary[1799])) < 1e-12, "frame.secondary_last_chip");
  check(std::fabs(pilot_ratio(frame - 1.5, 40) - chip_sign(codes.secondary[0])) < 1e-12, "frame.secondary_after_wrap");
  lnt::SatelliteParams late;
  late.start_tick = frame - 1.5;
  const lnt::Satellite wrapping(late, codes);
  check(wrapping.tick_position(0) > frame - 2.0 && wrapping.tick_position(40) < 1.0, "frame.tick_wraps",
        fmt("%.4f", wrapping.tick_position(40)));
}

// C/N0 of the synthesized noise and signal, and the noise itself
void test_noise_and_cn0() {
  lnt::Synthesizer noise_only(99, 1.0);
  lnt::Synthesizer twin(99, 1.0);
  lnt::Synthesizer other(100, 1.0);
  const int count = 1000000;
  double si = 0.0;
  double sq = 0.0;
  double sii = 0.0;
  double sqq = 0.0;
  double siq = 0.0;
  double lag = 0.0;
  bool same = true;
  bool differs = false;
  Complex previous(0.0, 0.0);
  for (int k = 0; k < count; ++k) {
    const Complex x = noise_only.next();
    same = same && (x == twin.next());
    differs = differs || (x != other.next());
    si += x.real();
    sq += x.imag();
    sii += x.real() * x.real();
    sqq += x.imag() * x.imag();
    siq += x.real() * x.imag();
    lag += (x * std::conj(previous)).real();
    previous = x;
  }
  check(same, "noise.deterministic");
  check(differs, "noise.seed_dependent");
  check(std::fabs(si / count) < 0.005 && std::fabs(sq / count) < 0.005, "noise.zero_mean");
  check(std::fabs(sii / count - 1.0) < 0.01 && std::fabs(sqq / count - 1.0) < 0.01, "noise.variance",
        fmt("%.4f %.4f", sii / count, sqq / count));
  check(std::fabs(siq / count) < 0.005, "noise.i_q_uncorrelated");
  check(std::fabs(lag / count / 2.0) < 0.005, "noise.white");

  // Coherent amplitude over 100 ms against the noise floor; 1 sigma is
  // about 0.06 dB at 50 dB-Hz and 0.2 dB at 40 dB-Hz
  const lnt::CodeSet codes = lnt::make_codes(55);
  const double settings[] = {50.0, 40.0};
  const double tolerances[] = {0.25, 0.6};
  for (int s = 0; s < 2; ++s) {
    lnt::Synthesizer synth(1234 + s, 1.0);
    lnt::SatelliteParams params;
    params.cn0_dbhz = settings[s];
    synth.add(params, codes);
    Truth truth;
    const uint64_t samples = 4000000;
    Complex b1i(0.0, 0.0);
    Complex pilot(0.0, 0.0);
    double power = 0.0;
    for (uint64_t n = 0; n < samples; ++n) {
      const Complex x = synth.next();
      power += std::norm(x);
      const uint64_t tick = truth.tick(n);
      const long double subcarrier = 7.0L * truth.ticks(n);
      b1i += x * expj(double(subcarrier - std::floor(subcarrier))) * double(b1i_sign(codes, tick, true, true));
      const int sign = pilot_sign(codes, tick);
      pilot += x * Complex(0.0, -1.0) * double(sign);
    }
    const double signal_b1i = std::norm(b1i / double(samples));
    const double signal_pilot = std::norm(pilot / double(samples));
    const double n0 = (power / double(samples) - signal_b1i - signal_pilot / (29.0 / 44.0)) / 40.0e6;
    const double cn0_b1i = db(signal_b1i / n0);
    const double cn0_pilot = db(signal_pilot / n0);
    const std::string tag = s ? ".40dBHz" : ".50dBHz";
    check(std::fabs(cn0_b1i - settings[s]) < tolerances[s], "cn0.b1i" + tag, fmt("%.3f dB-Hz", cn0_b1i));
    check(std::fabs(cn0_pilot - (settings[s] + db(29.0 / 44.0))) < tolerances[s], "cn0.pilot_boc11" + tag,
          fmt("%.3f dB-Hz", cn0_pilot));
  }
}

void test_quantizer() {
  using lnt::Quantizer;

  // Two's complement, 3 bits, level step 32
  check(Quantizer::code_of(40.0, 3, false) == 0x1, "quant.twos3_40");
  check(Quantizer::code_of(-100.0, 3, false) == 0x5, "quant.twos3_minus100");
  check(Quantizer::code_of(200.0, 3, false) == 0x3, "quant.twos3_clip_high");
  check(Quantizer::code_of(-200.0, 3, false) == 0x4, "quant.twos3_clip_low");
  check(Quantizer::code_of(-123.4, 8, false) == 0x85, "quant.twos8_minus123");
  check(Quantizer::code_of(127.6, 8, false) == 0x7F, "quant.twos8_clip");

  // Sign-magnitude, 3 bits, levels 16, 48, 80, 112
  check(Quantizer::code_of(40.0, 3, true) == 0x1, "quant.sm3_40");
  check(Quantizer::code_of(-10.0, 3, true) == 0x4, "quant.sm3_minus10");
  check(Quantizer::code_of(-70.0, 3, true) == 0x6, "quant.sm3_minus70");
  check(Quantizer::code_of(500.0, 3, true) == 0x3, "quant.sm3_clip");
  check(Quantizer::code_of(-5.4, 8, true) == 0x85, "quant.sm8_minus5");
  check(Quantizer::code_of(200.0, 8, true) == 0x7F, "quant.sm8_clip");

  // Every code is the nearest level the converter can produce
  bool nearest = true;
  for (unsigned bits = 2; bits <= 8; ++bits) {
    for (int sign_mag = 0; sign_mag < 2; ++sign_mag) {
      for (double x = -140.0; x <= 140.0; x += 0.37) {
        const int v = lnt::SmpIn::convert(Quantizer::code_of(x, bits, sign_mag), bits, sign_mag);
        double best = 1e9;
        for (unsigned code = 0; code < (1u << bits); ++code) {
          best = std::fmin(best, std::fabs(lnt::SmpIn::convert(uint8_t(code), bits, sign_mag) - x));
        }
        if (std::fabs(v - x) > best + 1e-9) nearest = false;
      }
    }
  }
  check(nearest, "quant.nearest_level");

  // Upper bits
  lnt::QuantizerConfig config;
  config.bits = 3;
  config.upper = lnt::UpperBits::kSignExtend;
  Quantizer extend(config);
  const lnt::RawSample raw = extend.quantize(Complex(-100.0, 40.0), 0);
  check(raw.i == 0xFD && raw.q == 0x01, "quant.sign_extend");
  config.upper = lnt::UpperBits::kRandom;
  Quantizer noisy(config);
  bool low_kept = true;
  bool upper_used = false;
  for (int k = 0; k < 100; ++k) {
    const lnt::RawSample r = noisy.quantize(Complex(-100.0, 40.0), k);
    low_kept = low_kept && (r.i & 7) == 0x5 && (r.q & 7) == 0x1;
    upper_used = upper_used || (r.i & 0xF8) != 0;
  }
  check(low_kept && upper_used, "quant.random_upper_bits");

  // Gain and DC offset
  lnt::QuantizerConfig scaled;
  scaled.gain = 10.0;
  scaled.dc_i = 20.0;
  scaled.dc_q = -7.0;
  Quantizer gain(scaled);
  const lnt::RawSample g = gain.quantize(Complex(3.0, 1.0), 0);
  check(g.i == 50 && g.q == 3, "quant.gain_and_offset");

  // Bursts of 5 samples every 50, twice, from sample 100
  lnt::QuantizerConfig pulsed;
  lnt::PulseBurst burst;
  burst.start = 100;
  burst.length = 5;
  burst.period = 50;
  burst.count = 2;
  burst.amplitude = 300.0;
  burst.phase_cycles = 0.5;
  pulsed.bursts.push_back(burst);
  Quantizer pulses(pulsed);
  check(!pulses.in_burst(99) && pulses.in_burst(100) && pulses.in_burst(104) && !pulses.in_burst(105) &&
            pulses.in_burst(150) && pulses.in_burst(154) && !pulses.in_burst(200),
        "quant.burst_timing");
  const lnt::RawSample hit = pulses.quantize(Complex(0.0, 0.0), 102);
  const lnt::RawSample miss = pulses.quantize(Complex(0.0, 0.0), 106);
  check(hit.i == 0x80 && miss.i == 0x00, "quant.burst_saturates");
}

uint32_t cfg_value(unsigned bits, bool sign_mag, bool dc, bool blank, unsigned shift) {
  return bits | (sign_mag ? LNT_SMP_CFG_SIGN_MAG : 0) | (dc ? LNT_SMP_CFG_DC_EN : 0) |
         (blank ? LNT_SMP_CFG_BLANK_EN : 0) | (shift << LNT_SMP_CFG_DC_SHIFT_SHIFT);
}

void test_conversion() {
  using lnt::SmpIn;
  check(SmpIn::convert(0x85, 8, false) == -123, "conv.twos8_0x85");
  check(SmpIn::convert(0x03, 3, false) == 96, "conv.twos3_011");
  check(SmpIn::convert(0x04, 3, false) == -128, "conv.twos3_100");
  check(SmpIn::convert(0xFC, 3, false) == -128, "conv.twos3_upper_ignored");
  check(SmpIn::convert(0x01, 2, false) == 64, "conv.twos2_01");
  check(SmpIn::convert(0x02, 2, false) == -128, "conv.twos2_10");
  check(SmpIn::convert(0x0F, 5, false) == 120, "conv.twos5_01111");
  check(SmpIn::convert(0x03, 3, true) == 112, "conv.sm3_011");
  check(SmpIn::convert(0x06, 3, true) == -80, "conv.sm3_110");
  check(SmpIn::convert(0x07, 3, true) == -112, "conv.sm3_111");
  check(SmpIn::convert(0x02, 2, true) == -32, "conv.sm2_10");
  check(SmpIn::convert(0x01, 2, true) == 96, "conv.sm2_01");
  check(SmpIn::convert(0x0F, 4, true) == -120, "conv.sm4_1111");
  check(SmpIn::convert(0xF0, 4, true) == 8, "conv.sm4_upper_ignored");
  check(SmpIn::convert(0x85, 8, true) == -5, "conv.sm8_0x85");
  check(SmpIn::convert(0x80, 8, true) == 0, "conv.sm8_minus_zero");
  check(SmpIn::convert(0x7F, 8, true) == 127, "conv.sm8_0x7f");

  check(SmpIn::hist_bin(-128) == 15 && SmpIn::hist_bin(127) == 15 && SmpIn::hist_bin(120) == 15, "hist.bin_top");
  check(SmpIn::hist_bin(119) == 14 && SmpIn::hist_bin(8) == 1 && SmpIn::hist_bin(-9) == 1, "hist.bin_middle");
  check(SmpIn::hist_bin(7) == 0 && SmpIn::hist_bin(0) == 0 && SmpIn::hist_bin(-7) == 0, "hist.bin_zero");

  // The configured format is used from the next sample on
  SmpIn smp;
  check(smp.write(LNT_SMP_CFG, cfg_value(3, false, false, false, 12)), "conv.cfg_write");
  lnt::SmpOut out = smp.step(0x03, 0x04);
  check(out.i == 96 && out.q == -128, "conv.step_twos3");
  check(smp.write(LNT_SMP_CFG, cfg_value(3, true, false, false, 12)), "conv.cfg_write_sm");
  out = smp.step(0x03, 0x06);
  check(out.i == 112 && out.q == -80, "conv.step_sm3");
}

void test_registers() {
  lnt::SmpIn smp;
  uint32_t value = 0;
  const lnt::SmpResetValues resets;
  check(smp.read(LNT_SMP_CFG, value) && value == resets.cfg, "regs.cfg_reset");
  check(smp.read(LNT_SMP_BLANK, value) && value == resets.blank, "regs.blank_reset");
  check(smp.read(LNT_SMP_HIST_CFG, value) && value == resets.hist_cfg, "regs.hist_cfg_reset");

  // Refused values leave the register alone
  const uint32_t before = smp.cfg();
  check(!smp.write(LNT_SMP_CFG, cfg_value(1, false, false, false, 12)), "regs.bits_1_refused");
  check(!smp.write(LNT_SMP_CFG, cfg_value(9, false, false, false, 12)), "regs.bits_9_refused");
  check(!smp.write(LNT_SMP_CFG, cfg_value(0, false, false, false, 12)), "regs.bits_0_refused");
  check(!smp.write(LNT_SMP_CFG, cfg_value(8, false, true, false, 3)), "regs.shift_3_refused");
  check(!smp.write(LNT_SMP_CFG, cfg_value(8, false, true, false, 21)), "regs.shift_21_refused");
  check(smp.cfg() == before, "regs.refused_no_effect");
  check(!smp.write(LNT_SMP_HIST_CFG, 3u | LNT_SMP_HIST_EN), "regs.window_3_refused");
  check(!smp.write(LNT_SMP_HIST_CFG, 25u | LNT_SMP_HIST_EN), "regs.window_25_refused");
  check(smp.write(LNT_SMP_HIST_CFG, 24u) && smp.write(LNT_SMP_HIST_CFG, 4u), "regs.window_limits_taken");
  check(smp.write(LNT_SMP_CFG, cfg_value(2, false, false, false, 4)) &&
            smp.write(LNT_SMP_CFG, cfg_value(8, false, false, false, 20)),
        "regs.cfg_limits_taken");
  check(!smp.write(LNT_SMP_HIST_SEQ, 1) && !smp.write(LNT_SMP_DC_EST, 1) && !smp.write(LNT_SMP_HIST_BIN(3), 1),
        "regs.read_only_refused");

  // Unused bits are dropped
  const bool cfg_taken = smp.write(LNT_SMP_CFG, 0xFFFFE0F8u | (20u << 8)) && smp.read(LNT_SMP_CFG, value);
  check(cfg_taken && value == 0x1478u, "regs.cfg_unused_bits", hex(value));
  check(smp.write(LNT_SMP_BLANK, 0xFFFFFFFFu) && smp.read(LNT_SMP_BLANK, value) && value == 0xFFFF00FFu,
        "regs.blank_unused_bits");
  check(smp.write(LNT_SMP_HIST_CFG, 0xFFFFFFE0u | 10u) && smp.read(LNT_SMP_HIST_CFG, value) && value == 0x10Au,
        "regs.hist_unused_bits");

  // Index, with the high half latched by the low read
  smp.reset();
  bool indices = true;
  for (uint64_t k = 0; k < 5; ++k) indices = indices && smp.step(0, 0, k == 2, k == 3).index == k;
  check(indices, "regs.index_per_sample");
  uint32_t low = 0;
  uint32_t high = 1;
  check(smp.read(LNT_SMP_INDEX_LO, low) && smp.read(LNT_SMP_INDEX_HI, high) && low == 5 && high == 0,
        "regs.index_read");
  smp.reset();
  const lnt::SmpOut flagged = smp.step(1, 1, true, false);
  const lnt::SmpOut gapped = smp.step(1, 1, false, true);
  check(flagged.epoch && !flagged.gap && gapped.gap && !gapped.epoch && smp.gap_count() == 1, "regs.flags_pass");
}

void test_dc_removal() {
  // k = 4 by hand: e = (A + 8) >>> 4, y = v - e, A += v - e
  lnt::SmpIn smp;
  smp.write(LNT_SMP_CFG, cfg_value(8, false, true, false, 4));
  const int expected_y[] = {10, 9, 9, 8};
  const int expected_a[] = {10, 19, 28, 36};
  const int expected_y_neg[] = {-10, -9, -9, -8};
  const int expected_a_neg[] = {-10, -19, -28, -36};
  bool steps = true;
  for (int k = 0; k < 4; ++k) {
    const lnt::SmpOut out = smp.step(10, uint8_t(-10));
    steps = steps && out.i == expected_y[k] && smp.accumulator_i() == expected_a[k];
    steps = steps && out.q == expected_y_neg[k] && smp.accumulator_q() == expected_a_neg[k];
  }
  check(steps, "dc.hand_steps_k4");
  uint32_t value = 0;
  const bool dc_read = smp.read(LNT_SMP_DC_EST, value);
  check(dc_read && value == 0xFFFE0002u, "dc.estimate_register", hex(value));

  // Constant offsets converge and the output settles at zero
  smp.write(LNT_SMP_CFG, cfg_value(8, false, false, false, 6));
  check(smp.accumulator_i() == 0 && smp.dc_est() == 0, "dc.disable_clears");
  smp.write(LNT_SMP_CFG, cfg_value(8, false, true, false, 6));
  lnt::SmpOut out{};
  for (int k = 0; k < 5000; ++k) out = smp.step(20, uint8_t(-13));
  check(out.i == 0 && out.q == 0, "dc.output_settles");
  check(smp.dc_est() == 0xFFF30014u, "dc.converged_estimate", hex(smp.dc_est()));

  // Noisy input around 9.3 levels with k = 10
  lnt::QuantizerConfig config;
  config.dc_i = 9.3;
  config.dc_q = -4.6;
  config.gain = 10.0;
  lnt::Quantizer quantizer(config);
  lnt::Rng rng(3);
  lnt::SmpIn noisy;
  noisy.write(LNT_SMP_CFG, cfg_value(8, false, true, false, 10));
  double sum_i = 0.0;
  double sum_q = 0.0;
  for (int k = 0; k < 60000; ++k) {
    const lnt::RawSample raw = quantizer.quantize(Complex(rng.gaussian(), rng.gaussian()), k);
    noisy.step(raw.i, raw.q);
    if (k >= 40000) {
      sum_i += noisy.dc_estimate_i();
      sum_q += noisy.dc_estimate_q();
    }
  }
  check(std::fabs(sum_i / 20000.0 - 9.3) < 0.6 && std::fabs(sum_q / 20000.0 + 4.6) < 0.6, "dc.noisy_convergence",
        fmt("%.3f %.3f", sum_i / 20000.0, sum_q / 20000.0));
}

void test_blanking() {
  lnt::SmpIn smp;
  smp.write(LNT_SMP_CFG, cfg_value(8, false, false, true, 12));
  smp.write(LNT_SMP_BLANK, 100u | (3u << LNT_SMP_BLANK_HOLD_SHIFT));

  // Over the threshold starts a hold of 3; exactly at the threshold passes
  const int in_i[] = {50, 120, 10, 10, 10, 10, 100, -101, 5, 0, 0, 0, 0, 0};
  const int in_q[] = {0, 0, 0, 0, 0, 0, -100, 0, 0, 0, 0, 0, 101, 0};
  const bool expected[] = {false, true, true, true, true, false, false, true, true, true, true, false, true, true};
  bool flags = true;
  bool zeroed = true;
  int count = 0;
  for (int k = 0; k < 14; ++k) {
    const lnt::SmpOut out = smp.step(uint8_t(in_i[k]), uint8_t(in_q[k]));
    flags = flags && out.blank == expected[k];
    if (out.blank) {
      zeroed = zeroed && out.i == 0 && out.q == 0;
      ++count;
    } else {
      zeroed = zeroed && out.i == in_i[k] && out.q == in_q[k];
    }
  }
  check(flags, "blank.hold_sequence");
  check(zeroed, "blank.zero_output");
  check(smp.blanked_count() == uint64_t(count) && count == 10, "blank.counter");
  check(smp.hold_count() == 2, "blank.hold_remaining");

  // Clearing BLANK_EN drops the hold
  smp.write(LNT_SMP_CFG, cfg_value(8, false, false, false, 12));
  smp.step(0, 0);
  smp.write(LNT_SMP_CFG, cfg_value(8, false, false, true, 12));
  check(!smp.step(0, 0).blank && smp.hold_count() == 0, "blank.disable_clears_hold");

  // The DC accumulator skips blanked samples
  lnt::SmpIn both;
  both.write(LNT_SMP_CFG, cfg_value(8, false, true, true, 4));
  both.write(LNT_SMP_BLANK, 60u);
  both.step(10, 0);
  const int32_t held = both.accumulator_i();
  const lnt::SmpOut pulse = both.step(90, 0);
  check(pulse.blank && both.accumulator_i() == held && held == 10, "blank.dc_holds");
  const lnt::SmpOut after = both.step(10, 0);
  check(!after.blank && after.i == 9 && both.accumulator_i() == 19, "blank.dc_resumes");

  // Pulse bursts from the quantizer blank the samples they hit
  lnt::QuantizerConfig config;
  lnt::PulseBurst burst;
  burst.start = 1000;
  burst.length = 20;
  burst.period = 3000;
  burst.count = 3;
  burst.amplitude = 110.0;
  config.bursts.push_back(burst);
  lnt::Quantizer quantizer(config);
  lnt::Rng rng(9);
  lnt::SmpIn pulsed;
  pulsed.write(LNT_SMP_CFG, cfg_value(8, false, false, true, 12));
  pulsed.write(LNT_SMP_BLANK, 80u | (50u << LNT_SMP_BLANK_HOLD_SHIFT));
  bool matches = true;
  for (uint64_t n = 0; n < 10000; ++n) {
    const lnt::RawSample raw = quantizer.quantize(Complex(rng.gaussian(), rng.gaussian()) * 3.0, n);
    const lnt::SmpOut out = pulsed.step(raw.i, raw.q);
    bool expected_blank = false;
    for (uint64_t b = 0; b < 3; ++b) {
      const uint64_t start = 1000 + 3000 * b;
      expected_blank = expected_blank || (n >= start && n < start + 20 + 50);
    }
    matches = matches && out.blank == expected_blank;
  }
  check(matches, "blank.bursts_and_hold");
  check(pulsed.blanked_count() == 3 * 70, "blank.burst_count");
}

void test_histogram() {
  lnt::SmpIn smp;
  smp.write(LNT_SMP_HIST_CFG, 4u | LNT_SMP_HIST_EN);
  bool quiet = true;
  for (int k = 0; k < 16; ++k) {
    const uint8_t q = k < 8 ? uint8_t(-128) : uint8_t(16);
    smp.step(0, q);
    if (k < 15) quiet = quiet && !smp.hist_ready_event();
  }
  check(quiet && smp.hist_ready_event(), "hist.event_at_window_end");
  uint32_t value = 0;
  bool bank = true;
  for (unsigned b = 0; b < 16; ++b) {
    const uint32_t want = b == 0 ? 16 : (b == 15 ? 8 : (b == 2 ? 8 : 0));
    bank = bank && smp.read(LNT_SMP_HIST_BIN(b), value) && value == want;
  }
  check(bank, "hist.bank_counts");
  check(smp.read(LNT_SMP_HIST_SEQ, value) && value == 1, "hist.seq_first");

  // A write to HIST_CFG restarts the window
  for (int k = 0; k < 5; ++k) smp.step(0, 0);
  smp.write(LNT_SMP_HIST_CFG, 4u | LNT_SMP_HIST_EN);
  bool none = true;
  for (int k = 0; k < 16; ++k) {
    smp.step(40, uint8_t(-41));
    if (k < 15) none = none && !smp.hist_ready_event();
  }
  check(none && smp.hist_ready_event() && smp.hist_seq() == 2, "hist.restart");
  check(smp.hist_bank()[5] == 32 && smp.hist_bank()[0] == 0, "hist.restart_counts");

  // Disabled: nothing counts
  smp.write(LNT_SMP_HIST_CFG, 4u);
  for (int k = 0; k < 40; ++k) smp.step(0, 0);
  check(smp.hist_seq() == 2 && smp.hist_counts()[0] == 0, "hist.disabled");

  // 2^10 samples of noise: every window adds up to two counts a sample
  smp.write(LNT_SMP_HIST_CFG, 10u | LNT_SMP_HIST_EN);
  lnt::Rng rng(5);
  for (int k = 0; k < 3 * 1024; ++k) smp.step(uint8_t(rng.next()), uint8_t(rng.next()));
  uint64_t total = 0;
  for (auto count : smp.hist_bank()) total += count;
  check(smp.hist_seq() == 5 && total == 2048, "hist.window_total");
}

// Synthesizer, 4-bit quantizer and the sample path together
void test_chain() {
  const lnt::CodeSet codes = lnt::make_codes(77);
  lnt::Synthesizer synth(4242, 1.0);
  lnt::SatelliteParams params;
  params.cn0_dbhz = 50.0;
  synth.add(params, codes);
  lnt::QuantizerConfig config;
  config.bits = 4;
  config.sign_mag = true;
  config.gain = 32.0;
  config.dc_i = 5.0;
  config.dc_q = -3.0;
  lnt::Quantizer quantizer(config);
  lnt::SmpIn smp;
  smp.write(LNT_SMP_CFG, cfg_value(4, true, true, false, 12));

  Truth truth;
  const uint64_t warmup = 200000;
  const uint64_t samples = 800000;
  Complex pilot(0.0, 0.0);
  double power = 0.0;
  for (uint64_t n = 0; n < warmup + samples; ++n) {
    const lnt::RawSample raw = quantizer.quantize(synth.next(), n);
    const lnt::SmpOut out = smp.step(raw.i, raw.q);
    if (n < warmup) continue;
    const Complex y(out.i, out.q);
    power += std::norm(y);
    const uint64_t tick = truth.tick(n);
    const int sign = pilot_sign(codes, tick);
    pilot += y * Complex(0.0, -1.0) * double(sign);
  }
  const double signal = std::norm(pilot / double(samples));
  const double n0 = power / double(samples) / 40.0e6;
  const double cn0 = db(signal / n0) - db(29.0 / 44.0);
  check(cn0 < 50.4 && cn0 > 49.2, "chain.cn0_after_4_bits", fmt("%.3f dB-Hz", cn0));
}

}  // namespace

int main(int argc, char **argv) {
  verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_rng();
  test_math();
  test_codes();
  test_component_powers();
  test_frequency_plan();
  test_truth_and_frame();
  test_noise_and_cn0();
  test_quantizer();
  test_conversion();
  test_registers();
  test_dc_removal();
  test_blanking();
  test_histogram();
  test_chain();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
