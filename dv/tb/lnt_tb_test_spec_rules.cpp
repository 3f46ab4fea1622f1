// Epochs during BUSY, a host STOP of a channel whose search request waits, and old-run work after a restart
#include <algorithm>
#include <cinttypes>
#include <map>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePullIn = 2;
constexpr unsigned kStateReacq = 8;
constexpr unsigned kRunMask = LNT_NCO_STATUS_RUN_MASK;
constexpr unsigned kRunRunning = 2;
constexpr uint32_t kEventsAll = LNT_SEQ_CH_EVENT_MASK;

// A latched epoch keeps BUSY for less than this many samples, and an epoch
// that follows a latched one by at most kSurelyBusy samples meets BUSY
// (the bank write and copy alone take about 30 core cycles, 3 samples)
constexpr uint64_t kNeverBusy = 1000;
constexpr uint64_t kSurelyBusy = 3;
constexpr uint64_t kQuietSamples = kNeverBusy + 300;
// A spacing longer than the two edges of a single rise and shorter than the
// quiet time, so the next trial's rise is not held back
constexpr unsigned kOneRise = 100;
constexpr unsigned kFlagDelay = 16;

uint32_t raw(LoopHarness &h, uint32_t addr) {
  uint32_t value = 0;
  if (h.tb.raw_read(addr, value) != kRespOkay) error("read 0x%05x refused", addr);
  return value;
}

uint32_t field(uint32_t value, unsigned shift, uint32_t mask) { return (value >> shift) & mask; }

unsigned gen_of(uint32_t nco_status) {
  return field(nco_status, LNT_NCO_STATUS_GEN_SHIFT, LNT_NCO_STATUS_GEN_MASK);
}

// Reads SEQ_CH_STATE until the state is reached or the time is up
uint32_t wait_state(LoopHarness &h, unsigned channel, unsigned state, uint64_t max_epochs) {
  const uint64_t limit = h.last_index() + max_epochs * kEpochSampleCount;
  uint32_t value = h.seq_state(channel);
  while ((value & LNT_SEQ_CH_STATE_STATE_MASK) != state && h.last_index() < limit) {
    h.wait_samples(kEpochSampleCount / 16);
    value = h.seq_state(channel);
  }
  return value;
}

// Measurement epochs

// Epoch flags of the delivered samples, in order
class EpochFlags {
 public:
  explicit EpochFlags(Bench &tb) : tb_(tb), inner_(tb.on_deliver) {
    tb_.on_deliver = [this](const Delivered &delivered) {
      inner_(delivered);
      if (delivered.epoch) flags.push_back(delivered.index);
    };
  }
  ~EpochFlags() { tb_.on_deliver = inner_; }
  EpochFlags(const EpochFlags &) = delete;
  EpochFlags &operator=(const EpochFlags &) = delete;

  std::vector<uint64_t> flags;

 private:
  Bench &tb_;
  std::function<void(const Delivered &)> inner_;
};

// Drives meas_epoch with rises `spacing` sample edges apart (plus the random
// high time of 1 to 4 edges) for `edges` edges, so a spacing of 1 gives flags
// 2 to 5 samples apart and a spacing above `edges` gives one rise
class EpochDriver {
 public:
  EpochDriver(LoopHarness &h, EpochFlags &log) : h_(h), log_(log) {}

  void burst(unsigned spacing, unsigned edges) {
    Bench &tb = h_.tb;
    const size_t seen = log_.flags.size();
    const uint64_t fired = h_.last_index();
    tb.smp.set_source(uniform_source(spacing, spacing), tb.rng.next());
    const uint64_t from = tb.smp.edges();
    tb.wait_until([&] { return tb.smp.edges() >= from + edges; }, 12 * edges + 400, "sample clock edges");
    tb.smp.set_source(uniform_source(0, 0), tb.rng.next());
    // The flag of the last rise is delivered a few samples later
    tb.wait_until([&] { return tb.smp.edges() >= from + edges + kFlagDelay; }, 12 * kFlagDelay + 400,
                  "sample clock edges");
    tb.wait_until([&] { return log_.flags.size() > seen; }, 2000, "a measurement epoch");
    latency_ = log_.flags[seen] - fired;
  }

  // One rise, aimed so that its flag lands on sample aim
  void single_at(uint64_t aim) {
    if (h_.last_index() + latency_ + 200 < aim) h_.wait_samples(aim - latency_ - 200 - h_.last_index());
    while (h_.last_index() + latency_ < aim) h_.tb.wait_cycles(1);
    burst(kOneRise, 2);
  }

 private:
  LoopHarness &h_;
  EpochFlags &log_;
  uint64_t latency_ = 5;
};

// Whether each epoch flag was latched, told by its measurement records, and
// checked against the BUSY bounds of the specification
class EpochLedger {
 public:
  EpochLedger(LoopHarness &h, unsigned channels) : h_(h), channels_(channels) {}

  // Classifies the flags up to the newest one, once their records are in
  void settle(const std::vector<uint64_t> &flags) {
    for (unsigned c = 0; c < channels_; ++c) {
      const std::vector<lnt::MeasRecord> &list = h_.meas[c];
      for (size_t k = consumed_[c]; k < list.size(); ++k) ++records_[list[k].index];
      consumed_[c] = list.size();
    }
    for (; next_ < flags.size(); ++next_) {
      const uint64_t flag = flags[next_];
      const auto found = records_.find(flag);
      const unsigned records = found == records_.end() ? 0 : found->second;
      const bool first = last_latched_ == ~uint64_t(0);
      const uint64_t since = first ? ~uint64_t(0) : flag - last_latched_;
      const bool latched = records != 0;
      if (latched && records != channels_) {
        error("epoch flag at sample %" PRIu64 ": %u measurement records, expected none or one for "
              "each of the %u running channels",
              flag, records, channels_);
      }
      if (!latched && since >= kNeverBusy) {
        error("epoch flag at sample %" PRIu64 ", %" PRIu64 " samples after the last latched epoch, "
              "gave no records; epochs %" PRIu64 " or more samples apart do not overrun",
              flag, since, kNeverBusy);
      }
      if (latched && since <= kSurelyBusy) {
        error("epoch flag at sample %" PRIu64 " was latched %" PRIu64 " samples after the epoch "
              "at %" PRIu64 ", while that one's banks were still being written (BUSY)",
              flag, since, last_latched_);
      }
      if (!latched && since <= kSurelyBusy) ++surely_busy;
      if (latched && !first && gap_has_ignored_) ++after_ignored;
      if (latched) {
        ++latched_count;
        if (since < kNeverBusy) ++latched_close;
        last_latched_ = flag;
        gap_has_ignored_ = false;
      } else {
        ++ignored_count;
        gap_has_ignored_ = true;
        if (since > kSurelyBusy) ++ignored_open;
        max_ignored_since = std::max(max_ignored_since, since);
      }
      if (!latched || since < kNeverBusy) {
        note("epoch flag at sample %" PRIu64 ", %" PRIu64 " samples after the last latched one: %s",
             flag, since, latched ? "latched" : "ignored");
      }
    }
  }

  uint64_t last_latched() const { return last_latched_; }

  uint64_t latched_count = 0;
  uint64_t ignored_count = 0;
  unsigned surely_busy = 0;     // ignored within kSurelyBusy samples
  unsigned ignored_open = 0;    // ignored, further than kSurelyBusy
  unsigned latched_close = 0;   // latched, closer than kNeverBusy
  unsigned after_ignored = 0;   // latched right after an ignored one
  uint64_t max_ignored_since = 0;

 private:
  LoopHarness &h_;
  unsigned channels_;
  std::array<size_t, kLoopChannels> consumed_{};
  std::map<uint64_t, unsigned> records_;
  size_t next_ = 0;
  uint64_t last_latched_ = ~uint64_t(0);
  bool gap_has_ignored_ = false;
};

// Measurement epochs closer together than the latch and its records take, on
// 24 channels in manual operation with measurement records on. Each trial
// starts after a quiet time, so its first epoch is latched, and then drives
// more epochs at spacings from 2 samples (the closest the edge detector
// gives) to just over 1,000 samples, and after a burst of ignored ones an
// epoch 1,000 samples after the latched one. A flag met while BUSY is 1 must
// leave no record, count MEAS_OVERRUN and not MEAS_EPOCHS. Records of the
// latched epochs go through the replay, which compares their latched fields.
void run_meas_overrun(Bench &tb) {
  LoopHarness h(tb);
  h.manual = true;
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 45.0, -1.0)};
  h.start_signal(params, 0, 0);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);
  // The ledger decides which epochs must have records
  h.replay.set_meas_window(~uint64_t(0), 0);

  const unsigned modes[] = {lnt::kModeB1cPilot, lnt::kModeJoint, lnt::kModeB1iLegacy,
                            lnt::kModeB1cDataPilot, lnt::kModeB1iBpskLike};
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.mode = modes[c % 5];
    setup.dump_rec = c % 6 == 0;
    setup.tag = 0x40 + c;
    h.configure(c, setup);
    h.start(c, h.truth(0, setup.mode, s0 + 3 * c));
  }

  // The channels run on their staged words, so the signal no longer matters
  EpochFlags log(tb);
  EpochDriver driver(h, log);
  EpochLedger ledger(h, kLoopChannels);
  tb.smp.set_source(uniform_source(0, 0), tb.rng.next());
  h.wait_samples(s0 + 3 * kLoopChannels + 1000 - h.last_index());
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t run = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & kRunMask;
    if (run != kRunRunning) fail_now("stimulus: channel %u not running (RUN %u)", c, run);
  }

  // Spacing and length of each burst, 0 for a latched epoch, a burst of
  // close ones and an epoch aimed at 1,000 samples after the latched one
  struct Trial {
    unsigned spacing;
    unsigned edges;
  };
  const Trial trials[] = {{1, 8},     {1, 8},     {0, 0},     {1, 10},      {2, 9},  {1, 8},
                          {4, 10},    {0, 0},     {1, 8},     {8, 14},      {16, 22}, {1, 8},
                          {30, 36},   {1, 8},     {60, 66},   {0, 0},       {1, 8},  {120, 126},
                          {250, 256}, {1, 8},     {500, 506}, {1, 8},       {1, 8},  {800, 806},
                          {990, 996}, {0, 0},     {1, 8},     {1100, 1106}, {1, 14}, {1, 8}};
  uint64_t busy_polls = 0;
  bool busy_seen = false;
  uint32_t epochs_base = raw(h, LNT_MEAS_EPOCHS);
  uint32_t overrun_base = h.counter(LNT_CNT_MEAS_OVERRUN);
  if (epochs_base != 0 || overrun_base != 0) {
    error("MEAS_EPOCHS %u and MEAS_OVERRUN %u before the first epoch", epochs_base, overrun_base);
  }
  for (const Trial &trial : trials) {
    if (trial.spacing == 0) {
      const size_t first = log.flags.size();
      driver.burst(1, 8);
      driver.single_at(log.flags[first] + kNeverBusy + 3);
    } else {
      driver.burst(trial.spacing, trial.edges);
    }

    // BUSY, polled once from the first flag of a trial on
    if (!busy_seen && raw(h, LNT_MEAS_STATUS) & LNT_MEAS_STATUS_BUSY) busy_seen = true;
    ++busy_polls;

    h.wait_samples(log.flags.back() + kQuietSamples - h.last_index());
    ledger.settle(log.flags);
    if (raw(h, LNT_MEAS_STATUS) & LNT_MEAS_STATUS_BUSY) {
      error("MEAS_STATUS.BUSY reads 1 %" PRIu64 " samples after the last latched epoch",
            h.last_index() - ledger.last_latched());
    }
    const uint32_t epochs = raw(h, LNT_MEAS_EPOCHS);
    const uint32_t overruns = h.counter(LNT_CNT_MEAS_OVERRUN);
    if (epochs != uint32_t(ledger.latched_count) || overruns != uint32_t(ledger.ignored_count)) {
      error("after %zu epoch flags: MEAS_EPOCHS %u and MEAS_OVERRUN %u, expected %" PRIu64
            " latched (records came) and %" PRIu64 " ignored (no records)",
            log.flags.size(), epochs, overruns, ledger.latched_count, ledger.ignored_count);
    }
  }
  // Every channel dumps once more, so the replay reaches past the last epoch
  const uint64_t edge = next_epoch_edge(h, 0, h.last_index());
  h.wait_samples(edge + 500 - h.last_index());

  note("%zu epoch flags: %" PRIu64 " latched, %" PRIu64 " ignored (%u within %" PRIu64
       " samples, %u further, the furthest %" PRIu64 " samples after a latched epoch), %u latched "
       "closer than %" PRIu64 " samples, %u latched right after an ignored one; BUSY seen at "
       "%s of %" PRIu64 " reads after a flag",
       log.flags.size(), ledger.latched_count, ledger.ignored_count, ledger.surely_busy,
       kSurelyBusy, ledger.ignored_open, ledger.max_ignored_since, ledger.latched_close, kNeverBusy,
       ledger.after_ignored, busy_seen ? "one or more" : "none", busy_polls);
  if (ledger.surely_busy < 3) error("stimulus: %u epochs within %" PRIu64 " samples of a latched one",
                                    ledger.surely_busy, kSurelyBusy);
  if (ledger.after_ignored < 3) error("stimulus: %u latched epochs follow an ignored one", ledger.after_ignored);
  if (ledger.latched_count < 10) error("stimulus: %" PRIu64 " latched epochs", ledger.latched_count);

  // The end checks MEAS_EPOCHS against the epochs latched
  h.epoch_flags = ledger.latched_count;
  h.finish({LNT_CNT_MEAS_OVERRUN});
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    if (h.replay.matched_meas(c) != ledger.latched_count) {
      error("channel %u: %" PRIu64 " measurement records matched the replay, expected %" PRIu64, c,
            h.replay.matched_meas(c), ledger.latched_count);
    }
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

// Host STOP of a channel whose acquisition request waits

// What a STOP with nothing to do must leave alone
struct ChannelView {
  uint32_t state = 0;
  uint32_t status = 0;
  uint32_t events = 0;
  uint32_t acq_status = 0;
  uint32_t stale = 0;

  bool operator==(const ChannelView &other) const {
    return state == other.state && status == other.status && events == other.events &&
           acq_status == other.acq_status && stale == other.stale;
  }
};

ChannelView view(LoopHarness &h, unsigned channel) {
  ChannelView v;
  v.state = h.seq_state(channel);
  v.status = h.read(LNT_NCO_REG(channel, LNT_NCO_STATUS));
  v.events = raw(h, LNT_SEQ_CH_EVENT(channel));
  v.acq_status = raw(h, LNT_ACQ_STATUS);
  v.stale = h.counter(LNT_CNT_STALE_DROP);
  return v;
}

void expect_no_effect(LoopHarness &h, unsigned channel, const char *what) {
  const ChannelView before = view(h, channel);
  h.write(LNT_NCO_REG(channel, LNT_NCO_START), LNT_NCO_START_STOP);
  h.tb.wait_cycles(16);
  const ChannelView after = view(h, channel);
  if (!(after == before)) {
    error("NCO_START STOP of channel %u (%s) changed SEQ_CH_STATE 0x%08x -> 0x%08x, NCO_STATUS "
          "0x%08x -> 0x%08x, SEQ_CH_EVENT 0x%02x -> 0x%02x, ACQ_STATUS 0x%08x -> 0x%08x, "
          "STALE_DROP %u -> %u; a STOP on a stopped channel with nothing pending has no effect",
          channel, what, before.state, after.state, before.status, after.status, before.events,
          after.events, before.acq_status, after.acq_status, before.stale, after.stale);
  }
}

void expect_idle(LoopHarness &h, unsigned channel, const char *when) {
  const uint32_t value = h.seq_state(channel);
  if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateIdle || (value & LNT_SEQ_CH_STATE_REQ_PENDING) ||
      field(value, LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT, LNT_SEQ_CH_STATE_ACQ_TRIES_MASK) != 0) {
    error("channel %u %s: SEQ_CH_STATE 0x%08x, expected IDLE without REQ_PENDING and ACQ_TRIES 0",
          channel, when, value);
  }
}

void expect_acq(LoopHarness &h, unsigned queued, bool busy, const char *when) {
  const uint32_t value = raw(h, LNT_ACQ_STATUS);
  const unsigned seen_queued = field(value, LNT_ACQ_STATUS_QUEUED_SHIFT, LNT_ACQ_STATUS_QUEUED_MASK);
  const unsigned host = field(value, LNT_ACQ_STATUS_HOST_SHIFT, LNT_ACQ_STATUS_HOST_MASK);
  const bool seen_busy = (value & LNT_ACQ_STATUS_BUSY) != 0;
  if (seen_queued != queued || host != LNT_ACQ_HOST_LIMIT || seen_busy != busy) {
    error("ACQ_STATUS 0x%08x %s, expected QUEUED %u, HOST %u and BUSY %d", value, when, queued,
          LNT_ACQ_HOST_LIMIT, busy);
  }
}

// Three channels lose code lock in PULL_IN and wait in REACQ with their
// requests pending behind four host searches (ACQ_EN 0). Channel 0 gets a
// host NCO_START STOP and channel 2 the sequencer's STOP command, and both
// must cancel the request and go to IDLE in the same way. A STOP on a
// channel that never ran, and a second STOP on channel 0, change nothing.
// With ACQ_EN set a search begins and frees one queue entry, which channel 1
// must take, and no cancelled request may come back. A host STOP of channel
// 1 then removes its queued entry.
void run_stop_cancels_request(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 60.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  write_mode_profiles(h, lnt::kModeB1cPilot, 8, 4, 2);
  SequencerPlan plan;
  plan.dwell_pullin = 1;
  plan.code_lock_thr = 0xFFFF;
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  constexpr unsigned kHostStop = 0;
  constexpr unsigned kQueued = 1;
  constexpr unsigned kCommandStop = 2;
  constexpr unsigned kNeverRun = 5;
  const unsigned lost[] = {kHostStop, kQueued, kCommandStop};

  h.write(LNT_ACQ_CODE, 1u | LNT_ACQ_CODE_BOC);
  for (unsigned k = 0; k < LNT_ACQ_QUEUE_DEPTH; ++k) h.write(LNT_ACQ_PUSH, LNT_ACQ_PUSH_GO);
  expect_acq(h, LNT_ACQ_QUEUE_DEPTH, false, "after four host pushes");

  const uint64_t s0 = h.last_index() + 8000;
  for (const unsigned c : lost) {
    LoopChannel setup;
    setup.tag = 0x20 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    h.configure(c, setup);
    h.start(c, h.handoff(0, setup.mode, s0 + 7 * c, 40.0, 0.1));
  }
  LoopChannel idle_setup;
  idle_setup.tag = 0x25;
  h.configure(kNeverRun, idle_setup);

  for (const unsigned c : lost) {
    const uint32_t value = wait_state(h, c, kStateReacq, 4);
    if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateReacq || !(value & LNT_SEQ_CH_STATE_REQ_PENDING)) {
      fail_now("stimulus: channel %u SEQ_CH_STATE 0x%08x after a PULL_IN of one epoch without code "
               "lock, expected REACQ with REQ_PENDING",
               c, value);
    }
  }
  for (const unsigned c : lost) {
    h.replay.close(c);
    h.started[c] = false;
    const uint32_t run = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & kRunMask;
    if (run != 0) error("channel %u: NCO_STATUS.RUN %u in REACQ, expected the slot stopped", c, run);
    h.write(LNT_SEQ_CH_EVENT(c), kEventsAll);
  }
  note("channels 0 to 2 in REACQ at sample %" PRIu64 ", %.1f epochs after the start sample", h.last_index(),
       double(h.last_index() - s0) / kEpochSampleCount);

  expect_no_effect(h, kNeverRun, "never started");

  // Host STOP and the STOP command of two waiting channels
  const unsigned gen_host = gen_of(h.read(LNT_NCO_REG(kHostStop, LNT_NCO_STATUS)));
  const unsigned gen_command = gen_of(h.read(LNT_NCO_REG(kCommandStop, LNT_NCO_STATUS)));
  h.write(LNT_NCO_REG(kHostStop, LNT_NCO_START), LNT_NCO_START_STOP);
  h.write(LNT_SEQ_CH_CMD(kCommandStop), LNT_CMD_STOP);
  tb.wait_cycles(16);
  expect_idle(h, kHostStop, "after NCO_START STOP in REACQ");
  expect_idle(h, kCommandStop, "after the STOP command in REACQ");
  for (const unsigned c : {kHostStop, kCommandStop}) {
    const uint32_t events = raw(h, LNT_SEQ_CH_EVENT(c));
    if (events != LNT_SEQ_CH_EVENT_STATE) {
      error("channel %u: SEQ_CH_EVENT 0x%02x after the STOP, expected STATE alone", c, events);
    }
    const uint32_t status = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS));
    if ((status & kRunMask) != 0 || (status & LNT_NCO_STATUS_START_LATE) ||
        field(status, LNT_NCO_STATUS_PENDING_SHIFT, LNT_NCO_STATUS_PENDING_MASK) != 0) {
      error("channel %u: NCO_STATUS 0x%08x after the STOP, expected stopped, nothing pending", c, status);
    }
  }
  const unsigned step_host = (gen_of(h.read(LNT_NCO_REG(kHostStop, LNT_NCO_STATUS))) - gen_host) & 0xFFu;
  const unsigned step_command =
      (gen_of(h.read(LNT_NCO_REG(kCommandStop, LNT_NCO_STATUS))) - gen_command) & 0xFFu;
  note("a STOP in REACQ moved GEN by %u (NCO_START) and %u (STOP command)", step_host, step_command);
  if (step_host != step_command || step_host > 1) {
    error("GEN moved by %u at NCO_START STOP and by %u at the STOP command of a waiting channel; the "
          "command acts as NCO_START STOP",
          step_host, step_command);
  }
  const uint32_t waiting = h.seq_state(kQueued);
  if ((waiting & LNT_SEQ_CH_STATE_STATE_MASK) != kStateReacq || !(waiting & LNT_SEQ_CH_STATE_REQ_PENDING)) {
    error("channel %u: SEQ_CH_STATE 0x%08x after STOPs of other channels, expected REACQ with REQ_PENDING",
          kQueued, waiting);
  }
  expect_acq(h, LNT_ACQ_QUEUE_DEPTH, false, "after the STOPs");
  h.write(LNT_SEQ_CH_EVENT(kHostStop), kEventsAll);
  expect_no_effect(h, kHostStop, "stopped again");

  // A search begins and frees one entry: the one request left takes it
  h.write(LNT_CTRL, h.read(LNT_CTRL) | LNT_CTRL_ACQ_EN);
  tb.wait_until([&] { return (raw(h, LNT_ACQ_STATUS) & LNT_ACQ_STATUS_BUSY) != 0; }, 4000,
                "a host search to begin");
  tb.wait_cycles(400);
  expect_acq(h, LNT_ACQ_QUEUE_DEPTH, true, "once a search runs (three host requests and channel 1)");
  const uint32_t queued = h.seq_state(kQueued);
  if ((queued & LNT_SEQ_CH_STATE_STATE_MASK) != kStateReacq || (queued & LNT_SEQ_CH_STATE_REQ_PENDING)) {
    error("channel %u: SEQ_CH_STATE 0x%08x with a free queue entry, expected REACQ with its request "
          "queued (REQ_PENDING 0)",
          kQueued, queued);
  }
  expect_idle(h, kHostStop, "once the queue had room");
  expect_idle(h, kCommandStop, "once the queue had room");

  // A host STOP removes a queued entry
  h.write(LNT_NCO_REG(kQueued, LNT_NCO_START), LNT_NCO_START_STOP);
  tb.wait_cycles(16);
  expect_idle(h, kQueued, "after NCO_START STOP with its request queued");
  expect_acq(h, LNT_ACQ_QUEUE_DEPTH - 1, true, "after the STOP of the queued channel");

  // Nothing comes back while the host search captures
  h.wait_samples(kEpochSampleCount / 4);
  for (const unsigned c : lost) {
    expect_idle(h, c, "a quarter epoch after the STOPs");
    const uint32_t events = raw(h, LNT_SEQ_CH_EVENT(c)) & ~LNT_SEQ_CH_EVENT_STATE;
    if (events != 0) error("channel %u: SEQ_CH_EVENT 0x%02x after the STOPs", c, events);
    h.write(LNT_SEQ_CH_EVENT(c), kEventsAll);
  }
  expect_acq(h, LNT_ACQ_QUEUE_DEPTH - 1, true, "a quarter epoch after the STOPs");

  h.finish({});
  for (const unsigned c : lost) {
    if (h.replay.matched_dumps(c) < 1) {
      error("stimulus: channel %u matched %" PRIu64 " dump records", c, h.replay.matched_dumps(c));
    }
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

// Restarts against the channel's dump

// Where a GO falls against the dump of the old run, and what STALE_DROP may
// then count. Before the dump or in mid-integration nothing of the old run
// is in flight. Within a few samples after the dump the integration that
// closed there, or its loop update, is still on its way and must be dropped
// and counted. Later the update may already be committed, and the GO then
// clears it as a pending shadow, which is not a drop.
enum class RestartClass { kNothingInFlight, kUpdateInFlight, kEither };

const char *class_name(RestartClass what) {
  switch (what) {
    case RestartClass::kNothingInFlight: return "nothing in flight";
    case RestartClass::kUpdateInFlight: return "update in flight";
    default: return "update in flight or committed";
  }
}

// The most a restart can drop of one integration: its closing partial sum,
// the integration, or its loop update as shadow writes and a commit
constexpr uint32_t kMostDropped = 6;

// Samples from a GO to the STALE_DROP read that closes its count. The start
// waits for everything of the old run, which takes far less.
constexpr uint64_t kDropSettle = 1400;

constexpr unsigned kSatellites = 8;
constexpr unsigned kMiddleChannels = 4;
constexpr uint64_t kMiddleOffset = 2500;

// Channel c of the first eight tracks satellite c and channel 8 + j
// satellite 2j, in PULL_IN (N = 1, closed loop). The satellites' epoch edges
// lie an eighth of an epoch apart, and a channel on the truth's words dumps
// within a sample of its satellite's edge. In one pass each of the first
// eight gets a GO at an offset from its edge, and each of the others a GO
// 2,500 samples after its edge. The STALE_DROP count of each restart is read
// on its own. The first two dump records of every new run must hold its
// staged words, because the update from its first integration applies only
// at its second dump, so any old update that reached the new run would show
// there.
void run_stale_drop(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params;
  const double base_epoch = double(tb.rng.below(17000));
  for (unsigned k = 0; k < kSatellites; ++k) {
    params.push_back(random_satellite(tb.rng, 60.0, base_epoch + double(k) / kSatellites));
  }
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < kSatellites; ++k) h.load_satellite(k);
  write_mode_profiles(h, lnt::kModeB1cPilot, 8, 4, 2);
  SequencerPlan plan;
  plan.dwell_pullin = 400;
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  constexpr unsigned kChannels = kSatellites + kMiddleChannels;
  std::array<unsigned, kChannels> satellite{};
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < kChannels; ++c) {
    satellite[c] = c < kSatellites ? c : 2 * (c - kSatellites);
    LoopChannel setup;
    setup.satellite = satellite[c];
    setup.tag = 0x50 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    h.configure(c, setup);
    h.start(c, h.handoff(satellite[c], setup.mode, s0 + 5 * c, 0.0, 0.0));
  }
  // The first dump of a run already sends a loop update on its way
  h.wait_samples(s0 + 5 * kChannels + 100 - h.last_index());

  struct EdgeCase {
    int64_t offset;
    RestartClass what;
  };
  const EdgeCase edge_cases[kSatellites] = {
      {3, RestartClass::kUpdateInFlight}, {-6, RestartClass::kNothingInFlight},
      {4, RestartClass::kUpdateInFlight}, {12, RestartClass::kEither},
      {5, RestartClass::kUpdateInFlight}, {-6, RestartClass::kNothingInFlight},
      {3, RestartClass::kUpdateInFlight}, {60, RestartClass::kEither},
  };

  uint32_t stale_seen = h.counter(LNT_CNT_STALE_DROP);
  unsigned in_flight_counted = 0;
  unsigned either_counted = 0;
  uint64_t last_start = 0;
  std::vector<unsigned> restarted;

  auto restart = [&](unsigned c, uint64_t edge, int64_t offset, RestartClass what) {
    const uint64_t go_target = uint64_t(int64_t(edge) + offset);
    if (h.last_index() + 400 > go_target) fail_now("testbench: restart of channel %u aimed into the past", c);
    h.wait_samples(go_target - 300 - h.last_index());
    const unsigned old_gen = gen_of(h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)));

    // No code error, so the new run too dumps on the edge
    const double doppler = (2.0 * tb.rng.uniform() - 1.0) * 30.0;
    const uint64_t start = go_target + LNT_START_LEAD_SAMPLES + 400;
    uint64_t go_at = 0;
    h.start(c, h.handoff(satellite[c], lnt::kModeB1cPilot, start, doppler, 0.0), [&] {
      while (h.last_index() < go_target) tb.wait_cycles(1);
      go_at = h.last_index();
    });
    last_start = start;
    restarted.push_back(c);
    const uint32_t status = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS));
    if (gen_of(status) != ((old_gen + 1) & 0xFFu) || (status & kRunMask) != 1) {
      error("channel %u: NCO_STATUS 0x%08x after the restart, expected RUN 1 (starting) and GEN %u",
            c, status, (old_gen + 1) & 0xFFu);
    }

    h.wait_samples(go_at + kDropSettle - h.last_index());
    const uint32_t now = h.counter(LNT_CNT_STALE_DROP);
    const uint32_t dropped = now - stale_seen;
    stale_seen = now;
    const int64_t from_edge = int64_t(go_at) - int64_t(edge);
    note("channel %u restarted by a GO at sample %" PRIu64 ", %+" PRId64
         " samples from its dump at about %" PRIu64 " (%s): STALE_DROP rose by %u",
         c, go_at, from_edge, edge, class_name(what), dropped);
    switch (what) {
      case RestartClass::kNothingInFlight:
        if (dropped != 0) {
          error("channel %u: STALE_DROP rose by %u for a GO %+" PRId64 " samples from its dump, "
                "where nothing of the old run is in flight",
                c, dropped, from_edge);
        }
        break;
      case RestartClass::kUpdateInFlight:
        if (dropped == 0 || dropped > kMostDropped) {
          error("channel %u: STALE_DROP rose by %u for a GO %+" PRId64 " samples after its dump, "
                "while the integration or loop update of that dump was in flight; expected 1 to %u",
                c, dropped, from_edge, kMostDropped);
        } else {
          ++in_flight_counted;
        }
        break;
      default:
        if (dropped > kMostDropped) {
          error("channel %u: STALE_DROP rose by %u for one restart, expected at most %u", c,
                dropped, kMostDropped);
        }
        if (dropped != 0) ++either_counted;
        break;
    }
  };

  // Edges in the order they come, each with its satellite
  std::vector<std::pair<uint64_t, unsigned>> edges;
  for (unsigned k = 0; k < kSatellites; ++k) {
    edges.emplace_back(next_epoch_edge(h, k, h.last_index() + 2000), k);
  }
  std::sort(edges.begin(), edges.end());
  for (const auto &entry : edges) {
    const unsigned k = entry.second;
    restart(k, entry.first, edge_cases[k].offset, edge_cases[k].what);
    if (k % 2 == 0) {
      restart(kSatellites + k / 2, entry.first, int64_t(kMiddleOffset), RestartClass::kNothingInFlight);
    }
  }

  // Every new run shows its first two records
  h.wait_samples(last_start + 2 * kEpochSampleCount + 2000 - h.last_index());
  for (const unsigned c : restarted) {
    const std::vector<lnt::DumpRecord> &dumps = h.replay.dumps(c);
    const lnt::Staging &staging = h.staged[c];
    for (size_t k = 0; k < dumps.size() && k < 2; ++k) {
      const lnt::DumpRecord &d = dumps[k];
      if (d.b1c_freq != staging.b1c_freq || d.b1i_freq != staging.b1i_freq ||
          d.code_freq != staging.code_freq || d.slew_count != 0 || d.step_b1c || d.step_b1i ||
          d.first != (k == 0)) {
        error("channel %u dump record %zu of the run from sample %" PRIu64 ", %s: expected the "
              "staged words 0x%08x 0x%08x 0x%08x, no slew or step%s",
              c, k, staging.start, lnt::describe(d).c_str(), staging.b1c_freq, staging.b1i_freq,
              staging.code_freq, k == 0 ? " and FIRST" : "");
      }
    }
    if (dumps.size() < 2) {
      error("channel %u: %zu dump records of the run from sample %" PRIu64, c, dumps.size(),
            staging.start);
    }
    const uint32_t value = h.seq_state(c);
    if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStatePullIn) {
      error("channel %u: SEQ_CH_STATE 0x%08x two epochs after its restart, expected PULL_IN", c, value);
    }
  }
  note("%zu restarts; %u with the update in flight counted, %u of the uncertain ones counted",
       restarted.size(), in_flight_counted, either_counted);
  h.finish({});
  for (unsigned c = 0; c < kChannels; ++c) {
    if (h.replay.matched_dumps(c) < 2) {
      error("stimulus: channel %u matched %" PRIu64 " dump records", c, h.replay.matched_dumps(c));
    }
  }
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

LNT_TEST(meas_overrun, 3000000) { run_meas_overrun(tb); }

LNT_TEST(stop_cancels_request, 3000000) { run_stop_cancels_request(tb); }

LNT_TEST(stale_drop, 5000000) { run_stale_drop(tb); }

}  // namespace lnt_tb
