// Closed-loop tracking at both ends of the B1I and B1C E-L spacing ranges
#include "lnt_tb_test_track_steps.h"

namespace lnt_tb {

// Legacy B1I at 1/16 and 24/16 chip, the B1C pilot at 1/16 and 8/16 chip.
// The handoff code error stays inside the linear range of the narrowest
// discriminator (a quarter of the E-L spacing).
LNT_TEST(spacing_track, 9000000) {
  LoopHarness h(tb);
  lnt::SatelliteParams satellite = random_satellite(tb.rng, 55.0, -1.0);
  std::vector<TrackCase> cases(4);
  cases[0].mode = lnt::kModeB1iLegacy;
  cases[0].spacing_b1i = 1;
  cases[0].code_error_ticks = 0.012;
  cases[1].mode = lnt::kModeB1iLegacy;
  cases[1].spacing_b1i = 24;
  cases[1].code_error_ticks = -0.1;
  cases[2].mode = lnt::kModeB1cPilot;
  cases[2].spacing_b1c = 1;
  cases[2].code_error_ticks = -0.025;
  cases[3].mode = lnt::kModeB1cPilot;
  cases[3].spacing_b1c = 8;
  cases[3].code_error_ticks = 0.1;
  cases[1].doppler_error_hz = -40.0;
  cases[3].doppler_error_hz = -40.0;
  TrackLimits limits;
  limits.epochs = 12.0;
  limits.code_limit_ticks = 0.06;
  run_track_cases(h, {satellite}, cases, limits);
}

}  // namespace lnt_tb
