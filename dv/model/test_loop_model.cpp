// Self-test of the loop path model
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>

#include "lnt_loop_model.h"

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

// Constant multiplies stay within one word of the exact ratio
void test_constant_multiplies() {
  lnt::Rng rng(11);
  int worst = 0;
  for (int n = 0; n < 20000; ++n) {
    uint32_t w = uint32_t(rng.next());
    if (n < 4) w = n == 0 ? 0x80000000u : n == 1 ? 0x7FFFFFFFu : n == 2 ? 0u : 0xFFFFFFFFu;
    const double x = double(int32_t(w));
    const double e110 = std::fabs(lnt::q110(w) - x / 110.0);
    const double e770 = std::fabs(lnt::q770(w) - x / 770.0);
    const double e763 = std::fabs(lnt::q763(w) - x / 763.0);
    if (e110 > 1.0 || e770 > 1.0 || e763 > 1.0) ++worst;
  }
  check(worst == 0, "q110/q770/q763 within one word of W/110, W/770, W/763", fmt("%d outside", worst));
  check(lnt::q110(110u * 1000u) == 1000 && lnt::q770(770u * 12345u) == 12345, "exact multiples divide exactly");
  check(lnt::q770(uint32_t(-770 * 5)) == -5, "negative word rounds to the exact quotient");
}

void test_coefficients() {
  lnt::Rng rng(12);
  int bad_round_trip = 0;
  int bad_apply = 0;
  for (int n = 0; n < 5000; ++n) {
    lnt::Coef c;
    c.mantissa = int32_t(int64_t(rng.next()) >> 40);
    c.shift = unsigned(rng.below(64));
    const lnt::Coef back = lnt::Coef::from_reg(c.reg());
    if (back.mantissa != c.mantissa || back.shift != c.shift) ++bad_round_trip;
    const int32_t x = int32_t(rng.next());
    // Floor division by 2^S, written without a shift
    const __int128 product = __int128(c.mantissa) * x;
    const __int128 divisor = __int128(1) << c.shift;
    __int128 exact = product / divisor;
    if (product % divisor != 0 && product < 0) exact -= 1;
    if (__int128(c.apply(x)) != exact) ++bad_apply;
  }
  check(bad_round_trip == 0, "coefficient register round trip", fmt("%d bad", bad_round_trip));
  check(bad_apply == 0, "C(K, x) is (M x) >>> S, rounded toward minus infinity", fmt("%d bad", bad_apply));

  // Largest S that keeps M within 24 signed bits
  int bad_design = 0;
  for (int n = 0; n < 2000; ++n) {
    const double value = std::ldexp(rng.uniform() - 0.5, int(rng.below(40)) - 17);
    const lnt::Coef c = lnt::design_coef(value);
    const bool fits = c.mantissa >= -8388608 && c.mantissa <= 8388607;
    const double wider = std::floor(std::ldexp(value, int(c.shift) + 1) + 0.5);
    const bool largest = c.shift == 63 || wider < -8388608.0 || wider > 8388607.0;
    const bool close = std::fabs(c.value() - value) <= std::ldexp(1.0, -int(c.shift));
    if (!fits || !largest || !close) ++bad_design;
  }
  check(bad_design == 0, "coefficient design picks the largest shift", fmt("%d bad", bad_design));

  // Gc of the specification's table for pilot E-L
  const int32_t table[8] = {19797, 17749, 15701, 13653, 11605, 9557, 7509, 5461};
  bool same = true;
  for (unsigned s = 1; s <= 8; ++s) same = same && lnt::pullin_gain_pilot(s) == table[s - 1];
  check(same, "pull-in gain of the pilot E-L table");
  check(lnt::pullin_gain_b1i(8) == 24 * 1024, "pull-in gain of B1I E-L");
}

void test_angles() {
  check(lnt::angle_two_quadrant(0.0, 5.0) == 0.25 && lnt::angle_two_quadrant(0.0, -5.0) == -0.25,
        "two-quadrant angle with Re = 0");
  check(lnt::angle_two_quadrant(0.0, 0.0) == 0.0 && lnt::angle_four_quadrant(0.0, 0.0) == 0.0,
        "angle of a zero vector");
  check(lnt::angle_four_quadrant(-1.0, 0.0) == -0.5, "four-quadrant range is [-1/2, 1/2)");
  check(std::fabs(lnt::wrap_quarter(0.3) - (-0.2)) < 1e-12 && lnt::wrap_quarter(0.25) == -0.25,
        "subcarrier wrap to [-1/4, 1/4)");
  int64_t re = 0;
  int64_t im = 0;
  lnt::pilot_prompt(100, 200, 16, -16, re, im);
  check(re == 106 && im == 206, "combined pilot prompt", fmt("(%lld, %lld)", (long long)re, (long long)im));
}

// Hand-worked loop updates from the specification's formulas
void test_loop_reference() {
  lnt::ChannelConfig config;
  config.mode = lnt::kModeB1cPilot;
  config.spacing_b1c = 4;
  config.profile = 0x10;
  std::array<lnt::LoopProfile, lnt::kProfiles> profiles{};
  lnt::LoopConstants constants;
  lnt::LoopReference loop;
  const uint32_t staged = 0x00123456u;
  loop.start(0, 7, lnt::kModeB1cPilot, staged, 0, 0, config);

  // Zero coefficients and matching words: the staged word comes back
  lnt::LoopRequest r;
  r.channel = 0;
  r.gen = 7;
  r.epoch = 100;
  r.epochs = 1;
  r.state = lnt::kStatePullIn;
  r.commit = true;
  r.force.b1c_freq = staged;
  r.force.next_b1c_freq = staged;
  r.force.next_epochs = 1;
  r.dll = 1 << 30;
  lnt::LoopCommit c;
  bool ok = true;
  unsigned slews = 0;
  for (int k = 0; k < 16; ++k) {
    ok = ok && loop.update(r, profiles, constants, c) == lnt::LoopReference::Outcome::kCommit;
    ok = ok && c.b1c_freq == staged && c.code_freq == constants.f_tick + uint32_t(lnt::q770(staged));
    if (c.fields & lnt::kFieldSlew) {
      ++slews;
      // Davg = 2^30, delta = (2^30 x 13653) >> 14, K_s = (delta + 2^25) >> 26 = 13
      ok = ok && k == 15 && c.slew_rate == (1 << 26) && c.slew_count == 13;
    }
  }
  check(ok && slews == 1, "pull-in correction after 16 records of D = 1/2", fmt("%u slews", slews));

  r.gen = 6;
  check(loop.update(r, profiles, constants, c) == lnt::LoopReference::Outcome::kStale && loop.stale_drops() == 1,
        "stale generation dropped and counted");
  r.gen = 7;
  r.commit = false;
  check(loop.update(r, profiles, constants, c) == lnt::LoopReference::Outcome::kHeld, "commit 0 holds the filters");

  // A proportional PLL term: word = v + (M x) >>> S, with v the staged word
  lnt::LoopBandwidths lock;
  lock.pll_hz = 10.0;
  profiles[1] = lnt::design_profile(lock, 0.4);
  profiles[1].pll_k2 = lnt::Coef{};
  profiles[1].pll_k3 = lnt::Coef{};
  r.state = lnt::kStatePllLock;
  r.commit = true;
  r.e_pll = 1 << 28;  // 1/16 cycle
  r.step_b1c = true;
  loop.update(r, profiles, constants, c);
  const int64_t expected = (int64_t(staged) << 32) + profiles[1].pll_k1.apply(1 << 28) + (int64_t(1) << 31);
  check(c.b1c_freq == uint32_t(expected >> 32), "proportional PLL update",
        fmt("0x%08x, expected 0x%08x", c.b1c_freq, uint32_t(expected >> 32)));
  check((c.fields & lnt::kFieldStep) && c.step == 1, "step request committed as STEP");
  const double hz = (int32_t(c.b1c_freq) - int32_t(staged)) / lnt::kHzToWord;
  check(std::fabs(hz - 2.4 * 10.0 / 0.7845 / 16.0) < 0.02, "PLL K1 of 10 Hz in Hz per cycle", fmt("%.3f Hz", hz));
}

void test_nco() {
  lnt::ModelNco nco;
  lnt::NcoStart s;
  s.mode = lnt::kModeB1cPilot;
  s.code_freq = lnt::kLoopFTickReset;
  s.b1c_freq = 1000;
  s.epoch = 30;
  nco.set_levels(false, false);
  nco.set_epochs(1);
  nco.start(s, 3);
  bool sizes = true;
  unsigned records = 0;
  for (int k = 0; k < 40; ++k) {
    const lnt::HalfEpoch h = nco.advance();
    sizes = sizes && h.samples >= 19999 && h.samples <= 20001;
    if (h.last) ++records;
  }
  check(sizes && records == 20, "nominal code word: 20,000-sample half-epochs, one record per epoch");
  check(nco.epoch() == 50, "epoch count after 20 epochs", fmt("%u", nco.epoch()));

  // A commit after record k applies at the dump that closes k + 1
  lnt::LoopCommit c;
  c.gen = 3;
  c.fields = lnt::kFieldB1cFreq | lnt::kFieldSlew | lnt::kFieldStep;
  c.b1c_freq = 5000;
  c.slew_rate = 1 << 26;
  c.slew_count = 64;
  c.step = 1;
  check(nco.commit(c, int(nco.epoch())), "loop commit taken");
  const uint64_t phase_before = nco.b1c_phase();
  const double code_before = nco.code_ticks();
  while (!nco.advance().last) {
  }
  const lnt::ForceWords &f = nco.closed_force();
  check(f.b1c_freq == 1000 && f.next_b1c_freq == 5000, "new word in force from the next dump on");
  const uint64_t expected_phase = phase_before + 1000ull * 40000ull;
  check(nco.b1c_phase() - expected_phase == (uint64_t(1) << 31) ||
            nco.b1c_phase() - expected_phase == (uint64_t(1) << 31) + 1000ull * 1ull,
        "half-cycle step added at the dump");
  (void)code_before;
  const double before_slew = nco.code_ticks();
  while (!nco.advance().last) {
  }
  check(nco.closed_force().slew_count == 64 && nco.closed_force().step_b1c, "slew and step reported with the record");
  check(std::fabs(nco.code_ticks() - before_slew - 2046.0) < 1.01, "a slew moves the code by one tick per 64 samples");
  check(nco.late_updates() == 0, "no late update");
  c.fields = lnt::kFieldB1cFreq;
  nco.commit(c, 5);
  check(nco.late_updates() == 1, "an update for a passed dump counts as late");
  c.gen = 2;
  check(!nco.commit(c, -1), "commit of another generation dropped");
}

void test_generator() {
  lnt::SignalTruth t;
  t.cn0_dbhz = 45.0;
  t.seed = 5;
  lnt::CorrelatorGenerator g(t);
  check(g.table_gain() > 3.0 && g.table_gain() < 3.2, "carrier table gain", fmt("%.4f", g.table_gain()));
  check(std::fabs(g.noise_per_sample() - 10.5) < 1e-12, "carrier table power per sample");
  check(std::fabs(lnt::CorrelatorGenerator::correlation(1, 1, 0.5) - 0.25) < 0.01 &&
            std::fabs(lnt::CorrelatorGenerator::correlation(0, 0, 0.25) - 0.75) < 0.01,
        "BOC(1,1) and BPSK correlation");

  // Replica aligned with the truth: the pilot prompt sits on the positive real axis
  lnt::ModelNco nco;
  lnt::NcoStart s;
  s.mode = lnt::kModeB1cPilot;
  s.code_freq = lnt::kLoopFTickReset;
  s.b1c_phase = uint32_t(std::floor((0.25 - 1.0 / 64.0) * lnt::kAngleScale));
  s.epoch = 100;
  nco.set_levels(false, false);
  nco.set_epochs(1);
  lnt::Wipe secondary;
  secondary.sec_valid = true;
  nco.set_phase_registers(secondary);
  nco.start(s, 1);
  g.start(nco, 8, 4);
  lnt::DiscReference disc;
  lnt::DiscSettings settings;
  double noise = 0.0;
  double pilot = 0.0;
  double cn0 = 0.0;
  const int n = 400;
  for (int k = 0; k < n; ++k) {
    const lnt::IntgRecord r = g.integrate(nco, 0, false);
    noise += double(r.re[lnt::kNoise]) * r.re[lnt::kNoise] + double(r.im[lnt::kNoise]) * r.im[lnt::kNoise];
    pilot += r.re[lnt::kPilotP];
    const lnt::DiscExpect x = disc.compute(r, false, false, settings);
    if (k >= 50) cn0 += x.cn0_db;
  }
  const double expected_noise = 2.0 * 40000.0 * 10.5 * 256.0;
  check(std::fabs(noise / n / expected_noise - 1.0) < 0.1, "noise correlator power",
        fmt("%.3f of the expected", noise / n / expected_noise));
  const double expected_pilot = std::sqrt(lnt::db_to_ratio(45.0) * 2.0 * 256.0 / lnt::kSampleRate) *
                                std::sqrt(lnt::kB1cPilotBoc11Share) * g.table_gain() * 40000.0;
  check(std::fabs(pilot / n / expected_pilot - 1.0) < 0.05, "pilot prompt amplitude on the real axis",
        fmt("%.3f of the expected", pilot / n / expected_pilot));
  // P_C carries the pilot and 3/8 of BOC(6,1); the table loses 0.24 dB
  const double expected_cn0 = 45.0 + 10.0 * std::log10(std::pow(0.8118 + 0.375 * 0.3015, 2) * 64.0 / 73.0) - 0.24;
  check(std::fabs(cn0 / (n - 50) - expected_cn0) < 0.7, "C/N0 estimate of the generator's signal",
        fmt("%.2f dB-Hz, expected %.2f", cn0 / (n - 50), expected_cn0));
}

// The closed loop in C++ with the integer and the floating-point loops
void test_closed_loop() {
  lnt::LoopBandwidths pull;
  pull.fll_hz = 2.0;
  pull.fll_second_order = false;
  pull.pll_hz = 20.0;
  pull.pll_second_order = true;
  pull.dll_hz = 5.0;
  lnt::LoopBandwidths lock = pull;
  lock.fll_hz = 0.0;
  lock.dll_hz = 2.0;
  for (int float_loop = 0; float_loop < 2; ++float_loop) {
    int locked = 0;
    const int trials = 10;
    for (int t = 0; t < trials; ++t) {
      lnt::ChannelSetup s;
      s.config.mode = lnt::kModeB1cPilot;
      s.config.profile = 0x10;
      s.bandwidths[0] = pull;
      s.bandwidths[1] = lock;
      s.profiles[0] = lnt::design_profile(pull, lnt::dll_gain_pilot(4));
      s.profiles[1] = lnt::design_profile(lock, lnt::dll_gain_pilot(4));
      s.float_loop = float_loop != 0;
      s.truth.cn0_dbhz = 50.0;
      s.truth.doppler_hz = 1200.0;
      s.truth.code_offset_ticks = (t & 1) ? 0.15 : -0.15;
      s.truth.carrier_phase_cycles = 0.1 * t;
      s.truth.seed = 40 + t;
      const double f = s.truth.doppler_hz + ((t & 2) ? 15.0 : -15.0);
      const uint32_t wc = uint32_t(int32_t(std::floor(f * lnt::kHzToWord + 0.5)));
      s.start.b1c_freq = wc;
      s.start.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(wc));
      s.start.epoch = 1000;
      lnt::ReferenceChannel ch(s);
      while (ch.epochs() < 400 && ch.lock_epoch() < 0 && ch.step()) {
      }
      if (ch.lock_epoch() >= 0) ++locked;
    }
    check(locked >= 9, float_loop ? "floating-point loop locks at 50 dB-Hz" : "integer loop locks at 50 dB-Hz",
          fmt("%d of %d", locked, trials));
  }
}

// Pull-in from the handoff envelope at a strong signal, with a pull-in profile
// that closes a wide PLL next to the FLL
void test_pull_in() {
  lnt::LoopBandwidths pull;
  pull.fll_hz = 15.0;
  pull.fll_second_order = false;
  pull.pll_hz = 40.0;
  pull.pll_second_order = true;
  pull.dll_hz = 5.0;
  lnt::LoopBandwidths lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  lnt::Rng rng(21);
  for (int float_loop = 0; float_loop < 2; ++float_loop) {
    int locked = 0;
    const int trials = 40;
    for (int t = 0; t < trials; ++t) {
      lnt::ChannelSetup s;
      s.config.mode = lnt::kModeB1cPilot;
      s.config.profile = 0x10;
      s.bandwidths[0] = pull;
      s.bandwidths[1] = lock;
      s.profiles[0] = lnt::design_profile(pull, lnt::dll_gain_pilot(4));
      s.profiles[1] = lnt::design_profile(lock, lnt::dll_gain_pilot(4));
      s.float_loop = float_loop != 0;
      s.truth.cn0_dbhz = 60.0;
      s.truth.doppler_hz = 6000.0 * rng.uniform() - 3000.0;
      s.truth.carrier_phase_cycles = rng.uniform();
      s.truth.code_offset_ticks = (t & 2) ? 0.5 : -0.5;
      s.truth.seed = rng.next();
      const double f = s.truth.doppler_hz + ((t & 1) ? 500.0 : -500.0);
      const uint32_t wc = uint32_t(int32_t(std::floor(f * lnt::kHzToWord + 0.5)));
      s.start.b1c_freq = wc;
      s.start.b1c_phase = uint32_t(rng.next());
      s.start.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(wc));
      s.start.epoch = 10 * unsigned(rng.below(1700));
      s.start.code_tick = (s.start.epoch % 10) * lnt::kTicksPerEpoch;
      lnt::ReferenceChannel ch(s);
      while (ch.epochs() < 400 && ch.lock_epoch() < 0 && ch.step()) {
      }
      if (ch.lock_epoch() >= 0) ++locked;
    }
    check(locked >= 38,
          float_loop ? "floating-point loop pulls in from 500 Hz and half a tick at 60 dB-Hz"
                     : "integer loop pulls in from 500 Hz and half a tick at 60 dB-Hz",
          fmt("%d of %d", locked, trials));
  }
}

// One-epoch FLL of "Discriminators": S over E, P and L of the FLL code
lnt::IntgRecord rotated(const lnt::IntgRecord &base, double cycles, unsigned epoch) {
  lnt::IntgRecord r = base;
  r.epoch = epoch;
  r.first = false;
  const double c = std::cos(2.0 * M_PI * cycles);
  const double s = std::sin(2.0 * M_PI * cycles);
  for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
    const double re = base.re[k];
    const double im = base.im[k];
    r.re[k] = int32_t(std::lround(re * c - im * s));
    r.im[k] = int32_t(std::lround(re * s + im * c));
  }
  return r;
}

void test_fll_long() {
  lnt::IntgRecord a;
  a.channel = 3;
  a.gen = 9;
  a.epoch = 17999;
  a.epochs = 1;
  a.mode = lnt::kModeB1cPilot;
  a.first = true;
  a.re[lnt::kPilotE] = 3000000;
  a.im[lnt::kPilotE] = 500000;
  a.re[lnt::kPilotP] = 6000000;
  a.im[lnt::kPilotP] = -800000;
  a.re[lnt::kPilotL] = 2000000;
  a.im[lnt::kPilotL] = 100000;
  a.re[lnt::kBoc6P] = 400000;
  a.im[lnt::kBoc6P] = 300000;
  a.re[lnt::kB1iP] = 7000000;
  lnt::DiscSettings settings;
  lnt::DiscReference disc;

  lnt::DiscExpect x = disc.compute(a, false, false, settings);
  check(x.e_fll_long == 0.0, "e_fl is 0 for a record with the first flag");
  // 0.1 cycle per epoch is 0.05 per half-epoch; the tag wraps at 18,000
  x = disc.compute(rotated(a, 0.1, 0), false, false, settings);
  check(std::fabs(x.e_fll_long - 0.05) < 1e-6, "e_fl of 0.1 cycle per epoch", fmt("%.7f", x.e_fll_long));
  // 0.3 cycle reads as -0.2 in two quadrants, so -0.1 per half-epoch
  x = disc.compute(rotated(a, 0.4, 1), false, false, settings);
  check(std::fabs(x.e_fll_long + 0.1) < 1e-6, "e_fl is two-quadrant", fmt("%.7f", x.e_fll_long));
  // A sign change of all sums, as a secondary chip gives, changes nothing
  lnt::IntgRecord flipped = rotated(a, 0.45, 2);
  for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
    flipped.re[k] = -flipped.re[k];
    flipped.im[k] = -flipped.im[k];
  }
  x = disc.compute(flipped, false, false, settings);
  check(std::fabs(x.e_fll_long - 0.025) < 1e-6, "e_fl ignores a sign change of the sums", fmt("%.7f", x.e_fll_long));
  // The B1I prompt alone would give another angle: E, P_C and L are the ones used
  lnt::IntgRecord only_p = rotated(a, 0.5, 3);
  only_p.re[lnt::kB1iP] = 123;
  x = disc.compute(only_p, false, false, settings);
  check(std::fabs(x.e_fll_long - 0.025) < 1e-6, "e_fl uses pilot E, P_C and L", fmt("%.7f", x.e_fll_long));

  // Each condition of the definition zeroes it
  x = disc.compute(rotated(a, 0.55, 5), false, false, settings);
  check(x.e_fll_long == 0.0, "e_fl is 0 after a gap in the epoch tags");
  lnt::IntgRecord other_gen = rotated(a, 0.6, 6);
  other_gen.gen = 10;
  x = disc.compute(other_gen, false, false, settings);
  check(x.e_fll_long == 0.0, "e_fl is 0 across a generation change");
  lnt::IntgRecord longer = rotated(a, 0.65, 7);
  longer.gen = 10;
  longer.epochs = 2;
  x = disc.compute(longer, false, false, settings);
  check(x.e_fll_long == 0.0, "e_fl is 0 for an integration of two epochs");
  lnt::IntgRecord after_long = rotated(a, 0.7, 8);
  after_long.gen = 10;
  x = disc.compute(after_long, false, false, settings);
  check(x.e_fll_long == 0.0, "e_fl is 0 after an integration of two epochs");
  lnt::IntgRecord joint = rotated(a, 0.75, 9);
  joint.gen = 10;
  joint.mode = lnt::kModeJoint;
  x = disc.compute(joint, true, false, settings);
  check(x.e_fll_long == 0.0, "e_fl is 0 when the PLL prompt changed from P_C to P_I");
  x = disc.compute(rotated(joint, 0.02, 10), true, false, settings);
  check(std::fabs(x.e_fll_long - 0.01) < 1e-6, "e_fl on B1I E, P and L", fmt("%.7f", x.e_fll_long));

  // The port value halves the 32-bit angle toward minus infinity
  lnt::DiscExpect q;
  q.e_fll_long = -0.5 / lnt::kAngleScale;
  check(lnt::DiscReference::quantize(q, a).e_fll_long == -1, "e_fl rounds toward minus infinity");
}

// FREQ profile, FLL_LONG and the rounds of the pull-in correction
// Subcarrier lock metric of "C/N0 and lock metrics": Jbar over the excess of
// the PLL prompt's power over the scaled noise, here P_C in mode 5
void test_sc_metric() {
  lnt::IntgRecord r;
  r.channel = 5;
  r.mode = lnt::kModeJoint;
  r.epochs = 1;
  r.first = true;
  r.re[lnt::kPilotP] = 800;
  r.re[lnt::kB1iP] = 700;
  r.re[lnt::kNoise] = 200;
  lnt::DiscSettings settings;
  settings.shift = 2;
  lnt::DiscReference disc;

  // Smoothing and the ratio written out again from the formulas
  const int64_t p = 800 * 800;
  const int64_t n = (73 * 200 * 200) >> 6;
  int64_t j = 700 * 700;
  lnt::DiscExpect x = disc.compute(r, false, false, settings);
  check(x.pref_pilot, "mode 5 after PULL_IN takes P_C as the PLL prompt");
  check(std::fabs(x.sc_metric - double(j) / double(p - n)) < 1e-12, "sc_metric is Jbar / (Pbar - Nbar)",
        fmt("%.6f", x.sc_metric));

  // B1I drops by 40 dB while the pilot holds: a quarter less per record with SH = 2
  r.first = false;
  r.re[lnt::kB1iP] = 7;
  unsigned below = 0;
  for (unsigned k = 1; k <= 4; ++k) {
    r.epoch = k;
    j += (49 - j) >> 2;
    x = disc.compute(r, false, false, settings);
    check(std::fabs(x.sc_metric - double(j) / double(p - n)) < 1e-12, "sc_metric follows Jbar after the drop",
          fmt("record %u: %.6f, expected %.6f", k, x.sc_metric, double(j) / double(p - n)));
    if (below == 0 && x.sc_metric < 0.6) below = k;
  }
  check(below == 2, "sc_metric below 0.6 on the second record after a 40 dB drop of B1I", fmt("record %u", below));

  // No excess of the prompt over the noise reads 0, whatever Jbar is
  lnt::IntgRecord weak = r;
  weak.channel = 6;
  weak.first = true;
  weak.re[lnt::kPilotP] = 100;
  weak.re[lnt::kB1iP] = 700;
  x = disc.compute(weak, false, false, settings);
  check(x.sc_metric == 0.0, "sc_metric is 0 when Pbar is not above Nbar", fmt("%.6f", x.sc_metric));

  // A B1I prompt at 45 degrees has no in-phase excess
  weak.channel = 7;
  weak.re[lnt::kPilotP] = 800;
  weak.re[lnt::kB1iP] = 500;
  weak.im[lnt::kB1iP] = 500;
  x = disc.compute(weak, false, false, settings);
  check(x.sc_metric == 0.0, "sc_metric is 0 for a B1I prompt at 45 degrees", fmt("%.6f", x.sc_metric));
}

void test_pull_in_structure() {
  lnt::ChannelConfig config;
  config.mode = lnt::kModeB1cPilot;
  config.spacing_b1c = 4;
  config.profile = 0 | (1u << 4) | (1u << 8) | (2u << 12);
  std::array<lnt::LoopProfile, lnt::kProfiles> profiles{};
  lnt::LoopConstants constants;
  const uint32_t staged = 0x00400000u;

  // FLL-only profiles: K1 of 2^20 with S = 4, so v moves by 2^16 x e
  lnt::Coef k1;
  k1.mantissa = 1 << 20;
  k1.shift = 4;
  profiles[0].fll_k1 = k1;
  profiles[0].fll_long = true;
  profiles[0].pullin_log2 = 2;
  profiles[0].rounds = 2;
  profiles[2].fll_k1 = k1;
  profiles[2].fll_long = false;
  profiles[2].pullin_log2 = 0;
  profiles[2].rounds = 3;
  check(profiles[0].pullin_reg() == 0x00002102u, "PROF_PULLIN_AVG fields", fmt("0x%08x", profiles[0].pullin_reg()));

  lnt::LoopReference loop;
  loop.start(0, 1, lnt::kModeB1cPilot, staged, 0, 0, config);
  lnt::LoopRequest r;
  r.channel = 0;
  r.gen = 1;
  r.epochs = 1;
  r.state = lnt::kStatePullIn;
  r.commit = true;
  r.force.b1c_freq = staged;
  r.force.next_b1c_freq = staged;
  r.force.next_epochs = 1;
  r.e_fll = 1 << 20;
  r.e_fll_long = 1 << 24;
  r.dll = 1 << 30;
  lnt::LoopCommit c;
  int64_t v = int64_t(staged) << 32;

  // The frequency-pull phase takes the FREQ profile and e_f
  r.freq_pull = true;
  loop.update(r, profiles, constants, c);
  v += (int64_t(1 << 20) * (1 << 20)) >> 4;
  check(c.b1c_freq == uint32_t((v + (int64_t(1) << 31)) >> 32), "FREQ profile on e_f in the frequency-pull phase",
        fmt("0x%08x", c.b1c_freq));
  // The rounds come from the PULLIN profile, G = 2: no slew yet after one
  check(!(c.fields & lnt::kFieldSlew), "no correction before 2^G integrations");

  unsigned slews = 0;
  unsigned slew_at = 0;
  r.freq_pull = false;
  for (unsigned k = 2; k <= 12; ++k) {
    r.force.b1c_freq = c.b1c_freq;
    r.force.next_b1c_freq = c.b1c_freq;
    const uint32_t before = c.b1c_freq;
    loop.update(r, profiles, constants, c);
    if (k == 2) {
      // The PULLIN profile takes e_fl; ehat stays 0 because the words match v
      v += (int64_t(1 << 20) * (1 << 24)) >> 4;
      check(c.b1c_freq == uint32_t((v + (int64_t(1) << 31)) >> 32), "PULLIN profile on e_fl with FLL_LONG",
            fmt("0x%08x after 0x%08x", c.b1c_freq, before));
    }
    if (c.fields & lnt::kFieldSlew) {
      ++slews;
      slew_at |= 1u << k;
      // Davg = 2^30, delta = (2^30 x 13653) >> 14, K_s = 13
      check(c.slew_rate == (1 << 26) && c.slew_count == 13, "slew of each round", fmt("%u", c.slew_count));
    }
  }
  check(slews == 2 && slew_at == ((1u << 4) | (1u << 8)), "two rounds of four, counted from the start of PULL_IN",
        fmt("%u slews, mask 0x%x", slews, slew_at));

  // A round ends once its count reaches 2^G, also after G is lowered
  lnt::LoopReference again;
  again.start(0, 2, lnt::kModeB1cPilot, staged, 0, 0, config);
  r.gen = 2;
  profiles[0].pullin_log2 = 3;
  profiles[0].rounds = 1;
  unsigned count = 0;
  bool slewed = false;
  for (unsigned k = 1; k <= 5 && !slewed; ++k) {
    if (k == 5) profiles[0].pullin_log2 = 2;
    again.update(r, profiles, constants, c);
    slewed = (c.fields & lnt::kFieldSlew) != 0;
    count = k;
  }
  check(slewed && count == 5, "lowering G ends the round in progress", fmt("after %u", count));
}

// Combined delay of the model NCO against the spec's formula
void test_combined_delay() {
  lnt::Rng rng(31);
  int bad = 0;
  for (int n = 0; n < 200; ++n) {
    lnt::ModelNco nco;
    lnt::NcoStart s;
    s.mode = lnt::kModeJoint;
    s.b1c_phase = uint32_t(rng.next());
    s.b1i_phase = uint32_t(rng.next());
    s.b1c_freq = uint32_t(int32_t(rng.below(400000)) - 200000);
    s.b1i_freq = uint32_t(rng.next());
    s.code_freq = lnt::kLoopFTickReset + uint32_t(rng.below(20000));
    s.epoch = 10 * unsigned(rng.below(1800));
    s.code_tick = 0;
    s.code_frac = uint32_t(rng.next());
    nco.set_levels(true, false);
    nco.set_epochs(1);
    nco.start(s, 1);
    for (unsigned k = 0; k < 1 + rng.below(6); ++k) {
      while (!nco.advance().last) {
      }
    }
    const unsigned __int128 c = (unsigned __int128)(14) *
                                (((unsigned __int128)(2046u * nco.epoch() + nco.tick() % 2046u) << 32) + nco.frac());
    const uint32_t sc = uint32_t(2u * (uint32_t(nco.b1c_phase()) - uint32_t(nco.b1i_phase())) - 0x80000000u);
    const __int128 d = __int128(c) - __int128(sc);
    const __int128 w = (d + (__int128(1) << 31)) >> 32;
    const __int128 r = d - (w << 32);
    if (r != nco.closed_force().delay_resid || r != nco.delay_resid()) ++bad;
    if (std::fabs(nco.code_delay() - double(c) / lnt::kAngleScale) > 1e-3) ++bad;
  }
  check(bad == 0, "delay_resid and c of the model NCO follow \"Combined delay\"", fmt("%d bad", bad));

  // A replica on the signal gives a combined delay on the true delay
  lnt::SignalTruth t;
  t.cn0_dbhz = 50.0;
  t.doppler_hz = 1234.0;
  t.carrier_phase_cycles = 0.3;
  t.code_offset_ticks = 0.0;
  lnt::NcoStart s;
  s.mode = lnt::kModeJoint;
  s.epoch = 4560;
  s.code_tick = (s.epoch % 10) * lnt::kTicksPerEpoch + 700;
  s.code_frac = 0x40000000u;
  t.b1i_phase_cycles = lnt::CorrelatorGenerator::tied_b1i_phase(t, s);
  s.b1c_phase = uint32_t(int64_t(std::floor((t.carrier_phase_cycles + 0.25 - 1.0 / 64.0) * lnt::kAngleScale)));
  s.b1i_phase = uint32_t(int64_t(std::floor((t.b1i_phase_cycles - 1.0 / 64.0) * lnt::kAngleScale)));
  lnt::ModelNco nco;
  nco.set_levels(true, false);
  nco.start(s, 1);
  lnt::CorrelatorGenerator g(t);
  g.start(nco, 8, 4);
  const double error = g.combined_error(nco);
  check(std::fabs(error) < 1e-3, "combined delay of an aligned replica", fmt("%+.6f T_s", error));
  // A code replica 0.3 T_s late with the subcarrier on the signal: the
  // combined delay takes the subcarrier's
  lnt::SignalTruth shifted = t;
  shifted.code_offset_ticks = 0.3 / 14.0;
  shifted.b1i_phase_cycles = lnt::CorrelatorGenerator::tied_b1i_phase(shifted, s);
  s.b1i_phase = uint32_t(int64_t(std::floor((shifted.b1i_phase_cycles - 1.0 / 64.0) * lnt::kAngleScale)));
  lnt::ModelNco late;
  late.set_levels(true, false);
  late.start(s, 1);
  lnt::CorrelatorGenerator g2(shifted);
  g2.start(late, 8, 4);
  check(std::fabs(g2.code_error_ticks(late) * 14.0 - 0.3) < 1e-6 && std::fabs(g2.combined_error(late)) < 1e-3,
        "combined delay on the subcarrier with the code 0.3 T_s off",
        fmt("code %+.4f T_s, combined %+.6f T_s", g2.code_error_ticks(late) * 14.0, g2.combined_error(late)));
}

// The FLL over E, P and L reads the frequency with half a tick of code error,
// where the BOC(1,1) prompt alone has lost most of its signal. The signal is
// strong because noise lowers the gain of e_f (by 4% at 55 dB-Hz).
void test_fll_epl() {
  lnt::SignalTruth t;
  t.cn0_dbhz = 65.0;
  t.doppler_hz = 100.0;
  t.code_offset_ticks = 0.5;
  t.seed = 8;
  lnt::ModelNco nco;
  lnt::NcoStart s;
  s.mode = lnt::kModeB1cPilot;
  s.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(uint32_t(int32_t(100.0 * lnt::kHzToWord))));
  s.epoch = 200;
  s.code_tick = 0;
  nco.set_levels(true, false);
  nco.set_epochs(1);
  nco.start(s, 1);
  lnt::CorrelatorGenerator g(t);
  g.start(nco, 8, 4);
  lnt::DiscReference disc;
  lnt::DiscSettings settings;
  double sum = 0.0;
  double sum_long = 0.0;
  const int n = 200;
  for (int k = 0; k < n; ++k) {
    const lnt::IntgRecord r = g.integrate(nco, 0, true);
    const lnt::DiscExpect x = disc.compute(r, true, false, settings);
    sum += x.e_fll;
    if (k > 0) sum_long += x.e_fll_long;
  }
  check(std::fabs(sum / n - 0.05) < 0.003, "e_f of 100 Hz at half a tick", fmt("%.4f cycle", sum / n));
  check(std::fabs(sum_long / (n - 1) - 0.05) < 0.003, "e_fl of 100 Hz at half a tick",
        fmt("%.4f cycle", sum_long / (n - 1)));
}

// The recommended pull-in structure in both C++ loops at a strong signal
void test_recommended_pull_in() {
  lnt::LoopBandwidths freq;
  freq.fll_hz = 20.0;
  freq.fll_second_order = false;
  freq.dll_hz = 5.0;
  lnt::LoopBandwidths pull;
  pull.pll_hz = 40.0;
  pull.pll_second_order = true;
  pull.fll_hz = 20.0;
  pull.fll_second_order = false;
  pull.fll_long = true;
  pull.dll_hz = 5.0;
  pull.rounds = 2;
  lnt::LoopBandwidths lock;
  lock.pll_hz = 30.0;
  lock.fll_hz = 2.0;
  lock.fll_second_order = false;
  lock.fll_long = true;
  lock.dll_hz = 2.0;
  lnt::Rng rng(22);
  for (int float_loop = 0; float_loop < 2; ++float_loop) {
    int locked = 0;
    int in_time = 0;
    const int trials = 20;
    for (int t = 0; t < trials; ++t) {
      lnt::ChannelSetup s;
      s.config.mode = lnt::kModeB1cPilot;
      s.config.profile = 0 | (1u << 4) | (1u << 8) | (2u << 12);
      s.bandwidths[0] = pull;
      s.bandwidths[1] = lock;
      s.bandwidths[2] = freq;
      for (unsigned p = 0; p < 3; ++p) s.profiles[p] = lnt::design_profile(s.bandwidths[p], lnt::dll_gain_pilot(4));
      s.seq.dwell_fll = 50;
      s.seq.dwell_pullin = 140;
      s.float_loop = float_loop != 0;
      s.truth.cn0_dbhz = 55.0;
      s.truth.doppler_hz = 6000.0 * rng.uniform() - 3000.0;
      s.truth.carrier_phase_cycles = rng.uniform();
      s.truth.code_offset_ticks = (t & 2) ? 0.5 : -0.5;
      s.truth.seed = rng.next();
      const double f = s.truth.doppler_hz + ((t & 1) ? 500.0 : -500.0);
      const uint32_t wc = uint32_t(int32_t(std::floor(f * lnt::kHzToWord + 0.5)));
      s.start.b1c_freq = wc;
      s.start.b1c_phase = uint32_t(rng.next());
      s.start.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(wc));
      s.start.epoch = 10 * unsigned(rng.below(1700));
      s.start.code_tick = (s.start.epoch % 10) * lnt::kTicksPerEpoch;
      lnt::ReferenceChannel ch(s);
      while (ch.epochs() < 400 && ch.lock_epoch() < 0 && ch.step()) {
      }
      if (ch.lock_epoch() >= 0) ++locked;
      // PULL_IN, then SEQ_DWELL_PLL at the earliest
      if (ch.lock_epoch() >= 190 && ch.lock_epoch() <= 260) ++in_time;
    }
    check(locked >= 19 && in_time == locked,
          float_loop ? "floating-point loop with the frequency-pull phase locks at 55 dB-Hz"
                     : "integer loop with the frequency-pull phase locks at 55 dB-Hz",
          fmt("%d of %d, %d between epochs 190 and 260", locked, trials, in_time));
  }
}

void test_sequencer() {
  lnt::SeqReference seq;
  lnt::SeqSettings settings;
  seq.reset();
  seq.on_run(1, 1, false);
  check(seq.state(1) == lnt::kStateHandoff, "a start enters HANDOFF");
  seq.on_run(1, 2, false);
  check(seq.state(1) == lnt::kStatePullIn, "the start sample enters PULL_IN");
  lnt::DiscRecord d;
  d.channel = 1;
  d.gen = 4;
  d.epochs = 1;
  d.cn0 = 0x2000;
  d.pll_metric = 0x6000;
  lnt::SeqStep s;
  for (int k = 0; k < 120; ++k) s = seq.on_disc(d, 4, settings);
  check(seq.state(1) == lnt::kStatePllLock && s.request.state == lnt::kStatePullIn && s.request.commit,
        "PULL_IN to PLL_LOCK after SEQ_DWELL_PULLIN epochs with code lock");
  for (int k = 0; k < 49; ++k) s = seq.on_disc(d, 4, settings);
  check(!seq.declared(1), "no lock declared before SEQ_DWELL_PLL epochs");
  s = seq.on_disc(d, 4, settings);
  check(s.declared, "PLL lock declared after SEQ_DWELL_PLL epochs");
  d.pll_metric = 0;
  for (int k = 0; k < 19; ++k) s = seq.on_disc(d, 4, settings);
  check(seq.state(1) == lnt::kStatePllLock, "carrier still held before SEQ_LOSS_COUNT epochs");
  s = seq.on_disc(d, 4, settings);
  check(seq.state(1) == lnt::kStateReacq && s.stop && !s.request.commit && (s.events & lnt::kEventCarrierLoss),
        "carrier loss after SEQ_LOSS_COUNT epochs stops the channel");
  s = seq.on_disc(d, 3, settings);
  check(!s.request.commit, "a record of another generation is not committed");
  check(!seq.command(2, lnt::kCmdAcquire, lnt::kModeOff), "ACQUIRE refused with MODE 0");
  check(seq.command(2, lnt::kCmdManual, lnt::kModeB1cPilot) && seq.manual(2), "MANUAL");
}

}  // namespace

int main(int argc, char **argv) {
  verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_constant_multiplies();
  test_coefficients();
  test_angles();
  test_loop_reference();
  test_nco();
  test_generator();
  test_closed_loop();
  test_pull_in();
  test_fll_long();
  test_sc_metric();
  test_pull_in_structure();
  test_combined_delay();
  test_fll_epl();
  test_recommended_pull_in();
  test_sequencer();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
