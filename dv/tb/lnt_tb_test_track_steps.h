// Short closed-loop runs of several channels from host handoffs, replayed bit for bit
#ifndef LNT_TB_TEST_TRACK_STEPS_H
#define LNT_TB_TEST_TRACK_STEPS_H

#include <functional>
#include <vector>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

struct TrackCase {
  unsigned mode = lnt::kModeB1cPilot;
  unsigned spacing_b1i = 8;
  unsigned spacing_b1c = 4;
  unsigned satellite = 0;
  double doppler_error_hz = 40.0;
  double code_error_ticks = 0.05;
};

// What the last measurement record of each channel must show. In mode 1 the
// frequency error is that of the B1I carrier.
struct TrackLimits {
  double epochs = 12.0;
  double freq_shrink = 0.92;
  double code_limit_ticks = 0.1;
  // Runs once every channel is running, before the rest of the run
  std::function<void(uint64_t s0)> during;
  // Runs after the last state check, before the channels are stopped
  std::function<void()> at_end;
};

// Channel c runs case c with its own pull-in and lock profiles (2c and 2c + 1),
// whose DLL gain follows its spacing. Every dump and measurement record is
// checked against the replay, and each channel must still be in PULL_IN or
// PLL_LOCK at the end with its errors within the limits.
void run_track_cases(LoopHarness &h, const std::vector<lnt::SatelliteParams> &satellites,
                     const std::vector<TrackCase> &cases, const TrackLimits &limits);

}  // namespace lnt_tb

#endif
