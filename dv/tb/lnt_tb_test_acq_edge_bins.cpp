// Host searches in the edge bins of a plus or minus 50 kHz grid, against the acquisition model
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_acq_top.h"

namespace lnt_tb {

namespace {

constexpr double kEdgeHz = 50000.0;
constexpr double kBinHz = 500.0;
constexpr uint32_t kStep500Hz = 53687;
constexpr unsigned kB1iPasses = 8;
constexpr unsigned kB1cPasses = 80;
constexpr uint32_t kPassCycles = 32768;

uint32_t hz_word(double hz) {
  return uint32_t(int32_t(std::llround(hz * 4294967296.0 / lnt::kSampleRate)));
}

void search(AcqTop &a, const HostRequest &request, int satellite, unsigned passes,
            const char *what) {
  a.push(request, kRespOkay, what);
  a.h.write(LNT_CTRL, LNT_CTRL_ACQ_EN);
  const uint64_t budget = uint64_t(kAcqCaptureSamples) * 12 +
                          uint64_t(request.bins) * passes * kPassCycles * 2 + 200000;
  a.wait_result(1, budget);
  a.h.write(LNT_CTRL, 0);
  const ResultRegs seen = a.read_result();
  a.check_result(request, seen, satellite, what);
  // A code-period transition inside a block can cancel a strong signal, so a
  // miss is judged by the model comparison above
  if (!seen.detected) note("%s: not detected, as the model has it", what);
  a.h.write(LNT_ACQ_RES_POP, 1);
  a.h.clear_irq(LNT_IRQ_ACQ_DONE);
}

}  // namespace

// Satellite 0 at -49.9 kHz and satellite 1 at +49.9 kHz of apparent B1I
// Doppler, satellite 2 at +49.9 kHz of B1C Doppler. Each request covers the
// two outermost 500 Hz bins at one end of a grid from -50 kHz to +50 kHz.
LNT_TEST(acq_edge_bins, 16000000) {
  constexpr double kToB1c = 110.0 / 109.0;
  AcqTop a(tb);
  const std::vector<lnt::SatelliteParams> params{
      acq_satellite(tb.rng, 56.0, -49900.0 * kToB1c), acq_satellite(tb.rng, 56.0, 49900.0 * kToB1c),
      acq_satellite(tb.rng, 56.0, 49900.0)};
  a.begin_signal(params);
  for (unsigned k = 0; k < params.size(); ++k) a.h.load_satellite(k);

  HostRequest low;
  low.center = uint32_t(-int64_t(LNT_LOOP_F_SC_RESET));
  low.entry = 0;
  low.boc = false;
  low.dopp_start = hz_word(-kEdgeHz);
  low.dopp_step = kStep500Hz;
  low.bins = 2;
  low.tag = 0x41;
  search(a, low, 0, kB1iPasses, "B1I at -49.9 kHz, bins -50 and -49.5 kHz");

  HostRequest high = low;
  high.entry = 4;
  high.dopp_start = hz_word(kEdgeHz - kBinHz);
  high.tag = 0x42;
  search(a, high, 1, kB1iPasses, "B1I at +49.9 kHz, bins +49.5 and +50 kHz");

  HostRequest b1c;
  b1c.center = 0;
  b1c.entry = 9;
  b1c.boc = true;
  b1c.dopp_start = hz_word(kEdgeHz);
  b1c.dopp_step = kStep500Hz;
  b1c.bins = 1;
  b1c.tag = 0x43;
  search(a, b1c, 2, kB1cPasses, "B1C at +49.9 kHz, bin +50 kHz");
  a.finish(0);
}

}  // namespace lnt_tb
