// Acquisition model calls of the top-level tests
#include "lnt_tb_test_acq_top_model.h"

#include "lnt_acq_model.h"
#include "lnt_regs.h"

namespace lnt_tb {

static_assert(kAcqCaptureSamples == lnt::kAcqCaptureSamples, "capture length");
static_assert(kAcqConfirmBins == lnt::kAcqConfirmBins, "confirmation bins");
static_assert(kAcqRatioReset == lnt::kAcqRatioReset, "ratio reset value");

AcqModelResult acq_model_search(const std::vector<AcqModelSample> &samples, uint64_t s0,
                                const lnt::Chips &code, const AcqModelGrid &grid) {
  std::vector<lnt::AcqSample> stream;
  stream.reserve(samples.size());
  for (const AcqModelSample &s : samples) {
    lnt::AcqSample sample;
    sample.i = s.i;
    sample.q = s.q;
    sample.gap = s.gap;
    stream.push_back(sample);
  }
  const lnt::AcqSnapshot snapshot = lnt::acq_capture(stream, s0, s0, grid.center);
  lnt::AcqGrid search;
  search.dopp_start = grid.dopp_start;
  search.dopp_step = grid.dopp_step;
  search.bins = grid.bins;
  search.coh = grid.coh;
  search.boc = grid.boc;
  search.narrow = grid.narrow;
  search.centre = grid.centre_phase;
  search.f_tick = LNT_LOOP_F_TICK_RESET;
  const lnt::AcqResult result = lnt::acq_search(snapshot, code, search, grid.ratio);
  AcqModelResult out;
  out.detected = result.detected;
  out.peak = result.peak;
  out.second = result.second;
  out.code_phase = result.code_phase;
  out.bin = result.bin;
  out.doppler = result.doppler;
  out.index = result.index;
  return out;
}

uint32_t acq_model_code_ticks(bool boc) { return lnt::acq_code_ticks(boc); }

double acq_model_true_hypothesis(const lnt::Satellite &satellite, uint64_t s0, bool boc) {
  return lnt::acq_true_hypothesis(satellite, s0, boc);
}

double acq_model_true_doppler(const lnt::Satellite &satellite, bool b1i) {
  return lnt::acq_true_doppler(satellite, b1i);
}

}  // namespace lnt_tb
