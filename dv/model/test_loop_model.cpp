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
  check(g.table_gain() > 2.9 && g.table_gain() < 3.1, "carrier table gain", fmt("%.4f", g.table_gain()));
  check(std::fabs(g.noise_per_sample() - 9.25) < 1e-12, "carrier table power per sample");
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
  const double expected_noise = 2.0 * 40000.0 * 9.25 * 256.0;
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
  test_sequencer();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
