// Resets of one clock domain alone while channels track and the DMA writes records
#include <algorithm>
#include <cinttypes>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kFifoDepth = 16;
constexpr unsigned kAccessLimit = 64;
constexpr unsigned kRecordMargin = 400;
constexpr unsigned kMatchLength = 64;

lnt::SatelliteParams steady_satellite(lnt::Rng &rng) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 48.0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 2500.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

DmaPlan reset_rings() {
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000700000ull, 1024, 0};
  plan.rings[1] = RingPlan{true, 0x0000800000ull, 2048, 0};
  plan.max_len = 3;
  return plan;
}

// Manual channels on the truth of two satellites, in pilot and data plus
// pilot modes, with dump records and, in mode 4, symbols
void start_tracking(LoopHarness &h, unsigned count, bool single) {
  h.manual = true;
  const unsigned epochs[] = {1, 2, 1, 2, 4, 1};
  const uint64_t s0 = h.last_index() + LNT_START_LEAD_SAMPLES + 2000;
  for (unsigned c = 0; c < count; ++c) {
    LoopChannel setup;
    setup.mode = (c % 2 == 0) ? lnt::kModeB1cPilot : lnt::kModeB1cDataPilot;
    setup.epochs = single ? 1 : epochs[c % 6];
    setup.sym = setup.mode == lnt::kModeB1cDataPilot;
    setup.satellite = c % 2;
    setup.tag = 0x20 + c;
    h.configure(c, setup);
    h.start(c, h.truth(setup.satellite, setup.mode, s0 + 173 * c));
  }
  for (unsigned c = 0; c < count; ++c) {
    h.wait_until([&] { return (h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & 3u) == 2u; },
                 2 * kEpochSampleCount, "the channels to run");
  }
}

void setup_tracking(LoopHarness &h, unsigned channels, bool single) {
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.load_satellite(1);
  h.setup_dma(reset_rings());
  h.enable_measurements(true);
  start_tracking(h, channels, single);
}

uint64_t dump_records(const LoopHarness &h, unsigned channels) {
  uint64_t count = 0;
  for (unsigned c = 0; c < channels; ++c) count += h.replay.matched_dumps(c);
  return count;
}

// Delivered samples around a sample reset
struct GapWatch {
  bool armed = false;
  Cycle reset_cycle = 0;
  uint64_t last_index = 0;
  unsigned during_reset = 0;
  bool have_first = false;
  Delivered first{};
  uint64_t previous = 0;
  std::vector<Delivered> after;

  void deliver(const Delivered &d, bool sample_in_reset) {
    if (armed && !have_first && sample_in_reset) ++during_reset;
    if (armed && !sample_in_reset && !have_first && d.gap) {
      have_first = true;
      first = d;
      previous = last_index;
    } else if (d.gap) {
      error("sample %" PRIu64 " carries the gap flag, but it is not the first sample after a "
            "sample reset",
            d.index);
    }
    if (have_first && after.size() < kMatchLength) after.push_back(d);
    last_index = d.index;
  }
};

// Measurement records and the sample index ranges in which their GAP flag
// is known: 1 from a gap to the clear of IRQ status bit SAMPLE_GAP
struct GapFlags {
  struct Span {
    uint64_t from = 0;
    uint64_t until = ~uint64_t(0);
  };
  std::vector<Span> set;
  std::vector<std::pair<uint64_t, bool>> records;

  void check() const {
    unsigned with_gap = 0;
    unsigned without = 0;
    for (const auto &record : records) {
      bool inside = false;
      bool near = false;
      for (const Span &span : set) {
        if (record.first >= span.from + kRecordMargin &&
            (span.until == ~uint64_t(0) || record.first + kRecordMargin <= span.until)) {
          inside = true;
        }
        if (record.first + kRecordMargin > span.from && record.first < span.from + kRecordMargin) {
          near = true;
        }
        if (span.until != ~uint64_t(0) && record.first + kRecordMargin > span.until &&
            record.first < span.until + kRecordMargin) {
          near = true;
        }
      }
      if (near) continue;
      if (record.second != inside) {
        error("measurement record of sample %" PRIu64 " has GAP %d, expected %d", record.first,
              record.second, inside);
      }
      (record.second ? with_gap : without) += 1;
    }
    note("measurement records: %u with GAP and %u without", with_gap, without);
    if (with_gap == 0 || without == 0) {
      error("stimulus: measurement records did not cover both GAP values");
    }
  }
};

// One sample reset of the given length in edges while the channels run
void sample_reset(LoopHarness &h, Bench &tb, GapWatch &watch, GapFlags &flags, unsigned length,
                  unsigned resets_before) {
  // A mark far ahead, which the reset must disarm
  arm_time_mark(tb, tb.smp.captured() + 2000000);
  const uint64_t segment_before = tb.smp.segment();

  watch.armed = true;
  watch.have_first = false;
  watch.after.clear();
  watch.during_reset = 0;
  tb.smp.request_reset(length);
  tb.wait_until([&] { return tb.smp.in_reset(); }, 400, "the sample reset to start");
  watch.reset_cycle = tb.cycle;

  // STATUS while the sample domain is in reset, stopping some edges before
  // its end so that no read is in flight at the release
  unsigned reads_in_reset = 0;
  const Cycle polls_until = watch.reset_cycle + (length > 12 ? Cycle(length - 8) * 10 : 0);
  while (tb.cycle < polls_until) {
    OpPtr op = tb.start_read(LNT_STATUS);
    tb.wait_op(op);
    if (op->t_accept > watch.reset_cycle + Bench::kReadSlack && tb.smp.in_reset()) {
      ++reads_in_reset;
      if (op->rdata & LNT_STATUS_SMP_READY) {
        error("STATUS reads 0x%08x during a sample reset, SMP_READY set", op->rdata);
      }
    }
  }
  tb.wait_until([&] { return !tb.smp.in_reset() && !tb.smp.reset_pending(); }, length * 12 + 400,
                "the sample reset to end");

  // In the first core cycle after the reset ends: an ARM, which SMP_READY = 0
  // refuses, and a read of STATUS
  const Cycle released = tb.cycle;
  const unsigned max_delay = tb.max_delay;
  tb.max_delay = 0;
  OpPtr arm = tb.start_write(LNT_SMP_TMARK_CTRL, LNT_SMP_TMARK_ARM);
  OpPtr status = tb.start_read(LNT_STATUS);
  tb.max_delay = max_delay;
  tb.wait_op(arm);
  tb.wait_op(status);
  if (arm->resp != kRespSlverr) {
    error("ARM in the first cycle after a sample reset: BRESP %u, expected SLVERR while "
          "SMP_READY is 0",
          arm->resp);
  } else {
    tb.regs.count_refused();
  }
  if (status->resp != kRespOkay || (status->rdata & LNT_STATUS_SMP_READY)) {
    error("STATUS in the first cycle after a sample reset: RRESP %u data 0x%08x, expected "
          "SMP_READY 0",
          status->resp, status->rdata);
  }

  // The flush, read back to back
  Cycle last_not_ready = status->t_accept;
  Cycle first_ready = 0;
  bool ready_seen = false;
  bool flushing_seen = false;
  for (unsigned k = 0; k < 400 && !ready_seen; ++k) {
    OpPtr op = tb.start_read(LNT_STATUS);
    tb.wait_op(op);
    const bool ready = (op->rdata & LNT_STATUS_SMP_READY) != 0;
    const bool flushing = (op->rdata & LNT_STATUS_SMP_FLUSHING) != 0;
    flushing_seen = flushing_seen || flushing;
    if (ready && flushing) error("STATUS 0x%08x: SMP_READY with SMP_FLUSHING", op->rdata);
    if (ready) {
      ready_seen = true;
      first_ready = op->t_resp;
    } else {
      last_not_ready = op->t_accept;
    }
  }
  if (!ready_seen) fail_now("SMP_READY did not return after a sample reset");
  tb.wait_until([&] { return watch.have_first; }, 2000, "the first sample after the flush");
  note("sample reset of %u edges: %u STATUS reads in reset, flush seen %d, SMP_READY %" PRIu64
       " cycles after the release, first sample %" PRIu64 " cycles after it, %u delivered "
       "after the reset began",
       length, reads_in_reset, flushing_seen, uint64_t(first_ready - released),
       uint64_t(watch.first.cycle - released), watch.during_reset);

  // Samples flow again when SMP_READY rises, and not before
  if (watch.first.cycle + Bench::kReadSlack < last_not_ready) {
    error("a sample was delivered at cycle %" PRIu64 ", but STATUS read SMP_READY 0 at %" PRIu64,
          uint64_t(watch.first.cycle), uint64_t(last_not_ready));
  }
  if (watch.first.cycle > first_ready + Bench::kReadSlack + CorrPath::kRoundCycles) {
    error("SMP_READY read 1 at cycle %" PRIu64 ", but the first sample came at %" PRIu64,
          uint64_t(first_ready), uint64_t(watch.first.cycle));
  }
  if (watch.during_reset > kFifoDepth) {
    error("%u samples delivered after the sample reset began, more than the FIFO holds",
          watch.during_reset);
  }

  // The index runs on from the last sample before the gap
  if (watch.first.index != watch.previous + 1) {
    error("the first sample after the sample reset has index %" PRIu64 ", the last before it "
          "%" PRIu64,
          watch.first.index, watch.previous);
  }
  flags.set.push_back(GapFlags::Span{watch.first.index, ~uint64_t(0)});

  tb.wait_until([&] { return watch.after.size() >= kMatchLength; }, 4000,
                "samples after the flush");
  const std::vector<Capture> &log = tb.smp.log();
  int64_t found = -1;
  for (size_t start = 0; start + kMatchLength <= log.size(); ++start) {
    if (log[start].segment != segment_before + 1) continue;
    bool same = true;
    for (size_t k = 0; k < kMatchLength && same; ++k) {
      same = log[start + k].segment == segment_before + 1 &&
             log[start + k].raw_i == uint8_t(watch.after[k].i) &&
             log[start + k].raw_q == uint8_t(watch.after[k].q);
    }
    if (same) {
      found = int64_t(log[start].count);
      break;
    }
  }
  if (found < 0) {
    error("the samples after the sample reset match no capture after it");
  } else {
    note("the first sample delivered after the reset is capture %" PRId64 " of the new period",
         found);
    // Capture 0 is taken at the edge that starts the flush
    if (found == 0) error("the sample captured at the release was delivered, not flushed");
  }

  h.wait_samples(200);
  const uint32_t gaps = h.counter(LNT_CNT_SAMPLE_GAP);
  if (gaps != resets_before + 1) {
    error("SAMPLE_GAP reads %u after %u sample resets", gaps, resets_before + 1);
  }
  if (h.counter(LNT_CNT_FIFO_OVERFLOW) != 0) error("FIFO_OVERFLOW counts a sample reset");
  if (!(h.read(LNT_IRQ_STATUS) & LNT_IRQ_COUNTER(LNT_CNT_SAMPLE_GAP))) {
    error("IRQ status bit SAMPLE_GAP is clear after a sample reset");
  }
  const uint32_t ctrl = tmark_ctrl(tb);
  if (ctrl & (LNT_SMP_TMARK_ARMED | LNT_SMP_TMARK_BUSY)) {
    error("TMARK_CTRL 0x%08x after a sample reset, expected neither ARMED nor BUSY", ctrl);
  }
}


// Register values after a core reset, from the register tables of the
// specification. Volatile registers and live NCO state are left out.
struct ResetValue {
  uint32_t addr;
  uint32_t value;
};

std::vector<ResetValue> reset_values() {
  std::vector<ResetValue> list = {
      {LNT_ID, 0x4C4E5447u},          {LNT_VERSION, 0x00010000u},
      {LNT_CAPS, 0x00008318u},        {LNT_CTRL, 0},
      {LNT_SCRATCH, 0},               {LNT_IRQ_ENABLE, 0},
      {LNT_IRQ_PENDING, 0},           {LNT_SMP_CFG, 0x00000C08u},
      {LNT_SMP_BLANK, 0x000000FFu},   {LNT_SMP_HIST_CFG, 0x00000010u},
      {LNT_SMP_HIST_SEQ, 0},          {LNT_SMP_DC_EST, 0},
      {LNT_SMP_TMARK_LO, 0},          {LNT_SMP_TMARK_HI, 0},
      {LNT_SMP_TMARK_CTRL, 0},        {LNT_CODE_STATUS, 0},
      {LNT_DUMP_NH_CODE, 0x00072B20u}, {LNT_DUMP_QUEUE_LEVEL, 0},
      {LNT_DISC_CN0_SCALE, 0},        {LNT_DISC_LOCK_FILTER, 4},
      {LNT_LOOP_F_SC, 0x5BA92A30u},   {LNT_LOOP_F_TICK, 0x0D182A99u},
      {LNT_SEQ_PLL_LOCK_THR, 0x4CCDu}, {LNT_SEQ_CODE_LOCK_THR, 0x1A00u},
      {LNT_SEQ_SC_LOCK_THR, 0x4CCDu}, {LNT_SEQ_DWELL_PULLIN, 120},
      {LNT_SEQ_DWELL_PLL, 50},        {LNT_SEQ_DWELL_SC, 50},
      {LNT_SEQ_AMBIG_EPOCHS, 50},     {LNT_SEQ_FALLBACK_DWELL, 1000},
      {LNT_SEQ_RETRY_LIMIT, 0x303u},  {LNT_SEQ_LOSS_COUNT, 20},
      {LNT_SEQ_DWELL_FLL, 0},         {LNT_SEQ_EVENT_SUMMARY, 0},
      {LNT_MEAS_CFG, 0},              {LNT_ACQ_CENTER, 0},
      {LNT_ACQ_CODE, 0},              {LNT_ACQ_DOPP_START, 0},
      {LNT_ACQ_DOPP_STEP, 0},         {LNT_ACQ_GRID, 1},
      {LNT_ACQ_RATIO, 0x180u},        {LNT_ACQ_TAG, 0},
      {LNT_ACQ_PUSH, 0},              {LNT_ACQ_STATUS, 0},
      {LNT_ACQ_RES_STATUS, 0},        {LNT_ACQ_RES_PEAK, 0},
      {LNT_ACQ_RES_SECOND, 0},        {LNT_ACQ_RES_CODE_PHASE, 0},
      {LNT_ACQ_RES_DOPPLER, 0},       {LNT_ACQ_RES_INDEX_LO, 0},
      {LNT_ACQ_RES_INDEX_HI, 0},      {LNT_ACQ_RES_POP, 0},
      {LNT_DMA_AXI_CFG, 0x00000F03u},
  };
  for (unsigned n = 0; n < LNT_NUM_COUNTERS; ++n) list.push_back({LNT_COUNTER(n), 0});
  for (unsigned n = 0; n < LNT_HIST_BINS; ++n) list.push_back({LNT_SMP_HIST_BIN(n), 0});
  for (unsigned c = 0; c < LNT_NUM_CHANNELS; ++c) {
    list.push_back({LNT_CH_MODE(c), 0x00000100u});
    list.push_back({LNT_CH_SPACING(c), 0x00000408u});
    list.push_back({LNT_CH_CODES(c), 0});
    list.push_back({LNT_CH_PROFILE(c), 0});
    list.push_back({LNT_CH_TAG(c), 0});
    list.push_back({LNT_DUMP_SEC_PHASE(c), 0});
    list.push_back({LNT_DUMP_NH_PHASE(c), 0});
    list.push_back({LNT_SEQ_CH_CMD(c), 0});
    list.push_back({LNT_SEQ_CH_STATE(c), 0});
    list.push_back({LNT_SEQ_CH_EVENT(c), 0});
    list.push_back({LNT_SEQ_CH_EVENT_EN(c), 0});
    for (uint32_t offset = LNT_NCO_STG_B1C_PHASE; offset <= LNT_NCO_STATUS; offset += 4) {
      list.push_back({LNT_NCO_REG(c, offset), 0});
    }
    for (uint32_t offset = LNT_NCO_SHD_B1C_FREQ; offset <= LNT_NCO_SHD_STEP; offset += 4) {
      list.push_back({LNT_NCO_REG(c, offset), 0});
    }
    list.push_back({LNT_NCO_REG(c, LNT_NCO_COMMIT), 0});
  }
  for (unsigned e = 0; e < LNT_NUM_CODE_ENTRIES; ++e) {
    list.push_back({LNT_CODE_ENTRY_BASE(e), 0});
    list.push_back({LNT_CODE_ENTRY_LEN(e), 0});
  }
  for (unsigned e = 0; e < LNT_NUM_SEC_ENTRIES; ++e) {
    list.push_back({LNT_SEC_ENTRY_BASE(e), 0});
    list.push_back({LNT_SEC_ENTRY_LEN(e), 0});
  }
  for (unsigned p = 0; p < LNT_NUM_PROFILES; ++p) {
    const uint32_t coefficients[] = {LNT_PROF_PLL_K1(p), LNT_PROF_PLL_K2(p), LNT_PROF_PLL_K3(p),
                                     LNT_PROF_FLL_K1(p), LNT_PROF_FLL_K2(p), LNT_PROF_DLL_K1(p),
                                     LNT_PROF_DLL_K2(p), LNT_PROF_SC_K1(p),  LNT_PROF_SC_K2(p)};
    for (uint32_t addr : coefficients) list.push_back({addr, 0});
    list.push_back({LNT_PROF_PULLIN_AVG(p), 0x00001004u});
  }
  for (unsigned r = 0; r < LNT_NUM_RINGS; ++r) {
    list.push_back({LNT_DMA_BASE_LO(r), 0});
    list.push_back({LNT_DMA_BASE_HI(r), 0});
    list.push_back({LNT_DMA_SIZE(r), 0x10u});
    list.push_back({LNT_DMA_WPTR(r), 0});
    list.push_back({LNT_DMA_RPTR(r), 0});
    list.push_back({LNT_DMA_RING_CTRL(r), 0});
    list.push_back({LNT_DMA_RING_STATUS(r), 0});
    list.push_back({LNT_DMA_RING_THRESH(r), 0});
  }
  return list;
}

// Registers of every window away from their reset values
void leave_reset_values(LoopHarness &h, Bench &tb) {
  h.write(LNT_SCRATCH, tb.rng.next_u32() | 1u);
  h.write(LNT_IRQ_ENABLE, LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED) | LNT_IRQ_HIST_READY);
  h.write(LNT_SMP_HIST_CFG, 6 | LNT_SMP_HIST_EN);
  h.write(LNT_SMP_TMARK_LO, 0x12345678u);
  h.write(LNT_SMP_TMARK_HI, 0x9ABCu);
  h.write(LNT_CH_MODE(20), LNT_MODE_JOINT | (4u << LNT_CH_MODE_EPOCHS_SHIFT));
  h.write(LNT_CH_SPACING(20), 3u | (2u << LNT_CH_SPACING_B1C_SHIFT));
  h.write(LNT_CH_TAG(20), 0x5A);
  h.write(LNT_DUMP_NH_CODE, 0x000A5A5Au);
  h.write(LNT_DUMP_NH_PHASE(21), LNT_DUMP_PHASE_VALID | 7u);
  h.write(LNT_DISC_CN0_SCALE, 0x0100u);
  h.write(LNT_DISC_LOCK_FILTER, 7);
  h.write(LNT_PROF_PLL_K1(5), LNT_PROF_COEF(0x12345, 20));
  h.write(LNT_PROF_PULLIN_AVG(5), 0x2003u);
  h.write(LNT_SEQ_DWELL_PULLIN, 77);
  h.write(LNT_SEQ_RETRY_LIMIT, 0x205u);
  h.write(LNT_SEQ_CH_EVENT_EN(7), 0xFFu);
  h.write(LNT_ACQ_CENTER, 0x1000u);
  h.write(LNT_ACQ_GRID, 5u | (1u << LNT_ACQ_GRID_COH_SHIFT));
  h.write(LNT_ACQ_RATIO, 0x200u);
  h.write(LNT_ACQ_TAG, 0x42);
  h.write(LNT_NCO_REG(21, LNT_NCO_SHD_B1C_FREQ), 0x00011111u);
  h.write(LNT_NCO_REG(21, LNT_NCO_STG_START_LO), 0x00022222u);
  tb.read(LNT_CH_MODE(LNT_NUM_CHANNELS));
}

void check_reset_values(LoopHarness &h, Bench &tb) {
  unsigned wrong = 0;
  unsigned checked = 0;
  for (const ResetValue &entry : reset_values()) {
    // The access in the first cycle after the release has written SCRATCH
    if (entry.addr == LNT_SCRATCH) continue;
    uint32_t value = 0;
    const uint8_t resp = tb.raw_read(entry.addr, value);
    ++checked;
    if (resp != kRespOkay || value != entry.value) {
      if (++wrong <= 12) {
        error("after a core reset 0x%05x reads 0x%08x (RRESP %u), expected reset value 0x%08x",
              entry.addr, value, resp, entry.value);
      }
    }
  }
  uint32_t irq = 0;
  tb.raw_read(LNT_IRQ_STATUS, irq);
  const uint32_t allowed = h.epoch_flags != 0 ? LNT_IRQ_MEAS_EPOCH : 0u;
  if (irq & ~allowed) error("IRQ_STATUS reads 0x%08x after a core reset", irq);
  uint32_t epochs = 0;
  tb.raw_read(LNT_MEAS_EPOCHS, epochs);
  if (epochs > h.epoch_flags) {
    error("MEAS_EPOCHS reads %u after a core reset and %" PRIu64 " epoch flags", epochs,
          h.epoch_flags);
  }
  if (wrong != 0) error("%u of %u registers not at their reset value", wrong, checked);
  note("%u registers read their reset value after the core reset", checked - wrong);
}

// The code SRAM keeps its contents through a core reset
void check_code_kept(LoopHarness &h, Bench &tb) {
  const std::vector<uint32_t> words = lnt::pack_chips(h.signal.codes.at(0).b1c_pilot);
  const unsigned base = 64;  // the pilot code of satellite 0 follows its B1I code
  for (unsigned k = 0; k < 8; ++k) {
    const unsigned w = unsigned(tb.rng.below(words.size()));
    uint32_t value = 0;
    if (tb.raw_read(LNT_CODE_RAM(base + w), value) != kRespOkay || value != words[w]) {
      error("code SRAM word %u reads 0x%08x after a core reset, 0x%08x was written", base + w,
            value, words[w]);
    }
  }
}

// Accesses that must complete normally when they start in the first cycle
// after the release
struct FirstAccess {
  OpPtr write;
  OpPtr read;
  uint32_t scratch = 0;
  Cycle issued = 0;
};

FirstAccess first_access(Bench &tb) {
  FirstAccess first;
  first.scratch = tb.rng.next_u32();
  first.issued = tb.cycle;
  const unsigned max_delay = tb.max_delay;
  tb.max_delay = 0;
  first.write = tb.start_write(LNT_SCRATCH, first.scratch);
  first.read = tb.start_read(LNT_ID);
  tb.max_delay = max_delay;
  return first;
}

void check_first_access(Bench &tb, FirstAccess &first, const char *when) {
  tb.wait_op(first.write);
  tb.wait_op(first.read);
  tb.regs.write(LNT_SCRATCH, first.scratch, 0xF);
  if (first.write->resp != kRespOkay) error("%s: write refused", when);
  if (first.read->resp != kRespOkay || first.read->rdata != 0x4C4E5447u) {
    error("%s: read of ID gave RRESP %u data 0x%08x", when, first.read->resp, first.read->rdata);
  }
  // One access at a time, the write first when both wait from the same cycle
  const OpPtr &older = first.write->t_accept <= first.read->t_accept ? first.write : first.read;
  const OpPtr &younger = older == first.write ? first.read : first.write;
  const Cycle older_time = older->t_resp - older->t_accept;
  const Cycle younger_time =
      younger->t_resp - std::max(younger->t_accept, std::min(older->t_resp, younger->t_resp));
  if (older_time > kAccessLimit || younger_time > kAccessLimit) {
    error("%s: accesses took %" PRIu64 " and %" PRIu64 " cycles, more than %u", when,
          uint64_t(older_time), uint64_t(younger_time), kAccessLimit);
  }
  note("%s: AW/W and AR taken %" PRIu64 " and %" PRIu64 " cycles after they were first driven",
       when, uint64_t(first.write->t_accept - first.issued),
       uint64_t(first.read->t_accept - first.issued));
  tb.read(LNT_SCRATCH);
}

// Watches the pins of a core reset cycle by cycle until the cycle that ends it
unsigned watch_core_reset(Bench &tb, unsigned length) {
  tb.wait_until([&] { return tb.core_in_reset; }, 10, "the core reset to start");
  unsigned cycles = 0;
  while (!tb.core_reset_ending()) {
    tb.wait_cycles(1);
    ++cycles;
    if (tb.irq) error("irq high %u cycles into a core reset", cycles);
    if (cycles > length + 4) fail_now("testbench: the core reset did not end");
  }
  return cycles;
}

}  // namespace

// A sample reset alone while four channels track
LNT_TEST(reset_smp_tracking, 9000000) {
  constexpr unsigned kChannels = 4;
  LoopHarness h(tb);
  h.gap_allowed = true;
  h.start_signal({steady_satellite(tb.rng), steady_satellite(tb.rng)}, 8000, 10000);
  setup_tracking(h, kChannels, false);

  GapWatch watch;
  GapFlags flags;
  const auto harness_deliver = tb.on_deliver;
  tb.on_deliver = [&, harness_deliver](const Delivered &d) {
    harness_deliver(d);
    watch.deliver(d, tb.smp.in_reset() || tb.smp.reset_pending());
  };
  h.on_record = [&](const RingRecord &record) {
    if (lnt::parse_header(record.words.at(0)).type != lnt::kRecordMeas) return;
    lnt::MeasRecord meas;
    std::string why;
    if (lnt::parse_record(record.words, meas, why)) {
      flags.records.emplace_back(meas.index, meas.gap);
    }
  };
  h.wait_samples(36000);
  const uint64_t before = dump_records(h, kChannels);
  if (before == 0) error("stimulus: no dump record before the sample reset");

  // A long reset, then a clear of the status bit, then the shortest reset
  sample_reset(h, tb, watch, flags, 3000 + unsigned(tb.rng.below(2000)), 0);
  h.wait_samples(20000);
  tb.write(LNT_IRQ_STATUS, LNT_IRQ_COUNTER(LNT_CNT_SAMPLE_GAP));
  flags.set.back().until = h.last_index();
  h.wait_samples(20000);
  sample_reset(h, tb, watch, flags, 1, 1);

  // The sample counter restarts at 0 with the first edge out of reset
  const unsigned fired = tb.smp.marks_fired();
  arm_time_mark(tb, tb.smp.captured() + 300 + tb.rng.below(100));
  tb.wait_until([&] { return tb.smp.marks_fired() > fired; }, 8000, "the time mark");
  h.clear_irq(LNT_IRQ_TIME_MARK);
  h.wait_samples(20000);

  tb.on_deliver = harness_deliver;
  h.finish({});
  flags.check();
  const uint64_t after = dump_records(h, kChannels);
  if (after < before + kChannels) {
    error("stimulus: only %" PRIu64 " dump records matched after the first sample reset",
          after - before);
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

// A core reset alone with channels tracking and bursts in flight under AXI
// stalls, once released with accesses on the first legal cycle and once with
// accesses already driven in the cycle of the release
LNT_TEST(reset_core_tracking, 12000000) {
  constexpr unsigned kChannels = 5;
  LoopHarness h(tb);
  h.start_signal({steady_satellite(tb.rng), steady_satellite(tb.rng)}, 8000, 10000);
  tb.axi.aw_stall = StallConfig{300, 150, 10};
  tb.axi.w_stall = StallConfig{300, 150, 10};
  tb.axi.b_stall = StallConfig{200, 120, 0};
  setup_tracking(h, kChannels, true);
  leave_reset_values(h, tb);
  h.wait_samples(kEpochSampleCount);
  if (dump_records(h, kChannels) == 0) error("stimulus: no dump record before the core reset");

  for (unsigned round = 0; round < 2; ++round) {
    const bool early = round == 1;
    tb.wait_until([&] { return tb.axi.outstanding() >= 2; }, 400000, "bursts in flight");

    // A write and a read the slave has taken when the reset begins are lost
    const unsigned max_delay = tb.max_delay;
    tb.max_delay = 0;
    OpPtr lost_write = tb.start_write(LNT_CODE_RAM(60000), 0xDEADBEEFu);
    OpPtr lost_read = tb.start_read(LNT_CODE_RAM(100));
    tb.max_delay = max_delay;
    tb.wait_until([&] { return lost_write->aw_done && lost_write->w_done && lost_read->ar_done; },
                  200, "accesses taken by the slave");
    const bool write_open = !lost_write->done;
    const bool read_open = !lost_read->done;
    const uint64_t in_flight = tb.axi.outstanding();
    const unsigned length = early ? 1 : 150 + unsigned(tb.rng.below(100));
    tb.request_core_reset(length);
    const unsigned seen = watch_core_reset(tb, length);

    FirstAccess first;
    if (early) first = first_access(tb);
    h.after_core_reset([&] {
      if (!early) first = first_access(tb);
    });
    note("core reset of %u cycles (%u watched) with %" PRIu64 " bursts in flight, %" PRIu64
         " abandoned so far",
         length, seen, in_flight, tb.axi.abandoned());
    check_first_access(tb, first, early ? "access driven in the release cycle"
                                        : "access in the first cycle after the release");
    if ((write_open && !lost_write->lost) || (read_open && !lost_read->lost)) {
      error("an access in flight at the core reset was answered");
    }
    if (!write_open && !read_open) note("stimulus: both accesses ended before the reset");
    check_reset_values(h, tb);
    check_code_kept(h, tb);
    tb.check_counters();
    check_index(tb);

    // The channels start again and track
    tb.axi.b_stall = StallConfig{400, 60, 0};
    setup_tracking(h, kChannels, true);
    if (!early) leave_reset_values(h, tb);
    h.wait_samples(kEpochSampleCount + kEpochSampleCount / 4);
    h.service();
    for (unsigned c = 0; c < kChannels; ++c) {
      if (h.replay.matched_dumps(c) == 0) {
        error("channel %u matched no dump record after the reset", c);
      }
    }
  }
  if (tb.axi.abandoned() == 0) error("stimulus: no burst was in flight at a core reset");
  h.finish({});
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

}  // namespace lnt_tb
