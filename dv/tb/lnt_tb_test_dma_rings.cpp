// Every record kind through the rings: wrap, splits at the ring end and at 4 KB, THRESH with and without a wrap, RPTR and a full ring
#include <cinttypes>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

// Ring 0 sits across a 4 KB boundary at word 32 of a 40-bit address, with a
// size that no record length divides. The host reads it by hand here.
constexpr uint64_t kMeasBase = 0x8000000F00ull;
constexpr uint32_t kMeasSize = 50;
constexpr uint32_t kMeasThresh = 28;
// One epoch's 21 words, reached exactly without a wrap, and a value above
// it, so an epoch can wrap and stay under it
constexpr uint32_t kEpochThresh = 21;
constexpr uint32_t kWrapThresh = 42;
// Ring 1 crosses a 4 KB boundary at word 24 and is drained by the harness
constexpr uint64_t kSymBase = 0x1234567F40ull;
constexpr uint32_t kSymSize = 53;

constexpr unsigned kChannelData = 0;    // mode 4, B1C data symbols
constexpr unsigned kChannelLegacy = 5;  // mode 1, B1I symbols
constexpr unsigned kChannelJoint = 9;   // mode 5, dump records only
constexpr unsigned kChannelsRunning = 3;
constexpr unsigned kRecordWait = 6000;

// Code words several times the nominal tick rate, so that epochs and symbols
// come within a short run. The channels do not follow any signal.
constexpr uint32_t kFastCode = 8u * LNT_LOOP_F_TICK_RESET;
constexpr uint32_t kJointCode = 2u * LNT_LOOP_F_TICK_RESET;

lnt::Staging staging(uint64_t start, uint32_t code_freq, uint32_t tick, uint32_t epoch,
                     uint32_t b1c_freq, uint32_t b1i_freq) {
  lnt::Staging s;
  s.b1c_phase = 0x1234567u;
  s.b1c_freq = b1c_freq;
  s.b1i_phase = 0x89ABCDEu;
  s.b1i_freq = b1i_freq;
  s.code_frac = 0x40000000u;
  s.code_tick = tick;
  s.code_freq = code_freq;
  s.epoch = epoch;
  s.start = start;
  return s;
}

// Ring 0 as the specification describes it: free space from RPTR to the end
// of the last accepted record, whole records only
struct RingModel {
  uint32_t size = kMeasSize;
  uint32_t thresh = kMeasThresh;
  uint32_t wptr = 0;
  uint32_t rptr = 0;
  uint32_t dropped = 0;
  uint32_t accepted_words = 0;
  bool thresh_bit = false;
  bool full_bit = false;
  // Advances under a nonzero THRESH that leave WPTR below RPTR, under and
  // exactly at THRESH, and that reach it exactly without a wrap
  unsigned wrapped_under = 0;
  unsigned wrapped_at = 0;
  unsigned plain_at = 0;

  uint32_t used() const { return (wptr + size - rptr) % size; }
  bool record(uint32_t words) {
    const uint32_t free = size - 1 - used();
    if (free < words) {
      ++dropped;
      full_bit = true;
      return false;
    }
    wptr = (wptr + words) % size;
    accepted_words += words;
    if (thresh != 0) {
      const bool wrapped = wptr < rptr;
      if (used() >= thresh) thresh_bit = true;
      if (wrapped && used() < thresh) ++wrapped_under;
      if (wrapped && used() == thresh) ++wrapped_at;
      if (!wrapped && used() == thresh) ++plain_at;
    }
    return true;
  }
};

class MeasRing {
 public:
  explicit MeasRing(LoopHarness &harness) : h(harness), tb(harness.tb) {}

  // Reads the records from the host's read pointer up to limit words ahead of
  // it, parses each and hands it to the replay
  void read_up_to(uint32_t wptr, uint32_t words) {
    const uint32_t available = (wptr + model.size - host_rptr) % model.size;
    if (words > available) words = available;
    uint32_t done = 0;
    while (done + lnt::kMeasRecordWords <= words) {
      std::vector<uint64_t> record;
      for (unsigned k = 0; k < lnt::kMeasRecordWords; ++k) {
        const uint32_t offset = (host_rptr + k) % model.size;
        record.push_back(tb.axi.word(kMeasBase + 8ull * offset));
      }
      if (host_rptr + lnt::kMeasRecordWords > model.size) ++split_records;
      lnt::MeasRecord parsed;
      std::string why;
      if (!lnt::parse_record(record, parsed, why)) {
        error("ring 0 offset %u: %s", host_rptr, why.c_str());
      } else {
        check(parsed);
        h.replay.meas_record(parsed);
        ++records;
        if (parsed.header.channel < kLoopChannels) ++read_by_channel[parsed.header.channel];
      }
      host_rptr = (host_rptr + lnt::kMeasRecordWords) % model.size;
      done += lnt::kMeasRecordWords;
    }
  }

  void check(const lnt::MeasRecord &record) {
    const unsigned c = record.header.channel;
    if (c >= kLoopChannels || !h.started[c]) {
      error("ring 0: measurement record of channel %u, which does not run", c);
      return;
    }
    const LoopChannel &setup = h.channels[c];
    if (record.mode != setup.mode || record.tag != setup.tag || record.gap || record.comb_valid) {
      error("%s: mode, tag or flags differ from the channel's (mode %u, tag 0x%02x)",
            lnt::describe(record).c_str(), setup.mode, setup.tag);
    }
    // Records of one epoch come in ascending channel order
    if (record.index == last_index && c <= last_channel) {
      error("ring 0: channel %u follows channel %u in the records of sample %" PRIu64, c,
            last_channel, record.index);
    }
    last_index = record.index;
    last_channel = c;
  }

  void write_rptr(uint32_t value) {
    h.write(LNT_DMA_RPTR(0), value);
    model.rptr = value;
  }

  // Waits for the next measurement epoch and its records, then compares the
  // ring registers, the counter and the status bits with the model
  void epoch(const char *what) {
    const uint64_t flags = h.epoch_flags;
    h.wait_until([&] { return h.epoch_flags > flags; }, 3 * kEpochSampleCount, "a measurement epoch");
    h.wait_cycles(kRecordWait);
    if (h.epoch_flags != flags + 1) fail_now("stimulus: two measurement epochs came together");
    // Records of one epoch are formed in ascending channel order
    const unsigned under_before = model.wrapped_under;
    const unsigned at_before = model.wrapped_at;
    const unsigned plain_before = model.plain_at;
    for (unsigned c : {kChannelData, kChannelLegacy, kChannelJoint}) {
      if (model.record(lnt::kMeasRecordWords)) ++expected_by_channel[c];
    }

    // The host sees the bit only at the end of the epoch, and used only grows
    // within one. So a wrapped advance under THRESH counts only if the bit
    // stays clear, and one at THRESH only if it is the last of the epoch.
    if (model.wrapped_under != under_before && !model.thresh_bit) ++wrapped_under_epochs;
    if (model.wrapped_at != at_before && model.used() == model.thresh) ++wrapped_at_epochs;
    if (model.plain_at != plain_before && model.used() == model.thresh) ++plain_at_epochs;

    const uint32_t wptr = h.wptr(0);
    const uint32_t ring_status = h.read(LNT_DMA_RING_STATUS(0));
    const uint32_t irq = h.read(LNT_IRQ_STATUS);
    const uint32_t dropped = h.counter(LNT_CNT_MEAS_RING_FULL);
    const bool thresh_bit = (irq & LNT_IRQ_MEAS_RING_THR) != 0;
    const bool full_bit = (ring_status & LNT_DMA_RING_STATUS_FULL) != 0;
    note("%s: WPTR %u, RPTR %u, MEAS_RING_THR %d, FULL %d, %u dropped", what, wptr, model.rptr,
         thresh_bit, full_bit, dropped);
    if (wptr != model.wptr) error("%s: ring 0 WPTR %u, expected %u", what, wptr, model.wptr);
    if (dropped != model.dropped) {
      error("%s: MEAS_RING_FULL reads %u, expected %u", what, dropped, model.dropped);
    }
    if (thresh_bit != model.thresh_bit) {
      error("%s: MEAS_RING_THR is %d, expected %d with %u words used and THRESH %u", what,
            thresh_bit, model.thresh_bit, model.used(), model.thresh);
    }
    if (full_bit != model.full_bit) error("%s: ring 0 FULL is %d, expected %d", what, full_bit, model.full_bit);
    if (tb.axi.beats_stored(0) != model.accepted_words) {
      error("%s: %" PRIu64 " words written to ring 0, the accepted records hold %u", what,
            tb.axi.beats_stored(0), model.accepted_words);
    }

    // The host clears what was set, so the next epoch shows its own
    uint32_t clear = 0;
    if (thresh_bit) clear |= LNT_IRQ_MEAS_RING_THR;
    if (dropped != 0) clear |= LNT_IRQ_COUNTER(LNT_CNT_MEAS_RING_FULL);
    if (clear != 0) {
      for (unsigned bit = 0; bit < 32; ++bit) {
        if (clear & (1u << bit)) tb.regs.irq_event(bit, tb.cycle);
      }
      tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
      tb.write(LNT_IRQ_STATUS, clear);
    }
    if (full_bit) h.write(LNT_DMA_RING_STATUS(0), LNT_DMA_RING_STATUS_FULL);
    model.thresh_bit = false;
    model.full_bit = false;
  }

  LoopHarness &h;
  Bench &tb;
  RingModel model;
  uint32_t host_rptr = 0;
  unsigned records = 0;
  unsigned split_records = 0;
  unsigned wrapped_under_epochs = 0;
  unsigned wrapped_at_epochs = 0;
  unsigned plain_at_epochs = 0;
  std::array<unsigned, kLoopChannels> read_by_channel{};
  std::array<unsigned, kLoopChannels> expected_by_channel{};

 private:
  uint64_t last_index = ~uint64_t(0);
  unsigned last_channel = 0;
};

}  // namespace

LNT_TEST(dma_rings, 9000000) {
  LoopHarness h(tb);
  h.start_signal({random_satellite(tb.rng, 45.0, -1.0)}, 8000, 10000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);

  // Bursts: every one checked by the memory model, the splits counted here
  unsigned meas_page_splits = 0;
  unsigned sym_page_splits = 0;
  unsigned meas_ring_end = 0;
  unsigned sym_ring_end = 0;
  tb.axi.on_response = [&](const AxiBurst &burst) {
    const uint64_t end = burst.addr + 8ull * burst.beats;
    if (burst.id == 0) {
      if (end % kAxiPageBytes == 0 && end == ((kMeasBase + 4096) & ~uint64_t(4095))) ++meas_page_splits;
      if (end == kMeasBase + 8ull * kMeasSize) ++meas_ring_end;
    } else {
      if (end % kAxiPageBytes == 0 && end == ((kSymBase + 4096) & ~uint64_t(4095))) ++sym_page_splits;
      if (end == kSymBase + 8ull * kSymSize) ++sym_ring_end;
    }
  };

  DmaPlan plan;
  plan.rings[0] = RingPlan{true, kMeasBase, kMeasSize, kMeasThresh};
  plan.rings[1] = RingPlan{true, kSymBase, kSymSize, 0};
  plan.max_len = 15;
  plan.cache = 0x7;
  plan.prot = 5;
  h.drain[0] = false;
  h.setup_dma(plan);
  h.write(LNT_MEAS_CFG, LNT_MEAS_CFG_EN);
  h.manual = true;

  // Three channels on staged words: B1C data symbols, B1I symbols with the NH
  // phase set before the start, and a joint channel with dump records only
  const uint64_t s0 = h.last_index() + 6000;
  LoopChannel data;
  data.mode = lnt::kModeB1cDataPilot;
  data.sym = true;
  data.tag = 0xD4;
  h.configure(kChannelData, data);
  h.start(kChannelData, staging(s0, kFastCode, 9 * 2046 + 2000, 19, 0x01234567u, 0));

  LoopChannel legacy;
  legacy.mode = lnt::kModeB1iLegacy;
  legacy.sym = true;
  legacy.tag = 0x1B;
  h.configure(kChannelLegacy, legacy);
  h.set_nh_phase(kChannelLegacy, true, 0);
  h.start(kChannelLegacy, staging(s0 + 37, kFastCode, 2000, 19, 0, 0xA5A5A5A5u));

  LoopChannel joint;
  joint.mode = lnt::kModeJoint;
  joint.tag = 0x55;
  h.configure(kChannelJoint, joint);
  h.start(kChannelJoint,
          staging(s0 + 91, kJointCode, 3 * 2046 + 100, 13, 0x00F00000u, b1i_word_for(0x00F00000u)));

  h.wait_until(
      [&] {
        for (unsigned c : {kChannelData, kChannelLegacy, kChannelJoint}) {
          if ((h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & LNT_NCO_STATUS_RUN_MASK) !=
              LNT_NCO_RUN_RUNNING) {
            return false;
          }
        }
        return true;
      },
      2 * kEpochSampleCount, "the three channels to run");
  // An epoch may have latched some but not all channels while they started
  const uint64_t settle = h.epoch_flags;
  h.wait_until([&] { return h.epoch_flags > settle; }, 3 * kEpochSampleCount, "an epoch");
  h.wait_cycles(kRecordWait);
  const uint32_t start_wptr = h.wptr(0);
  if (start_wptr % lnt::kMeasRecordWords != 0 || start_wptr == 0) {
    fail_now("ring 0 WPTR %u after the first full epoch", start_wptr);
  }
  MeasRing ring(h);
  ring.model.wptr = start_wptr;
  ring.model.accepted_words = start_wptr;
  ring.read_up_to(start_wptr, start_wptr);
  ring.write_rptr(start_wptr);
  ring.expected_by_channel = ring.read_by_channel;
  if (h.read(LNT_IRQ_STATUS) & LNT_IRQ_MEAS_RING_THR) {
    ring.model.thresh_bit = start_wptr >= kMeasThresh;
    if (!ring.model.thresh_bit) error("MEAS_RING_THR set with %u words used", start_wptr);
    tb.regs.irq_event(21, tb.cycle);
    tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
    tb.write(LNT_IRQ_STATUS, LNT_IRQ_MEAS_RING_THR);
  }

  // The ring is empty again, at a WPTR that is a multiple of 7. One epoch
  // fills 21 words, and THRESH 28 lies between the second and third epoch.
  ring.epoch("first epoch, 21 of 49 words");
  ring.epoch("second epoch, THRESH passed");
  ring.epoch("third epoch, one record fits and two are dropped");
  ring.epoch("fourth epoch, no room and no WPTR advance");

  // The host frees five records and leaves two, so the next epoch counts from
  // RPTR and passes THRESH again
  ring.read_up_to(ring.model.wptr, 5 * lnt::kMeasRecordWords);
  ring.write_rptr(ring.host_rptr);
  ring.epoch("fifth epoch after the host freed five records");

  // THRESH 0 disables the bit even when a record leaves the ring above 28
  h.write(LNT_DMA_RING_THRESH(0), 0);
  ring.model.thresh = 0;
  ring.epoch("sixth epoch with THRESH 0");
  ring.read_up_to(ring.model.wptr, kMeasSize);
  ring.write_rptr(ring.host_rptr);
  ring.epoch("seventh epoch on an emptied ring");

  // Setting EN again restarts both pointers at 0
  h.write(LNT_DMA_RING_CTRL(0), 0);
  ring.read_up_to(ring.model.wptr, kMeasSize);
  h.write(LNT_DMA_RING_CTRL(0), LNT_DMA_RING_CTRL_EN);
  if (h.wptr(0) != 0 || h.read(LNT_DMA_RPTR(0)) != 0) error("EN set again does not clear WPTR and RPTR");
  if (h.read(LNT_DMA_RING_STATUS(0)) & (LNT_DMA_RING_STATUS_ERR | LNT_DMA_RING_STATUS_FULL)) {
    error("EN set again does not clear the ring status");
  }
  ring.model.wptr = 0;
  ring.model.rptr = 0;
  ring.host_rptr = 0;
  ring.epoch("eighth epoch after EN was set again, written from offset 0");
  ring.read_up_to(ring.model.wptr, kMeasSize);
  ring.write_rptr(ring.host_rptr);

  // With the ring empty at 21, the ninth epoch ends at 42 with exactly THRESH
  // 21 used. Then THRESH goes above one epoch: the tenth wraps to 13 with 21
  // words used and must leave the bit clear, and the eleventh ends at 34 with
  // exactly THRESH 42 used.
  h.write(LNT_DMA_RING_THRESH(0), kEpochThresh);
  ring.model.thresh = kEpochThresh;
  ring.epoch("ninth epoch, at THRESH 21 without a wrap");
  ring.read_up_to(ring.model.wptr, kMeasSize);
  ring.write_rptr(ring.host_rptr);
  h.write(LNT_DMA_RING_THRESH(0), kWrapThresh);
  ring.model.thresh = kWrapThresh;
  ring.epoch("tenth epoch, wrapped under THRESH");
  ring.epoch("eleventh epoch, wrapped and at THRESH");

  // THRESH 0 again, so the records left unread to the end set no bit
  h.write(LNT_DMA_RING_THRESH(0), 0);
  ring.model.thresh = 0;
  ring.read_up_to(ring.model.wptr, kMeasSize);
  ring.write_rptr(ring.host_rptr);
  // The replay matches the records just read at its next service. It must
  // come before the stop, because latches past the last dump are optional
  // once a channel is closed, and the symbols may already be in.
  h.service();
  const std::array<unsigned, kLoopChannels> meas_read = ring.read_by_channel;
  for (unsigned c : {kChannelData, kChannelLegacy, kChannelJoint}) {
    if (meas_read[c] != ring.expected_by_channel[c]) {
      error("channel %u: %u measurement records read from ring 0, the ring model accepted %u", c,
            meas_read[c], ring.expected_by_channel[c]);
    }
  }

  // Both symbol kinds must have come before the end
  auto symbols = [&](unsigned kind) {
    unsigned count = 0;
    for (const RingRecord &record : h.received) {
      if (lnt::parse_header(record.words.at(0)).type != lnt::kRecordSymbol) continue;
      lnt::SymbolRecord symbol;
      std::string why;
      if (lnt::parse_record(record.words, symbol, why) && symbol.kind == kind) ++count;
    }
    return count;
  };
  h.wait_until([&] { return symbols(LNT_REC_SYM_KIND_B1I) >= 1 && symbols(LNT_REC_SYM_KIND_B1C) >= 2; },
               3 * kEpochSampleCount, "B1I and B1C data symbol records");

  h.write(LNT_MEAS_CFG, 0);
  h.finish({LNT_CNT_MEAS_RING_FULL});
  tb.axi.on_response = nullptr;
  unsigned dumps = 0;
  for (unsigned c : {kChannelData, kChannelLegacy, kChannelJoint}) {
    if (h.replay.missing_dumps(c) != 0) {
      error("channel %u: %" PRIu64 " integrations without a dump record", c, h.replay.missing_dumps(c));
    }
    if (h.replay.matched_dumps(c) < 4) error("channel %u: only %" PRIu64 " dump records matched", c,
                                             h.replay.matched_dumps(c));
    dumps += unsigned(h.replay.matched_dumps(c));
  }
  if (h.replay.matched_symbols() < 3) error("only %" PRIu64 " symbol records matched", h.replay.matched_symbols());
  for (unsigned c : {kChannelData, kChannelLegacy, kChannelJoint}) {
    if (h.replay.matched_meas(c) != meas_read[c]) {
      error("channel %u: %" PRIu64 " of %u measurement records read matched the replay", c,
            h.replay.matched_meas(c), meas_read[c]);
    }
  }

  // The stimulus reached every case it is meant for
  if (ring.split_records == 0) error("stimulus: no measurement record was split at the ring end");
  if (ring.wrapped_under_epochs == 0) {
    error("stimulus: no epoch ended wrapped below RPTR and under THRESH (%u advances, %u epochs)",
          ring.model.wrapped_under, ring.wrapped_under_epochs);
  }
  if (ring.wrapped_at_epochs == 0) {
    error("stimulus: no epoch ended wrapped below RPTR exactly at THRESH (%u advances, %u epochs)",
          ring.model.wrapped_at, ring.wrapped_at_epochs);
  }
  if (ring.plain_at_epochs == 0) {
    error("stimulus: no epoch ended exactly at THRESH without a wrap (%u advances, %u epochs)",
          ring.model.plain_at, ring.plain_at_epochs);
  }
  if (meas_page_splits == 0 || sym_page_splits == 0) {
    error("stimulus: no burst ended at the 4 KB boundary inside a ring (%u, %u)", meas_page_splits,
          sym_page_splits);
  }
  if (meas_ring_end == 0 || sym_ring_end == 0) {
    error("stimulus: no burst ended at a ring end (%u, %u)", meas_ring_end, sym_ring_end);
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  if (h.read(LNT_IRQ_STATUS) & LNT_IRQ_SYM_RING_THR) error("SYM_RING_THR set with THRESH 0");
  note("ring 0: %u records read, %u split at the ring end; %u dump records matched; bursts at "
       "4 KB %u and %u, at the ring end %u and %u",
       ring.records, ring.split_records, dumps, meas_page_splits, sym_page_splits, meas_ring_end,
       sym_ring_end);
  note("ring 0 THRESH: epochs ending wrapped under it %u, wrapped at it %u, at it without a wrap %u",
       ring.wrapped_under_epochs, ring.wrapped_at_epochs, ring.plain_at_epochs);
}

}  // namespace lnt_tb
