// Carrier bound shared by the pull-in runs at the ends of the Doppler range
#ifndef LNT_TB_TEST_DOPPLER_ENDS_H
#define LNT_TB_TEST_DOPPLER_ENDS_H

#include <cmath>
#include <vector>

#include "lnt_tb_test_track_steps.h"

namespace lnt_tb {

// Word noise of the pull-in carrier loop of run_track_cases (a 40 Hz
// second-order PLL beside a 15 Hz first-order FLL on e_f), in Hz, for a B1I
// prompt at cn0_dbhz. The loop filter equations of the specification are run
// linearized, once with a unit error on e_p and once on e_f in the first
// integration, and the squared word responses are weighted by the variance of
// each discriminator: e_p is the angle of a 1 ms prompt, e_f the difference
// of the angles of two 0.5 ms halves.
inline double pullin_word_sigma_hz(double cn0_dbhz) {
  constexpr double kT0 = 1.0e-3;
  constexpr unsigned kIntegrations = 600;
  const double wp = 40.0 / 0.53;
  const double wf = 15.0 / 0.53;
  const auto response = [&](bool on_fll) {
    std::vector<double> word(kIntegrations + 2, 0.0);
    double v = 0.0;
    double replica = 0.0;
    double energy = 0.0;
    for (unsigned k = 0; k < kIntegrations; ++k) {
      const double kick = k == 0 ? 1.0 : 0.0;
      const double e_p = -(replica + word[k] * kT0 / 2) + (on_fll ? 0.0 : kick);
      const double e_f = -word[k] * kT0 / 2 + (on_fll ? kick : 0.0);
      const double ehat = e_p + (v - word[k]) * kT0 / 2 + (v - word[k + 1]) * kT0;
      v += wp * wp * kT0 * ehat + 2000.0 * 1.414 * wf * kT0 * e_f;
      word[k + 2] = v + 1.414 * wp * ehat;
      replica += word[k] * kT0;
      energy += word[k] * word[k];
    }
    return energy;
  };
  const double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  const double sigma_p = 1.0 / (2.0 * M_PI * std::sqrt(2.0 * cn0 * kT0));
  const double sigma_half = 1.0 / (2.0 * M_PI * std::sqrt(cn0 * kT0));
  const double sigma_f = std::sqrt(2.0) * sigma_half;
  return std::sqrt(response(false) * sigma_p * sigma_p + response(true) * sigma_f * sigma_f);
}

}  // namespace lnt_tb

#endif
