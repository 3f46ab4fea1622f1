// Sample FIFO overflow from a sample clock running faster than the core's rounds, and the recovery
#include <cinttypes>
#include <vector>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr uint64_t kRecordMargin = 400;

// The burst brings 24 captures within about ten core cycles, so the FIFO of
// 16 overflows whatever its level. The slow edges after it drain the FIFO
// again, since the core takes a sample every round.
constexpr uint32_t kBurstPeriodPs = 1000;
constexpr unsigned kBurstEdges = 24;
constexpr uint32_t kDrainPeriodPs = 32000;
constexpr unsigned kDrainEdges = 320;

lnt::SatelliteParams quiet_satellite(lnt::Rng &rng) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 48.0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 2500.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

uint32_t counter(Bench &tb, unsigned n) {
  uint32_t value = 0;
  if (tb.raw_read(LNT_COUNTER(n), value) != kRespOkay) error("COUNTER(%u) read refused", n);
  return value;
}

uint32_t irq_status(Bench &tb) {
  uint32_t value = 0;
  if (tb.raw_read(LNT_IRQ_STATUS, value) != kRespOkay) error("IRQ_STATUS read refused");
  return value;
}

}  // namespace

LNT_TEST(fifo_overflow, 7000000) {
  constexpr unsigned kChannels = 2;
  constexpr uint32_t kBits =
      LNT_IRQ_COUNTER(LNT_CNT_FIFO_OVERFLOW) | LNT_IRQ_COUNTER(LNT_CNT_SAMPLE_GAP);
  LoopHarness h(tb);
  h.gap_allowed = true;
  h.start_signal({quiet_satellite(tb.rng)}, 8000, 10000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  DmaPlan dma;
  dma.rings[0] = RingPlan{true, 0x0000700000ull, 1024, 0};
  dma.rings[1] = RingPlan{true, 0x0000800000ull, 2048, 0};
  dma.max_len = 3;
  h.setup_dma(dma);
  h.enable_measurements(true);
  h.manual = true;
  const uint64_t s0 = h.last_index() + LNT_START_LEAD_SAMPLES + 2000;
  for (unsigned c = 0; c < kChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cPilot;
    setup.tag = 0x30 + c;
    h.configure(c, setup);
    h.start(c, h.truth(0, setup.mode, s0 + 211 * c));
  }
  tb.write(LNT_IRQ_ENABLE, kBits);
  h.wait_samples(kEpochSampleCount + kEpochSampleCount / 2);
  if (counter(tb, LNT_CNT_FIFO_OVERFLOW) != 0) error("FIFO_OVERFLOW counts before the burst");
  if (irq_status(tb) & kBits) error("FIFO_OVERFLOW or SAMPLE_GAP status set before the burst");
  if (tb.irq) error("irq high before the burst");
  const uint64_t dumps_before = h.replay.matched_dumps(0) + h.replay.matched_dumps(1);

  // Gap flags as delivered, each also an overflow for the bench's register model
  std::vector<uint64_t> gaps;
  const auto harness_deliver = tb.on_deliver;
  tb.on_deliver = [&, harness_deliver](const Delivered &d) {
    harness_deliver(d);
    if (d.gap) {
      gaps.push_back(d.index);
      tb.regs.irq_event(LNT_CNT_FIFO_OVERFLOW, tb.cycle);
    }
  };

  // The stream checker realigns after each gap, with the lost captures skipped
  const uint64_t burst_index = h.last_index();
  tb.stream.allow_overflow(true);
  tb.smp.force_period(kBurstPeriodPs, kBurstEdges);
  tb.smp.force_period(kDrainPeriodPs, kDrainEdges);
  h.wait_cycles(40000);
  if (tb.smp.period_forced()) error("testbench: the forced sample periods did not end");
  h.wait_samples(2000);
  tb.stream.allow_overflow(false);
  if (!tb.stream.locked()) error("the sample stream is not aligned after the overflow");

  const uint32_t overflows = counter(tb, LNT_CNT_FIFO_OVERFLOW);
  const uint32_t gap_count = counter(tb, LNT_CNT_SAMPLE_GAP);
  const uint32_t status = irq_status(tb);
  note("burst of %u edges at %u ps: %zu samples delivered with the gap flag, FIFO_OVERFLOW %u, "
       "SAMPLE_GAP %u, IRQ_STATUS 0x%08x",
       kBurstEdges, kBurstPeriodPs, gaps.size(), overflows, gap_count, status);
  if (gaps.empty()) error("stimulus: no sample arrived with the gap flag after the burst");
  if (overflows != gaps.size()) {
    error("FIFO_OVERFLOW reads %u after %zu gap flags from overflows", overflows, gaps.size());
  }
  if (gap_count != gaps.size()) {
    error("SAMPLE_GAP reads %u after %zu gap flags from overflows", gap_count, gaps.size());
  }
  if ((status & kBits) != kBits) error("IRQ_STATUS 0x%08x lacks FIFO_OVERFLOW or SAMPLE_GAP", status);
  if (!tb.irq) error("irq low with FIFO_OVERFLOW and SAMPLE_GAP set and enabled");
  for (uint64_t index : gaps) {
    if (index < burst_index || index > burst_index + 400) {
      error("gap flag on sample %" PRIu64 ", far from the burst at sample %" PRIu64, index,
            burst_index);
    }
  }

  // Recovery: the host clears the counters and the bits, and nothing returns
  tb.write(LNT_COUNTER(LNT_CNT_FIFO_OVERFLOW), 0u);
  tb.write(LNT_COUNTER(LNT_CNT_SAMPLE_GAP), 0u);
  h.clear_irq(kBits);
  const uint64_t cleared_at = h.last_index();
  tb.check_irq_pin();
  if (tb.irq) error("irq high after FIFO_OVERFLOW and SAMPLE_GAP were cleared");
  h.wait_samples(2 * kEpochSampleCount);
  h.service();
  if (counter(tb, LNT_CNT_FIFO_OVERFLOW) != 0) error("FIFO_OVERFLOW counts after the recovery");
  if (counter(tb, LNT_CNT_SAMPLE_GAP) != 0) error("SAMPLE_GAP counts after the recovery");
  if (irq_status(tb) & kBits) error("FIFO_OVERFLOW or SAMPLE_GAP set again after the recovery");

  // The GAP flag of the measurement records follows status bit SAMPLE_GAP
  unsigned with_gap = 0;
  unsigned after_clear = 0;
  for (unsigned c = 0; c < kChannels; ++c) {
    for (const lnt::MeasRecord &record : h.meas[c]) {
      const std::string what = lnt::describe(record);
      if (!gaps.empty() && record.index + kRecordMargin < gaps.front() && record.gap) {
        error("%s: GAP before the overflow", what.c_str());
      }
      if (!gaps.empty() && record.index > gaps.front() + kRecordMargin &&
          record.index + kRecordMargin < cleared_at) {
        if (!record.gap) error("%s: no GAP between the overflow and the clear", what.c_str());
        ++with_gap;
      }
      if (record.index > cleared_at + kRecordMargin) {
        if (record.gap) error("%s: GAP after the status bit was cleared", what.c_str());
        ++after_clear;
      }
    }
  }
  note("%u measurement records with GAP, %u after the clear", with_gap, after_clear);
  if (after_clear == 0) error("stimulus: no measurement record after the clear");

  tb.on_deliver = harness_deliver;
  h.finish({});
  const uint64_t dumps_after = h.replay.matched_dumps(0) + h.replay.matched_dumps(1);
  if (dumps_after < dumps_before + 2 * kChannels) {
    error("stimulus: only %" PRIu64 " dump records matched after the overflow",
          dumps_after - dumps_before);
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

}  // namespace lnt_tb
