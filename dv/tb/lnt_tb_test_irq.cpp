// Interrupt sources raised by their own events at the top level, through IRQ_STATUS, IRQ_PENDING and the pin
#include <cinttypes>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kBitHistReady = 16;
constexpr unsigned kBitTimeMark = 17;
constexpr unsigned kBitMeasEpoch = 18;
constexpr unsigned kBitChanEvent = 19;
constexpr unsigned kBitAcqDone = 20;
constexpr unsigned kBitMeasRingThr = 21;
constexpr unsigned kBitSymRingThr = 22;

// The pin is registered, so it follows IRQ_STATUS AND IRQ_ENABLE one cycle
// after the register changes. These many cycles after a write response are
// enough to see it.
constexpr unsigned kPinCycles = 3;
constexpr unsigned kPollCycles = 100;
constexpr unsigned kStallSpan = 3000;

constexpr unsigned kManualChannels = 8;
constexpr unsigned kLateChannel = 10;
constexpr unsigned kCommandChannel = 11;
constexpr unsigned kUnloadedEntry = 60;

lnt::SatelliteParams quiet_satellite(lnt::Rng &rng) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 46.0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 1500.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

class IrqProbe {
 public:
  explicit IrqProbe(LoopHarness &harness) : h(harness), tb(harness.tb) {}

  uint32_t status() {
    uint32_t value = 0;
    if (tb.raw_read(LNT_IRQ_STATUS, value) != kRespOkay) error("IRQ_STATUS read refused");
    return value;
  }

  uint32_t pending() {
    uint32_t value = 0;
    if (tb.raw_read(LNT_IRQ_PENDING, value) != kRespOkay) error("IRQ_PENDING read refused");
    return value;
  }

  uint32_t counter(unsigned n) { return h.counter(n); }

  void wait_status(uint32_t mask, uint64_t max_cycles, const char *what) {
    const Cycle until = tb.cycle + max_cycles;
    while ((status() & mask) != mask) {
      if (tb.cycle > until) fail_now("timed out after %" PRIu64 " cycles waiting for %s", max_cycles, what);
      h.wait_cycles(kPollCycles);
    }
  }

  void pin(bool expected, const char *format, const char *name) {
    tb.wait_cycles(kPinCycles);
    if (tb.irq != expected) {
      error(format, name);
    }
  }

  void enable(uint32_t mask) { tb.write(LNT_IRQ_ENABLE, mask); }

  // Write one to clear, after telling the bench's register model of the event
  void clear(uint32_t mask) {
    for (unsigned bit = 0; bit < 32; ++bit) {
      if (mask & (1u << bit)) tb.regs.irq_event(bit, tb.cycle);
    }
    tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
    tb.write(LNT_IRQ_STATUS, mask);
  }

  // One source: its bit stays clear until the event, the pin rises only with
  // the enable, and a write of one clears the bit and drops the pin
  void exercise(unsigned bit, const char *name, bool enable_first, uint64_t max_cycles,
                const std::function<void()> &raise, const std::function<void()> &quiet = nullptr) {
    const uint32_t mask = 1u << bit;
    enable(enable_first ? mask : 0u);
    if (status() & mask) error("%s: IRQ_STATUS bit set before its event", name);
    pin(false, "%s: irq high before the event", name);
    raise();
    wait_status(mask, max_cycles, name);
    if (enable_first) {
      pin(true, "%s: irq low with the bit set and enabled", name);
    } else {
      pin(false, "%s: irq high with the bit set but not enabled", name);
      if (pending() & mask) error("%s: IRQ_PENDING shows a bit that is not enabled", name);
      enable(mask);
      pin(true, "%s: irq stays low once the set bit is enabled", name);
    }
    if (!(pending() & mask)) error("%s: IRQ_PENDING lacks the set and enabled bit", name);
    if (quiet) quiet();
    clear(mask);
    tb.wait_cycles(kPinCycles);
    if (tb.irq) error("%s: irq high after the write one to clear", name);
    if (status() & mask) error("%s: IRQ_STATUS bit still set after the write one to clear", name);
    enable(0);
    raised |= mask;
  }

  // Two set bits: the level stays while either enabled bit is set
  void level(unsigned first, unsigned second, const char *name) {
    const uint32_t a = 1u << first;
    const uint32_t b = 1u << second;
    if ((status() & (a | b)) != (a | b)) error("%s: both bits should be set", name);
    enable(0);
    pin(false, "%s: irq high with nothing enabled", name);
    enable(a);
    pin(true, "%s: irq low with the first bit enabled", name);
    enable(a | b);
    clear(a);
    pin(true, "%s: irq dropped while the second bit is still set and enabled", name);
    if (status() & a) error("%s: the first bit did not clear", name);
    if (!(status() & b)) error("%s: clearing the first bit cleared the second", name);
    clear(b);
    pin(false, "%s: irq high after both bits were cleared", name);
    enable(0);
    raised |= a | b;
  }

  // A counter and its status bit after the event
  void expect_counted(unsigned n, const char *name) {
    const uint32_t value = counter(n);
    if (value == 0) error("%s: COUNTER(%u) reads 0 after its event", name, n);
  }

  LoopHarness &h;
  Bench &tb;
  uint32_t raised = 0;
};

}  // namespace

LNT_TEST(irq_sources, 9000000) {
  start_traffic(tb, uniform_source(2000, 3000));
  LoopHarness h(tb);
  IrqProbe p(h);

  // Sample path and register bus
  p.exercise(LNT_CNT_REG_REFUSED, "REG_REFUSED", false, 2000, [&] { tb.read(0x0000Cu); });
  p.exercise(LNT_CNT_SAMPLE_GAP, "SAMPLE_GAP", true, 40000, [&] {
    tb.smp.request_reset(12);
    tb.wait_until([&] { return tb.smp.in_reset(); }, 2000, "the sample reset");
    tb.wait_until([&] { return !tb.smp.in_reset(); }, 2000, "the end of the sample reset");
    wait_smp_ready(tb);
  });
  tb.read(LNT_COUNTER(LNT_CNT_SAMPLE_GAP));
  tb.write(LNT_COUNTER(LNT_CNT_SAMPLE_GAP), 0);
  const uint32_t hist_cfg = 4u | LNT_SMP_HIST_EN;
  p.exercise(kBitHistReady, "HIST_READY", false, 4000, [&] { tb.write(LNT_SMP_HIST_CFG, hist_cfg); },
             [&] {
               tb.write(LNT_SMP_HIST_CFG, LNT_SMP_HIST_CFG_RESET);
               tb.wait_cycles(400);
             });
  p.exercise(LNT_CNT_BLANKED, "BLANKED", true, 4000,
             [&] {
               tb.write(LNT_SMP_BLANK, 0u);
               tb.write(LNT_SMP_CFG, LNT_SMP_CFG_RESET | LNT_SMP_CFG_BLANK_EN);
             },
             [&] {
               tb.write(LNT_SMP_CFG, LNT_SMP_CFG_RESET);
               tb.write(LNT_SMP_BLANK, LNT_SMP_BLANK_RESET);
               tb.wait_cycles(400);
               p.expect_counted(LNT_CNT_BLANKED, "BLANKED");
               tb.write(LNT_COUNTER(LNT_CNT_BLANKED), 0);
             });
  p.exercise(kBitTimeMark, "TIME_MARK", false, 60000,
             [&] { arm_time_mark(tb, tb.smp.captured() + 1500); });

  // A refused push sets ACQ_REFUSED and REG_REFUSED together
  h.write(LNT_ACQ_CODE, kUnloadedEntry);
  h.write_expect(LNT_ACQ_PUSH, LNT_ACQ_PUSH_GO, kRespSlverr);
  p.wait_status(LNT_IRQ_COUNTER(LNT_CNT_ACQ_REFUSED) | LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED), 2000,
                "ACQ_REFUSED and REG_REFUSED");
  p.expect_counted(LNT_CNT_ACQ_REFUSED, "ACQ_REFUSED");
  tb.write(LNT_COUNTER(LNT_CNT_ACQ_REFUSED), 0);
  p.level(LNT_CNT_ACQ_REFUSED, LNT_CNT_REG_REFUSED, "ACQ_REFUSED with REG_REFUSED");

  // MEAS_EPOCH recurs, so it is cleared just after one epoch and the next one raises it
  const uint64_t flags = h.epoch_flags;
  h.wait_until([&] { return h.epoch_flags > flags; }, 10000, "a measurement epoch");
  tb.wait_cycles(200);
  p.clear(1u << kBitMeasEpoch);
  const uint32_t epochs_before = h.read(LNT_MEAS_EPOCHS);
  p.exercise(kBitMeasEpoch, "MEAS_EPOCH", true, 80000, [] {});
  if (h.read(LNT_MEAS_EPOCHS) == epochs_before) error("MEAS_EPOCHS did not count the epoch");

  // Channels in manual operation on the truth, with both rings small and undrained
  h.start_signal({quiet_satellite(tb.rng)}, 3000, 5000);
  h.write(LNT_CTRL, h.read(LNT_CTRL) | LNT_CTRL_TRACK_EN);
  h.load_satellite(0);

  // A start whose sample has passed raises START_LATE, an enabled event
  LoopChannel late;
  late.mode = lnt::kModeB1cPilot;
  late.tag = 0x70;
  h.configure(kLateChannel, late);
  h.write(LNT_SEQ_CH_EVENT_EN(kLateChannel), LNT_SEQ_CH_EVENT_START_LATE);
  p.exercise(kBitChanEvent, "CHAN_EVENT of START_LATE", false, 20000,
             [&] {
               const uint32_t block = LNT_NCO_REG(kLateChannel, 0);
               h.write(block + LNT_NCO_STG_CODE_TICK, 0);
               h.write(block + LNT_NCO_STG_EPOCH, 0);
               h.write(block + LNT_NCO_STG_START_LO, uint32_t(h.last_index()));
               h.write(block + LNT_NCO_STG_START_HI, uint32_t(h.last_index() >> 32));
               h.write(block + LNT_NCO_START, LNT_NCO_START_GO);
             },
             [&] {
               const uint32_t events = h.read(LNT_SEQ_CH_EVENT(kLateChannel));
               if (!(events & LNT_SEQ_CH_EVENT_START_LATE)) {
                 error("SEQ_CH_EVENT(%u) reads 0x%02x without START_LATE", kLateChannel, events);
               }
               const uint32_t run = h.read(LNT_NCO_REG(kLateChannel, LNT_NCO_STATUS));
               if ((run & LNT_NCO_STATUS_START_LATE) == 0 ||
                   (run & LNT_NCO_STATUS_RUN_MASK) != LNT_NCO_RUN_STOPPED) {
                 error("NCO_STATUS(%u) 0x%08x after a late start, expected START_LATE and stopped",
                       kLateChannel, run);
               }
               if (h.read(LNT_SEQ_EVENT_SUMMARY) != (1u << kLateChannel)) {
                 error("SEQ_EVENT_SUMMARY does not show channel %u alone", kLateChannel);
               }
               // The summary follows the event bits, CHAN_EVENT is cleared on its own
               h.write(LNT_SEQ_CH_EVENT(kLateChannel), LNT_SEQ_CH_EVENT_MASK);
               if (h.read(LNT_SEQ_EVENT_SUMMARY) != 0) error("SEQ_EVENT_SUMMARY stays set");
               if (!(p.status() & (1u << kBitChanEvent))) {
                 error("CHAN_EVENT cleared with the channel's event bits");
               }
             });

  // STATE events: every occurrence sets CHAN_EVENT, also with the event bit still set
  LoopChannel commanded = late;
  commanded.tag = 0x71;
  h.configure(kCommandChannel, commanded);
  h.write(LNT_SEQ_CH_EVENT_EN(kCommandChannel), LNT_SEQ_CH_EVENT_STATE);
  p.exercise(kBitChanEvent, "CHAN_EVENT of a state change", true, 4000,
             [&] { h.write(LNT_SEQ_CH_CMD(kCommandChannel), LNT_CMD_ACQUIRE); });
  p.exercise(kBitChanEvent, "CHAN_EVENT of a second state change", true, 4000, [&] {
    if (!(h.read(LNT_SEQ_CH_EVENT(kCommandChannel)) & LNT_SEQ_CH_EVENT_STATE)) {
      error("SEQ_CH_EVENT(%u) lacks STATE after ACQUIRE", kCommandChannel);
    }
    h.write(LNT_SEQ_CH_CMD(kCommandChannel), LNT_CMD_STOP);
  });
  h.write(LNT_SEQ_CH_EVENT(kCommandChannel), LNT_SEQ_CH_EVENT_MASK);
  h.write(LNT_SEQ_CH_EVENT_EN(kCommandChannel), 0);
  h.write(LNT_SEQ_CH_EVENT_EN(kLateChannel), 0);

  const uint32_t ring_bits = (1u << kBitMeasRingThr) | (1u << kBitSymRingThr) |
                             LNT_IRQ_COUNTER(LNT_CNT_MEAS_RING_FULL) |
                             LNT_IRQ_COUNTER(LNT_CNT_SYM_RING_FULL);
  if (p.status() & ring_bits) error("ring interrupt bits set before any record");
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000700000ull, 16, lnt::kMeasRecordWords};
  plan.rings[1] = RingPlan{true, 0x0000800000ull, 16, lnt::kDumpRecordWords};
  h.drain[0] = false;
  h.drain[1] = false;
  h.setup_dma(plan);
  h.write(LNT_MEAS_CFG, LNT_MEAS_CFG_EN);
  h.manual = true;
  const uint64_t edge = next_epoch_edge(h, 0, h.last_index() + 6000);
  for (unsigned c = 0; c < kManualChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cPilot;
    setup.tag = 0x20 + c;
    h.configure(c, setup);
    h.start(c, h.truth(0, setup.mode, edge - 40 - 7 * c));
  }

  // Ring 0: the first record reaches THRESH, the third finds the ring full
  auto ring_full = [&](unsigned ring) {
    h.wait_until([&] { return (h.read(LNT_DMA_RING_STATUS(ring)) & LNT_DMA_RING_STATUS_FULL) != 0; },
                 3 * kEpochSampleCount, "a full ring");
  };
  p.wait_status(1u << kBitMeasRingThr, 2000000, "MEAS_RING_THR");
  ring_full(0);
  p.expect_counted(LNT_CNT_MEAS_RING_FULL, "MEAS_RING_FULL");
  if (h.wptr(0) != 2 * lnt::kMeasRecordWords) error("ring 0 WPTR %u, expected 14", h.wptr(0));
  p.level(kBitMeasRingThr, LNT_CNT_MEAS_RING_FULL, "MEAS_RING_THR with MEAS_RING_FULL");
  tb.write(LNT_COUNTER(LNT_CNT_MEAS_RING_FULL), 0);
  h.write(LNT_DMA_RING_STATUS(0), LNT_DMA_RING_STATUS_FULL);
  if (h.read(LNT_DMA_RING_STATUS(0)) & LNT_DMA_RING_STATUS_FULL) error("ring 0 FULL does not clear");

  // Ring 1: one dump record reaches THRESH, the next ones are dropped
  p.wait_status(1u << kBitSymRingThr, 2000000, "SYM_RING_THR");
  ring_full(1);
  p.expect_counted(LNT_CNT_SYM_RING_FULL, "SYM_RING_FULL");
  if (h.wptr(1) != lnt::kDumpRecordWords) error("ring 1 WPTR %u, expected 12", h.wptr(1));
  h.set_ring_enable(1, false);
  p.level(kBitSymRingThr, LNT_CNT_SYM_RING_FULL, "SYM_RING_THR with SYM_RING_FULL");

  // A write error on ring 0 once the host frees space
  h.write(LNT_DMA_RING_THRESH(0), 0);
  p.exercise(LNT_CNT_DMA_RESP_ERR, "DMA_RESP_ERR", true, 2000000,
             [&] {
               const Cycle armed = tb.cycle;
               tb.axi.fail_when = [armed](const AxiBurst &burst) {
                 return burst.id == 0 && burst.accept_cycle > armed;
               };
               h.drain[0] = true;
               h.write(LNT_DMA_RING_STATUS(0), LNT_DMA_RING_STATUS_FULL);
             },
             [&] {
               tb.axi.fail_when = nullptr;
               h.wait_cycles(4000);
               if (!(h.read(LNT_DMA_RING_STATUS(0)) & LNT_DMA_RING_STATUS_ERR)) {
                 error("ring 0 ERR is not set after the write error");
               }
               p.expect_counted(LNT_CNT_DMA_RESP_ERR, "DMA_RESP_ERR");
               tb.write(LNT_COUNTER(LNT_CNT_DMA_RESP_ERR), 0);
               h.write(LNT_DMA_RING_STATUS(0), LNT_DMA_RING_STATUS_ERR | LNT_DMA_RING_STATUS_FULL);
             });

  // A commit for another generation is dropped with an OKAY
  h.wait_until(
      [&] {
        return (h.read(LNT_NCO_REG(0, LNT_NCO_STATUS)) & LNT_NCO_STATUS_RUN_MASK) ==
               LNT_NCO_RUN_RUNNING;
      },
      kEpochSampleCount, "channel 0 to run");
  tb.write(LNT_COUNTER(LNT_CNT_STALE_DROP), 0);
  p.clear(LNT_IRQ_COUNTER(LNT_CNT_STALE_DROP));
  p.exercise(LNT_CNT_STALE_DROP, "STALE_DROP", false, 4000, [&] {
    const uint32_t gen =
        (h.read(LNT_NCO_REG(0, LNT_NCO_STATUS)) >> LNT_NCO_STATUS_GEN_SHIFT) & LNT_NCO_STATUS_GEN_MASK;
    h.write(LNT_NCO_REG(0, LNT_NCO_SHD_B1C_FREQ), 0x12345678u);
    h.write(LNT_NCO_REG(0, LNT_NCO_COMMIT),
            LNT_NCO_FIELD_B1C_FREQ | (((gen + 1) & LNT_NCO_COMMIT_GEN_MASK) << LNT_NCO_COMMIT_GEN_SHIFT));
  });
  if (p.counter(LNT_CNT_STALE_DROP) != 1) error("STALE_DROP does not read 1 after one stale commit");
  tb.write(LNT_COUNTER(LNT_CNT_STALE_DROP), 0);

  // Write channels stalled and epochs a few samples apart: the record FIFO
  // overflows and epochs arrive while the previous one is still busy. A new
  // stall span starts as soon as one ends, so both channels stay stalled until
  // the configuration is cleared, and at most kStallSpan cycles after that.
  const StallConfig stall{1, kStallSpan, 0};
  tb.axi.aw_stall = stall;
  tb.axi.w_stall = stall;
  const uint32_t wptr_stalled = h.wptr(0);
  SourceConfig dense = h.signal.source;
  dense.epoch_spacing_min = 2;
  dense.epoch_spacing_max = 3;
  tb.smp.set_source(dense, h.signal.seed);
  const uint32_t both = LNT_IRQ_COUNTER(LNT_CNT_MEAS_OVERRUN) | LNT_IRQ_COUNTER(LNT_CNT_RECFIFO_OVERFLOW);
  p.wait_status(both, 400000, "MEAS_OVERRUN and RECFIFO_OVERFLOW");
  tb.smp.set_source(h.signal.source, h.signal.seed);
  tb.axi.aw_stall = StallConfig{};
  tb.axi.w_stall = StallConfig{};
  h.wait_until([&] { return h.wptr(0) != wptr_stalled; }, kEpochSampleCount,
               "ring 0 to move again once the write channels are released");
  p.expect_counted(LNT_CNT_MEAS_OVERRUN, "MEAS_OVERRUN");
  p.expect_counted(LNT_CNT_RECFIFO_OVERFLOW, "RECFIFO_OVERFLOW");
  tb.write(LNT_COUNTER(LNT_CNT_MEAS_OVERRUN), 0);
  tb.write(LNT_COUNTER(LNT_CNT_RECFIFO_OVERFLOW), 0);
  p.level(LNT_CNT_MEAS_OVERRUN, LNT_CNT_RECFIFO_OVERFLOW, "MEAS_OVERRUN with RECFIFO_OVERFLOW");

  // The end: channels stopped, rings off, the loss counters that no event of
  // this test raises still at zero, and the rest cleared
  for (unsigned c = 0; c < kManualChannels; ++c) h.stop(c);
  h.write(LNT_MEAS_CFG, 0);
  h.wait_samples(kEpochSampleCount / 4);
  h.replay.final_checks();
  h.set_ring_enable(0, false);
  h.wait_cycles(4000);
  for (unsigned n : {LNT_CNT_FIFO_OVERFLOW, LNT_CNT_CHIP_UNDERRUN, LNT_CNT_PSUM_OVERFLOW,
                     LNT_CNT_DUMPQ_OVERFLOW, LNT_CNT_LATE_UPDATE}) {
    if (p.counter(n) != 0) error("COUNTER(%u) reads %u, no event of this test raises it", n, p.counter(n));
  }
  note("FIFO_OVERFLOW, CHIP_UNDERRUN, PSUM_OVERFLOW, DUMPQ_OVERFLOW and LATE_UPDATE have no "
       "event this bench can cause in specified operation, and were checked to stay at zero");
  uint32_t followed = 0;
  for (unsigned n = 0; n <= LNT_CNT_ACQ_REFUSED; ++n) {
    if (n == LNT_CNT_SAMPLE_GAP || n == LNT_CNT_BLANKED || n == LNT_CNT_REG_REFUSED) continue;
    tb.write(LNT_COUNTER(n), 0);
    followed |= 1u << n;
  }
  followed |= (1u << kBitChanEvent) | (1u << kBitMeasRingThr) | (1u << kBitSymRingThr);
  p.clear(followed);
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  note("IRQ_STATUS bits 0x%08x raised by their events", p.raised);
  const uint32_t never = LNT_IRQ_COUNTER(LNT_CNT_FIFO_OVERFLOW) | LNT_IRQ_COUNTER(LNT_CNT_CHIP_UNDERRUN) |
                         LNT_IRQ_COUNTER(LNT_CNT_PSUM_OVERFLOW) |
                         LNT_IRQ_COUNTER(LNT_CNT_DUMPQ_OVERFLOW) |
                         LNT_IRQ_COUNTER(LNT_CNT_LATE_UPDATE);
  // A host search takes 4 ms of samples, so ACQ_DONE is left to acq_host
  const uint32_t elsewhere = 1u << kBitAcqDone;
  if ((p.raised | never | elsewhere) != LNT_IRQ_ALL_BITS) {
    error("sources not raised: 0x%08x", LNT_IRQ_ALL_BITS & ~(p.raised | never | elsewhere));
  }
}

}  // namespace lnt_tb
