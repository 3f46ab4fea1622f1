// A detection that waits for TRACK_EN is kept through manual operation and handed off after AUTO
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_acq_top.h"

namespace lnt_tb {

namespace {

constexpr unsigned kPollCycles = 2000;
constexpr unsigned kIdlePolls = 3;
constexpr unsigned kChannel = 0;
constexpr unsigned kNhOffset = 7;
// A B1I search of three bins and its confirmation take about 4.2 million
// cycles, most of it the two 163,840-sample captures
constexpr Cycle kSearchCycles = 6000000;

// A handoff start sample lies 4,096 samples after the index at which it is
// computed. The hold covers twice that.
constexpr uint64_t kHoldSamples = 2 * LNT_START_LEAD_SAMPLES;

uint32_t hz_word(double hz) { return uint32_t(int32_t(std::llround(hz * 4294967296.0 / lnt::kSampleRate))); }

unsigned state_of(uint32_t value) { return value & LNT_SEQ_CH_STATE_STATE_MASK; }

// A mode 1 channel is sent ACQUIRE with TRACK_EN 0 and a B1I signal present.
// Once the search and its confirmation have both detected, the detection
// waits in REACQ. MANUAL is then given and TRACK_EN set: the waiting
// detection must be kept, not handed off, for as long as manual operation
// lasts, and AUTO must then hand it off.
void run_manual_waiting_handoff(Bench &tb) {
  AcqTop a(tb);
  LoopHarness &h = a.h;
  const double doppler = (tb.rng.uniform() < 0.5 ? -1.0 : 1.0) * (800.0 + 1700.0 * tb.rng.uniform());
  a.begin_signal({acq_satellite(tb.rng, 60.0, doppler)});
  h.load_satellite(0);
  write_acq_profiles(h);
  SequencerPlan plan;
  plan.dwell_pullin = 70;
  plan.retry_limit = (3u << LNT_SEQ_RETRY_LIMIT_ACQ_SHIFT) | 3u;
  h.write_sequencer(plan);
  h.configure(kChannel, acq_channel(lnt::kModeB1iLegacy, 0, 0x50));

  // Three bins, the truth within the middle one
  SeqSearch search;
  search.bins = 3;
  const double offset = (tb.rng.uniform() - 0.5) * 0.5 * double(search.dopp_step);
  search.dopp_start = uint32_t(int64_t(hz_word(doppler * 109.0 / 110.0)) - int64_t(search.dopp_step) +
                               int64_t(std::llround(offset)));
  a.write_search(search);

  // A valid NH phase, which only a handoff clears
  const uint32_t nh_phase = LNT_DUMP_NH_PHASE_VALID | kNhOffset;
  h.write(LNT_DUMP_NH_PHASE(kChannel), nh_phase);
  h.write(LNT_CTRL, LNT_CTRL_ACQ_EN);

  // 1 and 2. ACQUIRE with TRACK_EN 0, until the confirmed detection waits.
  // The confirmation follows the search at once, so the two may show as one
  // busy period. The detection is taken to wait once no search has run, been
  // queued or pending over three polls.
  h.write(LNT_SEQ_CH_CMD(kChannel), LNT_CMD_ACQUIRE);
  note("step 2: ACQUIRE at cycle %" PRIu64 ", sample %" PRIu64 ", signal at %.1f Hz", tb.cycle, a.index(),
       doppler);
  const Cycle search_limit = tb.cycle + kSearchCycles;
  unsigned searches = 0;
  unsigned idle_polls = 0;
  bool busy_before = false;
  uint32_t value = 0;
  while (idle_polls < kIdlePolls) {
    if (tb.cycle > search_limit) {
      fail_now("stimulus step 2: no waiting detection %u cycles after ACQUIRE (%u busy periods ended, "
               "SEQ_CH_STATE 0x%08x)",
               unsigned(kSearchCycles), searches, value);
    }
    a.idle(kPollCycles);
    const uint32_t status = a.status();
    value = a.state(kChannel);
    const bool busy = status & LNT_ACQ_STATUS_BUSY;
    if (busy_before && !busy) ++searches;
    busy_before = busy;
    if (state_of(value) != kAcqStateReacq) {
      fail_now("stimulus step 2: expected REACQ while the search runs and its detection waits for "
               "TRACK_EN, seen SEQ_CH_STATE 0x%08x at cycle %" PRIu64,
               value, tb.cycle);
    }
    const bool queued = ((status >> LNT_ACQ_STATUS_QUEUED_SHIFT) & LNT_ACQ_STATUS_QUEUED_MASK) != 0;
    const bool waiting = searches >= 1 && !busy && !queued && !(value & LNT_SEQ_CH_STATE_REQ_PENDING);
    idle_polls = waiting ? idle_polls + 1 : 0;
  }
  const unsigned tries = (value >> LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT) & LNT_SEQ_CH_STATE_ACQ_TRIES_MASK;
  note("step 2: the detection waits at cycle %" PRIu64 " after %u busy periods of the engine (ACQ_TRIES %u), "
       "SEQ_CH_STATE 0x%08x",
       tb.cycle, searches, tries, value);
  if ((a.run_status(kChannel) & LNT_NCO_STATUS_RUN_MASK) != LNT_NCO_RUN_STOPPED) {
    fail_now("stimulus step 2: NCO_STATUS.RUN is not 0 with TRACK_EN 0");
  }

  // 3. MANUAL
  h.write(LNT_SEQ_CH_CMD(kChannel), LNT_CMD_MANUAL);
  value = a.state(kChannel);
  if (state_of(value) != kAcqStateReacq || !(value & LNT_SEQ_CH_STATE_MANUAL)) {
    error("step 3 (MANUAL on the waiting detection): expected SEQ_CH_STATE REACQ with MANUAL, seen 0x%08x",
          value);
  }
  h.write(LNT_SEQ_CH_EVENT(kChannel), LNT_SEQ_CH_EVENT_MASK);

  // 4. TRACK_EN set in manual operation: nothing may happen
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN);
  const Cycle track_on = tb.cycle;
  note("step 4: TRACK_EN set at cycle %" PRIu64 ", sample %" PRIu64, tb.cycle, a.index());
  bool state_bad = false;
  bool event_bad = false;
  bool run_bad = false;
  bool nh_bad = false;
  const uint64_t hold_end = a.index() + kHoldSamples;
  while (a.index() < hold_end) {
    a.idle(kPollCycles);
    value = a.state(kChannel);
    const uint32_t events = h.read(LNT_SEQ_CH_EVENT(kChannel));
    const uint32_t run = a.run_status(kChannel) & LNT_NCO_STATUS_RUN_MASK;
    const uint32_t nh = h.read(LNT_DUMP_NH_PHASE(kChannel));
    const uint64_t since = tb.cycle - track_on;
    if (!state_bad && (state_of(value) != kAcqStateReacq || !(value & LNT_SEQ_CH_STATE_MANUAL))) {
      state_bad = true;
      error("step 4 (TRACK_EN set in manual operation), cycle %" PRIu64 " (%" PRIu64 " after TRACK_EN): "
            "expected SEQ_CH_STATE REACQ with MANUAL (0x808 in bits 11 and 3:0), seen 0x%08x",
            tb.cycle, since, value);
    }
    if (!event_bad && (events & LNT_SEQ_CH_EVENT_STATE)) {
      event_bad = true;
      error("step 4 (TRACK_EN set in manual operation), cycle %" PRIu64 " (%" PRIu64 " after TRACK_EN): "
            "expected no STATE event, seen SEQ_CH_EVENT 0x%02x",
            tb.cycle, since, events);
    }
    if (!run_bad && run != LNT_NCO_RUN_STOPPED) {
      run_bad = true;
      error("step 4 (TRACK_EN set in manual operation), cycle %" PRIu64 " (%" PRIu64 " after TRACK_EN): "
            "expected NCO_STATUS.RUN 0 (stopped), seen %u",
            tb.cycle, since, run);
    }
    if (!nh_bad && nh != nh_phase) {
      nh_bad = true;
      error("step 4 (TRACK_EN set in manual operation), cycle %" PRIu64 " (%" PRIu64 " after TRACK_EN): "
            "expected DUMP_NH_PHASE 0x%08x (VALID kept), seen 0x%08x",
            tb.cycle, since, nh_phase, nh);
    }
  }
  note("step 4: held %" PRIu64 " samples to cycle %" PRIu64 ": SEQ_CH_STATE 0x%08x, SEQ_CH_EVENT 0x%02x, "
       "NCO_STATUS.RUN %u, DUMP_NH_PHASE 0x%08x",
       kHoldSamples, tb.cycle, value, h.read(LNT_SEQ_CH_EVENT(kChannel)),
       a.run_status(kChannel) & LNT_NCO_STATUS_RUN_MASK, h.read(LNT_DUMP_NH_PHASE(kChannel)));

  // 5. AUTO hands the detection off
  h.write(LNT_SEQ_CH_CMD(kChannel), LNT_CMD_AUTO);
  const Cycle auto_at = tb.cycle;
  const uint64_t handoff_limit = a.index() + kHoldSamples;
  uint32_t run = 0;
  while (true) {
    value = a.state(kChannel);
    run = a.run_status(kChannel) & LNT_NCO_STATUS_RUN_MASK;
    const unsigned s = state_of(value);
    if ((s == kAcqStateHandoff || s == kAcqStatePullIn) && run == LNT_NCO_RUN_RUNNING) break;
    if (a.index() > handoff_limit) {
      error("step 5 (AUTO): expected the channel handed off within %" PRIu64 " samples (HANDOFF or "
            "PULL_IN, NCO_STATUS.RUN 2), seen SEQ_CH_STATE 0x%08x and RUN %u at cycle %" PRIu64,
            kHoldSamples, value, run, tb.cycle);
      break;
    }
    a.idle(kPollCycles);
  }
  note("step 5: SEQ_CH_STATE 0x%08x, NCO_STATUS.RUN %u at cycle %" PRIu64 " (%" PRIu64 " after AUTO)",
       value, run, tb.cycle, tb.cycle - auto_at);
  if (value & LNT_SEQ_CH_STATE_MANUAL) error("step 5 (AUTO): SEQ_CH_STATE 0x%08x keeps MANUAL", value);
  const uint32_t events = h.read(LNT_SEQ_CH_EVENT(kChannel));
  if (!(events & LNT_SEQ_CH_EVENT_STATE)) {
    error("step 5 (AUTO): expected the STATE event of the handoff, seen SEQ_CH_EVENT 0x%02x", events);
  }
  const uint32_t nh = h.read(LNT_DUMP_NH_PHASE(kChannel));
  if (nh & LNT_DUMP_NH_PHASE_VALID) {
    error("step 5 (AUTO): expected DUMP_NH_PHASE.VALID cleared by the handoff, seen 0x%08x", nh);
  }

  h.write(LNT_SEQ_CH_CMD(kChannel), LNT_CMD_STOP);
  a.finish(0);
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

LNT_TEST(manual_waiting_handoff, 8000000) { run_manual_waiting_handoff(tb); }

}  // namespace lnt_tb
