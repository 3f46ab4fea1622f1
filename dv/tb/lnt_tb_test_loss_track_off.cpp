// An ordinary loss of lock under load counts no stale drop, and clearing TRACK_EN withdraws every request
#include <cinttypes>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kStateIdle = 0;
constexpr unsigned kStateReacq = 8;
constexpr uint32_t kEventsAll = LNT_SEQ_CH_EVENT_MASK;

uint32_t field(uint32_t value, unsigned shift, uint32_t mask) { return (value >> shift) & mask; }

// Every channel tracks satellite 0 in PULL_IN of two epochs with a code lock
// threshold no record meets, so each run commits its first record and leaves
// for REACQ with its second. The even channels start one epoch before the
// odd ones, so at one epoch edge the 12 first records of the odd channels,
// which the loop computes, and the 12 last records of the even ones reach the
// loop together, and records that stop their channels wait behind updates.
// None of the 24 losses may count as STALE_DROP. With ACQ_EN 0 four requests
// are queued and 20 stay pending, and clearing TRACK_EN must withdraw them
// all.
void run_loss_track_off(Bench &tb) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{random_satellite(tb.rng, 60.0, -1.0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  write_mode_profiles(h, lnt::kModeB1cPilot, 8, 4, 2);
  SequencerPlan plan;
  plan.dwell_pullin = 2;
  plan.code_lock_thr = 0xFFFF;
  h.write_sequencer(plan);
  h.setup_dma(split_rings(15));
  h.enable_measurements(true);

  // Start samples in mid-epoch
  const uint64_t s0 = next_epoch_edge(h, 0, h.last_index() + 8000) + kEpochSampleCount / 2;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    LoopChannel setup;
    setup.tag = 0x30 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    h.configure(c, setup);
    const uint64_t start = s0 + (c % 2 == 0 ? 0 : kEpochSampleCount) + c;
    h.start(c, h.handoff(0, setup.mode, start, 0.0, 0.0));
  }

  // The second record of each run ends PULL_IN
  h.wait_samples(s0 + 4 * kEpochSampleCount - h.last_index());
  unsigned pending = 0;
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = h.seq_state(c);
    const unsigned state = value & LNT_SEQ_CH_STATE_STATE_MASK;
    if (state != kStateReacq) {
      fail_now("stimulus: channel %u is in state %u (SEQ_CH_STATE 0x%08x) after a PULL_IN of two "
               "epochs without code lock, expected REACQ",
               c, state, value);
    }
    const uint32_t events = h.read(LNT_SEQ_CH_EVENT(c));
    if (!(events & LNT_SEQ_CH_EVENT_CODE_LOSS)) {
      error("channel %u: SEQ_CH_EVENT 0x%02x in REACQ, expected CODE_LOSS", c, events);
    }
    if (value & LNT_SEQ_CH_STATE_REQ_PENDING) ++pending;
    h.replay.close(c);
    h.started[c] = false;
  }
  const uint32_t stale = h.counter(LNT_CNT_STALE_DROP);
  note("24 channels in REACQ at sample %" PRIu64 " (%u with REQ_PENDING), STALE_DROP %u", h.last_index(),
       pending, stale);
  if (stale != 0) {
    error("STALE_DROP reads %u after 24 ordinary losses of lock, expected 0: a record that stops its "
          "channel is not a stale drop",
          stale);
  }
  const uint32_t acq = h.read(LNT_ACQ_STATUS);
  const unsigned queued = field(acq, LNT_ACQ_STATUS_QUEUED_SHIFT, LNT_ACQ_STATUS_QUEUED_MASK);
  if (queued != LNT_ACQ_QUEUE_DEPTH || pending != kLoopChannels - LNT_ACQ_QUEUE_DEPTH) {
    error("ACQ_STATUS 0x%08x with %u channels pending, expected QUEUED %u and %u pending", acq, pending,
          LNT_ACQ_QUEUE_DEPTH, kLoopChannels - LNT_ACQ_QUEUE_DEPTH);
  }

  // TRACK_EN cleared
  for (unsigned c = 0; c < kLoopChannels; ++c) h.write(LNT_SEQ_CH_EVENT(c), kEventsAll);
  const uint32_t ctrl = h.read(LNT_CTRL);
  h.write(LNT_CTRL, ctrl & ~LNT_CTRL_TRACK_EN);
  tb.wait_cycles(64);
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = h.seq_state(c);
    const uint32_t run = h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & LNT_NCO_STATUS_RUN_MASK;
    if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateIdle || (value & LNT_SEQ_CH_STATE_REQ_PENDING) ||
        run != 0) {
      error("channel %u after TRACK_EN is cleared: SEQ_CH_STATE 0x%08x, NCO_STATUS.RUN %u, expected IDLE, "
            "no REQ_PENDING and the slot stopped",
            c, value, run);
    }
  }
  const uint32_t after = h.read(LNT_ACQ_STATUS);
  if (field(after, LNT_ACQ_STATUS_QUEUED_SHIFT, LNT_ACQ_STATUS_QUEUED_MASK) != 0 ||
      (after & LNT_ACQ_STATUS_BUSY)) {
    error("ACQ_STATUS 0x%08x after TRACK_EN is cleared, expected no queued request and no search", after);
  }

  // No request comes back once searches may run again
  h.write(LNT_CTRL, ctrl | LNT_CTRL_ACQ_EN);
  h.wait_samples(kEpochSampleCount / 4);
  for (unsigned c = 0; c < kLoopChannels; ++c) {
    const uint32_t value = h.seq_state(c);
    if ((value & LNT_SEQ_CH_STATE_STATE_MASK) != kStateIdle || (value & LNT_SEQ_CH_STATE_REQ_PENDING)) {
      error("channel %u: SEQ_CH_STATE 0x%08x once TRACK_EN and ACQ_EN are set again, expected IDLE", c,
            value);
    }
  }
  const uint32_t last = h.read(LNT_ACQ_STATUS);
  if (field(last, LNT_ACQ_STATUS_QUEUED_SHIFT, LNT_ACQ_STATUS_QUEUED_MASK) != 0 ||
      (last & LNT_ACQ_STATUS_BUSY)) {
    error("ACQ_STATUS 0x%08x once ACQ_EN is set, expected no search of a withdrawn request", last);
  }
  h.finish({});
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

LNT_TEST(loss_track_off, 6000000) { run_loss_track_off(tb); }

}  // namespace lnt_tb
