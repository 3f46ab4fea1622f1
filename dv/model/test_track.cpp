// Self-test of the correlator path model
#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "lnt_model.h"
#include "lnt_regs.h"
#include "lnt_track.h"

using Complex = std::complex<double>;
using lnt::Access;
using lnt::Track;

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

std::string fmt(const char *format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

constexpr double kPi = 3.14159265358979323846;
constexpr double kTwo32 = 4294967296.0;
constexpr double kFs = 40.0e6;
constexpr uint64_t kTickUnits = uint64_t(1) << 32;
constexpr uint64_t kHalfUnits = 1023 * kTickUnits;
constexpr uint64_t kEpochUnits = 2046 * kTickUnits;
constexpr unsigned kFrame = 18000;

// Carrier table, typed by hand from its printed form
constexpr int kCos[32] = {3,  2,  3,  3,  3,  1,  1,  0,  0,  -1, -1, -3, -3, -3, -2, -3,
                          -3, -2, -3, -3, -3, -1, -1, 0,  0,  1,  1,  3,  3,  3,  2,  3};
constexpr int kSin[32] = {0, 1,  1,  3,  3,  3,  2,  3,  3,  2,  3,  3,  3,  1,  1,  0,
                          0, -1, -1, -3, -3, -3, -2, -3, -3, -2, -3, -3, -3, -1, -1, 0};

// Carrier dither: D * 2^kDitherShift is added to the phase, and so is the
// phase correction of phase bits 29:24 in units of 2^19
constexpr unsigned kDitherShift = 12;
constexpr int kCorrection[64] = {-1, 0,  1,  3,  6,  8,  12, 13, 8,  1,  -5, -9, -11, -11, -8, -2,
                                 -1, -5, -7, -9, -10, -9, -6, -3, 2,  6,  9,  10, 9,   8,   5,  1,
                                 2,  8,  11, 11, 9,  5,  0,  -8, -13, -12, -8, -6, -3, -1, 0,  1,
                                 -1, -5, -7, -9, -10, -9, -6, -3, 2,  6,  9,  10, 9,   8,   5,  1};

unsigned carrier_index(uint32_t phase, uint32_t dither_offset, bool corrected) {
  const int correction = corrected ? kCorrection[(phase >> 24) & 63u] : 0;
  return uint32_t(phase + dither_offset + uint32_t(correction * (1 << 19))) >> 27;
}

// B1I NH code chips, from the BDS B1I signal definition
constexpr int kNh[20] = {0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0};

// Power shares of the components, from the B1C signal definition
constexpr double kPilotShare = 29.0 / 44.0;
constexpr double kDataShare = 1.0 / 4.0;
constexpr double kBoc6Share = 1.0 / 11.0;

Complex expj(double cycles) {
  const double wrapped = cycles - std::floor(cycles);
  return {std::cos(2.0 * kPi * wrapped), std::sin(2.0 * kPi * wrapped)};
}

double cycles_between(Complex measured, Complex expected) { return std::arg(measured / expected) / (2.0 * kPi); }

Complex to_complex(const lnt::Integration &intg, unsigned k) { return {double(intg.re[k]), double(intg.im[k])}; }

// Mean wipe-off of a swept phase. Each table entry covers 1/32 cycle centred on
// its angle, and the dither adds D * 2^kDitherShift to the phase, which rotates
// the result back by half the dither span on average. The correction moves the
// entry edges a little, so the mean is summed over 2^16 phases, each with the
// share of the dither values that lands on each entry.
Complex wipe_gain() {
  constexpr uint64_t kDitherValues = 65535;
  Complex sum(0.0, 0.0);
  for (uint32_t p = 0; p < 65536; ++p) {
    const uint32_t phase = p << 16;
    const uint32_t corrected = phase + uint32_t(kCorrection[(phase >> 24) & 63u] * (1 << 19));
    // D from 1 to 65535 covers the offsets from 2^12 to 2^28 - 2^12
    const uint64_t low = uint64_t(corrected) + (uint64_t(1) << kDitherShift);
    const uint64_t high = uint64_t(corrected) + (kDitherValues << kDitherShift);
    for (uint64_t edge = low >> 27; edge <= high >> 27; ++edge) {
      const uint64_t from = std::max(low, edge << 27);
      const uint64_t to = std::min(high, ((edge + 1) << 27) - 1);
      const uint64_t count = ((to - from) >> kDitherShift) + 1;
      const unsigned k = unsigned(edge & 31u);
      sum += Complex(kCos[k], -kSin[k]) * (double(count) / double(kDitherValues)) * expj(double(phase) / kTwo32);
    }
  }
  return sum / 65536.0;
}

// Truth of a satellite at constant Doppler

long double ticks_at(const lnt::SatelliteParams &params, uint64_t n) {
  return (long double)params.start_tick + (long double)n * 1023.0L / 20000.0L +
         (long double)params.doppler_hz * (long double)n / (40.0e6L * 770.0L);
}

double start_tick_for(double target_ticks, uint64_t s0, double doppler) {
  const double frame = 2046.0 * kFrame;
  double start = target_ticks - double(s0) * 1023.0 / 20000.0 - doppler * double(s0) / (kFs * 770.0);
  start -= std::floor(start / frame) * frame;
  return start;
}

uint32_t code_word(double doppler) {
  return uint32_t(std::llround(kTwo32 * (1023.0 / 20000.0 + doppler / (kFs * 770.0))));
}

uint32_t carrier_word(double hz) { return uint32_t(int32_t(std::llround(hz / kFs * kTwo32))); }

double b1i_frequency(double doppler) { return doppler * (1.0 - 7.0 / 770.0) - 14.0 * 1.023e6; }

uint32_t phase_word(double cycles) {
  const double wrapped = cycles - std::floor(cycles);
  return uint32_t(uint64_t(std::floor(wrapped * kTwo32)) & 0xFFFFFFFFu);
}

struct Start {
  lnt::Staging staging;
  uint64_t t0 = 0;  // position of the start sample in 2^-32 ticks
  unsigned length = 0;
};

Start truth_start(const lnt::Satellite &sat, uint64_t s0, unsigned mode, double code_offset = 0.0,
                  double b1c_offset_hz = 0.0, double b1i_offset_hz = 0.0) {
  const auto &params = sat.params();
  const long double frame = 2046.0L * kFrame;
  long double position = ticks_at(params, s0) + code_offset;
  position -= floorl(position / frame) * frame;
  const uint64_t whole = uint64_t(floorl(position));
  const uint64_t fraction = uint64_t(floorl((position - (long double)whole) * 4294967296.0L)) & 0xFFFFFFFFu;

  Start start;
  start.length = mode == lnt::kModeB1iLegacy ? 2046 : 20460;
  start.staging.code_tick = uint32_t(whole % start.length);
  start.staging.code_frac = uint32_t(fraction);
  start.staging.epoch = uint32_t((whole / 2046) % kFrame);
  start.staging.code_freq = code_word(params.doppler_hz);
  start.staging.b1c_freq = carrier_word(params.doppler_hz + b1c_offset_hz);
  start.staging.b1i_freq = carrier_word(b1i_frequency(params.doppler_hz) + b1i_offset_hz);
  start.staging.b1c_phase = phase_word(sat.carrier_cycles_b1c(s0) + 0.25);
  start.staging.b1i_phase = phase_word(sat.carrier_cycles_b1i(s0));
  start.staging.start = s0;
  start.t0 = uint64_t(start.staging.code_tick) * kTickUnits + fraction;
  return start;
}

// Sample whose update brings the position from t0 to b or past it
uint64_t crossing(uint64_t s0, uint64_t t0, uint64_t word, uint64_t b) { return s0 - 1 + (b - t0 + word - 1) / word; }

uint64_t epoch_boundary(uint64_t t0, unsigned j) { return (t0 / kEpochUnits + j) * kEpochUnits; }

uint64_t epoch_crossing(const Start &start, unsigned j) {
  return crossing(start.staging.start, start.t0, start.staging.code_freq, epoch_boundary(start.t0, j));
}

// Samples from the synthesizer through the quantizer and the sample path
class Harness {
 public:
  Harness(const lnt::SatelliteParams &params, uint64_t code_seed, bool noise, double gain = 0.0)
      : codes(lnt::make_codes(code_seed)), synth_(7 + code_seed, 1.0) {
    synth_.add(params, codes);
    synth_.set_noise_enable(noise);
    lnt::QuantizerConfig config;
    config.bits = 8;
    config.gain = gain > 0.0 ? gain : 40.0 / sat().amplitude_b1c();
    quantizer_ = std::make_unique<lnt::Quantizer>(config);
    track.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
    track.load_code(1, 0, codes.b1i);
    track.load_code(2, 64, codes.b1c_pilot);
    track.load_code(3, 384, codes.b1c_data);
    track.load_secondary(1, 0, codes.secondary);
  }

  const lnt::Satellite &sat() const { return synth_.satellites()[0]; }
  double gain() const { return quantizer_->config().gain; }
  uint64_t index() const { return synth_.index(); }

  void step() {
    const uint64_t n = synth_.index();
    const lnt::RawSample raw = quantizer_->quantize(synth_.next(), n);
    const lnt::SmpOut sample = smp_.step(raw.i, raw.q, flags.count(n) != 0);
    if (keep) samples.push_back(sample);
    track.step(sample);
  }

  void run_to(uint64_t end) {
    while (index() < end) step();
  }

  lnt::CodeSet codes;
  Track track;
  std::set<uint64_t> flags;
  bool keep = false;
  std::vector<lnt::SmpOut> samples;

 private:
  lnt::Synthesizer synth_;
  std::unique_ptr<lnt::Quantizer> quantizer_;
  lnt::SmpIn smp_;
};

lnt::ChannelConfig channel_config(unsigned mode, unsigned epochs, unsigned spacing_b1i = 8, unsigned spacing_b1c = 4) {
  lnt::ChannelConfig config;
  config.mode = mode;
  config.epochs = epochs;
  config.spacing_b1i = spacing_b1i;
  config.spacing_b1c = spacing_b1c;
  config.code_b1i = 1;
  config.code_pilot = 2;
  config.code_data = 3;
  config.code_sec = 1;
  return config;
}

lnt::SatelliteParams quiet_params(double doppler, double target_ticks, uint64_t s0) {
  lnt::SatelliteParams params;
  params.cn0_dbhz = 45.0;
  params.doppler_hz = doppler;
  params.start_tick = start_tick_for(target_ticks, s0, doppler);
  params.carrier_phase_cycles = 0.3;
  params.b1i_data_enable = false;
  params.nh_enable = false;
  params.b1c_data_symbols_enable = false;
  params.secondary_enable = false;
  return params;
}

enum class Only { kB1i, kPilot, kData, kBoc6 };

lnt::SatelliteParams only(Only which, double doppler, double target_ticks, uint64_t s0) {
  lnt::SatelliteParams params = quiet_params(doppler, target_ticks, s0);
  params.b1i_enable = which == Only::kB1i;
  params.pilot_boc11_enable = which == Only::kPilot;
  params.b1c_data_enable = which == Only::kData;
  params.pilot_boc61_enable = which == Only::kBoc6;
  return params;
}

double probe_amplitude(const lnt::SatelliteParams &params, bool b1i) {
  const lnt::Satellite probe(params, lnt::CodeSet());
  return b1i ? probe.amplitude_b1i() : probe.amplitude_b1c();
}

// Mean of c[k] c[k+1] over count chips from first, as signs and cyclic in the
// code. It is the weight of the neighbouring chip in a correlation taken off
// the peak.
double adjacent_mean(const lnt::Chips &chips, int64_t first, unsigned count) {
  const int64_t length = int64_t(chips.size());
  double sum = 0.0;
  for (unsigned k = 0; k < count; ++k) {
    const int64_t a = ((first + k) % length + length) % length;
    sum += (chips[a] ? -1.0 : 1.0) * (chips[(a + 1) % length] ? -1.0 : 1.0);
  }
  return sum / count;
}

std::vector<lnt::Integration> integrations_of(Track &track, unsigned channel) {
  std::vector<lnt::Integration> result;
  for (const auto &intg : track.integrations()) {
    if (intg.channel == channel) result.push_back(intg);
  }
  return result;
}

// Independent correlator of one run with constant words. Positions are kept
// unwrapped, so the tick count is the position modulo L and a replica offset
// is an addition, and the dither and PRBS are stepped here from their seeds.

struct RefSetup {
  unsigned channel = 0;
  unsigned mode = 0;
  unsigned spacing_b1i = 8;
  unsigned spacing_b1c = 4;
  const lnt::CodeSet *codes = nullptr;
  bool b1i_active = false;
  bool pilot_active = false;
  bool data_active = false;
  Start start;
};

struct RefSums {
  std::array<int64_t, 9> re{};
  std::array<int64_t, 9> im{};
};

int64_t wrap_bits(int64_t value, unsigned bits) {
  const int64_t modulus = int64_t(1) << bits;
  int64_t r = value % modulus;
  if (r < 0) r += modulus;
  if (r >= modulus / 2) r -= modulus;
  return r;
}

RefSums reference_sums(const RefSetup &setup, const std::vector<lnt::SmpOut> &samples, uint64_t first, uint64_t last) {
  RefSums sums;
  const lnt::Staging &staging = setup.start.staging;
  const uint64_t length = setup.start.length;
  const uint64_t offset_i = uint64_t(setup.spacing_b1i) * (kTickUnits / 32);
  const uint64_t offset_c = uint64_t(setup.spacing_b1c) * (kTickUnits / 16);
  uint16_t dither = uint16_t(0xACE1u ^ (setup.channel << 8));
  uint16_t prbs = uint16_t(0x7FFFu ^ setup.channel);
  const auto b1i_chip = [&](uint64_t tick) { return setup.codes->b1i[tick % 2046] ? -1 : 1; };
  const auto pilot_chip = [&](uint64_t tick) {
    return (setup.codes->b1c_pilot[tick / 2] ? -1 : 1) * ((tick & 1) ? -1 : 1);
  };
  const auto tick_of = [&](uint64_t position) { return (position >> 32) % length; };

  for (uint64_t n = staging.start; n <= last; ++n) {
    const uint64_t m = n - staging.start;
    const uint64_t position = setup.start.t0 + m * staging.code_freq;
    const uint64_t early_i = position + offset_i;
    const uint64_t late_i = position + length * kTickUnits - offset_i;
    const uint64_t early_c = position + offset_c;
    const uint64_t late_c = position + length * kTickUnits - offset_c;
    const uint64_t tick = tick_of(position);
    const uint32_t fraction = uint32_t(position);

    if (n >= first) {
      std::array<int, 9> replica{};
      if (setup.b1i_active) {
        replica[lnt::kB1iE] = b1i_chip(tick_of(early_i));
        replica[lnt::kB1iP] = b1i_chip(tick);
        replica[lnt::kB1iL] = b1i_chip(tick_of(late_i));
      }
      if (setup.pilot_active) {
        replica[lnt::kPilotP] = pilot_chip(tick);
        replica[lnt::kPilotE] = pilot_chip(tick_of(early_c));
        replica[lnt::kPilotL] = pilot_chip(tick_of(late_c));
        const bool odd_sixth = ((uint64_t(fraction) * 6) >> 32) & 1;
        replica[lnt::kBoc6P] = (setup.codes->b1c_pilot[tick / 2] ? -1 : 1) * (odd_sixth ? -1 : 1);
      }
      if (setup.data_active) replica[lnt::kDataP] = (setup.codes->b1c_data[tick / 2] ? -1 : 1) * ((tick & 1) ? -1 : 1);
      replica[lnt::kNoise] = (setup.b1i_active ? b1i_chip(tick) : 1) * ((prbs & 1) ? -1 : 1);

      const uint32_t phase_c = staging.b1c_phase + uint32_t(m) * staging.b1c_freq;
      const uint32_t phase_i = staging.b1i_phase + uint32_t(m) * staging.b1i_freq;
      const unsigned k_c = carrier_index(phase_c, uint32_t(dither) << kDitherShift, true);
      const unsigned k_i = carrier_index(phase_i, uint32_t(dither) << kDitherShift, true);
      const int64_t xi = samples[n].i;
      const int64_t xq = samples[n].q;
      for (unsigned k = 0; k < 9; ++k) {
        const bool b1i_carrier = k <= lnt::kB1iL || k == lnt::kNoise;
        const unsigned index = b1i_carrier ? k_i : k_c;
        sums.re[k] += replica[k] * (xi * kCos[index] + xq * kSin[index]);
        sums.im[k] += replica[k] * (xq * kCos[index] - xi * kSin[index]);
      }
    }

    const bool feedback = dither & 1;
    dither = uint16_t(dither >> 1);
    if (feedback) dither ^= 0xB400u;
    const uint64_t next = position + staging.code_freq;
    if ((next >> 32) != (position >> 32)) {
      const bool out = prbs & 1;
      prbs = uint16_t(prbs >> 1);
      if (out) prbs ^= 0x6000u;
    }
  }
  return sums;
}

// Tables, LFSRs and reset values

void test_tables_and_sequences() {
  bool table_ok = true;
  for (unsigned k = 0; k < 32; ++k) {
    table_ok = table_ok && Track::table_cos(k) == kCos[k] && Track::table_sin(k) == kSin[k];
  }
  check(table_ok, "carrier table matches the printed table");

  // Both polynomials are primitive, so the periods are 2^16 - 1 and 2^15 - 1
  uint16_t d = Track::dither_step(lnt::kDitherSeed);
  unsigned period = 1;
  bool zero = false;
  while (d != lnt::kDitherSeed && period < 70000) {
    zero = zero || d == 0;
    d = Track::dither_step(d);
    ++period;
  }
  check(period == 65535 && !zero, "dither LFSR period", fmt("%u", period));

  uint16_t z = Track::prbs_step(lnt::kPrbsSeed);
  period = 1;
  while (z != lnt::kPrbsSeed && period < 40000) {
    z = Track::prbs_step(z);
    ++period;
  }
  check(period == 32767, "noise PRBS period", fmt("%u", period));

  Track track;
  uint32_t nh = 0;
  for (unsigned k = 0; k < 20; ++k) nh |= uint32_t(kNh[k]) << k;
  uint32_t value = 0;
  check(track.read(LNT_DUMP_NH_CODE, value) == Access::kOkay && value == nh, "DUMP_NH_CODE reset is the NH code",
        fmt("0x%05X", value));
}

// Registers, starts, stops and commits

void feed(Track &track, unsigned count) {
  for (unsigned k = 0; k < count; ++k) {
    lnt::SmpOut sample{};
    sample.index = track.next_index();
    track.step(sample);
  }
}

uint32_t nco(unsigned channel, uint32_t offset) { return LNT_NCO_REG(channel, offset); }

void test_registers() {
  Track track;
  const lnt::Chips b1i(2046, 0);
  const lnt::Chips b1c(10230, 0);
  track.load_code(1, 0, b1i);
  track.load_code(2, 64, b1c);
  track.load_code(3, 384, b1c);
  uint32_t value = 0;

  // Channel configuration
  check(track.write(LNT_CH_MODE(0), 6) == Access::kRefused, "CH_MODE mode 6 refused");
  check(track.write(LNT_CH_MODE(0), 5 | (8u << 8)) == Access::kRefused, "CH_MODE joint with N 8 refused");
  check(track.write(LNT_CH_MODE(0), 3 | (0u << 8)) == Access::kRefused, "CH_MODE N 0 refused");
  check(track.write(LNT_CH_MODE(0), 3 | (21u << 8)) == Access::kRefused, "CH_MODE N 21 refused");
  check(track.write(LNT_CH_MODE(0), 3 | (7u << 8) | 0xFFFE0000u) == Access::kOkay, "CH_MODE pilot with N 7 taken");
  track.read(LNT_CH_MODE(0), value);
  check(value == (3u | (7u << 8) | LNT_CH_MODE_SYM_EN), "CH_MODE reads back without undefined bits",
        fmt("0x%08X", value));
  check(track.write(LNT_CH_SPACING(0), 0 | (4u << 8)) == Access::kRefused, "B1I spacing 0 refused");
  check(track.write(LNT_CH_SPACING(0), 25 | (4u << 8)) == Access::kRefused, "B1I spacing 25 refused");
  check(track.write(LNT_CH_SPACING(0), 8 | (9u << 8)) == Access::kRefused, "B1C spacing 9 refused");
  check(track.write(LNT_CH_SPACING(0), 24 | (8u << 8)) == Access::kOkay, "spacings 24 and 8 taken");
  check(track.write(LNT_CHCFG_BASE + 0x14, 0) == Access::kRefused, "unmapped channel offset refused");
  check(track.write(LNT_CH_MODE(24), 1 | (1u << 8)) == Access::kRefused, "channel 24 block refused");
  track.read(LNT_CH_MODE(1), value);
  check(value == 0x100, "CH_MODE reset value", fmt("0x%08X", value));
  track.read(LNT_CH_SPACING(1), value);
  check(value == 0x408, "CH_SPACING reset value", fmt("0x%08X", value));

  // Code tables
  check(track.write(LNT_CODE_ENTRY_LEN(5), 2000) == Access::kRefused, "code length 2000 refused");
  check(track.write(LNT_CODE_ENTRY_LEN(5), 10230) == Access::kOkay, "code length 10230 taken");
  check(track.write(LNT_SEC_ENTRY_LEN(5), 1799) == Access::kRefused, "secondary length 1799 refused");
  check(track.write(LNT_SEC_ENTRY_LEN(5), 1800) == Access::kOkay, "secondary length 1800 taken");
  check(track.write(LNT_CODE_STATUS, 1) == Access::kRefused, "CODE_STATUS is read-only");
  check(track.write(LNT_CODE_RAM(65535), 0x12345678u) == Access::kOkay &&
            track.read(LNT_CODE_RAM(65535), value) == Access::kOkay && value == 0x12345678u,
        "last code SRAM word");
  check(track.write(LNT_SEC_RAM_BASE + 4 * 4095, 0xCAFEF00Du) == Access::kOkay &&
            track.read(LNT_SEC_RAM_BASE + 4 * 4095, value) == Access::kOkay && value == 0xCAFEF00Du,
        "last secondary SRAM word");

  // Phase registers keep OFFSET and VALID only, and refuse offsets past the code
  track.write(LNT_DUMP_NH_PHASE(5), 0xFFFFFFF3u);
  track.read(LNT_DUMP_NH_PHASE(5), value);
  check(value == 0x80000013u, "DUMP_NH_PHASE field mask", fmt("0x%08X", value));
  track.write(LNT_DUMP_SEC_PHASE(5), 0xFFFFF800u | 1799u);
  track.read(LNT_DUMP_SEC_PHASE(5), value);
  check(value == 0x80000707u, "DUMP_SEC_PHASE field mask", fmt("0x%08X", value));
  check(track.write(LNT_DUMP_NH_PHASE(5), 20u) == Access::kRefused, "NH offset 20 refused");
  check(track.write(LNT_DUMP_SEC_PHASE(5), 1800u) == Access::kRefused, "secondary offset 1800 refused");
  check(track.write(LNT_DUMP_BASE + 0x008, 0) == Access::kRefused, "unmapped dump offset refused");
  check(track.write(LNT_DUMP_QUEUE_LEVEL, 0) == Access::kRefused, "DUMP_QUEUE_LEVEL is read-only");

  // NCO window map
  bool map_ok = true;
  for (uint32_t offset : {0x30u, 0x3Cu, 0x58u, 0x60u, 0x7Cu, 0xA8u, 0xFCu}) {
    map_ok = map_ok && track.write(nco(3, offset), 0) == Access::kRefused &&
             track.read(nco(3, offset), value) == Access::kRefused;
  }
  check(map_ok, "unmapped NCO offsets refused");
  check(track.write(nco(3, LNT_NCO_STATUS), 0) == Access::kRefused, "NCO_STATUS is read-only");
  check(track.write(nco(3, LNT_NCO_B1C_PHASE), 0) == Access::kRefused, "live phase is read-only");
  check(track.read(nco(3, LNT_NCO_COMMIT), value) == Access::kOkay && value == 0, "NCO_COMMIT reads 0");
  track.write(nco(3, LNT_NCO_STG_CODE_TICK), 0xFFFFFFFFu);
  track.read(nco(3, LNT_NCO_STG_CODE_TICK), value);
  check(value == 0x7FFFu, "staged tick keeps 15 bits", fmt("0x%08X", value));
  track.write(nco(3, LNT_NCO_STG_START_HI), 0xFFFFFFFFu);
  track.read(nco(3, LNT_NCO_STG_START_HI), value);
  check(value == 0xFFFFu, "staged start keeps 48 bits", fmt("0x%08X", value));

  // GO refusals
  track.write(LNT_CH_MODE(0), 3 | (1u << 8));
  track.write(LNT_CH_CODES(0), 1 | (2u << 8));
  feed(track, 100);
  const auto stage = [&](unsigned channel, uint32_t tick, uint32_t epoch, uint64_t start) {
    track.write(nco(channel, LNT_NCO_STG_CODE_TICK), tick);
    track.write(nco(channel, LNT_NCO_STG_EPOCH), epoch);
    track.write(nco(channel, LNT_NCO_STG_CODE_FREQ), 0x0D182A99u);
    track.write(nco(channel, LNT_NCO_STG_START_LO), uint32_t(start));
    track.write(nco(channel, LNT_NCO_STG_START_HI), uint32_t(start >> 32));
  };
  const auto go = [&](unsigned channel) { return track.write(nco(channel, LNT_NCO_START), LNT_NCO_START_GO); };
  const auto expect_status = [&](uint32_t expected, const std::string &name) {
    uint32_t seen = 0;
    track.read(nco(0, LNT_NCO_STATUS), seen);
    check(seen == expected, name, fmt("0x%08X, expected 0x%08X", seen, expected));
  };

  stage(0, 3 * 2046, 3, 10000);
  check(go(0) == Access::kRefused, "GO refused while TRACK_EN is 0");
  track.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  check(go(1) == Access::kRefused, "GO refused in mode 0");
  check(track.write(nco(0, LNT_NCO_START), 3) == Access::kRefused, "GO with STOP refused");
  check(track.write(nco(0, LNT_NCO_START), 0) == Access::kRefused, "NCO_START without GO or STOP refused");
  stage(0, 20460, 0, 10000);
  check(go(0) == Access::kRefused, "GO refused with tick 20460 in pilot mode");
  stage(0, 3 * 2046, 18003, 10000);
  check(go(0) == Access::kRefused, "GO refused with epoch 18003");
  stage(0, 3 * 2046, 4, 10000);
  check(go(0) == Access::kRefused, "GO refused when E mod 10 differs from the tick's epoch");
  track.write(LNT_CH_MODE(0), 4 | (1u << 8));
  stage(0, 3 * 2046, 3, 10000);
  check(go(0) == Access::kRefused, "GO refused in mode 4 without a data code");
  track.write(LNT_CH_MODE(0), 5 | (1u << 8));
  track.write(LNT_CH_CODES(0), 0 | (2u << 8));
  check(go(0) == Access::kRefused, "GO refused in mode 5 without a B1I code");
  track.write(LNT_CH_MODE(0), 1 | (1u << 8));
  track.write(LNT_CH_CODES(0), 1 | (2u << 8));
  stage(0, 2046, 3, 10000);
  check(go(0) == Access::kRefused, "GO refused with tick 2046 in legacy mode");
  expect_status(0, "refused GOs leave the channel alone");

  // Accepted start, GO while starting, STOP
  track.write(LNT_CH_MODE(0), 3 | (1u << 8));
  stage(0, 19 * 1023 + 1000, 9, track.next_index() + 5000);
  check(go(0) == Access::kOkay, "GO taken");
  expect_status(1u | (1u << 16), "starting with generation 1");
  check(go(0) == Access::kRefused, "GO refused while starting");
  check(track.write(nco(0, LNT_NCO_START), LNT_NCO_START_STOP) == Access::kOkay, "STOP taken");
  expect_status(2u << 16, "STOP abandons the start");
  track.write(nco(0, LNT_NCO_START), LNT_NCO_START_STOP);
  expect_status(2u << 16, "STOP on a stopped channel has no effect");

  // START_LATE and the uncertain window
  stage(0, 1000, 0, track.next_index() - 1);
  check(go(0) == Access::kOkay, "GO with a passed start sample taken");
  expect_status(4u | (3u << 16), "start sample already passed");
  stage(0, 1000, 0, track.next_index() + 100);
  check(track.go(0) == lnt::StartResult::kUncertain, "start less than 4,096 samples ahead is not guaranteed");
  expect_status(1u | (4u << 16), "GO clears START_LATE");
  track.stop(0);
  stage(0, 1000, 0, track.next_index() + 4096);
  check(track.go(0) == lnt::StartResult::kScheduled, "start 4,096 samples ahead is guaranteed");
  feed(track, 4096);
  expect_status(1u | (6u << 16), "still starting before S0");
  feed(track, 1);
  expect_status(2u | (6u << 16), "running from S0");

  // Commits
  check(track.write(nco(0, LNT_NCO_COMMIT), 0 | (6u << 8)) == Access::kRefused, "commit with no field refused");
  check(track.write(nco(1, LNT_NCO_COMMIT), 1 | (0u << 8)) == Access::kRefused, "commit to a stopped channel refused");
  const uint64_t stale = track.stale_drops();
  check(track.write(nco(0, LNT_NCO_COMMIT), 1 | (5u << 8)) == Access::kOkay && track.stale_drops() == stale + 1,
        "commit of another generation answered and counted");
  expect_status(2u | (6u << 16), "commit of another generation dropped");
  check(track.write(nco(0, LNT_NCO_COMMIT), 0x15 | (6u << 8)) == Access::kOkay, "commit taken");
  expect_status(2u | (0x15u << 4) | (6u << 16), "commit sets its pending flags");
  check(track.write(nco(0, LNT_NCO_SHD_SLEW_RATE), 109843789u) == Access::kRefused, "slew rate above F_TICK/2 refused");
  check(track.write(nco(0, LNT_NCO_SHD_SLEW_RATE), 109843788u) == Access::kOkay, "slew rate of F_TICK/2 taken");
  check(track.write(nco(0, LNT_NCO_SHD_SLEW_RATE), uint32_t(-109843788)) == Access::kOkay,
        "slew rate of -F_TICK/2 taken");
  check(track.write(nco(0, LNT_NCO_SHD_SLEW_RATE), uint32_t(-109843789)) == Access::kRefused,
        "slew rate below -F_TICK/2 refused");
  track.read(nco(0, LNT_NCO_SHD_SLEW_RATE), value);
  check(value == uint32_t(-109843788), "refused slew rate leaves the register", fmt("0x%08X", value));

  // Clearing TRACK_EN stops the channel
  track.write(LNT_CTRL, 0);
  expect_status(7u << 16, "TRACK_EN cleared stops the channel and clears pending");
}

// Bit-exact partial sums against the independent correlator

void test_bit_exact() {
  lnt::SatelliteParams params;
  params.cn0_dbhz = 50.0;
  params.doppler_hz = 1234.5;
  params.start_tick = 12345678.9;
  params.carrier_phase_cycles = 0.3;
  Harness harness(params, 11, true, 25.0);
  harness.keep = true;
  Track &track = harness.track;

  struct Case {
    unsigned channel;
    unsigned mode;
    unsigned spacing_b1i;
    unsigned spacing_b1c;
    unsigned code_b1i;
    uint64_t s0;
    double code_offset;
    double b1c_offset;
    bool fraction_at_offset;
  };
  const Case cases[] = {
      {0, lnt::kModeJoint, 5, 3, 1, 4300, 0.37, 40.0, false},
      {9, lnt::kModeB1iLegacy, 24, 8, 1, 5111, -0.8, 0.0, false},
      {16, lnt::kModeB1cDataPilot, 1, 1, 1, 4096, 0.05, -300.0, false},
      {23, lnt::kModeB1cPilot, 13, 7, 0, 6007, 1.6, 10.0, false},
      {12, lnt::kModeJoint, 6, 2, 1, 4500, 0.0, 0.0, true},
  };

  std::vector<RefSetup> setups;
  for (const Case &c : cases) {
    lnt::ChannelConfig config = channel_config(c.mode, 1, c.spacing_b1i, c.spacing_b1c);
    config.code_b1i = c.code_b1i;
    track.set_config(c.channel, config);
    RefSetup setup;
    setup.channel = c.channel;
    setup.mode = c.mode;
    setup.spacing_b1i = c.spacing_b1i;
    setup.spacing_b1c = c.spacing_b1c;
    setup.codes = &harness.codes;
    setup.b1i_active = c.code_b1i == 1;
    setup.pilot_active = c.mode != lnt::kModeB1iLegacy;
    setup.data_active = c.mode != lnt::kModeB1iLegacy;
    setup.start = truth_start(harness.sat(), c.s0, c.mode, c.code_offset, c.b1c_offset, 25.0);
    if (c.fraction_at_offset) {
      // The late B1I replica of the start sample lands exactly on a tick
      // boundary, between two chips that differ
      lnt::Staging &staging = setup.start.staging;
      uint32_t tick = staging.code_tick - staging.code_tick % 2046 + 1;
      while (harness.codes.b1i[tick % 2046] == harness.codes.b1i[(tick - 1) % 2046]) ++tick;
      staging.code_tick = tick;
      staging.code_frac = c.spacing_b1i << 27;
      setup.start.t0 = uint64_t(tick) * kTickUnits + staging.code_frac;
    }
    track.stage(c.channel, setup.start.staging);
    check(track.go(c.channel) == lnt::StartResult::kScheduled, fmt("bit-exact start of channel %u", c.channel));
    setups.push_back(setup);
  }

  const uint64_t end = 6007 + 3 * 40000 + 1000;
  harness.run_to(end);

  for (const RefSetup &setup : setups) {
    const unsigned channel = setup.channel;
    const Start &start = setup.start;
    std::vector<lnt::PartialSum> psums;
    for (const auto &psum : track.partial_sums()) {
      if (psum.channel == channel) psums.push_back(psum);
    }
    unsigned expected_count = 0;
    bool bounds_ok = true;
    bool tags_ok = true;
    bool sums_ok = true;
    bool inactive_zero = true;
    std::string first_failure;
    uint64_t first = start.staging.start;
    for (unsigned j = 1;; ++j) {
      const uint64_t boundary = (start.t0 / kHalfUnits + j) * kHalfUnits;
      const uint64_t last = crossing(start.staging.start, start.t0, start.staging.code_freq, boundary);
      if (last >= end) break;
      ++expected_count;
      if (psums.size() < j) {
        bounds_ok = false;
        break;
      }
      const lnt::PartialSum &psum = psums[j - 1];
      bounds_ok = bounds_ok && psum.sample == last;
      const uint64_t epochs_crossed = ((boundary - 1) >> 32) / 2046 - (start.t0 >> 32) / 2046;
      const unsigned epoch = unsigned((start.staging.epoch + epochs_crossed) % kFrame);
      const bool half = (boundary / kHalfUnits) % 2 == 0;
      tags_ok = tags_ok && psum.epoch == epoch && psum.half == half && psum.first == (j == 1) && psum.gen == 1 &&
                psum.last == half;
      const RefSums ref = reference_sums(setup, harness.samples, first, last);
      for (unsigned k = 0; k < 9; ++k) {
        const bool same = psum.re[k] == wrap_bits(ref.re[k], 26) && psum.im[k] == wrap_bits(ref.im[k], 26);
        if (!same && first_failure.empty()) {
          first_failure = fmt("psum %u correlator %u: model (%d, %d) reference (%lld, %lld)", j, k, psum.re[k],
                              psum.im[k], (long long)ref.re[k], (long long)ref.im[k]);
        }
        sums_ok = sums_ok && same;
      }
      for (unsigned k = 0; k < 9; ++k) {
        const bool inactive = (k <= lnt::kB1iL && !setup.b1i_active) ||
                              ((k >= lnt::kPilotP && k <= lnt::kBoc6P) && !setup.pilot_active) ||
                              (k == lnt::kDataP && !setup.data_active);
        if (inactive) inactive_zero = inactive_zero && psum.re[k] == 0 && psum.im[k] == 0;
      }
      first = last + 1;
    }
    const std::string name = fmt("channel %u mode %u", channel, setup.mode);
    check(psums.size() == expected_count && expected_count >= 6, name + " partial-sum count",
          fmt("%zu of %u", psums.size(), expected_count));
    check(bounds_ok, name + " half-epoch boundaries");
    check(tags_ok, name + " epoch, half, first and last tags");
    check(sums_ok, name + " nine sums bit-exact", first_failure);
    check(inactive_zero, name + " inactive correlators sum zero");
  }
}

// Correlation gain, E and L at the peak, component axes

void check_vector(const std::string &name, Complex measured, Complex expected, double magnitude_tolerance,
                  double angle_tolerance) {
  const double ratio = std::abs(measured) / std::abs(expected);
  const double angle = cycles_between(measured, expected);
  check(std::abs(ratio - 1.0) <= magnitude_tolerance && std::abs(angle) <= angle_tolerance, name,
        fmt("magnitude ratio %.4f, angle %+.5f cycle", ratio, angle));
}

void test_gain() {
  const uint64_t s0 = 4500;
  const Complex gain = wipe_gain();
  struct Case {
    Only which;
    const char *name;
    unsigned correlator;
    double share;
    Complex axis;
  };
  const Case cases[] = {
      {Only::kB1i, "B1I", lnt::kB1iP, 1.0, {1.0, 0.0}},
      {Only::kPilot, "pilot BOC(1,1)", lnt::kPilotP, kPilotShare, {1.0, 0.0}},
      {Only::kData, "data", lnt::kDataP, kDataShare, {0.0, -1.0}},
      {Only::kBoc6, "BOC(6,1)", lnt::kBoc6P, kBoc6Share, {0.0, -1.0}},
  };
  const double level = 40.0;
  for (const Case &c : cases) {
    const lnt::SatelliteParams params = only(c.which, 3000.0, 77777.25, s0);
    const double amplitude = probe_amplitude(params, c.which == Only::kB1i) * std::sqrt(c.share);
    Harness harness(params, 21, false, level / amplitude);
    Track &track = harness.track;
    const unsigned channel = 2;
    track.set_config(channel, channel_config(lnt::kModeJoint, 1));
    const Start start = truth_start(harness.sat(), s0, lnt::kModeJoint);
    track.stage(channel, start.staging);
    track.go(channel);
    harness.run_to(epoch_crossing(start, 7) + 1);

    const auto intgs = integrations_of(track, channel);
    check(intgs.size() == 7, std::string(c.name) + " gain run integrations", fmt("%zu", intgs.size()));
    if (intgs.size() < 7) continue;
    for (unsigned j = 2; j <= 6; ++j) {
      const lnt::Integration &intg = intgs[j - 1];
      const double samples = double(epoch_crossing(start, j) - epoch_crossing(start, j - 1));
      const std::string tag = fmt(" (%s, integration %u)", c.name, j);
      check(intg.sample == epoch_crossing(start, j) && intg.epochs == 1 && !intg.first, "dump sample" + tag);
      const Complex prompt = to_complex(intg, c.correlator);
      check_vector("prompt gain and axis" + tag, prompt, gain * c.axis * (level * samples), 0.005, 0.001);

      // E and L sit S/32 chip either side of the prompt. BOC(1,1) gives
      // 1 - 3x - x rho and BPSK 1 - x + x rho, with rho the neighbouring-chip
      // weight over the chips of the epoch.
      if (c.which == Only::kPilot) {
        const int64_t first_chip = int64_t((start.staging.epoch + j - 1) % kFrame) * 1023;
        const double x = 4.0 / 32.0;
        const double early = 1.0 - 3.0 * x - x * adjacent_mean(harness.codes.b1c_pilot, first_chip, 1023);
        const double late = 1.0 - 3.0 * x - x * adjacent_mean(harness.codes.b1c_pilot, first_chip - 1, 1023);
        const double e = std::abs(to_complex(intg, lnt::kPilotE)) / std::abs(prompt);
        const double l = std::abs(to_complex(intg, lnt::kPilotL)) / std::abs(prompt);
        check(std::abs(e - early) < 0.004 && std::abs(l - late) < 0.004, "pilot E and L at the peak" + tag,
              fmt("E %.4f/%.4f L %.4f/%.4f", e, early, l, late));
      }
      if (c.which == Only::kB1i) {
        const double x = 8.0 / 32.0;
        const double expected = 1.0 - x + x * adjacent_mean(harness.codes.b1i, 0, 2046);
        const double e = std::abs(to_complex(intg, lnt::kB1iE)) / std::abs(prompt);
        const double l = std::abs(to_complex(intg, lnt::kB1iL)) / std::abs(prompt);
        check(std::abs(e - expected) < 0.004 && std::abs(l - expected) < 0.004, "B1I E and L at the peak" + tag,
              fmt("E %.4f L %.4f expected %.4f", e, l, expected));
        // The PRBS flips the replica each tick, so 2,046 random signs remain
        const double noise = std::abs(to_complex(intg, lnt::kNoise)) / std::abs(prompt);
        check(noise < 3.0 / std::sqrt(2046.0), "noise correlator uncorrelated" + tag, fmt("%.4f", noise));
      }
    }
  }
}

// Correlation against code offset

void test_correlation_shape() {
  const uint64_t s0 = 4400;
  const double offsets[] = {0.0, 1.0 / 3.0, 2.0 / 3.0, 1.0};  // ticks
  const Complex gain = wipe_gain();
  double pilot_at_zero = 0.0;
  for (double offset : offsets) {
    lnt::SatelliteParams params = quiet_params(-1200.0, 500000.5, s0);
    params.b1c_data_enable = false;
    params.pilot_boc61_enable = false;
    Harness harness(params, 31, false);
    Track &track = harness.track;
    track.set_config(0, channel_config(lnt::kModeJoint, 1));
    const Start start = truth_start(harness.sat(), s0, lnt::kModeJoint, offset);
    track.stage(0, start.staging);
    track.go(0);
    harness.run_to(epoch_crossing(start, 4) + 1);
    const auto intgs = integrations_of(track, 0);
    if (intgs.size() < 4) {
      check(false, "shape run integrations", fmt("%zu", intgs.size()));
      continue;
    }
    Complex pilot(0.0, 0.0);
    Complex b1i(0.0, 0.0);
    for (unsigned j = 2; j <= 4; ++j) {
      pilot += to_complex(intgs[j - 1], lnt::kPilotP);
      b1i += to_complex(intgs[j - 1], lnt::kB1iP);
    }
    const double samples = double(epoch_crossing(start, 4) - epoch_crossing(start, 1));
    const Complex axis = gain / std::abs(gain);
    const double pilot_norm = harness.sat().amplitude_b1c() * harness.gain() * std::sqrt(kPilotShare) * samples *
                              std::abs(gain);
    const double b1i_norm = harness.sat().amplitude_b1i() * harness.gain() * samples * std::abs(gain);
    const double pilot_value = (pilot * std::conj(axis)).real() / pilot_norm;
    const double b1i_value = (b1i * std::conj(axis)).real() / b1i_norm;

    // BOC(1,1) sine-phased: 1 - 3x - x rho for x <= 1/2 chip, BPSK(2):
    // 1 - tau + tau rho, with rho the neighbouring-chip weight of the window
    const double chips = offset / 2.0;
    const int64_t first_chip = int64_t((start.staging.epoch + 1) % kFrame) * 1023;
    const double pilot_rho = adjacent_mean(harness.codes.b1c_pilot, first_chip, 3 * 1023);
    const double b1i_rho = adjacent_mean(harness.codes.b1i, 0, 2046);
    const double pilot_expected = 1.0 - 3.0 * chips - chips * pilot_rho;
    const double b1i_expected = 1.0 - offset + offset * b1i_rho;
    check(std::abs(pilot_value - pilot_expected) < 0.006, fmt("BOC(1,1) correlation at %.3f chip", chips),
          fmt("%.4f, expected %.4f", pilot_value, pilot_expected));
    check(std::abs(b1i_value - b1i_expected) < 0.006, fmt("BPSK(2) correlation at %.3f tick", offset),
          fmt("%.4f, expected %.4f", b1i_value, b1i_expected));
    if (offset == 0.0) pilot_at_zero = std::abs(pilot);
    if (std::abs(chips - 1.0 / 3.0) < 1e-9) {
      check(std::abs(pilot) < 0.03 * pilot_at_zero, "BOC(1,1) zero at 1/3 chip",
            fmt("%.4f of the peak", std::abs(pilot) / pilot_at_zero));
    }
  }
}

// Epoch count and its wrap, and the epoch latch

void test_epoch_wrap() {
  const uint64_t s0 = 5000;
  const lnt::SatelliteParams params = quiet_params(-1700.0, 17995.0 * 2046.0 + 1234.567, s0);
  Harness harness(params, 41, false);
  Track &track = harness.track;
  track.set_config(0, channel_config(lnt::kModeB1cPilot, 1));
  track.set_config(1, channel_config(lnt::kModeB1iLegacy, 1));
  const Start pilot = truth_start(harness.sat(), s0, lnt::kModeB1cPilot);
  Start legacy = truth_start(harness.sat(), s0, lnt::kModeB1iLegacy);
  legacy.staging.epoch = 17998;
  check(pilot.staging.epoch == 17995, "wrap run starts at epoch 17995", fmt("%u", pilot.staging.epoch));
  track.stage(0, pilot.staging);
  track.stage(1, legacy.staging);
  track.go(0);
  track.go(1);

  // Latch on a dump sample, on the sample after it and mid-epoch
  const std::vector<uint64_t> flags = {epoch_crossing(pilot, 3), epoch_crossing(pilot, 5), epoch_crossing(pilot, 5) + 1,
                                       epoch_crossing(pilot, 6) + 17000, s0};
  for (uint64_t n : flags) harness.flags.insert(n);
  harness.run_to(epoch_crossing(pilot, 8) + 1);

  const unsigned expected_pilot[] = {17996, 17997, 17998, 17999, 0, 1, 2, 3};
  const unsigned expected_legacy[] = {17999, 0, 1, 2, 3, 4, 5, 6};
  for (unsigned channel = 0; channel < 2; ++channel) {
    const auto intgs = integrations_of(track, channel);
    bool ok = intgs.size() == 8;
    for (size_t j = 0; ok && j < intgs.size(); ++j) {
      const unsigned expected = channel == 0 ? expected_pilot[j] : expected_legacy[j];
      ok = intgs[j].epoch == expected && intgs[j].epochs == 1 && intgs[j].first == (j == 0) &&
           intgs[j].sample == epoch_crossing(pilot, unsigned(j + 1));
    }
    check(ok, fmt("channel %u epoch counts through the wrap", channel));
  }

  // Latched context from the closed form of the NCO
  std::vector<lnt::Latch> latches(track.latches().begin(), track.latches().end());
  check(latches.size() == 2 * flags.size(), "one latch per running channel and flag", fmt("%zu", latches.size()));
  for (const auto &latch : latches) {
    const Start &start = latch.channel == 0 ? pilot : legacy;
    const lnt::Staging &staging = start.staging;
    const uint64_t updates = latch.sample - staging.start + 1;
    const uint64_t position = start.t0 + updates * staging.code_freq;
    const unsigned tick = unsigned((position >> 32) % start.length);
    const unsigned epoch =
        unsigned((staging.epoch + (position >> 32) / 2046 - (start.t0 >> 32) / 2046) % kFrame);
    const uint64_t b1c_phase = uint64_t(staging.b1c_phase) + updates * uint64_t(int64_t(int32_t(staging.b1c_freq)));
    const uint64_t b1i_phase = uint64_t(staging.b1i_phase) + updates * uint64_t(int64_t(int32_t(staging.b1i_freq)));
    const lnt::NcoContext &x = latch.context;
    const bool ok = x.tick == tick && x.frac == uint32_t(position) && x.epoch == epoch && x.b1c_phase == b1c_phase &&
                    x.b1i_phase == b1i_phase && x.b1c_freq == staging.b1c_freq && x.code_freq == staging.code_freq &&
                    latch.gen == 1;
    check(ok, fmt("latch of channel %u at sample %llu", latch.channel, (unsigned long long)latch.sample),
          fmt("tick %u/%u epoch %u/%u", x.tick, tick, x.epoch, epoch));
    if (latch.sample == flags[0]) {
      check(x.tick % 2046 == 0 && x.frac < staging.code_freq, "latch on the epoch sample holds the wrapped tick");
    }
  }
}

// N = 7 back to back through the wrap, the allowed sets and the grid

struct Expected {
  unsigned epoch;
  unsigned epochs;
};

void check_sequence(const std::string &name, const std::vector<lnt::Integration> &intgs,
                    const std::vector<Expected> &expected) {
  bool ok = intgs.size() >= expected.size();
  std::string seen;
  for (size_t j = 0; j < intgs.size() && j < expected.size() + 2; ++j) {
    seen += fmt("%u:%u ", intgs[j].epoch, intgs[j].epochs);
  }
  for (size_t j = 0; ok && j < expected.size(); ++j) {
    ok = intgs[j].epoch == expected[j].epoch && intgs[j].epochs == expected[j].epochs;
  }
  check(ok, name, seen);
}

void test_n7_wrap() {
  const uint64_t s0 = 5000;
  lnt::SatelliteParams params = quiet_params(2200.0, 17980.0 * 2046.0 + 600.5, s0);
  params.secondary_enable = true;
  params.b1c_data_symbols_enable = true;
  Harness harness(params, 51, false);
  Track &track = harness.track;
  const Start start = truth_start(harness.sat(), s0, lnt::kModeB1cPilot);
  for (unsigned channel = 0; channel < 3; ++channel) {
    track.set_config(channel, channel_config(lnt::kModeB1cPilot, 7));
    track.set_sec_phase(channel, true, 0);
    track.stage(channel, start.staging);
    track.go(channel);
  }
  track.set_config(3, channel_config(lnt::kModeB1cPilot, 10));
  track.set_sec_phase(3, true, 0);
  track.stage(3, start.staging);
  track.go(3);

  // Channel 4 counts epochs 370 behind the signal and makes up for it with the
  // secondary offset
  Start behind = start;
  behind.staging.epoch = (start.staging.epoch + kFrame - 370) % kFrame;
  track.set_config(4, channel_config(lnt::kModeB1cPilot, 7));
  track.set_sec_phase(4, true, 37);
  track.set_sequencer(4, false, true);
  track.stage(4, behind.staging);
  track.go(4);
  track.set_sequencer(0, false, true);
  track.set_sequencer(2, false, true);
  track.set_sequencer(3, true, false);

  // Channel 2 gets EPOCHS = 3 while E is 17990, channel 3 leaves pull-in
  // while E is 17992 and channel 1 gets the pilot confirmed while E is 8
  harness.run_to(epoch_crossing(start, 10) + 50);
  lnt::ChannelConfig shorter = channel_config(lnt::kModeB1cPilot, 3);
  track.set_config(2, shorter);
  harness.run_to(epoch_crossing(start, 12) + 100);
  track.set_sequencer(3, false, false);
  harness.run_to(epoch_crossing(start, 28) + 100);
  track.set_sequencer(1, false, true);
  harness.run_to(epoch_crossing(start, 45) + 1);

  const auto ch0 = integrations_of(track, 0);
  check_sequence("N = 7 back to back through the wrap", ch0,
                 {{17981, 1}, {17988, 7}, {17995, 7}, {2, 7}, {9, 7}, {16, 7}, {23, 7}});
  check_sequence("N = 7 before pilot confirmation integrates 5 on the grid, then 7", integrations_of(track, 1),
                 {{17981, 1}, {17985, 4}, {17990, 5}, {17995, 5}, {0, 5}, {5, 5}, {10, 5}, {17, 7}, {24, 7}});
  check_sequence("EPOCHS written mid-integration is taken at the next dump", integrations_of(track, 2),
                 {{17981, 1}, {17988, 7}, {17995, 7}, {17998, 3}, {1, 3}, {4, 3}});
  std::vector<Expected> pull_in;
  for (unsigned j = 1; j <= 13; ++j) pull_in.push_back({17980 + j, 1});
  pull_in.insert(pull_in.end(), {{0, 7}, {10, 10}, {20, 10}});
  check_sequence("pull-in keeps one epoch, then N = 10 on the primary grid", integrations_of(track, 3), pull_in);

  // The integration across the wrap stays coherent through the secondary chips
  const Complex gain = wipe_gain();
  const double amplitude = harness.sat().amplitude_b1c() * harness.gain() * std::sqrt(kPilotShare);
  for (unsigned j = 2; j <= 5 && j <= ch0.size(); ++j) {
    const uint64_t begin = epoch_crossing(start, 1 + 7 * (j - 2));
    const uint64_t end = epoch_crossing(start, 1 + 7 * (j - 1));
    check_vector(fmt("7-epoch pilot prompt ending at epoch %u", ch0[j - 1].epoch), to_complex(ch0[j - 1], lnt::kPilotP),
                 gain * (amplitude * double(end - begin)), 0.02, 0.003);
  }
  // The channels differ only in their dither seeds
  const auto ch4 = integrations_of(track, 4);
  bool same = ch4.size() >= 5 && ch0.size() >= 5;
  double worst = 0.0;
  for (unsigned j = 0; same && j < 5; ++j) {
    const Complex a = to_complex(ch0[j], lnt::kPilotP);
    const Complex b = to_complex(ch4[j], lnt::kPilotP);
    worst = std::max(worst, std::abs(b - a) / std::abs(a));
    same = ch4[j].epoch == (ch0[j].epoch + kFrame - 370) % kFrame && ch4[j].epochs == ch0[j].epochs;
  }
  check(same && worst < 0.01, "secondary offset makes up for the epoch count", fmt("difference %.4f", worst));
  bool sec_tags = true;
  for (const auto &psum : track.partial_sums()) {
    if (!psum.first) continue;
    sec_tags = sec_tags && psum.wipe.sec_valid && psum.wipe.sec_offset == (psum.channel == 4 ? 37u : 0u);
  }
  check(sec_tags, "first partial sums carry the secondary phase in force from the start");
}

// Slews

uint64_t slewed_position(const Start &start, uint64_t dump, int64_t rate, uint64_t count, uint64_t n) {
  const uint64_t updates = n - start.staging.start + 1;
  const uint64_t slewed = n > dump ? std::min<uint64_t>(n - dump, count) : 0;
  return start.t0 + updates * start.staging.code_freq + uint64_t(rate * int64_t(slewed));
}

uint64_t slewed_crossing(const Start &start, uint64_t dump, int64_t rate, uint64_t count, uint64_t b) {
  const uint64_t word = start.staging.code_freq;
  const uint64_t at_dump = slewed_position(start, dump, rate, count, dump);
  if (b <= at_dump) return crossing(start.staging.start, start.t0, word, b);
  const uint64_t at_end = slewed_position(start, dump, rate, count, dump + count);
  if (b <= at_end) return dump + (b - at_dump + (word + rate) - 1) / uint64_t(int64_t(word) + rate);
  return dump + count + (b - at_end + word - 1) / word;
}

void test_slew() {
  const uint64_t s0 = 4400;
  const lnt::SatelliteParams params = quiet_params(900.0, 123456.0 * 20.0 + 77.7, s0);
  Harness harness(params, 61, false);
  Track &track = harness.track;
  const Start start = truth_start(harness.sat(), s0, lnt::kModeB1cPilot);
  const int64_t rates[2] = {int64_t(1) << 26, -(int64_t(1) << 26)};
  const uint64_t counts[2] = {64 * 5, 64 * 3};
  for (unsigned channel = 0; channel < 2; ++channel) {
    track.set_config(channel, channel_config(lnt::kModeB1cPilot, 1));
    track.stage(channel, start.staging);
    track.go(channel);
  }
  const uint64_t dump = epoch_crossing(start, 1);
  std::vector<uint64_t> flags;
  for (unsigned j = 2; j <= 6; ++j) flags.push_back(epoch_crossing(start, j) + 9000 * j);
  for (uint64_t n : flags) harness.flags.insert(n);

  harness.run_to(s0 + 10);
  for (unsigned channel = 0; channel < 2; ++channel) {
    lnt::ShadowValues slew;
    slew.slew_rate = int32_t(rates[channel]);
    slew.slew_count = uint32_t(counts[channel]);
    check(track.commit(channel, lnt::kFieldSlew, 1, slew), fmt("slew commit on channel %u", channel));
  }
  harness.run_to(dump + 1);
  check((track.nco_status(0) & 8) && (track.nco_status(1) & 8), "SLEWING after the dump");
  harness.run_to(dump + counts[1]);
  check((track.nco_status(0) & 8) && (track.nco_status(1) & 8), "SLEWING on the last slewed sample");
  harness.run_to(dump + counts[1] + 1);
  check((track.nco_status(0) & 8) && !(track.nco_status(1) & 8), "SLEWING clears after the count");
  harness.run_to(flags.back() + 40000);

  for (unsigned channel = 0; channel < 2; ++channel) {
    const int64_t rate = rates[channel];
    const uint64_t count = counts[channel];
    const std::string name = fmt("slew of %+lld ticks", (long long)(rate * int64_t(count)) / (int64_t(1) << 32));
    const auto intgs = integrations_of(track, channel);
    bool dumps_ok = intgs.size() >= 6;
    for (unsigned j = 1; dumps_ok && j <= 6; ++j) {
      const uint64_t expected = slewed_crossing(start, dump, rate, count, epoch_boundary(start.t0, j));
      const lnt::Integration &intg = intgs[j - 1];
      dumps_ok = intg.sample == expected && intg.epoch == (start.staging.epoch + j) % kFrame && intg.epochs == 1 &&
                 intg.slew_count == (j == 2 ? count : 0) && intg.slew_rate == (j == 2 ? rate : 0);
    }
    check(dumps_ok, name + ": dump samples, epoch counts and slew fields");

    bool latch_ok = true;
    unsigned latched = 0;
    for (const auto &latch : track.latches()) {
      if (latch.channel != channel) continue;
      ++latched;
      const uint64_t position = slewed_position(start, dump, rate, count, latch.sample);
      const unsigned tick = unsigned((position >> 32) % start.length);
      const unsigned epoch =
          unsigned((start.staging.epoch + (position >> 32) / 2046 - (start.t0 >> 32) / 2046) % kFrame);
      const lnt::NcoContext &x = latch.context;
      latch_ok = latch_ok && x.tick == tick && x.frac == uint32_t(position) && x.epoch == epoch &&
                 x.epoch % 10 == x.tick / 2046 && x.slew_count == 0;
    }
    check(latch_ok && latched == flags.size(), name + ": latched tick, fraction and epoch after the slew");
  }
}

// Commit timing, steps and the latch on a dump sample

void test_commit_timing() {
  const uint64_t s0 = 4300;
  lnt::SatelliteParams params = quiet_params(1500.0, 98765.4321, s0);
  Harness harness(params, 71, false);
  Track &track = harness.track;
  const unsigned channel = 6;
  track.set_config(channel, channel_config(lnt::kModeB1cPilot, 1));
  const Start start = truth_start(harness.sat(), s0, lnt::kModeB1cPilot);
  const lnt::Staging &staging = start.staging;
  track.stage(channel, staging);
  track.go(channel);
  const uint64_t d1 = epoch_crossing(start, 1);
  const uint64_t d2 = epoch_crossing(start, 2);
  const uint64_t d3 = epoch_crossing(start, 3);
  const uint64_t mid = (d2 + d3) / 2;
  harness.flags.insert(d1);
  harness.flags.insert(mid);

  // Held before the dump sample: applies at d1
  harness.run_to(d1);
  lnt::ShadowValues first;
  first.b1c_freq = staging.b1c_freq + 3;
  first.step = LNT_NCO_STEP_B1C_HALF | LNT_NCO_STEP_B1I_HALF;
  check(track.commit(channel, lnt::kFieldB1cFreq | lnt::kFieldStep, 1, first), "commit before the dump sample");

  // Held only after the dump sample: applies at d2
  harness.run_to(d1 + 1);
  check(track.pending_fields(channel) == 0, "dump cleared the pending flags");
  lnt::ShadowValues second;
  second.b1c_freq = staging.b1c_freq + 9;
  track.commit(channel, lnt::kFieldB1cFreq, 1, second);
  second.b1c_freq = staging.b1c_freq + 1;
  second.code_freq = staging.code_freq + 1;
  track.commit(channel, lnt::kFieldB1cFreq, 1, second);
  track.commit(channel, lnt::kFieldCodeFreq, 1, second);

  // Loop and host commits held together: the host wins
  harness.run_to(d3);
  lnt::ShadowValues loop_values;
  loop_values.b1i_freq = staging.b1i_freq + 100;
  lnt::ShadowValues host_values;
  host_values.b1i_freq = staging.b1i_freq + 5;
  const uint64_t stale = track.stale_drops();
  track.loop_commit(channel, 0, lnt::kFieldB1iFreq, loop_values);
  check(track.stale_drops() == stale + 1, "loop commit of an old generation counted");
  track.loop_commit(channel, 1, lnt::kFieldB1iFreq, loop_values);
  track.commit(channel, lnt::kFieldB1iFreq, 1, host_values);
  harness.run_to(epoch_crossing(start, 5) + 1);

  const auto intgs = integrations_of(track, channel);
  check(intgs.size() == 5, "commit run integrations", fmt("%zu", intgs.size()));
  if (intgs.size() < 5) return;
  check(intgs[0].first && intgs[0].b1c_freq == staging.b1c_freq && !intgs[0].step_b1c,
        "first integration on staged words");
  check(intgs[1].b1c_freq == staging.b1c_freq + 3 && intgs[1].step_b1c && intgs[1].step_b1i && !intgs[1].first,
        "commit held before the dump sample applies at that dump");
  check(intgs[2].b1c_freq == staging.b1c_freq + 1 && !intgs[2].step_b1c,
        "commit held after the dump sample applies at the next dump, the later one replacing the earlier");
  check(intgs[1].code_freq == staging.code_freq && intgs[2].code_freq == staging.code_freq + 1,
        "commits of different fields held together all apply");
  check(intgs[2].b1i_freq == staging.b1i_freq && intgs[3].b1i_freq == staging.b1i_freq + 5 &&
            intgs[4].b1i_freq == staging.b1i_freq + 5,
        "host commit wins over a loop commit held with it");

  // The half-cycle step turns both prompts over from the integration it begins
  const Complex axis = wipe_gain() / std::abs(wipe_gain());
  const double p1 = (to_complex(intgs[0], lnt::kPilotP) * std::conj(axis)).real();
  const double p2 = (to_complex(intgs[1], lnt::kPilotP) * std::conj(axis)).real();
  const double i1 = (to_complex(intgs[0], lnt::kB1iP) * std::conj(axis)).real();
  const double i2 = (to_complex(intgs[1], lnt::kB1iP) * std::conj(axis)).real();
  const double samples = double(d2 - d1);
  const double pilot_expected =
      std::abs(wipe_gain()) * harness.sat().amplitude_b1c() * harness.gain() * std::sqrt(kPilotShare) * samples;
  check(p1 > 0 && i1 > 0 && i2 < 0 && std::abs(-p2 / pilot_expected - 1.0) < 0.02, "half-cycle steps flip the prompts",
        fmt("pilot %+.4f", p2 / pilot_expected));

  // Latches on the dump sample and mid-integration
  std::vector<lnt::Latch> latches(track.latches().begin(), track.latches().end());
  check(latches.size() == 2, "two latches", fmt("%zu", latches.size()));
  if (latches.size() < 2) return;
  const auto sext = [](uint32_t word) { return uint64_t(int64_t(int32_t(word))); };
  const uint64_t half = uint64_t(1) << 31;
  const uint64_t c_at_d1 = staging.b1c_phase + (d1 - s0 + 1) * sext(staging.b1c_freq) + half;
  const uint64_t i_at_d1 = staging.b1i_phase + (d1 - s0 + 1) * sext(staging.b1i_freq) + half;
  const lnt::NcoContext &at_dump = latches[0].context;
  check(latches[0].sample == d1 && at_dump.b1c_freq == staging.b1c_freq + 3 && at_dump.b1c_phase == c_at_d1 &&
            at_dump.b1i_phase == i_at_d1 && at_dump.epoch == (staging.epoch + 1) % kFrame && at_dump.tick % 2046 == 0,
        "latch on a dump sample holds the new word, the steps and the new epoch");
  const uint64_t c_at_mid = c_at_d1 + (d2 - d1) * sext(staging.b1c_freq + 3) + (mid - d2) * sext(staging.b1c_freq + 1);
  check(latches[1].sample == mid && latches[1].context.b1c_phase == c_at_mid,
        "B1C phase and cycle count after two changes",
        fmt("0x%016llX / 0x%016llX", (unsigned long long)latches[1].context.b1c_phase, (unsigned long long)c_at_mid));
}

// Restart

void test_restart() {
  const uint64_t s0 = 4200;
  lnt::SatelliteParams params;
  params.cn0_dbhz = 50.0;
  params.doppler_hz = -800.0;
  params.start_tick = 4567890.1;
  params.carrier_phase_cycles = 0.6;
  Harness harness(params, 81, true, 25.0);
  harness.keep = true;
  Track &track = harness.track;
  const unsigned moved = 4;
  const unsigned other = 5;
  const Start start = truth_start(harness.sat(), s0, lnt::kModeB1cPilot);
  for (unsigned channel : {moved, other}) {
    track.set_config(channel, channel_config(lnt::kModeB1cPilot, 5));
    track.stage(channel, start.staging);
    track.go(channel);
  }

  const uint64_t go_index = epoch_crossing(start, 8) + 20000;
  harness.run_to(go_index);
  lnt::ShadowValues pending;
  pending.b1c_freq = start.staging.b1c_freq + 77;
  track.commit(moved, lnt::kFieldB1cFreq, 1, pending);
  const Start restart = truth_start(harness.sat(), go_index + 5000, lnt::kModeB1cPilot, 0.25);
  track.stage(moved, restart.staging);
  check(track.go(moved) == lnt::StartResult::kScheduled, "restart GO");
  check(track.nco_status(moved) == (1u | (2u << 16)), "restart stops the slot, counts the generation, drops pending",
        fmt("0x%08X", track.nco_status(moved)));
  const uint64_t stale = track.stale_drops();
  track.commit(moved, lnt::kFieldB1cFreq, 1, pending);
  check(track.pending_fields(moved) == 0, "commit refused while starting");
  harness.run_to(go_index + 5000);
  check(track.run_state(moved) == lnt::kStarting, "starting until S0");
  harness.run_to(go_index + 5001);
  track.commit(moved, lnt::kFieldB1cFreq, 1, pending);
  check(track.stale_drops() == stale + 1 && track.pending_fields(moved) == 0,
        "old generation commit after restart counted");
  harness.run_to(epoch_crossing(restart, 3) + 1);

  bool old_before = true;
  bool none_between = true;
  for (const auto &psum : track.partial_sums()) {
    if (psum.channel != moved) continue;
    if (psum.gen == 1) old_before = old_before && psum.sample < go_index;
    none_between = none_between && (psum.sample < go_index || psum.sample >= restart.staging.start);
  }
  for (const auto &intg : track.integrations()) {
    if (intg.channel != moved) continue;
    if (intg.gen == 1) old_before = old_before && intg.sample < go_index;
    none_between = none_between && (intg.sample < go_index || intg.sample >= restart.staging.start);
  }
  check(old_before, "nothing of the old run after the GO");
  check(none_between, "nothing between the GO and S0");

  const lnt::PartialSum *first_new = nullptr;
  for (const auto &psum : track.partial_sums()) {
    if (psum.channel == moved && psum.gen == 2) {
      first_new = &psum;
      break;
    }
  }
  check(first_new != nullptr, "new run hands on partial sums");
  if (first_new != nullptr) {
    RefSetup setup;
    setup.channel = moved;
    setup.mode = lnt::kModeB1cPilot;
    setup.codes = &harness.codes;
    setup.b1i_active = true;
    setup.pilot_active = true;
    setup.data_active = true;
    setup.start = restart;
    const uint64_t last =
        crossing(restart.staging.start, restart.t0, restart.staging.code_freq,
                 (restart.t0 / kHalfUnits + 1) * kHalfUnits);
    const RefSums ref = reference_sums(setup, harness.samples, restart.staging.start, last);
    bool same = first_new->sample == last && first_new->first;
    for (unsigned k = 0; k < 9; ++k) {
      same = same && first_new->re[k] == wrap_bits(ref.re[k], 26) && first_new->im[k] == wrap_bits(ref.im[k], 26);
    }
    check(same, "first partial sum of the new run equals a fresh start");
  }
  const auto intgs = integrations_of(track, moved);
  const lnt::Integration *first_intg = nullptr;
  for (const auto &intg : intgs) {
    if (intg.gen == 2) {
      first_intg = &intg;
      break;
    }
  }
  check(first_intg != nullptr && first_intg->first && first_intg->epochs == 1 &&
            first_intg->b1c_freq == restart.staging.b1c_freq && first_intg->sample == epoch_crossing(restart, 1),
        "first integration of the new run starts clean on the staged words");

  // The other slot runs on undisturbed
  const auto others = integrations_of(track, other);
  const uint64_t end = harness.index();
  bool steady = others.size() >= 3;
  unsigned boundary = 0;
  for (size_t j = 0; steady && j < others.size(); ++j) {
    boundary += others[j].epochs;
    steady = others[j].gen == 1 && others[j].sample == epoch_crossing(start, boundary) &&
             others[j].epoch == (start.staging.epoch + boundary) % kFrame;
  }
  steady = steady && epoch_crossing(start, boundary + 5) >= end;
  check(steady, "neighbouring channel undisturbed by the restart", fmt("%zu integrations", others.size()));
}

// NH wipe-off, bit grid and B1I symbols

int nh_sign(unsigned k) { return kNh[k % 20] ? -1 : 1; }

void test_nh_and_symbols() {
  const Complex gain = wipe_gain();
  {
    const uint64_t s0 = 4700;
    lnt::SatelliteParams params = quiet_params(-2500.0, 17990.0 * 2046.0 + 555.5, s0);
    params.nh_enable = true;
    params.b1i_data_enable = true;
    Harness harness(params, 91, false);
    Track &track = harness.track;
    lnt::ChannelConfig config = channel_config(lnt::kModeB1iLegacy, 20);
    config.sym_en = true;
    track.set_config(0, config);
    track.set_nh_phase(0, true, 0);
    const Start start = truth_start(harness.sat(), s0, lnt::kModeB1iLegacy);
    track.stage(0, start.staging);
    track.go(0);
    harness.run_to(epoch_crossing(start, 51) + 1);

    const auto intgs = integrations_of(track, 0);
    check_sequence("B1I integrations align to the bit grid", intgs, {{17991, 1}, {0, 9}, {20, 20}, {40, 20}});
    const double amplitude = harness.sat().amplitude_b1i() * harness.gain();
    std::vector<lnt::Symbol> symbols(track.symbols().begin(), track.symbols().end());
    check(symbols.size() == 2, "complete B1I symbols only", fmt("%zu", symbols.size()));
    for (unsigned j = 2; j < 4 && j < intgs.size(); ++j) {
      const uint64_t begin = epoch_crossing(start, 11 + 20 * (j - 2));
      const uint64_t end = epoch_crossing(start, 11 + 20 * (j - 1));
      const unsigned bit_index = (intgs[j].epoch + kFrame - 20) % kFrame / 20;
      const int bit = harness.codes.b1i_bits[bit_index] ? -1 : 1;
      check_vector(fmt("20-epoch B1I prompt coherent across NH chips, bit %u", bit_index),
                   to_complex(intgs[j], lnt::kB1iP),
                   gain * (amplitude * bit * double(end - begin)), 0.02, 0.003);
      if (j - 2 < symbols.size()) {
        const lnt::Symbol &symbol = symbols[j - 2];
        check(symbol.epoch == intgs[j].epoch && symbol.kind == 0 && symbol.sym_en &&
                  symbol.re == intgs[j].re[lnt::kB1iP] && symbol.im == intgs[j].im[lnt::kB1iP],
              fmt("B1I symbol ending at epoch %u equals the integration", symbol.epoch));
      }
    }
  }

  // Right and wrong NH phase, and no phase at all
  {
    const uint64_t s0 = 4500;
    lnt::SatelliteParams params = quiet_params(600.0, 3.0 * 2046.0 + 100.25, s0);
    params.nh_enable = true;
    Harness harness(params, 92, false);
    Track &track = harness.track;
    const Start start = truth_start(harness.sat(), s0, lnt::kModeB1iLegacy);
    const unsigned offsets[] = {0, 1, 2};
    for (unsigned channel = 0; channel < 5; ++channel) {
      track.set_config(channel, channel_config(lnt::kModeB1iLegacy, 20));
      if (channel < 3) track.set_nh_phase(channel, true, offsets[channel]);
      track.stage(channel, start.staging);
      track.go(channel);
    }

    // Channel 5 starts in the first half of epoch 20, where a symbol would begin
    const Start edge = truth_start(harness.sat(), epoch_crossing(start, 17) + 100, lnt::kModeB1iLegacy);
    check(edge.staging.epoch == 20 && edge.staging.code_tick < 1023, "start in the first half of epoch 20");
    track.set_config(5, channel_config(lnt::kModeB1iLegacy, 20));
    track.set_nh_phase(5, true, 0);
    track.stage(5, edge.staging);
    track.go(5);

    // Channel 4 gets its NH phase in the middle of epoch 13
    harness.run_to(epoch_crossing(start, 10) + 20000);
    track.set_nh_phase(4, true, 0);
    harness.run_to(epoch_crossing(start, 45) + 1);

    const auto full = integrations_of(track, 0);
    check_sequence("NH offset 0 grid", full, {{4, 1}, {20, 16}, {40, 20}});
    check_sequence("NH offset 1 grid", integrations_of(track, 1), {{4, 1}, {19, 15}, {39, 20}});
    check_sequence("NH offset 2 grid", integrations_of(track, 2), {{4, 1}, {18, 14}, {38, 20}});
    const auto no_phase = integrations_of(track, 3);
    bool single = no_phase.size() >= 44;
    for (const auto &intg : no_phase) single = single && intg.epochs == 1;
    check(single, "no NH phase keeps integrations at one epoch", fmt("%zu", no_phase.size()));
    std::vector<Expected> late_phase;
    for (unsigned j = 1; j <= 11; ++j) late_phase.push_back({3 + j, 1});
    late_phase.insert(late_phase.end(), {{20, 6}, {40, 20}});
    check_sequence("NH phase written mid-epoch applies at the next dump", integrations_of(track, 4), late_phase);

    bool tags_ok = true;
    for (const auto &psum : track.partial_sums()) {
      if (psum.channel == 0 && psum.first) tags_ok = tags_ok && psum.wipe.nh_valid;
      if (psum.channel == 4) tags_ok = tags_ok && psum.wipe.nh_valid == (psum.sample > epoch_crossing(start, 11));
    }
    check(tags_ok, "partial sums carry the NH phase in force from the start or the dump");

    // Symbols of each channel, by the epoch count after their last epoch
    const std::vector<unsigned> expected_symbols[6] = {{40}, {39}, {38}, {}, {40}, {}};
    for (unsigned channel = 0; channel < 6; ++channel) {
      std::vector<unsigned> seen;
      for (const auto &symbol : track.symbols()) {
        if (symbol.channel == channel) seen.push_back(symbol.epoch);
      }
      std::string text;
      for (unsigned epoch : seen) text += fmt("%u ", epoch);
      check(seen == expected_symbols[channel], fmt("B1I symbols of channel %u are complete ones", channel), text);
    }

    if (full.size() >= 3) {
      const double reference = std::abs(to_complex(full[2], lnt::kB1iP));
      for (unsigned lag = 1; lag <= 2; ++lag) {
        const auto shifted = integrations_of(track, lag);
        if (shifted.size() < 3) continue;
        int correlation = 0;
        for (unsigned k = 0; k < 20; ++k) correlation += nh_sign(k) * nh_sign(k + lag);
        const double ratio = std::abs(to_complex(shifted[2], lnt::kB1iP)) / reference;
        check(std::abs(ratio - std::abs(correlation) / 20.0) < 0.02, fmt("NH phase off by %u chips", lag),
              fmt("%.4f, expected %.4f", ratio, std::abs(correlation) / 20.0));
      }
    }
  }
}

// B1C data symbols

void test_b1c_symbols() {
  const uint64_t s0 = 4100;
  lnt::SatelliteParams params = quiet_params(800.0, 17985.0 * 2046.0 + 1500.0, s0);
  params.b1c_data_symbols_enable = true;
  params.pilot_boc11_enable = false;
  params.pilot_boc61_enable = false;
  Harness harness(params, 101, false);
  Track &track = harness.track;
  lnt::ChannelConfig config = channel_config(lnt::kModeB1cDataPilot, 1);
  config.sym_en = true;
  config.tag = 0x5A;
  track.set_config(0, config);
  track.set_config(1, channel_config(lnt::kModeB1cPilot, 1));
  const Start start = truth_start(harness.sat(), s0, lnt::kModeB1cDataPilot);
  for (unsigned channel = 0; channel < 2; ++channel) {
    track.stage(channel, start.staging);
    track.go(channel);
  }

  // Channel 2 starts in the first half of epoch 17990, where a symbol would begin
  const Start edge = truth_start(harness.sat(), epoch_crossing(start, 5) + 100, lnt::kModeB1cDataPilot);
  check(edge.staging.epoch == 17990 && edge.staging.code_tick % 2046 < 1023, "start in the first half of epoch 17990");
  track.set_config(2, config);
  track.stage(2, edge.staging);
  track.go(2);
  harness.run_to(epoch_crossing(start, 36) + 1);

  std::vector<lnt::Symbol> symbols;
  std::vector<unsigned> edge_epochs;
  for (const auto &symbol : track.symbols()) {
    if (symbol.channel == 2) {
      edge_epochs.push_back(symbol.epoch);
    } else {
      symbols.push_back(symbol);
    }
  }
  check(edge_epochs == std::vector<unsigned>{10, 20}, "no symbol from the window cut by the start",
        fmt("%zu symbols", edge_epochs.size()));
  check(symbols.size() == 3, "B1C data symbols only in mode 4", fmt("%zu", symbols.size()));
  const Complex gain = wipe_gain();
  const double amplitude = harness.sat().amplitude_b1c() * harness.gain() * std::sqrt(kDataShare);
  const unsigned expected_epochs[] = {0, 10, 20};
  for (unsigned j = 0; j < symbols.size() && j < 3; ++j) {
    const lnt::Symbol &symbol = symbols[j];
    const unsigned first_epoch = (expected_epochs[j] + kFrame - 10) % kFrame;
    const int sign = harness.codes.b1c_symbols[first_epoch / 10] ? -1 : 1;
    const unsigned boundary = (first_epoch + kFrame - 17985) % kFrame;
    const double samples = double(epoch_crossing(start, boundary + 10) - epoch_crossing(start, boundary));
    check(symbol.channel == 0 && symbol.kind == 1 && symbol.tag == 0x5A && symbol.epoch == expected_epochs[j],
          fmt("B1C symbol %u fields", j), fmt("epoch %u", symbol.epoch));
    check_vector(fmt("B1C symbol %u value and sign", j), Complex(symbol.re, symbol.im),
                 gain * Complex(0.0, -amplitude * sign * samples), 0.02, 0.003);
  }
}

// FLL cross and dot

void test_fll() {
  const uint64_t s0 = 4800;
  lnt::SatelliteParams params = quiet_params(24000.0, 654321.0, s0);
  params.b1c_data_enable = false;
  Harness harness(params, 111, false);
  Track &track = harness.track;
  struct Case {
    unsigned channel;
    unsigned mode;
    unsigned epochs;
    double b1c_offset;
    double b1i_offset;
    bool pull_in;
    double residual_hz;
  };
  const Case cases[] = {
      {0, lnt::kModeB1cPilot, 1, 100.0, 0.0, false, -100.0},
      {1, lnt::kModeB1iLegacy, 1, 0.0, -150.0, false, 150.0},
      {3, lnt::kModeJoint, 10, 0.0, 200.0, true, -200.0},
      {4, lnt::kModeJoint, 10, 0.0, 200.0, false, 0.0},
  };
  Start reference;
  for (const Case &c : cases) {
    track.set_config(c.channel, channel_config(c.mode, c.epochs));
    track.set_sequencer(c.channel, c.pull_in, false);
    const Start start = truth_start(harness.sat(), s0, c.mode, 0.0, c.b1c_offset, c.b1i_offset);
    track.stage(c.channel, start.staging);
    track.go(c.channel);
    reference = start;
  }

  // Channel 2 starts in the second half of an epoch
  const uint64_t late_s0 = crossing(s0, reference.t0, reference.staging.code_freq,
                                    epoch_boundary(reference.t0, 2) + kHalfUnits) + 100;
  track.set_config(2, channel_config(lnt::kModeB1cPilot, 1));
  const Start late = truth_start(harness.sat(), late_s0, lnt::kModeB1cPilot);
  check((late.staging.code_tick % 2046) >= 1023, "second-half start");
  track.stage(2, late.staging);
  track.go(2);

  // Channel 5 leaves pull-in during its fifth integration
  track.set_config(5, channel_config(lnt::kModeJoint, 10));
  track.set_sequencer(5, true, false);
  const Start joint = truth_start(harness.sat(), s0, lnt::kModeJoint, 0.0, 0.0, 200.0);
  track.stage(5, joint.staging);
  track.go(5);
  harness.run_to(epoch_crossing(reference, 4) + 100);
  track.set_sequencer(5, false, false);
  harness.run_to(epoch_crossing(reference, 8) + 1);

  // Spurs of the 3-bit table that alias near 0 Hz do not average out within a
  // half-epoch and leave up to about 6e-4 cycle, so the bound is 1.5e-3 cycle.
  // A wrong prompt, sign or half would be off by 0.05 cycle or more.
  const double half_seconds = 1023.0 * kTwo32 / double(reference.staging.code_freq) / kFs;
  for (const Case &c : cases) {
    const auto intgs = integrations_of(track, c.channel);
    bool ok = intgs.size() >= 6;
    double worst = 0.0;
    for (size_t j = 1; ok && j < 6; ++j) {
      const double measured = std::atan2(double(intgs[j].fll_cross), double(intgs[j].fll_dot)) / (2.0 * kPi);
      worst = std::max(worst, std::abs(measured - c.residual_hz * half_seconds));
      ok = intgs[j].epochs == 1;
    }
    check(ok && worst < 1.5e-3,
          fmt("FLL angle for %+.0f Hz, mode %u%s", c.residual_hz, c.mode, c.pull_in ? " in pull-in" : ""),
          fmt("error %.2e cycle", worst));
  }
  const auto switched = integrations_of(track, 5);
  bool switch_ok = switched.size() >= 8;
  double switch_worst = 0.0;
  for (size_t j = 1; switch_ok && j < 8; ++j) {
    const double measured = std::atan2(double(switched[j].fll_cross), double(switched[j].fll_dot)) / (2.0 * kPi);
    const double expected = j < 5 ? -200.0 * half_seconds : 0.0;
    switch_worst = std::max(switch_worst, std::abs(measured - expected));
  }
  check(switch_ok && switch_worst < 1.5e-3, "FLL prompt follows pull-in from the next dump",
        fmt("error %.2e cycle", switch_worst));

  const auto late_intgs = integrations_of(track, 2);
  check(late_intgs.size() >= 2 && late_intgs[0].fll_cross == 0 && late_intgs[0].fll_dot == 0 &&
            late_intgs[1].fll_dot > 0,
        "epoch cut by the start counts its missing half as zero");
}

// Dither over a parked carrier

struct ParkedMean {
  Complex measured;
  Complex expected;
  Complex undithered;
};

// Mean prompt of a B1I carrier parked at theta against a constant input, and
// the mean of the table entry over the dither values of one LFSR period
ParkedMean parked_mean(const lnt::CarrierWipe *installed, const int (&cos_table)[32], const int (&sin_table)[32],
                       unsigned shift, bool corrected, double theta) {
  Track track;
  if (installed) track.set_carrier_wipe(*installed);
  track.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  track.load_code(4, 1000, lnt::Chips(2046, 0));
  lnt::ChannelConfig config = channel_config(lnt::kModeB1iLegacy, 1);
  config.code_b1i = 4;
  track.set_config(3, config);
  lnt::Staging staging;
  staging.b1i_phase = phase_word(theta);
  staging.code_freq = code_word(0.0);
  staging.start = 4096;
  track.stage(3, staging);
  track.go(3);
  const int level = 100;
  for (uint64_t n = 0; n < 4096 + 40 * 40000; ++n) {
    lnt::SmpOut sample{};
    sample.i = int8_t(level);
    sample.index = n;
    track.step(sample);
  }

  ParkedMean result;
  for (uint32_t d = 1; d < 65536; ++d) {
    const unsigned k = carrier_index(staging.b1i_phase, d << shift, corrected);
    result.expected += Complex(cos_table[k], -sin_table[k]) * double(level);
  }
  result.expected /= 65535.0;
  const unsigned k0 = staging.b1i_phase >> 27;
  result.undithered = Complex(cos_table[k0], -sin_table[k0]) * double(level);

  int64_t re = 0;
  int64_t im = 0;
  uint64_t samples = 0;
  uint64_t previous = 4095;
  for (const auto &psum : track.partial_sums()) {
    if (psum.first) {
      previous = psum.sample;
      continue;
    }
    re += psum.re[lnt::kB1iP];
    im += psum.im[lnt::kB1iP];
    samples += psum.sample - previous;
    previous = psum.sample;
  }
  result.measured = Complex(double(re) / double(samples), double(im) / double(samples));
  return result;
}

void test_dither() {
  const ParkedMean r = parked_mean(nullptr, kCos, kSin, kDitherShift, true, 0.395);
  check(std::abs(r.measured - r.expected) < 0.003 * std::abs(r.expected) &&
            std::abs(r.undithered - r.expected) > 0.05 * std::abs(r.expected),
        "dither spreads a parked carrier over the table",
        fmt("mean (%.2f, %.2f), expected (%.2f, %.2f)", r.measured.real(), r.measured.imag(), r.expected.real(),
            r.expected.imag()));
}

// A study harness may install another table and dither scale on its own
// instance. This one is a 7-level table read with a dither over four entries.
void test_installed_wipe() {
  constexpr int kStudyCos[32] = {3,  3,  2,  2,  2,  1,  1,  0,  0,  -1, -1, -2, -2, -2, -3, -3,
                                 -3, -3, -2, -2, -2, -1, -1, 0,  0,  1,  1,  2,  2,  2,  3,  3};
  constexpr int kStudySin[32] = {0,  1,  1,  2,  2,  2,  3,  3,  3,  3,  2,  2,  2,  1,  1,  0,
                                 0, -1, -1, -2, -2, -2, -3, -3, -3, -3, -2, -2, -2, -1, -1, 0};
  constexpr unsigned kStudyShift = 13;
  lnt::CarrierWipe wipe;
  for (unsigned k = 0; k < 32; ++k) {
    wipe.cos_values[k] = kStudyCos[k];
    wipe.sin_values[k] = kStudySin[k];
  }
  wipe.dither_shift = kStudyShift;

  const Track fresh;
  bool default_ok = fresh.carrier_wipe().dither_shift == kDitherShift;
  for (unsigned k = 0; k < 32; ++k) {
    default_ok = default_ok && fresh.carrier_wipe().cos_values[k] == kCos[k] &&
                 fresh.carrier_wipe().sin_values[k] == kSin[k];
  }
  for (unsigned c = 0; c < 64; ++c) default_ok = default_ok && fresh.carrier_wipe().correction[c] == kCorrection[c];
  check(default_ok, "a new instance wipes off with the specified table and dither");

  const double theta = 0.3;
  const ParkedMean study = parked_mean(&wipe, kStudyCos, kStudySin, kStudyShift, false, theta);
  const ParkedMean specified = parked_mean(nullptr, kCos, kSin, kDitherShift, true, theta);
  check(std::abs(study.measured - study.expected) < 0.003 * std::abs(study.expected) &&
            std::abs(study.measured - specified.measured) > 0.05 * std::abs(study.expected),
        "an installed table and dither scale drive the wipe-off",
        fmt("mean (%.2f, %.2f), expected (%.2f, %.2f)", study.measured.real(), study.measured.imag(),
            study.expected.real(), study.expected.imag()));
}

}  // namespace

int main(int argc, char **argv) {
  verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_tables_and_sequences();
  test_registers();
  test_bit_exact();
  test_gain();
  test_correlation_shape();
  test_epoch_wrap();
  test_n7_wrap();
  test_slew();
  test_commit_timing();
  test_restart();
  test_nh_and_symbols();
  test_b1c_symbols();
  test_fll();
  test_dither();
  test_installed_wipe();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
