// Corner cases of the sequencer, the measurement path and the dump timing
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePullIn = 2;
constexpr unsigned kStateReacq = 8;
constexpr uint64_t kHalfTs = uint64_t(1) << 31;
constexpr uint64_t kOneTs = uint64_t(1) << 32;
constexpr unsigned kRunMask = LNT_NCO_STATUS_RUN_MASK;
constexpr unsigned kEventsAll = 0xFF;

uint32_t seq_field(uint32_t value, unsigned shift, uint32_t mask) { return (value >> shift) & mask; }

// One channel of the combined-delay test: where its code delay sits in the
// frame and the fraction of c - s it holds
struct DelayCase {
  unsigned epoch;
  unsigned tick;         // within the epoch
  double ts_into_tick;   // code delay past the tick, in T_s (below 14)
  uint64_t d_fraction;   // (c - s) mod 2^32, even
  int64_t cd_minus_c;    // expected cd - c in 2^-32 T_s
  const char *what;
};

// Staging of a channel whose c - s keeps its fraction: the code word is 1 and
// the carrier words differ by 7, so c and s both advance by 14 units a sample
lnt::Staging delay_staging(const DelayCase &item, uint64_t start, uint32_t b1c_phase) {
  lnt::Staging staging;
  const double frac = item.ts_into_tick / 14.0 * double(kOneTs);
  staging.code_frac = uint32_t(std::llround(frac));
  staging.code_tick = (item.epoch % 10) * lnt::kTicksPerEpoch + item.tick;
  staging.epoch = item.epoch;
  staging.code_freq = 1;
  staging.b1c_freq = 0x00100000u;
  staging.b1i_freq = staging.b1c_freq - 7u;
  // s = 14 f - d, and 2 (Phi_C - Phi_I) = s + 2^31
  const uint32_t s = uint32_t(14ull * staging.code_frac - item.d_fraction);
  const uint32_t twice = s + 0x80000000u;
  staging.b1c_phase = b1c_phase;
  staging.b1i_phase = b1c_phase - twice / 2;
  staging.start = start;
  return staging;
}

// Combined delay from measurement records in manual operation, with c - s an
// integer plus one half (the upper integer is chosen) or just below it, near
// the frame end, so that cd wraps past the frame while c does not, and near
// its start, so that a negative cd wraps to the frame end.
void run_delay_corners(Bench &tb) {
  LoopHarness h(tb);
  h.manual = true;
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 45.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  const uint64_t just_below = kHalfTs - 2;
  const DelayCase cases[] = {
      {17999, 2045, 13.7, kHalfTs, int64_t(kHalfTs), "tie near the frame end, cd wraps to 0.2 T_s"},
      {9000, 1000, 5.25, kHalfTs, int64_t(kHalfTs), "tie mid-frame"},
      {17999, 2045, 13.7, just_below, -int64_t(just_below), "below the tie near the frame end"},
      {0, 0, 0.1, just_below, -int64_t(just_below), "below the tie at the frame start, cd wraps back"},
      {0, 0, 0.1, kHalfTs, int64_t(kHalfTs), "tie at the frame start"},
      {4321, 17, 7.0, kHalfTs + 2, int64_t(kHalfTs - 2), "just above the tie"},
  };
  const unsigned count = sizeof cases / sizeof cases[0];
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < count; ++c) {
    LoopChannel setup;
    setup.mode = c % 2 == 0 ? lnt::kModeJoint : lnt::kModeB1iBpskLike;
    setup.dump_rec = false;
    setup.tag = 0x60 + c;
    h.configure(c, setup);
    h.start(c, delay_staging(cases[c], s0 + 11 * c, uint32_t(tb.rng.next())));
  }
  h.wait_samples(6 * kEpochSampleCount);
  h.service();

  for (unsigned c = 0; c < count; ++c) {
    const DelayCase &item = cases[c];
    unsigned checked = 0;
    for (const lnt::MeasRecord &record : h.meas[c]) {
      const unsigned __int128 code = spec_code_delay(record) % ((unsigned __int128)kFrameTs << 32);
      const unsigned __int128 cd = spec_combined_delay(record);
      const uint64_t seen_int = record.delay_int;
      const uint64_t seen_frac = record.delay_frac;
      if (seen_int != uint64_t(cd >> 32) || seen_frac != uint64_t(cd & 0xFFFFFFFFu)) {
        error("channel %u (%s), %s: combined delay %" PRIu64 " + 0x%08" PRIx64
              "/2^32 T_s, expected %" PRIu64 " + 0x%08" PRIx64 "/2^32 from the latched fields",
              c, item.what, lnt::describe(record).c_str(), seen_int, seen_frac, uint64_t(cd >> 32),
              uint64_t(cd & 0xFFFFFFFFu));
      }
      // The staging holds the fraction of c - s, so cd - c is known outright
      const __int128 modulus = __int128(kFrameTs) << 32;
      __int128 direct = (__int128(code) + item.cd_minus_c) % modulus;
      if (direct < 0) direct += modulus;
      if ((unsigned __int128)direct != cd) {
        error("channel %u (%s): the formula gives cd - c other than %" PRId64 "/2^32 T_s; the "
              "staging does not hold c - s",
              c, item.what, item.cd_minus_c);
      }
      if (record.comb_valid) error("%s: COMB_VALID outside COHERENT", lnt::describe(record).c_str());
      ++checked;
    }
    if (checked < 3) error("stimulus: channel %u (%s) gave %u measurement records", c, item.what, checked);
  }

  // Wraps the cases are there for
  if (!h.meas[0].empty() && h.meas[0].back().delay_int != 0) {
    error("channel 0: combined delay integer %u, expected 0 after the wrap", h.meas[0].back().delay_int);
  }
  if (!h.meas[3].empty() && h.meas[3].back().delay_int != kFrameTs - 1) {
    error("channel 3: combined delay integer %u, expected %" PRIu64, h.meas[3].back().delay_int,
          kFrameTs - 1);
  }
  h.finish({});
  note("%" PRIu64 " core cycles", tb.cycle);
}

// Reads SEQ_CH_STATE until the state is reached or the time is up
uint32_t wait_state(LoopHarness &h, unsigned channel, unsigned state, uint64_t max_epochs) {
  const uint64_t limit = h.last_index() + max_epochs * kEpochSampleCount;
  uint32_t value = h.seq_state(channel);
  while ((value & LNT_SEQ_CH_STATE_STATE_MASK) != state && h.last_index() < limit) {
    h.wait_samples(kEpochSampleCount / 8);
    value = h.seq_state(channel);
  }
  return value;
}

uint32_t raw(LoopHarness &h, uint32_t addr) {
  uint32_t value = 0;
  if (h.tb.raw_read(addr, value) != kRespOkay) error("read 0x%05x refused", addr);
  return value;
}

// A loss of lock (here code lock never reached in PULL_IN) puts the channel
// in REACQ and raises CHAN_EVENT. CTRL.ACQ_EN is 0 and four host requests fill
// the queue, so the request stays pending (REQ_PENDING). Then the ACQUIRE
// checks.
void run_reacq_request(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 60.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  write_mode_profiles(h, lnt::kModeB1cPilot, 8, 4, 2);
  SequencerPlan plan;
  plan.dwell_pullin = 4;
  plan.code_lock_thr = 0xFFFF;
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  LoopChannel setup;
  setup.tag = 0x21;
  setup.profile_pullin = kPullinProfile;
  setup.profile_lock = kLockProfile;
  h.configure(0, setup);
  h.write(LNT_SEQ_CH_EVENT_EN(0), kEventsAll);

  // Four host requests fill the queue, and a fifth is refused
  h.write(LNT_ACQ_CODE, 1u | LNT_ACQ_CODE_BOC);
  for (unsigned k = 0; k < 4; ++k) h.write(LNT_ACQ_PUSH, 1);
  h.write_expect(LNT_ACQ_PUSH, 1, kRespSlverr);
  const uint32_t acq_status = raw(h, LNT_ACQ_STATUS);
  if ((acq_status & 0x7u) != 4 || ((acq_status >> 8) & 0x7u) != 4) {
    error("ACQ_STATUS 0x%08x after four pushes, expected QUEUED 4 and HOST 4", acq_status);
  }
  const uint64_t s0 = h.last_index() + 8000;
  h.start(0, h.handoff(0, setup.mode, s0, 40.0, 0.1));

  uint32_t value = wait_state(h, 0, kStatePullIn, 2);
  if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStatePullIn) {
    error("SEQ_CH_STATE 0x%08x one epoch after the start sample, expected PULL_IN", value);
  }
  value = wait_state(h, 0, kStateReacq, 8);
  const uint64_t reacq_at = h.last_index();
  h.replay.close(0);
  h.started[0] = false;
  if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateReacq) {
    fail_now("SEQ_CH_STATE 0x%08x eight epochs after PULL_IN of 4 epochs without code lock, "
             "expected REACQ",
             value);
  }
  note("channel 0 in REACQ at sample %" PRIu64 ", %.1f epochs after the start sample", reacq_at,
       double(reacq_at - s0) / kEpochSampleCount);
  if (reacq_at > s0 + 6 * kEpochSampleCount) {
    error("REACQ %.1f epochs after the start sample, expected after the 4 epochs of PULL_IN",
          double(reacq_at - s0) / kEpochSampleCount);
  }
  const uint32_t flags = LNT_SEQ_CH_STATE_PLL_LOCKED | LNT_SEQ_CH_STATE_CODE_LOCKED |
                         LNT_SEQ_CH_STATE_SC_LOCKED | LNT_SEQ_CH_STATE_NH_VALID |
                         LNT_SEQ_CH_STATE_SEC_VALID | LNT_SEQ_CH_STATE_PILOT_CONFIRMED;
  if (!(value & LNT_SEQ_CH_STATE_REQ_PENDING) || (value & flags) ||
      seq_field(value, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT, LNT_SEQ_CH_STATE_ACQ_TRIES_MASK) != 0) {
    error("SEQ_CH_STATE 0x%08x in REACQ, expected REQ_PENDING, no lock flags and ACQ_TRIES 0", value);
  }
  const uint32_t run = h.read(LNT_NCO_REG(0, LNT_NCO_STATUS)) & kRunMask;
  if (run != 0) error("NCO_STATUS.RUN %u in REACQ, expected the slot stopped", run);

  const uint32_t events = raw(h, LNT_SEQ_CH_EVENT(0));
  const uint32_t expected = LNT_SEQ_CH_EVENT_STATE | LNT_SEQ_CH_EVENT_CODE_LOSS;
  if (events != expected) error("SEQ_CH_EVENT 0x%02x after the loss, expected 0x%02x", events, expected);
  if (!(raw(h, LNT_SEQ_EVENT_SUMMARY) & 1u)) error("SEQ_EVENT_SUMMARY bit 0 clear after the loss");
  if (!(raw(h, LNT_IRQ_STATUS) & LNT_IRQ_CHAN_EVENT)) error("IRQ_STATUS.CHAN_EVENT clear after the loss");

  // Nothing takes the request while ACQ_EN is 0
  h.wait_samples(2 * kEpochSampleCount);
  value = h.seq_state(0);
  if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateReacq || !(value & LNT_SEQ_CH_STATE_REQ_PENDING)) {
    error("SEQ_CH_STATE 0x%08x two epochs later, expected REACQ with REQ_PENDING", value);
  }

  // Clearing the events clears the summary but not CHAN_EVENT
  h.write(LNT_SEQ_CH_EVENT(0), expected);
  if (raw(h, LNT_SEQ_CH_EVENT(0)) != 0) error("SEQ_CH_EVENT not clear after the W1C write");
  if (raw(h, LNT_SEQ_EVENT_SUMMARY) & 1u) error("SEQ_EVENT_SUMMARY bit 0 set after the events cleared");
  if (!(raw(h, LNT_IRQ_STATUS) & LNT_IRQ_CHAN_EVENT)) {
    error("IRQ_STATUS.CHAN_EVENT cleared with the event bits; it is cleared separately");
  }
  h.clear_irq(LNT_IRQ_CHAN_EVENT);
  if (raw(h, LNT_IRQ_STATUS) & LNT_IRQ_CHAN_EVENT) error("IRQ_STATUS.CHAN_EVENT does not clear");

  // STOP cancels the request, and the state change raises CHAN_EVENT again
  h.write(LNT_SEQ_CH_CMD(0), LNT_CMD_STOP);
  value = h.seq_state(0);
  if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateIdle || (value & LNT_SEQ_CH_STATE_REQ_PENDING)) {
    error("SEQ_CH_STATE 0x%08x after STOP, expected IDLE without REQ_PENDING", value);
  }
  if (raw(h, LNT_SEQ_CH_EVENT(0)) != LNT_SEQ_CH_EVENT_STATE) {
    error("SEQ_CH_EVENT 0x%02x after STOP, expected STATE", raw(h, LNT_SEQ_CH_EVENT(0)));
  }
  if (!(raw(h, LNT_IRQ_STATUS) & LNT_IRQ_CHAN_EVENT)) error("IRQ_STATUS.CHAN_EVENT clear after STOP");
  h.write(LNT_SEQ_CH_EVENT_EN(0), 0);
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);
  h.clear_irq(LNT_IRQ_CHAN_EVENT);

  // ACQUIRE: refused for MODE 0, a step above the limit of the block and an
  // entry of the wrong length, taken at the limit
  h.write_expect(LNT_SEQ_CH_CMD(5), LNT_CMD_ACQUIRE, kRespSlverr);
  h.write(LNT_ACQ_GRID, (0u << LNT_ACQ_GRID_COH_SHIFT) | 9u);
  h.write(LNT_ACQ_DOPP_STEP, LNT_ACQ_DOPP_STEP_MAX_COH0 + 1);
  h.write_expect(LNT_SEQ_CH_CMD(0), LNT_CMD_ACQUIRE, kRespSlverr);
  h.write(LNT_ACQ_GRID, (3u << LNT_ACQ_GRID_COH_SHIFT) | 9u);
  h.write(LNT_ACQ_DOPP_STEP, LNT_ACQ_DOPP_STEP_MAX_COH3 + 1);
  h.write_expect(LNT_SEQ_CH_CMD(0), LNT_CMD_ACQUIRE, kRespSlverr);
  if ((h.seq_state(0) & LNT_SEQ_CH_STATE_STATE_MASK) != kStateIdle) {
    error("a refused ACQUIRE changed the state: SEQ_CH_STATE 0x%08x", h.seq_state(0));
  }
  h.write(LNT_ACQ_DOPP_STEP, LNT_ACQ_DOPP_STEP_MAX_COH3);
  h.write_expect(LNT_SEQ_CH_CMD(0), LNT_CMD_ACQUIRE, kRespOkay);
  value = h.seq_state(0);
  if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateReacq || !(value & LNT_SEQ_CH_STATE_REQ_PENDING) ||
      seq_field(value, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT, LNT_SEQ_CH_STATE_ACQ_TRIES_MASK) != 0) {
    error("SEQ_CH_STATE 0x%08x after ACQUIRE at the 4 ms limit, expected REACQ, REQ_PENDING, ACQ_TRIES 0",
          value);
  }
  h.write(LNT_SEQ_CH_CMD(0), LNT_CMD_STOP);

  // The search entry: B1I of 2,046 chips in mode 1, pilot of 10,230 otherwise
  LoopChannel swapped;
  swapped.mode = lnt::kModeB1iLegacy;
  swapped.tag = 0x22;
  h.configure(2, swapped);
  h.write(LNT_CH_CODES(2), (1u << LNT_CH_CODES_B1I_SHIFT) | (1u << LNT_CH_CODES_PILOT_SHIFT) |
                               (2u << LNT_CH_CODES_DATA_SHIFT));
  h.write_expect(LNT_SEQ_CH_CMD(2), LNT_CMD_ACQUIRE, kRespSlverr);
  swapped.mode = lnt::kModeB1cPilot;
  h.configure(2, swapped);
  h.write(LNT_CH_CODES(2), (0u << LNT_CH_CODES_B1I_SHIFT) | (0u << LNT_CH_CODES_PILOT_SHIFT) |
                               (2u << LNT_CH_CODES_DATA_SHIFT));
  h.write_expect(LNT_SEQ_CH_CMD(2), LNT_CMD_ACQUIRE, kRespSlverr);
  h.write(LNT_CH_CODES(2), (0u << LNT_CH_CODES_B1I_SHIFT) | (1u << LNT_CH_CODES_PILOT_SHIFT) |
                               (2u << LNT_CH_CODES_DATA_SHIFT));
  h.write_expect(LNT_SEQ_CH_CMD(2), LNT_CMD_ACQUIRE, kRespOkay);
  h.write(LNT_SEQ_CH_CMD(2), LNT_CMD_STOP);
  for (unsigned c : {0u, 2u, 5u}) {
    const uint32_t state = h.seq_state(c) & LNT_SEQ_CH_STATE_STATE_MASK;
    if (state != kStateIdle) error("channel %u in state %u at the end, expected IDLE", c, state);
  }
  h.write(LNT_SEQ_CH_EVENT(0), kEventsAll);
  h.write(LNT_SEQ_CH_EVENT(2), kEventsAll);

  h.finish({LNT_CNT_ACQ_REFUSED});
  if (h.replay.matched_dumps(0) < 3) {
    error("stimulus: only %" PRIu64 " dump records matched", h.replay.matched_dumps(0));
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

// EPOCHS written for a group of channels a few samples after an epoch edge,
// while the partial sums of that edge from all 24 channels still queue in the
// engines' FIFOs. The write must apply at the channel's next dump, not at the
// dump whose partial sums are still queued. Manual operation on the truth's
// words puts every channel's dump on the same sample.
void run_epochs_queued(Bench &tb) {
  LoopHarness h(tb);
  h.manual = true;
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 50.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.mode = c % 2 == 0 ? lnt::kModeB1cPilot : lnt::kModeB1cDataPilot;
    setup.sym = setup.mode == lnt::kModeB1cDataPilot;
    setup.epochs = 5;
    setup.tag = 0x80 + c;
    h.configure(c, setup);
    h.start(c, h.truth(0, setup.mode, s0 + c));
  }
  h.wait_samples(s0 + 2 * kEpochSampleCount - h.last_index());

  // Samples after the edge, from within the queue's drain to well past it
  const unsigned delays[] = {1, 2, 3, 5, 8, 12, 20, 40, 3, 1, 6, 400};
  const unsigned lengths[] = {1, 2, 5, 10};
  unsigned step = 0;
  for (const unsigned delay : delays) {
    const uint64_t edge = next_epoch_edge(h, 0, h.last_index() + 1);
    while (h.last_index() < edge + delay) h.tb.wait_cycles(1);
    // Six writes issued together, so that all land within a few samples
    const uint64_t at = h.last_index() + 1;
    std::vector<std::pair<OpPtr, uint32_t>> writes;
    for (unsigned k = 0; k < 6; ++k) {
      const unsigned c = (6 * step + 5 * k) % kLoopChannels;
      const LoopChannel &setup = h.channels[c];
      const unsigned epochs = lengths[(step + k) % 4];
      const uint32_t value = (setup.mode << LNT_CH_MODE_MODE_SHIFT) | (epochs << LNT_CH_MODE_EPOCHS_SHIFT) |
                             LNT_CH_MODE_DUMP_REC_EN | (setup.sym ? LNT_CH_MODE_SYM_EN : 0u);
      writes.emplace_back(h.tb.start_write(LNT_CH_MODE(c), value), c);
      h.replay.at(at, [c, value](lnt::Track &model) { model.write(LNT_CH_MODE(c), value); });
    }
    for (auto &write : writes) {
      h.tb.wait_op(write.first);
      h.tb.regs.write(write.first->addr, write.first->data, 0xF);
      if (write.first->resp != kRespOkay) {
        error("EPOCHS write of channel %u: BRESP %u, expected OKAY", write.second, write.first->resp);
      }
    }
    note("EPOCHS written %" PRIu64 " samples after the edge at %" PRIu64, h.last_index() - edge, edge);
    ++step;
    h.wait_samples(kEpochSampleCount / 2 + tb.rng.below(kEpochSampleCount / 2));
  }
  h.wait_samples(6 * kEpochSampleCount);

  h.finish({});
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (h.replay.missing_dumps(c) > 1) {
      error("channel %u: %" PRIu64 " integrations of the model without a dump record", c,
            h.replay.missing_dumps(c));
    }
    // A channel that ends on 10-epoch integrations gives only a few
    if (h.replay.matched_dumps(c) < 2) {
      error("stimulus: channel %u matched %" PRIu64 " dump records", c, h.replay.matched_dumps(c));
    }
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

// A channel restarted by a GO on its running slot a few samples after its
// dump, while the loop update of that integration is in flight, with eleven
// other channels carrying traffic. The old run's update must be dropped
// (STALE_DROP) and the new run must start on its staged words.
void run_restart_in_flight(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 60.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  write_mode_profiles(h, lnt::kModeB1cPilot, 8, 4, 2);
  SequencerPlan plan;
  plan.dwell_pullin = 400;
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  constexpr unsigned kRestarted = 3;
  constexpr unsigned kChannels = 12;
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < kChannels; ++c) {
    LoopChannel setup;
    setup.tag = 0x30 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    h.configure(c, setup);
    const double doppler = (2.0 * tb.rng.uniform() - 1.0) * 40.0;
    const double code = (2.0 * tb.rng.uniform() - 1.0) * 0.1;
    h.start(c, h.handoff(0, setup.mode, s0 + 7 * c, doppler, code));
  }
  h.wait_samples(s0 + 3 * kEpochSampleCount - h.last_index());

  const unsigned delays[] = {1, 4, 12, 40, 150};
  for (const unsigned delay : delays) {
    // The staging goes in ahead of the edge, so the GO alone follows it
    uint64_t edge = next_epoch_edge(h, 0, h.last_index() + 1);
    if (edge < h.last_index() + 1000) edge = next_epoch_edge(h, 0, edge + 1);
    const double doppler = (2.0 * tb.rng.uniform() - 1.0) * 40.0;
    const double code = (2.0 * tb.rng.uniform() - 1.0) * 0.1;
    const uint64_t start = edge + delay + LNT_START_LEAD_SAMPLES + 400;
    uint64_t go_at = 0;
    h.start(kRestarted, h.handoff(0, lnt::kModeB1cPilot, start, doppler, code), [&] {
      while (h.last_index() < edge + delay) h.tb.wait_cycles(1);
      go_at = h.last_index();
    });
    note("channel %u restarted by a GO at sample %" PRIu64 ", %" PRIu64 " samples after the edge at %" PRIu64
         ", start sample %" PRIu64,
         kRestarted, go_at, go_at - edge, edge, start);
    h.wait_samples(start + 5 * kEpochSampleCount / 2 - h.last_index());
    const uint32_t value = h.seq_state(kRestarted);
    if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStatePullIn) {
      error("SEQ_CH_STATE 0x%08x 2.5 epochs after the restart, expected PULL_IN", value);
    }
    const uint32_t run = h.read(LNT_NCO_REG(kRestarted, LNT_NCO_STATUS)) & kRunMask;
    if (run != 2) error("NCO_STATUS.RUN %u 2.5 epochs after the restart", run);

    // The first two records of the new run hold its staged words
    const std::vector<lnt::DumpRecord> &dumps = h.replay.dumps(kRestarted);
    const lnt::Staging &staging = h.staged[kRestarted];
    for (size_t k = 0; k < dumps.size() && k < 2; ++k) {
      const lnt::DumpRecord &d = dumps[k];
      if (d.b1c_freq != staging.b1c_freq || d.code_freq != staging.code_freq || d.slew_count != 0 ||
          d.first != (k == 0)) {
        error("dump record %zu after the restart, %s: expected the staged words 0x%08x 0x%08x%s", k,
              lnt::describe(d).c_str(), staging.b1c_freq, staging.code_freq, k == 0 ? " and FIRST" : "");
      }
    }
    if (dumps.size() < 2) error("stimulus: %zu dump records after the restart", dumps.size());
  }
  h.wait_samples(kEpochSampleCount);
  for (unsigned c = 0; c < kChannels; ++c) {
    const uint32_t state = h.seq_state(c) & LNT_SEQ_CH_STATE_STATE_MASK;
    if (state != kStatePullIn) error("channel %u in state %u, expected PULL_IN", c, state);
  }
  const uint32_t stale = h.counter(LNT_CNT_STALE_DROP);
  note("STALE_DROP %u, %" PRIu64 " records of an old run left out", stale, h.replay.other_generation(kRestarted));
  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  h.finish({});
  for (unsigned c = 0; c < kChannels; ++c) {
    if (h.replay.matched_dumps(c) < 3) {
      error("stimulus: channel %u matched %" PRIu64 " dump records", c, h.replay.matched_dumps(c));
    }
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

LNT_TEST(epochs_change_queued, 11000000) { run_epochs_queued(tb); }

LNT_TEST(restart_in_flight, 12000000) { run_restart_in_flight(tb); }

LNT_TEST(comb_delay_corners, 4000000) { run_delay_corners(tb); }

LNT_TEST(reacq_request, 6000000) { run_reacq_request(tb); }

}  // namespace lnt_tb
