// Legacy B1I in closed loop at both ends of the Doppler range, under a fast vehicle's Doppler rate
#include <vector>

#include "lnt_tb_test_doppler_ends.h"

namespace lnt_tb {

// B1I at +49.9 kHz and -49.9 kHz apparent Doppler, each moving outward at
// 300 Hz/s (about 6 g along the line of sight at the B1 wavelength). The
// satellite parameters are B1C Doppler, of which B1I sees 109/110.
//
// The 40 Hz handoff error lies outside the lock-in range of the 40 Hz pull-in
// PLL (about 17 Hz), so the first-order FLL pulls it in, with a gain of
// 1.414 x 15/0.53 = 40 per second (25 ms), while the PLL beats against the
// error. Until the PLL catches, the word carries the PLL's proportional swing
// of up to 1.414 x 75.5 / 4 = 27 Hz on top of the FLL's residual, so after
// 14 epochs the error may still exceed the handoff error for some carrier
// phases at the start. The run therefore lasts 60 epochs, by which the PLL
// has caught (the reference channel of the model on this stimulus was within
// 10.3 Hz at epoch 60 in 400 of 400 starts), and a phase-locked second-order
// PLL follows the ramp with no frequency error. The bound on the last record
// is 5 sigma of the word noise of the pull-in loop at the signal's C/N0.
LNT_TEST(b1i_doppler_ends, 40000000) {
  constexpr double kB1iEdgeHz = 49900.0;
  constexpr double kB1iRateHzS = 300.0;
  constexpr double kToB1c = 110.0 / 109.0;
  constexpr double kCn0 = 55.0;
  constexpr double kHandoffErrorHz = 40.0;
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int sign : {1, -1}) {
    lnt::SatelliteParams satellite = random_satellite(tb.rng, kCn0, -1.0);
    satellite.doppler_hz = sign * kB1iEdgeHz * kToB1c;
    satellite.doppler_rate_hz_s = sign * kB1iRateHzS * kToB1c;
    satellites.push_back(satellite);
  }
  std::vector<TrackCase> cases(2);
  for (unsigned c = 0; c < 2; ++c) {
    cases[c].mode = lnt::kModeB1iLegacy;
    cases[c].satellite = c;
    cases[c].doppler_error_hz = c == 0 ? kHandoffErrorHz : -kHandoffErrorHz;
    cases[c].code_error_ticks = c == 0 ? 0.1 : -0.1;
  }
  const double freq_bound_hz = 5.0 * pullin_word_sigma_hz(kCn0);
  note("carrier bound %.2f Hz, 5 sigma of the pull-in loop's word noise at %.0f dB-Hz", freq_bound_hz, kCn0);
  TrackLimits limits;
  limits.epochs = 60.0;
  limits.freq_shrink = freq_bound_hz / kHandoffErrorHz;
  limits.code_limit_ticks = 0.06;

  // The B1I carrier word of every record against the signal, to follow the pull-in
  limits.at_end = [&h] {
    for (unsigned c = 0; c < 2; ++c) {
      for (const lnt::MeasRecord &record : h.meas[c]) {
        const TruthError e = truth_error(h, record, c);
        note("channel %u record at sample %llu: state %u, PLL_LOCKED %d, %.2f Hz and %.4f tick off", c,
             static_cast<unsigned long long>(record.index), record.state, record.pll_locked, e.freq_hz,
             e.code_ticks);
      }
    }
  };
  run_track_cases(h, satellites, cases, limits);
}

}  // namespace lnt_tb
