// Joint mode in closed loop at both ends of the Doppler range, under a fast vehicle's Doppler rate
#include "lnt_tb_test_track_steps.h"

namespace lnt_tb {

// Mode 5 at +49.9 kHz and -49.9 kHz apparent B1C Doppler, the carrier its
// loop controls, each moving outward at 300 Hz/s as in b1i_doppler_ends. The
// B1I carrier, which PULL_IN tracks on its prompt, then sits at 109/110 of
// that less the subcarrier.
LNT_TEST(joint_doppler_ends, 10000000) {
  constexpr double kB1cEdgeHz = 49900.0;
  constexpr double kB1cRateHzS = 300.0;
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> satellites;
  for (int sign : {1, -1}) {
    lnt::SatelliteParams satellite = random_satellite(tb.rng, 55.0, -1.0);
    satellite.doppler_hz = sign * kB1cEdgeHz;
    satellite.doppler_rate_hz_s = sign * kB1cRateHzS;
    satellites.push_back(satellite);
  }
  std::vector<TrackCase> cases(2);
  for (unsigned c = 0; c < 2; ++c) {
    cases[c].mode = lnt::kModeJoint;
    cases[c].satellite = c;
    cases[c].doppler_error_hz = c == 0 ? 40.0 : -40.0;
    cases[c].code_error_ticks = c == 0 ? 0.1 : -0.1;
  }
  TrackLimits limits;
  limits.epochs = 14.0;
  limits.code_limit_ticks = 0.06;

  // Nothing of a running channel's own generation may be dropped, so
  // STALE_DROP must still read 0 before the stops at the end
  limits.at_end = [&h] {
    for (unsigned c = 0; c < 2; ++c) {
      note("channel %u: SEQ_CH_STATE 0x%08x at the end", c, h.seq_state(c));
    }
    const uint32_t stale = h.counter(LNT_CNT_STALE_DROP);
    if (stale != 0) error("STALE_DROP reads %u before the channels are stopped", stale);
  };
  run_track_cases(h, satellites, cases, limits);
}

}  // namespace lnt_tb
