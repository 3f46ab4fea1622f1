// Stimulus sources and register steps shared by the tests
#ifndef LNT_TB_STEPS_H
#define LNT_TB_STEPS_H

#include "lnt_tb.h"

namespace lnt_tb {

#define LNT_TEST(name, watchdog)                                              \
  static void test_##name(Bench &tb);                                         \
  static const TestRegistration registration_##name(#name, watchdog, test_##name); \
  static void test_##name(Bench &tb)

uint32_t smp_cfg_value(unsigned bits, bool sign_mag, bool dc_en, bool blank_en, unsigned dc_shift);
SourceConfig uniform_source(unsigned epoch_min = 40, unsigned epoch_max = 200);
SourceConfig signal_source(lnt::Rng &rng, unsigned bits, bool sign_mag, double dc_i, double dc_q);

// Steps that wait for the stream and for the sample side
void start_traffic(Bench &tb, const SourceConfig &source);
void wait_smp_ready(Bench &tb);

// Reads of sample-path state, checked against the model around the read
void check_dc_est(Bench &tb);
void check_index(Bench &tb);
void check_blanked(Bench &tb);
// Reads HIST_SEQ, the bins and HIST_SEQ again, and gives false if a window ended
// in between. Banks from sequence number full_from on must hold two counts per
// sample of the window.
bool check_hist_bank(Bench &tb, unsigned window, uint32_t full_from, uint32_t &seq);

// Time mark
uint32_t tmark_ctrl(Bench &tb);
void arm_time_mark(Bench &tb, uint64_t target);

}  // namespace lnt_tb

#endif
