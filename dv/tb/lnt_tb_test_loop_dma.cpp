// DMA tests with channels on their staged words: write errors, a full ring, a core reset mid-burst
#include <cinttypes>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr uint64_t kMarker = 0x5A5A5A5AA5A5A5A5ull;

lnt::SatelliteParams plain_satellite(lnt::Rng &rng) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 48.0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 2000.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

// Channels in manual operation on the truth of one satellite, each with dump
// records, so ring 1 gets a dump record per channel and epoch
void start_manual_channels(LoopHarness &h, unsigned count) {
  h.manual = true;
  const uint64_t s0 = h.last_index() + 6000;
  for (unsigned c = 0; c < count; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cPilot;
    setup.tag = 0x10 + c;
    h.configure(c, setup);
    h.start(c, h.truth(0, setup.mode, s0 + 101 * c));
  }
}

void setup_source(LoopHarness &h, Bench &tb) {
  h.start_signal({plain_satellite(tb.rng)}, 20000, 30000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
}

uint32_t ring_status(LoopHarness &h, unsigned ring) { return h.read(LNT_DMA_RING_STATUS(ring)); }

// Integrations the model closed without a record, over the channels
uint64_t missing(const LoopHarness &h, unsigned channels) {
  uint64_t count = 0;
  for (unsigned c = 0; c < channels; ++c) count += h.replay.missing_dumps(c);
  return count;
}

}  // namespace

// A write error on ring 1 stops it with WPTR before the failing record, ring 0
// carries on, and clearing ERR resumes ring 1
LNT_TEST(dma_resp_err, 12000000) {
  LoopHarness h(tb);
  setup_source(h, tb);
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000100000ull, 512, 0};
  plan.rings[1] = RingPlan{true, 0x0000200000ull, 600, 0};
  plan.max_len = 5;
  h.setup_dma(plan);
  h.enable_measurements(true);
  tb.axi.fail_when = [](const AxiBurst &burst) { return burst.id == 1 && burst.ring_serial == 9; };
  constexpr unsigned kChannels = 4;
  start_manual_channels(h, kChannels);

  h.wait_until([&] { return !tb.axi.failed().empty(); }, 8 * kEpochSampleCount,
               "the failing burst");
  const AxiBurst failed = tb.axi.failed().front();
  const uint32_t failed_word = uint32_t((failed.addr - plan.rings[1].base) / 8);
  h.wait_samples(kEpochSampleCount + kEpochSampleCount / 2);

  const uint32_t status = ring_status(h, 1);
  if (!(status & LNT_DMA_RING_STATUS_ERR) || !(status & LNT_DMA_RING_STATUS_FULL)) {
    error("ring 1 status 0x%08x after the error, expected ERR and FULL", status);
  }
  if (h.counter(LNT_CNT_DMA_RESP_ERR) != 1) error("DMA_RESP_ERR does not read 1");
  const uint32_t stopped_at = h.wptr(1);
  // The record that holds the failing burst's first word starts at WPTR
  if (failed_word < stopped_at || failed_word >= stopped_at + lnt::kDumpRecordWords) {
    error("ring 1 WPTR %u, but the failing burst starts at word %u", stopped_at, failed_word);
  }
  const uint32_t meas_before = h.wptr(0);
  const uint32_t dropped_before = h.counter(LNT_CNT_SYM_RING_FULL);
  if (dropped_before == 0) error("no record was dropped by the stopped ring 1");
  h.wait_samples(kEpochSampleCount);
  if (h.wptr(1) != stopped_at) error("ring 1 WPTR moved while ERR was set");
  if (h.wptr(0) == meas_before) error("ring 0 stopped with ring 1");
  if (h.counter(LNT_CNT_SYM_RING_FULL) <= dropped_before) {
    error("ring 1 stopped counting dropped records while ERR was set");
  }

  // Clearing ERR and FULL lets the ring go on from WPTR
  h.write(LNT_DMA_RING_STATUS(1), LNT_DMA_RING_STATUS_ERR | LNT_DMA_RING_STATUS_FULL);
  if (ring_status(h, 1) & (LNT_DMA_RING_STATUS_ERR | LNT_DMA_RING_STATUS_FULL)) {
    error("ring 1 status does not clear");
  }
  const size_t before = h.received.size();
  h.wait_samples(2 * kEpochSampleCount);
  size_t resumed = 0;
  for (size_t k = before; k < h.received.size(); ++k) resumed += h.received[k].ring == 1 ? 1 : 0;
  if (resumed < kChannels) error("ring 1 gave %zu records after ERR was cleared", resumed);
  if (h.received.size() > before && h.wptr(1) == stopped_at) error("ring 1 did not resume");

  const uint32_t dropped = h.counter(LNT_CNT_SYM_RING_FULL);
  h.finish({LNT_CNT_DMA_RESP_ERR, LNT_CNT_SYM_RING_FULL});
  // Records dropped at the head are counted; those in the failing burst and
  // in bursts issued after it are lost without a count.
  const uint64_t lost = missing(h, kChannels);
  if (lost < dropped || lost > dropped + 8) {
    error("%" PRIu64 " integrations lack a dump record, %u were counted as dropped", lost, dropped);
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

// A ring that the host does not drain fills up: whole records only, the rest
// dropped and counted, FULL and the threshold interrupt set
LNT_TEST(dma_ring_full, 12000000) {
  LoopHarness h(tb);
  setup_source(h, tb);
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000300000ull, 700, 0};
  plan.rings[1] = RingPlan{true, 0x0000400FC0ull, 64, 48};
  h.drain[1] = false;
  tb.axi.fill(plan.rings[1].base, plan.rings[1].size, kMarker);
  h.setup_dma(plan);
  h.enable_measurements(true);
  constexpr unsigned kChannels = 2;
  start_manual_channels(h, kChannels);

  // Five dump records fill 60 of the 63 usable words
  h.wait_samples(5 * kEpochSampleCount);
  const uint32_t full_at = h.wptr(1);
  if (full_at != 5 * lnt::kDumpRecordWords) error("ring 1 WPTR %u, expected 60", full_at);
  if (tb.axi.beats_stored(1) != full_at) {
    error("%" PRIu64 " words written to ring 1, WPTR is %u", tb.axi.beats_stored(1), full_at);
  }
  for (uint32_t k = full_at; k < plan.rings[1].size; ++k) {
    if (tb.axi.word(plan.rings[1].base + 8ull * k) != kMarker) {
      error("ring 1 word %u beyond WPTR was written", k);
    }
  }
  if (!(ring_status(h, 1) & LNT_DMA_RING_STATUS_FULL)) error("ring 1 FULL is not set");
  const uint32_t dropped = h.counter(LNT_CNT_SYM_RING_FULL);
  if (dropped == 0) error("SYM_RING_FULL reads 0 with a full ring");
  const uint32_t irq = h.read(LNT_IRQ_STATUS);
  if (!(irq & LNT_IRQ_SYM_RING_THR)) error("SYM_RING_THR is not set at 60 of 64 words");

  // The host drains the ring, and records flow again
  h.drain[1] = true;
  h.service();
  if (h.reader(1).rptr() != full_at) error("the host read %u words, not 60", h.reader(1).rptr());
  const size_t before = h.received.size();
  h.wait_samples(3 * kEpochSampleCount);
  size_t after = 0;
  for (size_t k = before; k < h.received.size(); ++k) after += h.received[k].ring == 1 ? 1 : 0;
  if (after < 2 * kChannels) error("ring 1 gave %zu records after it was drained", after);

  h.write(LNT_DMA_RING_STATUS(1), LNT_DMA_RING_STATUS_FULL);
  h.clear_irq(LNT_IRQ_SYM_RING_THR);
  const uint32_t dropped_total = h.counter(LNT_CNT_SYM_RING_FULL);
  h.finish({LNT_CNT_SYM_RING_FULL});
  if (missing(h, kChannels) != dropped_total) {
    error("%" PRIu64 " integrations lack a dump record, SYM_RING_FULL counted %u",
          missing(h, kChannels), dropped_total);
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

// A core reset with bursts in flight: no AXI valid during the reset, no
// protocol error after it, and the block writes correct records again
LNT_TEST(reset_core_dma, 12000000) {
  LoopHarness h(tb);
  setup_source(h, tb);
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000500000ull, 256, 0};
  plan.rings[1] = RingPlan{true, 0x0000600000ull, 512, 0};
  plan.max_len = 3;
  tb.axi.b_stall = StallConfig{200, 120, 0};
  tb.axi.w_stall = StallConfig{0, 0, 30};
  h.setup_dma(plan);
  h.enable_measurements(true);
  start_manual_channels(h, 8);
  h.wait_samples(2 * kEpochSampleCount);

  tb.wait_until([&] { return tb.axi.outstanding() >= 2; }, 200000, "bursts in flight");
  note("core reset with %" PRIu64 " bursts in flight", tb.axi.outstanding());
  tb.request_core_reset(24);
  h.after_core_reset();
  if (tb.axi.abandoned() == 0) error("stimulus: no burst was in flight at the reset");

  // The block comes back with reset registers; codes stay in the SRAM but the
  // table entries are reset, so everything is set up again
  tb.axi.b_stall = StallConfig{400, 60, 0};
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.setup_dma(plan);
  h.enable_measurements(true);
  start_manual_channels(h, 4);
  h.wait_samples(3 * kEpochSampleCount);
  h.finish({});
  if (h.replay.matched_dumps(0) < 2) error("stimulus: no dump record matched after the reset");
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

}  // namespace lnt_tb
