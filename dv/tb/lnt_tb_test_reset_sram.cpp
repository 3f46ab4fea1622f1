// Host access to the code SRAM under the worst refill load, and a full secondary-code SRAM
#include <algorithm>
#include <cinttypes>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kAccessLimit = 64;
constexpr unsigned kScratchWords = 256;
constexpr unsigned kScratchBase = 60000;  // far above the loaded codes
constexpr unsigned kSecCodes = 63;
constexpr unsigned kPilotCorrelator = LNT_CORR_PILOT_P;

lnt::SatelliteParams quiet_satellite(lnt::Rng &rng, double start_epoch) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = 48.0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 2500.0;
  satellite.start_tick = start_epoch * lnt::kTicksPerEpoch;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

DmaPlan wide_rings() {
  DmaPlan plan;
  plan.rings[0] = RingPlan{true, 0x0000900000ull, 2048, 0};
  plan.rings[1] = RingPlan{true, 0x0000A00000ull, 8192, 0};
  return plan;
}

// Latency of every code SRAM access, counted from the cycle it may execute
struct LatencyLog {
  uint64_t accesses = 0;
  Cycle worst = 0;
  uint32_t worst_addr = 0;
  std::array<uint64_t, 9> histogram{};  // by 8-cycle bins, the last one open

  void add(uint32_t addr, Cycle cycles) {
    ++accesses;
    ++histogram[std::min<size_t>(cycles / 8, histogram.size() - 1)];
    if (cycles > worst) {
      worst = cycles;
      worst_addr = addr;
    }
    if (cycles > kAccessLimit) {
      error("host access to 0x%05x took %" PRIu64 " cycles, more than %u", addr, uint64_t(cycles),
            kAccessLimit);
    }
  }
};

// Code SRAM traffic of the host: writes and reads of scratch words, reads of
// codes in use, and a write with a read of the same word or of CODE_STATUS
// issued together
class Hammer {
 public:
  Hammer(LoopHarness &h, Bench &tb) : h_(h), tb_(tb), scratch_(kScratchWords, 0) {
    const lnt::CodeSet &codes = h.signal.codes.at(0);
    pilot_ = lnt::pack_chips(codes.b1c_pilot);
    data_ = lnt::pack_chips(codes.b1c_data);
  }

  void run(Cycle cycles) {
    const Cycle end = tb_.cycle + cycles;
    Cycle serviced = tb_.cycle;
    for (unsigned k = 0; tb_.cycle < end; ++k) {
      switch (k % 5) {
        case 0: single_write(); break;
        case 1: single_read(); break;
        case 2: code_read(); break;
        case 3: pair(false); break;
        default: pair(true); break;
      }
      if (tb_.cycle - serviced >= 2000) {
        h_.service();
        serviced = tb_.cycle;
      }
    }
  }

  // The SRAM is not cleared by reset, so the scratch words are written first
  void fill() {
    for (unsigned w = 0; w < kScratchWords; ++w) {
      scratch_[w] = tb_.rng.next_u32();
      h_.write(LNT_CODE_RAM(kScratchBase + w), scratch_[w]);
    }
  }

  LatencyLog log;
  unsigned status_reads = 0;
  unsigned status_after_write = 0;
  unsigned status_waiting = 0;

 private:
  unsigned word() { return unsigned(tb_.rng.below(kScratchWords)); }

  OpPtr write_now(uint32_t addr, uint32_t value) {
    return tb_.axil.write(addr, value, 0xF, 0, 0);
  }

  void single_write() {
    const unsigned w = word();
    const uint32_t value = tb_.rng.next_u32();
    OpPtr op = write_now(LNT_CODE_RAM(kScratchBase + w), value);
    tb_.wait_op(op);
    if (op->resp != kRespOkay) error("code SRAM write refused");
    scratch_[w] = value;
    log.add(op->addr, op->t_resp - op->t_accept);
  }

  void single_read() {
    const unsigned w = word();
    OpPtr op = tb_.axil.read(LNT_CODE_RAM(kScratchBase + w), 0);
    tb_.wait_op(op);
    if (op->resp != kRespOkay || op->rdata != scratch_[w]) {
      error("code SRAM word %u reads 0x%08x (RRESP %u), 0x%08x was written last",
            kScratchBase + w, op->rdata, op->resp, scratch_[w]);
    }
    log.add(op->addr, op->t_resp - op->t_accept);
  }

  // Satellite 0's pilot and data codes sit at words 64 and 384
  void code_read() {
    const bool pilot = tb_.rng.below(2) == 0;
    const std::vector<uint32_t> &words = pilot ? pilot_ : data_;
    const unsigned w = unsigned(tb_.rng.below(words.size()));
    const unsigned addr = (pilot ? 64u : 384u) + w;
    OpPtr op = tb_.axil.read(LNT_CODE_RAM(addr), 0);
    tb_.wait_op(op);
    if (op->resp != kRespOkay || op->rdata != words[w]) {
      error("code SRAM word %u reads 0x%08x, the code holds 0x%08x", addr, op->rdata, words[w]);
    }
    log.add(op->addr, op->t_resp - op->t_accept);
  }

  // A write and a read issued together, the read up to three cycles later.
  // The code memory holds the write until it has the port and lets reads
  // execute meanwhile. A read of the same word waits for the held write, and
  // CODE_STATUS shows HOST_WAITING while the write is held. A read that
  // became waiting before the write executes first.
  void pair(bool status) {
    const unsigned w = word();
    const uint32_t value = tb_.rng.next_u32();
    const uint32_t read_addr = status ? LNT_CODE_STATUS : LNT_CODE_RAM(kScratchBase + w);
    OpPtr write = write_now(LNT_CODE_RAM(kScratchBase + w), value);
    OpPtr read = tb_.axil.read(read_addr, unsigned(tb_.rng.below(4)));
    tb_.wait_op(write);
    tb_.wait_op(read);
    const uint32_t old_value = scratch_[w];
    scratch_[w] = value;
    if (write->resp != kRespOkay || read->resp != kRespOkay) error("a paired access was refused");

    const bool write_first = write->t_accept <= read->t_accept;
    if (write_first) {
      log.add(write->addr, write->t_resp - write->t_accept);
      log.add(read->addr, read->t_resp - read->t_accept);
    } else {
      log.add(read->addr, read->t_resp - read->t_accept);
      log.add(write->addr, write->t_resp - std::max(write->t_accept, read->t_resp));
    }

    if (status) {
      ++status_reads;
      status_after_write += write_first ? 1 : 0;
      if (read->rdata & LNT_CODE_STATUS_HOST_WAITING) {
        ++status_waiting;
        if (!write_first || read->t_resp >= write->t_resp) {
          error("CODE_STATUS taken at cycle %" PRIu64 " and answered at %" PRIu64
                " shows HOST_WAITING, but the write taken at %" PRIu64 " was not held then "
                "(answered at %" PRIu64 ")",
                uint64_t(read->t_accept), uint64_t(read->t_resp), uint64_t(write->t_accept),
                uint64_t(write->t_resp));
        }
      }
    } else {
      const uint32_t expected = write_first ? value : old_value;
      if (read->rdata != expected) {
        error("code SRAM word %u reads 0x%08x with the write %s, expected 0x%08x",
              kScratchBase + w, read->rdata, write_first ? "older" : "younger", expected);
      }
    }
  }

  LoopHarness &h_;
  Bench &tb_;
  std::vector<uint32_t> scratch_;
  std::vector<uint32_t> pilot_;
  std::vector<uint32_t> data_;
};

void configure_all(LoopHarness &h) {
  h.manual = true;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cDataPilot;
    setup.tag = c;
    h.configure(c, setup);
  }
}

// GO to all channels back to back, each from the same staged context, so all
// prefetch buffers fill together and refill together afterwards
void restart_all(LoopHarness &h, Bench &tb, const lnt::Staging &staging) {
  for (unsigned c = 0; c < kLoopChannels; ++c) h.write_staging(c, staging);
  if (staging.start < h.last_index() + LNT_START_LEAD_SAMPLES + 64) {
    fail_now("testbench: start sample %" PRIu64 " too close to index %" PRIu64, staging.start,
             h.last_index());
  }
  std::vector<OpPtr> gos;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    gos.push_back(tb.axil.write(LNT_NCO_REG(c, LNT_NCO_START), LNT_NCO_START_GO, 0xF, 0, 0));
  }
  const uint64_t index = h.last_index() + 1;
  for (const OpPtr &go : gos) {
    tb.wait_op(go);
    if (go->resp != kRespOkay) error("GO to 0x%05x refused", go->addr);
  }
  note("%u GO writes from cycle %" PRIu64 " to %" PRIu64, kLoopChannels,
       uint64_t(gos.front()->t_accept), uint64_t(gos.back()->t_resp));
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    h.replay.track_open_loop(c);
    const uint32_t status = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS));
    h.replay.set_generation(c, (status >> LNT_NCO_STATUS_GEN_SHIFT) & LNT_NCO_STATUS_GEN_MASK);
    h.replay.at(index, [c, staging](lnt::Track &model) {
      model.stage(c, staging);
      if (model.go(c) != lnt::StartResult::kScheduled) {
        error("replay: the model refuses the restart of channel %u", c);
      }
    });
    h.started[c] = true;
    h.staged[c] = staging;
  }
}

void wait_running(LoopHarness &h) {
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    h.wait_until([&] { return (h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & 3u) == 2u; },
                 2 * kEpochSampleCount, "the channels to run");
  }
}

}  // namespace

// Host code SRAM accesses while all 24 channels refill in step, and while
// all of them restart at once
LNT_TEST(host_wait, 9000000) {
  LoopHarness h(tb);
  h.start_signal({quiet_satellite(tb.rng, tb.rng.uniform() * lnt::kEpochsPerFrame)}, 15000, 20000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.setup_dma(wide_rings());
  h.enable_measurements(true);
  configure_all(h);
  Hammer hammer(h, tb);
  hammer.fill();

  // All channels on one context: every refill of every buffer falls together
  const lnt::Staging first = h.truth(0, lnt::kModeB1cDataPilot, h.last_index() + 9000);
  restart_all(h, tb, first);
  hammer.run(20000);
  wait_running(h);
  hammer.run(30000);
  const LatencyLog steady = hammer.log;

  // All restart at once while the host keeps going
  const lnt::Staging second =
      h.truth(0, lnt::kModeB1cDataPilot, h.last_index() + LNT_START_LEAD_SAMPLES + 1500);
  const unsigned before = unsigned(hammer.log.accesses);
  restart_all(h, tb, second);
  hammer.run(Cycle(LNT_START_LEAD_SAMPLES + 1500 + 3000) * 10);
  wait_running(h);
  hammer.run(20000);

  note("%" PRIu64 " code SRAM accesses (%u in the restart), worst %" PRIu64
       " cycles at 0x%05x, in running steady state %" PRIu64,
       hammer.log.accesses, unsigned(hammer.log.accesses) - before, uint64_t(hammer.log.worst),
       hammer.log.worst_addr, uint64_t(steady.worst));
  for (size_t k = 0; k < hammer.log.histogram.size(); ++k) {
    note("  %2zu to %2zu cycles: %" PRIu64, 8 * k, 8 * k + 7, hammer.log.histogram[k]);
  }
  note("%u CODE_STATUS reads paired with a write, %u of them after it, %u with HOST_WAITING",
       hammer.status_reads, hammer.status_after_write, hammer.status_waiting);
  // Writes wait at every refill burst, so some CODE_STATUS reads meet one held
  if (hammer.status_waiting == 0) error("no CODE_STATUS read showed a held write as HOST_WAITING");

  h.wait_samples(kEpochSampleCount);
  h.finish({});
  uint64_t matched = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) matched += h.replay.matched_dumps(c);
  if (matched < kLoopChannels) error("stimulus: only %" PRIu64 " dump records matched", matched);
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

// 63 pilot secondary codes fill the secondary-code SRAM up to its last word.
// Channels in B1C pilot mode wipe off the last code and one that straddles the
// middle of the SRAM, across a secondary chip edge, against the model (R16).
LNT_TEST(sec_ram_full, 9000000) {
  const unsigned frame_period = unsigned(tb.rng.below(lnt::kSecondaryChips - 1));
  const double start_epoch = 10.0 * frame_period + 8.9;
  LoopHarness h(tb);
  h.start_signal({quiet_satellite(tb.rng, start_epoch), quiet_satellite(tb.rng, start_epoch + 0.3)},
                 15000, 20000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.load_satellite(1);

  // Entry 27 straddles word 2048 and entry 62 ends on the last word
  const unsigned first_base = LNT_SEC_RAM_WORDS - kSecCodes * LNT_SEC_WORDS_PILOT;
  const unsigned entries[2] = {27, 62};
  std::vector<uint32_t> image(LNT_SEC_RAM_WORDS, 0);
  for (unsigned e = 0; e < kSecCodes; ++e) {
    const unsigned base = first_base + e * LNT_SEC_WORDS_PILOT;
    lnt::Chips chips;
    if (e == entries[0] || e == entries[1]) {
      chips = h.signal.codes.at(e == entries[0] ? 0 : 1).secondary;
    } else {
      chips = lnt::random_chips(tb.rng, lnt::kSecondaryChips);
    }
    const std::vector<uint32_t> words = lnt::pack_chips(chips);
    h.write(LNT_SEC_ENTRY_BASE(e), base);
    h.write(LNT_SEC_ENTRY_LEN(e), lnt::kSecondaryChips);
    for (size_t w = 0; w < words.size(); ++w) {
      h.write(LNT_SEC_RAM(base + w), words[w]);
      image[base + w] = words[w];
    }
    h.replay.at(h.last_index() + 1, [e, base, chips](lnt::Track &model) {
      model.load_secondary(e, base, chips);
    });
  }
  if (first_base + entries[1] * LNT_SEC_WORDS_PILOT + LNT_SEC_WORDS_PILOT != LNT_SEC_RAM_WORDS) {
    fail_now("testbench: the last code does not end on the last word");
  }

  // Every word and entry reads back
  unsigned wrong = 0;
  for (unsigned w = first_base; w < LNT_SEC_RAM_WORDS; ++w) {
    uint32_t value = 0;
    if (tb.raw_read(LNT_SEC_RAM(w), value) != kRespOkay || value != image[w]) {
      if (++wrong <= 8) {
        error("SEC_RAM word %u reads 0x%08x, 0x%08x was written", w, value, image[w]);
      }
    }
  }
  for (unsigned e = 0; e < kSecCodes; ++e) {
    const uint32_t base = h.read(LNT_SEC_ENTRY_BASE(e));
    const uint32_t length = h.read(LNT_SEC_ENTRY_LEN(e));
    if (base != first_base + e * LNT_SEC_WORDS_PILOT || length != lnt::kSecondaryChips) {
      error("secondary entry %u reads base %u length %u", e, base, length);
    }
  }
  if (wrong != 0) error("%u secondary SRAM words do not read back", wrong);

  h.setup_dma(wide_rings());
  h.enable_measurements(true);

  // Pilot prompt of each dump record, which the truth's context keeps real
  std::array<std::vector<std::pair<int32_t, int32_t>>, 2> prompts;
  h.on_record = [&](const RingRecord &record) {
    if (lnt::parse_header(record.words.at(0)).type != lnt::kRecordDump) return;
    lnt::DumpRecord dump;
    std::string why;
    if (!lnt::parse_record(record.words, dump, why) || dump.header.channel > 1) return;
    prompts[dump.header.channel].emplace_back(dump.re[kPilotCorrelator], dump.im[kPilotCorrelator]);
  };

  h.manual = true;
  const uint64_t s0 = h.last_index() + LNT_START_LEAD_SAMPLES + 2000;
  unsigned epoch0 = 0;
  for (unsigned c = 0; c < 2; ++c) {
    LoopChannel setup;
    setup.mode = lnt::kModeB1cPilot;
    setup.epochs = 2;
    setup.satellite = c == 0 ? 1 : 0;
    setup.tag = 0x30 + c;
    h.configure(c, setup);
    uint32_t codes = h.read(LNT_CH_CODES(c));
    codes &= ~(uint32_t(LNT_CH_CODES_ENTRY_MASK) << LNT_CH_CODES_SEC_SHIFT);
    codes |= uint32_t(entries[1 - c]) << LNT_CH_CODES_SEC_SHIFT;
    h.write(LNT_CH_CODES(c), codes);
    h.replay.at(h.last_index() + 1, [c, codes](lnt::Track &model) {
      model.write(LNT_CH_CODES(c), codes);
    });
    h.set_sec_phase(c, true, 0);
    const lnt::Staging staging = h.truth(setup.satellite, setup.mode, s0 + 311 * c);
    if (c == 0) epoch0 = staging.epoch;
    h.start(c, staging);
  }

  // Run across the next secondary chip edge and two epochs beyond it
  const unsigned to_edge = 10 - epoch0 % 10;
  note("channels start at epoch %u, %u epochs before a secondary chip edge", epoch0, to_edge);
  if (to_edge > 2) error("stimulus: the setup took too long to reach the chip edge in time");
  const uint64_t end = s0 + uint64_t(to_edge + 2) * kEpochSampleCount;
  h.wait_samples(end - std::min(end, h.last_index()));

  h.finish({});
  for (unsigned c = 0; c < 2; ++c) {
    if (h.replay.matched_dumps(c) < to_edge / 2 + 1) {
      error("stimulus: channel %u matched only %" PRIu64 " dump records", c,
            h.replay.matched_dumps(c));
    }
    // The truth's context holds the carrier phase, so the wiped pilot prompt
    // keeps its phase, and a wrong secondary chip turns it over
    for (size_t k = 1; k < prompts[c].size(); ++k) {
      const double re0 = prompts[c][k - 1].first;
      const double im0 = prompts[c][k - 1].second;
      const double re1 = prompts[c][k].first;
      const double im1 = prompts[c][k].second;
      if (re0 * re1 + im0 * im1 <= 0.0) {
        error("channel %u: the wiped pilot prompt turns from (%.0f, %.0f) to (%.0f, %.0f) at "
              "dump record %zu",
              c, re0, im0, re1, im1, k);
      }
    }
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
}

}  // namespace lnt_tb
