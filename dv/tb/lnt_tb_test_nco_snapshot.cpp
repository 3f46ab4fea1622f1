// Live NCO snapshots of channels on all three engines, taken alone and interleaved
#include <cinttypes>
#include <vector>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kLiveCount = 10;
constexpr uint32_t kLiveOffsets[kLiveCount] = {
    LNT_NCO_B1C_PHASE, LNT_NCO_B1C_CYCLES, LNT_NCO_B1C_FREQ,  LNT_NCO_B1I_PHASE, LNT_NCO_B1I_CYCLES,
    LNT_NCO_B1I_FREQ,  LNT_NCO_CODE_FRAC,  LNT_NCO_CODE_TICK, LNT_NCO_CODE_FREQ, LNT_NCO_EPOCH};
const char *const kLiveNames[kLiveCount] = {
    "NCO_B1C_PHASE", "NCO_B1C_CYCLES", "NCO_B1C_FREQ",  "NCO_B1I_PHASE", "NCO_B1I_CYCLES",
    "NCO_B1I_FREQ",  "NCO_CODE_FRAC",  "NCO_CODE_TICK", "NCO_CODE_FREQ", "NCO_EPOCH"};

constexpr unsigned kUnusedEntry = 63;
constexpr uint32_t kNominalTickWord = 219687577u;
constexpr unsigned kEpochTicks = lnt::kTicksPerEpoch;

// A snapshot may belong to a sample a little before the delivered index at
// the read or after the one at its response, because the slots take a sample
// some rounds after the stream shows it. The window is far narrower than the
// period of the B1C phase at the words below, so the phase names one sample.
constexpr uint64_t kSnapshotSlack = 32;

// Channels on engines 0, 1 and 2, in modes 5, 1 and 3
constexpr unsigned kChannelCount = 3;
constexpr unsigned kChannels[kChannelCount] = {0, 9, 17};
constexpr unsigned kModes[kChannelCount] = {lnt::kModeJoint, lnt::kModeB1iLegacy, lnt::kModeB1cPilot};

uint32_t live_value(const lnt::NcoContext &x, unsigned reg) {
  switch (reg) {
    case 0: return uint32_t(x.b1c_phase);
    case 1: return uint32_t(x.b1c_phase >> 32);
    case 2: return x.b1c_freq;
    case 3: return uint32_t(x.b1i_phase);
    case 4: return uint32_t(x.b1i_phase >> 32);
    case 5: return x.b1i_freq;
    case 6: return x.frac;
    case 7: return x.tick;
    case 8: return x.code_freq;
    default: return x.epoch;
  }
}

// The correlator-path model stepped over the sample indices alone. The
// context does not depend on the sample values, so zero samples do.
class ContextModel {
 public:
  explicit ContextModel(const lnt::CodeSet &codes) {
    model_.set_track_enable(true);
    model_.load_code(0, 0, codes.b1i);
    model_.load_code(1, 1024, codes.b1c_pilot);
    model_.load_code(2, 2048, codes.b1c_data);
  }

  void start(unsigned slot, unsigned channel, const lnt::ChannelConfig &config,
             const lnt::Staging &staging) {
    model_.set_config(channel, config);
    model_.stage(channel, staging);
    if (model_.go(channel) == lnt::StartResult::kRefused) {
      fail_now("testbench: the model refuses the start of channel %u", channel);
    }
    first_[slot] = staging.start;
    if (next_ == 0 || staging.start < next_) next_ = staging.start;
  }

  // Context of the channel after the update of sample index
  const lnt::NcoContext *after(unsigned slot, uint64_t index) {
    while (next_ <= index) {
      const lnt::SmpOut sample{0, 0, next_, false, false, false};
      model_.step(sample);
      for (unsigned s = 0; s < kChannelCount; ++s) {
        if (next_ >= first_[s] && model_.run_state(kChannels[s]) == lnt::kRunning) {
          history_[s].push_back(model_.context(kChannels[s]));
        }
      }
      model_.partial_sums().clear();
      model_.integrations().clear();
      model_.symbols().clear();
      model_.latches().clear();
      ++next_;
    }
    if (index < first_[slot] || index - first_[slot] >= history_[slot].size()) return nullptr;
    return &history_[slot][index - first_[slot]];
  }

 private:
  lnt::Track model_;
  uint64_t next_ = 0;
  uint64_t first_[kChannelCount] = {};
  std::vector<lnt::NcoContext> history_[kChannelCount];
};

struct Snapshot {
  unsigned id = 0;
  unsigned slot = 0;
  uint64_t sample = 0;
  bool found = false;
};

class SnapshotCheck {
 public:
  SnapshotCheck(LoopHarness &harness, ContextModel &model) : h(harness), model_(model) {}

  // Reads NCO_B1C_PHASE and finds the sample whose context it shows
  Snapshot take(unsigned slot, const char *step) {
    const unsigned channel = kChannels[slot];
    const uint64_t before = h.last_index();
    const uint32_t value = h.read(LNT_NCO_REG(channel, LNT_NCO_B1C_PHASE));
    const uint64_t after = h.last_index();
    ++reads;
    Snapshot snapshot;
    snapshot.id = unsigned(reported_.size());
    snapshot.slot = slot;
    reported_.push_back(false);
    const uint64_t from = before > kSnapshotSlack ? before - kSnapshotSlack : 0;
    unsigned matches = 0;
    for (uint64_t index = from; index <= after + kSnapshotSlack; ++index) {
      const lnt::NcoContext *x = model_.after(slot, index);
      if (x != nullptr && uint32_t(x->b1c_phase) == value) {
        snapshot.sample = index;
        ++matches;
      }
    }
    snapshot.found = matches == 1;
    if (!snapshot.found) {
      error("%s: channel %u NCO_B1C_PHASE read at cycle %" PRIu64 " (samples %" PRIu64 " to %" PRIu64
            "): expected the B1C phase after one sample of that span, seen 0x%08x, which matches %u "
            "samples of the model",
            step, channel, h.tb.cycle, before, after, value, matches);
    }
    return snapshot;
  }

  // Reads one of the nine other live registers of the snapshot's channel
  void check(const Snapshot &snapshot, unsigned reg, const char *step) {
    const unsigned channel = kChannels[snapshot.slot];
    const uint32_t seen = h.read(LNT_NCO_REG(channel, kLiveOffsets[reg]));
    ++reads;
    ++checked;
    if (!snapshot.found) return;
    const lnt::NcoContext *x = model_.after(snapshot.slot, snapshot.sample);
    const uint32_t expected = live_value(*x, reg);
    if (seen == expected) return;
    ++mismatches;
    // Which sample the value belongs to, if any nearby
    std::string origin = "no sample within 20,000 of the snapshot";
    const uint64_t last = h.last_index() + kSnapshotSlack;
    const uint64_t first = snapshot.sample > 20000 ? snapshot.sample - 20000 : 0;
    for (uint64_t index = first; index <= last; ++index) {
      const lnt::NcoContext *y = model_.after(snapshot.slot, index);
      if (y != nullptr && live_value(*y, reg) == seen) {
        origin = "the value after sample " + std::to_string(index) + " (" +
                 std::to_string(int64_t(index) - int64_t(snapshot.sample)) + " from the snapshot)";
        break;
      }
    }
    // One error per snapshot keeps every step within the error limit of the bench
    const char *format = "%s: channel %u %s at cycle %" PRIu64 ": expected 0x%08x of the snapshot's sample %" PRIu64
                         ", seen 0x%08x, %s";
    if (!reported_[snapshot.id]) {
      reported_[snapshot.id] = true;
      error(format, step, channel, kLiveNames[reg], h.tb.cycle, expected, snapshot.sample, seen, origin.c_str());
    } else {
      note(format, step, channel, kLiveNames[reg], h.tb.cycle, expected, snapshot.sample, seen, origin.c_str());
    }
  }

  void check_all(const Snapshot &snapshot, const char *step) {
    for (unsigned reg = 1; reg < kLiveCount; ++reg) check(snapshot, reg, step);
  }

  LoopHarness &h;
  unsigned reads = 0;
  unsigned checked = 0;
  unsigned mismatches = 0;

 private:
  ContextModel &model_;
  std::vector<bool> reported_;
};

// A staged context that crosses an epoch edge about 60 ticks into the run,
// with a B1C word that moves the phase by at least 1/4 of a million cycle per
// sample
lnt::Staging random_staging(lnt::Rng &rng, unsigned mode, uint64_t start) {
  lnt::Staging s;
  const auto word = [&](uint32_t low, uint32_t span) {
    const uint32_t magnitude = low + uint32_t(rng.uniform() * span);
    return rng.uniform() < 0.5 ? uint32_t(-int64_t(magnitude)) : magnitude;
  };
  s.b1c_phase = uint32_t(rng.uniform() * 4294967296.0);
  s.b1c_freq = word(20000, 300000);
  s.b1i_phase = uint32_t(rng.uniform() * 4294967296.0);
  s.b1i_freq = word(20000, 300000) + uint32_t(-int64_t(LNT_LOOP_F_SC_RESET));
  s.code_frac = uint32_t(rng.uniform() * 4294967296.0);
  s.code_freq = kNominalTickWord + word(0, 20000);
  const unsigned lead = 50 + unsigned(rng.uniform() * 20);
  if (mode == lnt::kModeB1iLegacy) {
    s.code_tick = kEpochTicks - lead;
    // The epoch count wraps at the first edge
    s.epoch = lnt::kEpochsPerFrame - 1;
  } else {
    const unsigned period = unsigned(rng.uniform() * 10);
    s.code_tick = (period + 1) * kEpochTicks - lead;
    s.epoch = 10 * unsigned(rng.uniform() * 1799) + period;
  }
  s.start = start;
  return s;
}

// Channels 0, 9 and 17 run on host-staged contexts in manual operation, so
// their words never change and the context after every sample follows from
// the model. Snapshots are read alone, interleaved in several orders, with
// one channel's snapshot taken between the reads of another's, and twice in
// a row. All ten values of every snapshot must belong to the sample the
// phase names.
void run_nco_snapshot_channels(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 50.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);

  ContextModel model(h.signal.codes.at(0));
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned slot = 0; slot < kChannelCount; ++slot) {
    const unsigned channel = kChannels[slot];
    LoopChannel setup;
    setup.mode = kModes[slot];
    setup.dump_rec = false;
    setup.satellite = 0;
    setup.tag = 0x40 + channel;
    h.configure(channel, setup);
    lnt::ChannelConfig config;
    config.mode = setup.mode;
    config.code_b1i = setup.mode == lnt::kModeB1cPilot ? kUnusedEntry : 0;
    config.code_pilot = 1;
    config.code_data = 2;
    config.code_sec = 0;

    const lnt::Staging staging = random_staging(tb.rng, setup.mode, s0 + 3 * slot);
    note("channel %u, mode %u: start sample %" PRIu64 ", tick %u, epoch %u, B1C word %d, code word %u",
         channel, setup.mode, staging.start, staging.code_tick, staging.epoch, int32_t(staging.b1c_freq),
         staging.code_freq);
    h.write(LNT_SEQ_CH_CMD(channel), LNT_CMD_MANUAL);
    h.write_staging(channel, staging);
    h.write(LNT_NCO_REG(channel, LNT_NCO_START), LNT_NCO_START_GO);
    model.start(slot, channel, config, staging);
  }

  h.wait_samples(s0 + 3 * kChannelCount + 16 - h.last_index());
  for (unsigned slot = 0; slot < kChannelCount; ++slot) {
    const unsigned channel = kChannels[slot];
    const uint32_t status = h.read(LNT_NCO_REG(channel, LNT_NCO_STATUS));
    const uint32_t state = h.seq_state(channel);
    if ((status & LNT_NCO_STATUS_RUN_MASK) != LNT_NCO_RUN_RUNNING ||
        (state & LNT_SEQ_CH_STATE_STATE_MASK) != 0 || !(state & LNT_SEQ_CH_STATE_MANUAL)) {
      fail_now("stimulus: channel %u after its start sample: expected NCO_STATUS.RUN 2 and SEQ_CH_STATE "
               "IDLE with MANUAL, seen NCO_STATUS 0x%08x and SEQ_CH_STATE 0x%08x",
               channel, status, state);
    }
  }
  note("channels 0, 9 and 17 running at sample %" PRIu64 ", cycle %" PRIu64, h.last_index(), tb.cycle);

  SnapshotCheck check(h, model);

  // 1. Each channel alone: the snapshot and its nine values with no other read between
  for (unsigned slot = 0; slot < kChannelCount; ++slot) {
    const Snapshot snapshot = check.take(slot, "step 1 (snapshot alone)");
    check.check_all(snapshot, "step 1 (snapshot alone)");
  }

  // 2. Snapshots of 0 and 9, then the nine values of 0 and those of 9
  {
    const char *step = "step 2 (snapshot of 0, snapshot of 9, values of 0, values of 9)";
    const Snapshot first = check.take(0, step);
    const Snapshot second = check.take(1, step);
    check.check_all(first, step);
    check.check_all(second, step);
  }

  // 3. Channel 9's snapshot taken halfway through the values of channel 0's
  {
    const char *step = "step 3 (snapshot of 9 within the reads of 0)";
    const Snapshot first = check.take(0, step);
    for (unsigned reg = 1; reg < 5; ++reg) check.check(first, reg, step);
    const Snapshot second = check.take(1, step);
    for (unsigned reg = 5; reg < kLiveCount; ++reg) {
      check.check(first, reg, step);
    }
    check.check_all(second, step);
  }

  // 4. Three snapshots, then the nine values of the three channels register by register
  for (unsigned round = 0; round < 3; ++round) {
    const char *step = "step 4 (snapshots of 0, 9 and 17, values interleaved)";
    Snapshot snapshots[kChannelCount];
    for (unsigned slot = 0; slot < kChannelCount; ++slot) {
      snapshots[slot] = check.take(slot, step);
    }
    for (unsigned reg = 1; reg < kLiveCount; ++reg) {
      for (unsigned slot = 0; slot < kChannelCount; ++slot) {
        check.check(snapshots[slot], reg, step);
      }
    }
    h.wait_samples(200 + unsigned(tb.rng.uniform() * 200));
  }

  // 5. Snapshots in the reverse order, then each channel's values in turn, last register first
  {
    const char *step = "step 5 (snapshots of 17, 9 and 0, values per channel)";
    Snapshot snapshots[kChannelCount];
    for (unsigned slot = kChannelCount; slot-- > 0;) {
      snapshots[slot] = check.take(slot, step);
    }
    for (unsigned slot = 0; slot < kChannelCount; ++slot) {
      for (unsigned reg = kLiveCount - 1; reg >= 1; --reg) {
        check.check(snapshots[slot], reg, step);
      }
    }
  }

  // 6. A second NCO_B1C_PHASE read of the same channel takes a new snapshot
  for (unsigned slot = 0; slot < kChannelCount; ++slot) {
    const char *step = "step 6 (second snapshot of one channel)";
    const Snapshot old_snapshot = check.take(slot, step);
    h.wait_samples(100);
    const Snapshot new_snapshot = check.take(slot, step);
    if (old_snapshot.found && new_snapshot.found && new_snapshot.sample <= old_snapshot.sample) {
      error("%s: channel %u: expected a sample after %" PRIu64
            " for the snapshot taken 100 samples later, seen sample %" PRIu64,
            step, kChannels[slot], old_snapshot.sample, new_snapshot.sample);
    }
    check.check_all(new_snapshot, step);
  }

  // 7. Back to back: a snapshot of 0, a snapshot of 17, and channel 0 read again at once
  {
    const char *step = "step 7 (snapshot of 0 again after one of 17)";
    const Snapshot a = check.take(0, step);
    const Snapshot b = check.take(2, step);
    check.check(a, 1, step);
    const Snapshot c = check.take(0, step);
    if (a.found && c.found && c.sample < a.sample) {
      error("%s: channel 0: the second snapshot holds sample %" PRIu64 ", before the first's %" PRIu64, step,
            c.sample, a.sample);
    }
    check.check_all(c, step);
    check.check_all(b, step);
  }

  note("%u live reads, %u values checked against the model, %u mismatched", check.reads, check.checked,
       check.mismatches);
  for (unsigned slot = 0; slot < kChannelCount; ++slot) {
    h.write(LNT_NCO_REG(kChannels[slot], LNT_NCO_START), LNT_NCO_START_STOP);
    h.write(LNT_SEQ_CH_CMD(kChannels[slot]), LNT_CMD_AUTO);
  }
  h.finish({});
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

LNT_TEST(nco_snapshot_channels, 1500000) { run_nco_snapshot_channels(tb); }

}  // namespace lnt_tb
