// Closed-loop tests: a B1C pilot channel pulled in from a handoff error, to PLL lock or for a few epochs
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_loop.h"

namespace lnt_tb {

namespace {

constexpr unsigned kStateHandoff = 1;
constexpr unsigned kStatePullIn = 2;
constexpr unsigned kStatePllLock = 3;
constexpr unsigned kStateReacq = 8;
constexpr unsigned kPullinProfile = 0;
constexpr unsigned kLockProfile = 1;
constexpr unsigned kSpacingB1c = 4;
constexpr double kLockFreqLimitHz = 10.0;
constexpr double kLockCodeLimitTicks = 0.3;

// A strong signal, so that lock is certain and a failure points at the design
constexpr double kSignalCn0 = 60.0;

// Lock must be declared within this many epochs of the start
constexpr uint64_t kLockEpochLimit = 130;

// Epochs the short test tracks after the start sample
constexpr double kTrackEpochs = 9.5;

// The closed-loop model, 200 trials at 60 dB-Hz: after 8 epochs of PULL_IN the
// carrier error is at most 88% of a 200 Hz handoff error, and after the
// correction the code error at most 15% of a quarter tick.
constexpr double kTrackFreqShrink = 0.92;
constexpr double kTrackCodeShrink = 0.5;
constexpr double kStartFreqTolHz = 1.0;
constexpr double kStartCodeTolTicks = 0.02;

// The run must fit a simulation, so the dwells are far below their reset
// values. The closed-loop model of the pull-in profile below, at 60 dB-Hz from
// 200 Hz and a quarter tick with a Doppler rate of up to 20 Hz/s, locked in
// 200 of 200 trials with these settings, in 90 epochs on average and 110 at
// most. The FLL takes 50 to 70 epochs to bring 200 Hz within reach of the
// PLL, so a shorter pull-in dwell leaves the lock profile to finish the job.
// It has no FLL and then needs the long loss count to declare lock in time.
SequencerPlan short_dwells() {
  SequencerPlan plan;
  plan.dwell_pullin = 70;
  plan.dwell_pll = 6;
  plan.loss_count = 40;
  plan.pll_lock_thr = 13107;  // 0.4
  plan.code_lock_thr = 0x1A00;
  plan.lock_filter = 2;
  return plan;
}

// The CI run starts 3 Hz and a tenth of a tick off, which the 40 Hz pull-in
// PLL takes without the FLL's help, so PULL_IN needs only its one round of
// code correction (4 epochs) and the lock dwell can be short. The loss count
// leaves the lock profile time to finish the phase pull-in.
SequencerPlan ci_dwells() {
  SequencerPlan plan = short_dwells();
  plan.dwell_pullin = 5;
  plan.dwell_pll = 3;
  plan.loss_count = 20;
  return plan;
}
constexpr uint64_t kCiLockEpochLimit = 40;

lnt::SatelliteParams satellite_for(lnt::Rng &rng, double cn0) {
  lnt::SatelliteParams satellite;
  satellite.cn0_dbhz = cn0;
  satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 3000.0;
  satellite.doppler_rate_hz_s = (2.0 * rng.uniform() - 1.0) * 20.0;
  satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  satellite.carrier_phase_cycles = rng.uniform();
  return satellite;
}

double wrap_ticks(double ticks) {
  const double period = lnt::kB1cTicks;
  double wrapped = std::fmod(ticks, period);
  if (wrapped > period / 2) wrapped -= period;
  if (wrapped < -period / 2) wrapped += period;
  return wrapped;
}

// Profiles from the firmware formulas. Pull-in closes a 40 Hz second-order
// PLL next to a 15 Hz first-order FLL with a 5 Hz DLL, so the carrier is
// phase-locked when PULL_IN ends. Lock runs a 30 Hz third-order PLL and a
// 2 Hz DLL without FLL.
void write_profiles(LoopHarness &h, unsigned pullin_log2) {
  const double pilot_gain = (32.0 - 3.0 * kSpacingB1c) / 48.0;
  LoopProfile pullin;
  pullin.pll_hz = 40.0;
  pullin.pll_second_order = true;
  pullin.fll_hz = 15.0;
  pullin.fll_second_order = false;
  pullin.dll_hz = 5.0;
  pullin.pullin_log2 = pullin_log2;
  h.write_profile(kPullinProfile, pullin, pilot_gain);
  LoopProfile lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  h.write_profile(kLockProfile, lock, pilot_gain);
}

DmaPlan both_rings(unsigned max_len) {
  DmaPlan plan;
  // Ring 0 starts 56 bytes below a 4 KB boundary of the 40-bit space, and
  // ring 1 has a size no record length divides, so records split at its end.
  plan.rings[0] = RingPlan{true, 0x80FFFFFFC8ull, 1400, 0};
  plan.rings[1] = RingPlan{true, 0x0123450E00ull, 2003, 0};
  plan.max_len = max_len;
  plan.cache = 0xB;
  plan.prot = 2;
  return plan;
}

// Waits for the channel to show PLL_LOCK with PLL_LOCKED held over the dwell,
// sampling SEQ_CH_STATE every quarter epoch
uint64_t wait_for_lock(LoopHarness &h, unsigned channel, const SequencerPlan &plan,
                       uint64_t max_epochs, unsigned channels) {
  const uint64_t limit = h.last_index() + max_epochs * kEpochSampleCount;
  uint64_t held_from = 0;
  bool held = false;
  unsigned last_state = 0;
  while (h.last_index() < limit) {
    const uint32_t value = h.seq_state(channel);
    const unsigned state = value & LNT_SEQ_CH_STATE_STATE_MASK;
    if (state != last_state) {
      note("channel %u enters state %u at sample %" PRIu64, channel, state, h.last_index());
      last_state = state;
    }
    if (state == kStateReacq || state == 0) {
      error("channel %u left tracking (SEQ_CH_STATE 0x%08x) before PLL lock", channel, value);
      return 0;
    }
    const bool locked = state == kStatePllLock && (value & LNT_SEQ_CH_STATE_PLL_LOCKED) &&
                        (value & LNT_SEQ_CH_STATE_CODE_LOCKED);
    if (locked && !held) held_from = h.last_index();
    held = locked;
    // Two epochs beyond the dwell, so the declaration has surely been made
    if (held && h.last_index() >= held_from + (plan.dwell_pll + 2) * kEpochSampleCount) {
      return h.last_index();
    }
    // A traffic channel that loses its signal stops; its records simply end
    for (unsigned c = 0; c < channels; ++c) {
      if (c == channel || !h.started[c]) continue;
      const unsigned other = h.seq_state(c) & LNT_SEQ_CH_STATE_STATE_MASK;
      if (other == kStateReacq || other == 0) {
        note("traffic channel %u left tracking at sample %" PRIu64, c, h.last_index());
        h.replay.close(c);
        h.started[c] = false;
      }
    }
    h.wait_samples(kEpochSampleCount / 4);
  }
  error("channel %u did not hold PLL lock within %" PRIu64 " epochs", channel, max_epochs);
  return 0;
}

// B1C word minus the signal's Doppler, and replica minus signal code
// position, at the epoch of a measurement record
struct TrackingError {
  double freq_hz = 0.0;
  double code_ticks = 0.0;
};

TrackingError tracking_error(LoopHarness &h, const lnt::MeasRecord &record, unsigned channel,
                             unsigned satellite) {
  const double doppler = h.truth_doppler(satellite, record.index);
  const double word_hz = double(int32_t(record.b1c_freq)) * lnt::kSampleRate / 4294967296.0;
  const double truth_ticks = h.truth_ticks(satellite, record.index + 1);
  const double replica_ticks = record.tick + double(record.frac) / 4294967296.0;
  TrackingError e;
  e.freq_hz = word_hz - doppler;
  e.code_ticks = wrap_ticks(replica_ticks - std::fmod(truth_ticks, lnt::kB1cTicks));
  note("channel %u at sample %" PRIu64 " in state %u: B1C word %.2f Hz against %.2f Hz, code "
       "%.4f tick off",
       channel, record.index, record.state, word_hz, doppler, e.code_ticks);
  return e;
}

// The records of a locked channel against the truth of the signal
void check_tracking(LoopHarness &h, unsigned channel, unsigned satellite) {
  const std::vector<lnt::MeasRecord> &records = h.meas[channel];
  if (records.empty()) {
    error("channel %u: no measurement record", channel);
    return;
  }
  const lnt::MeasRecord &last = records.back();
  const TrackingError e = tracking_error(h, last, channel, satellite);
  if (std::fabs(e.freq_hz) > kLockFreqLimitHz) {
    error("channel %u tracks %.2f Hz off the signal", channel, e.freq_hz);
  }
  if (std::fabs(e.code_ticks) > kLockCodeLimitTicks) {
    error("channel %u code phase is %.4f tick off the signal", channel, e.code_ticks);
  }
  if (!last.pll_locked || !last.code_locked || last.state != kStatePllLock) {
    error("last %s: expected PLL_LOCK with both locks", lnt::describe(last).c_str());
  }
}

// Flags the sequencer reports are consistent with the C/N0 beside them
void check_meas_flags(LoopHarness &h, unsigned channel, uint32_t code_lock_thr) {
  unsigned previous_state = 0;
  for (const lnt::MeasRecord &record : h.meas[channel]) {
    if (record.code_locked != (record.cn0 >= code_lock_thr)) {
      error("%s: CODE_LOCKED disagrees with C/N0 against threshold %u",
            lnt::describe(record).c_str(), code_lock_thr);
    }
    if (record.sc_locked) error("%s: SC_LOCKED in mode 3", lnt::describe(record).c_str());
    if (record.state < previous_state || record.state > kStatePllLock) {
      error("%s: state after state %u", lnt::describe(record).c_str(), previous_state);
    }
    previous_state = record.state;
  }
}

// The first two integrations run on the staged words: no update can reach the
// dump that ends the first one, because it is computed from it.
void check_first_records(LoopHarness &h, unsigned channel) {
  const std::vector<lnt::DumpRecord> &dumps = h.replay.dumps(channel);
  const lnt::Staging &staging = h.staged[channel];
  for (size_t k = 0; k < dumps.size() && k < 2; ++k) {
    const lnt::DumpRecord &d = dumps[k];
    if (d.b1c_freq != staging.b1c_freq || d.b1i_freq != staging.b1i_freq ||
        d.code_freq != staging.code_freq || d.slew_count != 0 || d.step_b1c || d.step_b1i ||
        d.first != (k == 0)) {
      error("dump record %zu of channel %u, %s: expected the staged words 0x%08x 0x%08x "
            "0x%08x%s",
            k, channel, lnt::describe(d).c_str(), staging.b1c_freq, staging.b1i_freq,
            staging.code_freq, k == 0 ? " and FIRST" : "");
    }
  }
  for (size_t k = 0; k < dumps.size() && k < 6; ++k) note("%s", lnt::describe(dumps[k]).c_str());
  uint64_t slews = 0;
  uint64_t steps = 0;
  for (const lnt::DumpRecord &d : dumps) {
    slews += d.slew_count != 0 ? 1 : 0;
    steps += d.step_b1c ? 1 : 0;
  }
  note("channel %u: %zu dump records, %" PRIu64 " with a slew and %" PRIu64 " with a B1C step",
       channel, dumps.size(), slews, steps);
  if (slews == 0) error("channel %u: the pull-in code correction never slewed", channel);
}

// Writes DUMP_SEC_PHASE while the channel is in the middle of an epoch, so the
// dump it applies at is known
void write_sec_phase_mid_epoch(LoopHarness &h, unsigned satellite, unsigned satellites,
                               unsigned channels) {
  for (int tries = 0; tries < 80; ++tries) {
    const double ticks = std::fmod(h.truth_ticks(satellite, h.last_index() + 2), 2046.0);
    if (ticks > 500.0 && ticks < 1100.0) {
      for (unsigned c = satellite; c < channels; c += satellites) h.set_sec_phase(c, true, 0);
      return;
    }
    h.wait_samples(kEpochSampleCount / 16);
  }
  error("testbench: found no middle of an epoch for the phase write");
}

// The fewest records the run must compare for a check that means something
struct RecordFloor {
  uint64_t dumps = 20;
  uint64_t meas = 10;
};

void run_lock(Bench &tb, double doppler_error_hz, double code_error_ticks, bool stall,
              const SequencerPlan &plan, unsigned pullin_log2, uint64_t lock_epoch_limit,
              const RecordFloor &floor = RecordFloor{}) {
  LoopHarness h(tb);
  const unsigned satellites = stall ? 3 : 1;
  std::vector<lnt::SatelliteParams> params;
  for (unsigned k = 0; k < satellites; ++k) params.push_back(satellite_for(tb.rng, kSignalCn0));
  // Measurement epochs every 0.6 to 1.2 ms, so some meet a dump
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  for (unsigned k = 0; k < satellites; ++k) h.load_satellite(k);
  write_profiles(h, pullin_log2);
  h.write_sequencer(plan);

  if (stall) {
    tb.axi.aw_stall = StallConfig{2500, 800, 10};
    tb.axi.w_stall = StallConfig{2500, 800, 10};
    tb.axi.b_stall = StallConfig{2500, 800, 0};
  }
  h.setup_dma(both_rings(stall ? 7 : 15));
  h.enable_measurements(true);

  // Channel 0 is the one under test. Under stalls every other channel runs
  // too, near its satellite, so the rings carry the worst record traffic.
  const unsigned channels = stall ? kLoopChannels : 1;
  const uint64_t s0 = h.last_index() + 8000;
  for (unsigned c = 0; c < channels; ++c) {
    LoopChannel setup;
    setup.mode = (c % 3 == 2) ? lnt::kModeB1cDataPilot : lnt::kModeB1cPilot;
    setup.sym = setup.mode == lnt::kModeB1cDataPilot;
    setup.satellite = c % satellites;
    setup.spacing_b1c = kSpacingB1c;
    setup.tag = 0x40 + c;
    setup.profile_pullin = kPullinProfile;
    setup.profile_lock = kLockProfile;
    setup.profile_coherent = kLockProfile;
    h.configure(c, setup);
    const double doppler = c == 0 ? doppler_error_hz : (2.0 * tb.rng.uniform() - 1.0) * 60.0;
    const double code = c == 0 ? code_error_ticks : (2.0 * tb.rng.uniform() - 1.0) * 0.2;
    h.start(c, h.handoff(setup.satellite, setup.mode, s0 + 37 * c, doppler, code));
  }
  for (unsigned c = 0; c < channels; ++c) {
    h.wait_until([&] { return (h.read(LNT_NCO_REG(c, LNT_NCO_STATUS)) & 3u) == 2u; },
                 2 * kEpochSampleCount, "the channels to run");
  }
  for (unsigned k = 0; k < satellites; ++k) write_sec_phase_mid_epoch(h, k, satellites, channels);

  const uint64_t locked_at = wait_for_lock(h, 0, plan, lock_epoch_limit, channels);
  if (locked_at != 0) {
    note("channel 0 held PLL lock at sample %" PRIu64 ", %.1f epochs after its start", locked_at,
         double(locked_at - s0) / kEpochSampleCount);
  }
  h.wait_samples(kEpochSampleCount / 2);
  h.service();
  check_tracking(h, 0, 0);
  check_meas_flags(h, 0, plan.code_lock_thr);
  check_first_records(h, 0);

  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  if (stall && tb.axi.stalled_cycles() == 0) error("stimulus: the memory never stalled");
  h.finish({});
  if (h.replay.matched_dumps(0) < floor.dumps) {
    error("stimulus: only %" PRIu64 " dump records of channel 0 matched",
          h.replay.matched_dumps(0));
  }
  if (h.replay.matched_meas(0) < floor.meas) {
    error("stimulus: only %" PRIu64 " measurement records of channel 0 matched",
          h.replay.matched_meas(0));
  }
  if (stall && h.replay.matched_symbols() == 0) error("stimulus: no symbol record matched");
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  note("%" PRIu64 " core cycles", tb.cycle);
}

// A few epochs of PULL_IN with the same channel and checks, for a run that
// fits CI. The pull-in correction averages 4 epochs so that it slews in time.
void run_track(Bench &tb, double doppler_error_hz, double code_error_ticks) {
  LoopHarness h(tb);
  std::vector<lnt::SatelliteParams> params{satellite_for(tb.rng, kSignalCn0)};
  h.start_signal(params, 24000, 48000);
  h.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  h.load_satellite(0);
  write_profiles(h, 2);
  const SequencerPlan plan = short_dwells();
  h.write_sequencer(plan);

  tb.axi.aw_stall = StallConfig{2500, 800, 10};
  tb.axi.w_stall = StallConfig{2500, 800, 10};
  tb.axi.b_stall = StallConfig{2500, 800, 0};
  h.setup_dma(both_rings(7));
  h.enable_measurements(true);

  LoopChannel setup;
  setup.spacing_b1c = kSpacingB1c;
  setup.tag = 0x40;
  setup.profile_pullin = kPullinProfile;
  setup.profile_lock = kLockProfile;
  setup.profile_coherent = kLockProfile;
  h.configure(0, setup);
  const uint64_t s0 = h.last_index() + 8000;
  h.start(0, h.handoff(0, setup.mode, s0, doppler_error_hz, code_error_ticks));
  const uint32_t before = h.seq_state(0);
  if ((before & LNT_SEQ_CH_STATE_STATE_MASK) != kStateHandoff) {
    error("SEQ_CH_STATE 0x%08x before the start sample, expected HANDOFF", before);
  }
  h.wait_until([&] { return (h.read(LNT_NCO_REG(0, LNT_NCO_STATUS)) & 3u) == 2u; },
               2 * kEpochSampleCount, "the channel to run");
  write_sec_phase_mid_epoch(h, 0, 1, 1);

  const uint64_t end = s0 + uint64_t(kTrackEpochs * double(kEpochSampleCount));
  if (h.last_index() < end) h.wait_samples(end - h.last_index());
  h.service();
  const uint32_t after = h.seq_state(0);
  if ((after & LNT_SEQ_CH_STATE_STATE_MASK) != kStatePullIn) {
    error("SEQ_CH_STATE 0x%08x after %.1f epochs, expected PULL_IN", after, kTrackEpochs);
  }
  check_meas_flags(h, 0, plan.code_lock_thr);
  check_first_records(h, 0);

  // A record latched while the channel still runs on the handoff words must
  // show the handoff errors, which checks the error measure itself. The last
  // record must show both errors smaller.
  const std::vector<lnt::MeasRecord> &records = h.meas[0];
  for (const lnt::MeasRecord &record : records) {
    if (record.state != kStatePullIn) continue;
    if (record.b1c_freq != h.staged[0].b1c_freq) break;
    const TrackingError start = tracking_error(h, record, 0, 0);
    if (std::fabs(start.freq_hz - doppler_error_hz) > kStartFreqTolHz ||
        std::fabs(start.code_ticks - code_error_ticks) > kStartCodeTolTicks) {
      error("%s: %.2f Hz and %.4f tick off, expected the handoff errors %.0f Hz and %.2f tick",
            lnt::describe(record).c_str(), start.freq_hz, start.code_ticks, doppler_error_hz,
            code_error_ticks);
    }
  }
  if (records.empty() || records.back().index < s0 + 8 * kEpochSampleCount) {
    error("stimulus: no measurement record after 8 epochs of PULL_IN");
  } else {
    const TrackingError last = tracking_error(h, records.back(), 0, 0);
    if (std::fabs(last.freq_hz) > kTrackFreqShrink * std::fabs(doppler_error_hz)) {
      error("carrier error %.2f Hz after 8 epochs, expected below %.0f%% of %.0f Hz",
            last.freq_hz, 100.0 * kTrackFreqShrink, doppler_error_hz);
    }
    if (std::fabs(last.code_ticks) > kTrackCodeShrink * std::fabs(code_error_ticks)) {
      error("code error %.4f tick after 8 epochs, expected below %.0f%% of %.2f tick",
            last.code_ticks, 100.0 * kTrackCodeShrink, code_error_ticks);
    }
  }

  const uint32_t late = h.counter(LNT_CNT_LATE_UPDATE);
  if (late != 0) error("LATE_UPDATE reads %u", late);
  if (tb.axi.stalled_cycles() == 0) error("stimulus: the memory never stalled");
  h.finish({});
  if (h.replay.matched_dumps(0) < 8) {
    error("stimulus: only %" PRIu64 " dump records matched", h.replay.matched_dumps(0));
  }
  if (h.replay.matched_meas(0) < 6) {
    error("stimulus: only %" PRIu64 " measurement records matched", h.replay.matched_meas(0));
  }
  if (tb.axi.violations() != 0) error("%u AXI4 protocol violations", tb.axi.violations());
  note("%" PRIu64 " core cycles", tb.cycle);
}

}  // namespace

// +200 Hz and a quarter tick ahead of the truth
LNT_TEST(loop_b1c_lock, 60000000) { run_lock(tb, 200.0, 0.25, false, short_dwells(), 4, kLockEpochLimit); }

// +3 Hz and a tenth of a tick ahead, with short dwells, for CI
// The run is about 13 epochs long, so it is held to 10 dump and 8
// measurement records rather than the 20 and 10 of the long runs.
LNT_TEST(loop_b1c_lock_ci, 20000000) {
  run_lock(tb, 3.0, 0.1, false, ci_dwells(), 2, kCiLockEpochLimit, RecordFloor{10, 8});
}

// -200 Hz and a quarter tick behind, all 24 channels, memory stalls of up to 800 cycles
LNT_TEST(loop_stall, 60000000) { run_lock(tb, -200.0, -0.25, true, short_dwells(), 4, kLockEpochLimit); }

// +200 Hz and a quarter tick behind, memory stalls of up to 800 cycles
LNT_TEST(loop_b1c_track, 6000000) { run_track(tb, 200.0, -0.25); }

}  // namespace lnt_tb
