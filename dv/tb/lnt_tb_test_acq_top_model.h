// Acquisition model calls of the top-level tests, apart from the track model's header
#ifndef LNT_TB_TEST_ACQ_TOP_MODEL_H
#define LNT_TB_TEST_ACQ_TOP_MODEL_H

#include <cstdint>
#include <vector>

#include "lnt_model.h"

namespace lnt_tb {

constexpr uint32_t kAcqCaptureSamples = 163840;
constexpr unsigned kAcqConfirmBins = 5;
constexpr uint32_t kAcqRatioReset = 0x180;
constexpr uint32_t kAcqGridReset = 1;

struct AcqModelSample {
  int8_t i = 0;
  int8_t q = 0;
  bool gap = false;
};

struct AcqModelGrid {
  uint32_t center = 0;
  uint32_t dopp_start = 0;
  uint32_t dopp_step = 0;
  unsigned bins = 1;
  unsigned coh = 0;
  bool boc = false;
  bool narrow = false;  // one pass of 512 hypotheses around centre_phase
  uint32_t centre_phase = 0;
  uint32_t ratio = kAcqRatioReset;
};

struct AcqModelResult {
  bool detected = false;
  uint32_t peak = 0;
  uint32_t second = 0;
  uint32_t code_phase = 0;
  unsigned bin = 0;
  uint32_t doppler = 0;
  uint64_t index = 0;
};

// Capture of the samples from s0 on (samples[0] is sample s0) and the search
AcqModelResult acq_model_search(const std::vector<AcqModelSample> &samples, uint64_t s0,
                                const lnt::Chips &code, const AcqModelGrid &grid);
uint32_t acq_model_code_ticks(bool boc);
double acq_model_true_hypothesis(const lnt::Satellite &satellite, uint64_t s0, bool boc);
double acq_model_true_doppler(const lnt::Satellite &satellite, bool b1i);

}  // namespace lnt_tb

#endif
