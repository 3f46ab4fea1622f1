// Legacy B1I in closed loop at both ends of the Doppler range, under a fast vehicle's Doppler rate
#include "lnt_tb_test_track_steps.h"

namespace lnt_tb {

// B1I at +49.9 kHz and -49.9 kHz apparent Doppler, each moving outward at
// 300 Hz/s (about 6 g along the line of sight at the B1 wavelength). The
// satellite parameters are B1C Doppler, of which B1I sees 109/110.
LNT_TEST(b1i_doppler_ends, 9000000) {
  constexpr double kB1iEdgeHz = 49900.0;
  constexpr double kB1iRateHzS = 300.0;
  constexpr double kToB1c = 110.0 / 109.0;
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int sign : {1, -1}) {
    lnt::SatelliteParams satellite = random_satellite(tb.rng, 55.0, -1.0);
    satellite.doppler_hz = sign * kB1iEdgeHz * kToB1c;
    satellite.doppler_rate_hz_s = sign * kB1iRateHzS * kToB1c;
    satellites.push_back(satellite);
  }
  std::vector<TrackCase> cases(2);
  for (unsigned c = 0; c < 2; ++c) {
    cases[c].mode = lnt::kModeB1iLegacy;
    cases[c].satellite = c;
    cases[c].doppler_error_hz = c == 0 ? 40.0 : -40.0;
    cases[c].code_error_ticks = c == 0 ? 0.1 : -0.1;
  }
  TrackLimits limits;
  limits.epochs = 14.0;
  limits.code_limit_ticks = 0.06;
  run_track_cases(h, satellites, cases, limits);
}

}  // namespace lnt_tb
