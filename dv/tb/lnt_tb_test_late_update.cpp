// Loop updates held back past their dump by a stalled integration output, and the recovery
#include <cinttypes>

#include "lnt_tb_test_track_steps.h"

namespace lnt_tb {

namespace {

uint32_t raw_read(Bench &tb, uint32_t addr) {
  uint32_t value = 0;
  if (tb.raw_read(addr, value) != kRespOkay) error("read of 0x%05x refused", addr);
  return value;
}

}  // namespace

// Two B1C pilot channels in closed loop. The testbench holds lnt_dump's
// integration output from a quarter epoch after one dump to a quarter epoch
// after the third, so integrations k and k + 1 of each channel wait. The
// update from k is meant for the dump that ends k + 1, which passes during
// the hold, so it is late and counted. The update from k + 1 is meant for
// the dump after the release and is in time.
LNT_TEST(late_update, 9000000) {
  constexpr unsigned kChannels = 2;
  constexpr uint32_t kBit = LNT_IRQ_COUNTER(LNT_CNT_LATE_UPDATE);
  LoopHarness h(tb);
  lnt::SatelliteParams satellite = random_satellite(tb.rng, 55.0, -1.0);
  std::vector<TrackCase> cases(kChannels);
  cases[1].doppler_error_hz = -30.0;
  cases[1].code_error_ticks = -0.05;
  TrackLimits limits;
  limits.epochs = 11.0;
  limits.during = [&](uint64_t s0) {
    tb.write(LNT_IRQ_ENABLE, kBit);
    if (h.last_index() < s0 + 3 * kEpochSampleCount) {
      h.wait_samples(s0 + 3 * kEpochSampleCount - h.last_index());
    }
    if (raw_read(tb, LNT_COUNTER(LNT_CNT_LATE_UPDATE)) != 0) error("LATE_UPDATE counts before the hold");
    if (tb.irq) error("irq high before the hold");

    const uint64_t quarter = kEpochSampleCount / 4;
    const uint64_t edge0 = next_epoch_edge(h, 0, h.last_index() + 1);
    const uint64_t edge1 = next_epoch_edge(h, 0, edge0 + 1);
    const uint64_t edge2 = next_epoch_edge(h, 0, edge1 + 1);
    h.wait_samples(edge0 + quarter - h.last_index());
    tb.hold_integrations = true;
    h.wait_samples(edge2 + quarter - h.last_index());
    tb.hold_integrations = false;
    note("integration output held from sample %" PRIu64 " to %" PRIu64 ", over the dumps near "
         "%" PRIu64 " and %" PRIu64,
         edge0 + quarter, edge2 + quarter, edge1, edge2);
    h.wait_samples(quarter / 2);

    const uint32_t late = raw_read(tb, LNT_COUNTER(LNT_CNT_LATE_UPDATE));
    const uint32_t status = raw_read(tb, LNT_IRQ_STATUS);
    const uint32_t overflow = raw_read(tb, LNT_COUNTER(LNT_CNT_DUMPQ_OVERFLOW));
    note("after the hold: LATE_UPDATE %u, IRQ_STATUS 0x%08x", late, status);
    if (late != kChannels) error("LATE_UPDATE reads %u after the hold, expected %u", late, kChannels);
    if (!(status & kBit)) error("IRQ_STATUS 0x%08x lacks LATE_UPDATE", status);
    if (!tb.irq) error("irq low with LATE_UPDATE set and enabled");
    if (overflow != 0) error("DUMPQ_OVERFLOW reads %u after a hold of two integrations", overflow);

    // Nothing more is late once the output flows again
    h.wait_samples(2 * kEpochSampleCount);
    const uint32_t later = raw_read(tb, LNT_COUNTER(LNT_CNT_LATE_UPDATE));
    if (later != late) error("LATE_UPDATE went on from %u to %u after the hold ended", late, later);
    tb.write(LNT_COUNTER(LNT_CNT_LATE_UPDATE), 0u);
    h.clear_irq(kBit);
    tb.check_irq_pin();
    if (tb.irq) error("irq high after LATE_UPDATE was cleared");
    tb.write(LNT_IRQ_ENABLE, 0u);
    h.wait_samples(2 * kEpochSampleCount);
    if (raw_read(tb, LNT_COUNTER(LNT_CNT_LATE_UPDATE)) != 0) error("LATE_UPDATE counts after the recovery");
    if (raw_read(tb, LNT_IRQ_STATUS) & kBit) error("LATE_UPDATE set again after the recovery");
  };
  run_track_cases(h, {satellite}, cases, limits);
}

}  // namespace lnt_tb
