// Unit bench of the loop path, closed through the model NCO and the correlator generator
#include <ucontext.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <iterator>
#include <memory>
#include <string>
#include <vector>

#include "lnt_loop_model.h"
#include "lnt_regs.h"
#include "svdpi.h"

namespace {

using lnt::ChannelConfig;
using lnt::CorrelatorGenerator;
using lnt::DiscRecord;
using lnt::IntgRecord;
using lnt::LoopCommit;
using lnt::LoopProfile;
using lnt::LoopRequest;
using lnt::ModelNco;
using lnt::Wipe;

constexpr unsigned kChannels = lnt::kChannels;

// Record fields, in the numbering of lnt_loop_tb.sv
enum Field : unsigned {
  kFChannel = 0,
  kFGen = 1,
  kFEpoch = 2,
  kFEpochs = 3,
  kFMode = 4,
  kFFlags = 5,
  kFWipe = 6,
  kFB1cFreq = 7,
  kFB1iFreq = 8,
  kFCodeFreq = 9,
  kFSlewRate = 10,
  kFSlewCount = 11,
  kFSteps = 12,
  kFNextB1c = 13,
  kFNextB1i = 14,
  kFNextEpochs = 15,
  kFSumI = 16,
  kFSumQ = 25,
  kFFllCross = 34,
  kFFllDot = 35,
  kFPrefPilot = 16,
  kFFourQuadrant = 17,
  kFEPll = 18,
  kFEFll = 19,
  kFDll = 20,
  kFEScCoherent = 21,
  kFEScNoncoherent = 22,
  kFCn0 = 23,
  kFPllMetric = 24,
  kFScMetric = 25,
  kFPromptIRe = 26,
  kFPromptIIm = 27,
  kFPromptCRe = 28,
  kFPromptCIm = 29,
  kFState = 16,
  kFCommit = 17,
  kFScClosed = 18,
  kFStepB1c = 19,
  kFReqEPll = 20,
  kFReqEFll = 21,
  kFReqDll = 22,
  kFReqESc = 23,
  kFDelayResid = 36,
  kFEFllLong = 37,
  kFFreqPull = 38,
  kFieldCount = 39
};

// Scenarios of the bench, in the numbering of lnt_loop_tb.sv
enum Scenario : unsigned {
  kScenarioLoop = 0,
  kScenarioPullIn = 1,
  kScenarioTarget3 = 2,
  kScenarioTarget4 = 3,
  kScenarioLoopEnds = 4
};

// Shadow fields of shadow_wr_t
enum ShadowField : unsigned {
  kShadowB1cFreq = 0,
  kShadowB1iFreq = 1,
  kShadowCodeFreq = 2,
  kShadowSlewRate = 3,
  kShadowSlewCount = 4,
  kShadowStep = 5,
  kShadowCommit = 7
};

// Limits of the bench, in core cycles
constexpr uint64_t kAccessTimeout = 2000;
constexpr uint64_t kAckTimeout = 4000;
constexpr uint64_t kRecordTimeout = 20000;
constexpr uint64_t kStopWindow = 64;
constexpr uint64_t kThroughputLimit = 10000;
// A whole run takes about 1.6 million cycles with 50 trials, so a hung loop
// ends on the cycle watchdog long before any wall-clock limit.
constexpr uint64_t kWatchdogBase = 2000000;
constexpr uint64_t kWatchdogPerTrial = 60000;
constexpr uint64_t kWatchdogPerEpoch = 400;
unsigned scenario = kScenarioLoop;
unsigned pull_in_trial_count();
uint64_t watchdog_cycles();

// Pull-in trials of target 4: from 500 Hz and half a tick at 40 dB-Hz, coherent
// lock within 400 epochs in at least 95% of 200 trials. Coherent lock is
// COHERENT in mode 5 and PLL lock declared in mode 3. pullin_unit runs 50
// trials of mode 3, and loop_unit runs them at 60 dB-Hz to check the loop itself.
constexpr unsigned kPullInTrials = 50;
constexpr unsigned kTargetTrials = 200;
constexpr double kPullInLoopCn0 = 60.0;
constexpr double kPullInTargetCn0 = 40.0;
constexpr unsigned kLockEpochLimit = 400;
constexpr double kLockRateRequired = 0.95;

// Frequency-pull phase and pull-in length of the recommended setting
constexpr unsigned kDwellFll = 50;
constexpr unsigned kDwellPullIn = 140;

// Reacquisition: the handoff error of the top-level run acq_reacq, and the
// epochs a run may take to declare PLL lock
constexpr double kReacqErrorHz = 485.6;
constexpr unsigned kReacqEpochs = 400;

// Target 3: range jitter within 10% of the floating-point loops' on the same
// noise, and the right subcarrier chip in 99.9% of 10,000 epochs at 45 dB-Hz
constexpr double kJitterRatioLimit = 1.10;
constexpr double kRightChipRequired = 0.999;
constexpr unsigned kRightChipEpochs = 10000;
constexpr double kRightChipCn0 = 45.0;
// Epochs of COHERENT left out before the range error is measured, and the
// epochs measured per row
constexpr unsigned kCoherentSettle = 200;
constexpr unsigned kJitterEpochs = 3000;
constexpr double kMetresPerTs = 299792458.0 / (2.0 * lnt::kFSc);

// Loop bandwidths at the ends of their ranges, one loop at a time in the
// COHERENT profile, at 1 and 20 ms and at this C/N0
constexpr double kLoopEndsCn0 = 40.0;
// A row that has left COHERENT for this many records has missed, so it ends there
constexpr unsigned kLoopEndsLeaveLimit = 100;
enum LoopEndsLoop : unsigned { kEndsPll, kEndsDll, kEndsFll };
struct LoopEndsRow {
  LoopEndsLoop loop;
  double hz;
  unsigned epochs;
};
constexpr LoopEndsRow kLoopEndsRows[] = {
    {kEndsPll, 1.0, 1},  {kEndsPll, 1.0, 20},  {kEndsPll, 40.0, 1}, {kEndsPll, 40.0, 20},
    {kEndsDll, 0.05, 1}, {kEndsDll, 0.05, 20}, {kEndsDll, 5.0, 1},  {kEndsDll, 5.0, 20},
    {kEndsFll, 1.0, 1},  {kEndsFll, 1.0, 20},  {kEndsFll, 20.0, 1}, {kEndsFll, 20.0, 20},
};

// Target 3's row at 30 dB-Hz and 1 ms with the weak-signal setting, run after
// the loop-end rows as row 12: the smoothing shift of the lock metrics, the
// epochs of subcarrier lock before AMBIGUITY, and the bandwidths of its LOCK
// and COHERENT profiles
constexpr double kWeakCn0 = 30.0;
constexpr unsigned kWeakRow = std::size(kLoopEndsRows);
constexpr unsigned kWeakShift = 8;
constexpr unsigned kWeakDwellSc = 1500;
constexpr double kWeakLockPllHz = 15.0;
constexpr double kWeakLockDllHz = 1.0;
constexpr double kWeakPllHz = 10.0;
constexpr double kWeakDllHz = 0.1;
constexpr double kWeakScHz = 2.0;

// Epochs of COHERENT before a loop-end row is measured: at least those of
// target 3, and 2/B s, about 2.7 time constants of a second-order loop of
// bandwidth B, so that the narrow loops have left the state of the LOCK
// profile behind
unsigned loop_ends_settle(const LoopEndsRow &row) {
  return std::max(kCoherentSettle, unsigned(std::ceil(2000.0 / row.hz)));
}

class Task {
 public:
  void start(std::function<void()> body) {
    body_ = std::move(body);
    stack_.resize(1 << 21);
    getcontext(&task_context_);
    task_context_.uc_stack.ss_sp = stack_.data();
    task_context_.uc_stack.ss_size = stack_.size();
    task_context_.uc_link = &sim_context_;
    makecontext(&task_context_, reinterpret_cast<void (*)()>(&Task::entry), 0);
    current_ = this;
  }
  void resume() {
    if (done_) return;
    current_ = this;
    swapcontext(&sim_context_, &task_context_);
  }
  void yield() { swapcontext(&task_context_, &sim_context_); }
  bool done() const { return done_; }

 private:
  static void entry() {
    current_->body_();
    current_->done_ = true;
  }
  static Task *current_;
  std::function<void()> body_;
  std::vector<char> stack_;
  ucontext_t sim_context_{};
  ucontext_t task_context_{};
  bool done_ = false;
};

Task *Task::current_ = nullptr;

// Values the design drove in the cycle that just ended
struct Outputs {
  bool rst_n = false;
  bool intg_ready = false;
  bool loop_ack = false;
  uint32_t stop = 0;
  uint32_t single_epoch = 0;
  uint32_t pilot_confirmed = 0;
  uint32_t stale_drop_loop = 0;
  bool chan_event = false;
  bool req_ready = false;
  bool rsp_valid = false;
  bool rsp_error = false;
  uint32_t rsp_rdata = 0;
};

// Values the bench drives in the next cycle
struct Inputs {
  bool rst_n = false;
  bool intg_valid = false;
  bool shadow_ready = true;
  bool start_valid = false;
  unsigned start_channel = 0;
  unsigned start_gen = 0;
  unsigned start_mode = 0;
  uint32_t start_tick = 0;
  uint32_t start_b1c = 0;
  uint32_t start_b1i = 0;
  bool req_valid = false;
  bool req_write = false;
  uint32_t req_addr = 0;
  uint32_t req_wdata = 0;
  uint32_t req_wstrb = 0xF;
};

// An integration handed to lnt_disc with the sequencer levels it was taken with
struct Presented {
  IntgRecord intg;
  bool single_epoch = false;
  bool pilot_confirmed = false;
};

struct Expected {
  LoopRequest request;
  bool stop = false;
};

struct Channel {
  unsigned run = 0;
  bool start_late = false;
  unsigned gen = 0;
  Wipe phases;
  ChannelConfig config;
  ModelNco nco;
  std::unique_ptr<CorrelatorGenerator> generator;
  std::deque<Presented> presented;
  std::deque<Expected> expected;
  std::deque<LoopCommit> commits;
  std::deque<DiscRecord> discs;
  // Shadow writes of the update in progress
  LoopCommit shadow;
  unsigned shadow_fields = 0;
  // Records offered and not yet through the loop
  unsigned outstanding = 0;
  uint64_t stops_expected = 0;
  uint64_t stops_seen = 0;
  uint64_t stop_due = 0;
  // Observed in the last record
  LoopRequest last_request;
  DiscRecord last_disc;
  unsigned epochs = 0;
  int lock_epoch = -1;
  uint64_t last_commit_cycle = 0;
  unsigned step_requests = 0;
  unsigned step_commits = 0;
  bool allow_step = false;
  // Floating-point twin on the same noise, driven by the design's sequencer
  bool twin_on = false;
  ModelNco twin_nco;
  std::unique_ptr<CorrelatorGenerator> twin_generator;
  lnt::DiscReference twin_disc;
  lnt::FloatLoop twin_loop;
  std::deque<Presented> twin_presented;
};

struct PhaseWrite {
  uint64_t cycle;
  unsigned channel;
  bool nh;
  bool valid;
  unsigned offset;
};

struct Access {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  bool done = false;
  bool error = false;
  uint32_t rdata = 0;
};

struct Bench;
Bench *bench = nullptr;

struct Bench {
  lnt::Rng rng;
  bool verbose = false;
  uint64_t now = 0;
  uint64_t errors = 0;
  uint64_t checks = 0;
  Task task;
  Outputs out;
  Inputs in;
  bool channels_changed = true;
  bool finished = false;

  std::array<Channel, kChannels> channels;
  std::array<LoopProfile, lnt::kProfiles> profiles{};
  std::array<lnt::LoopBandwidths, lnt::kProfiles> bandwidths{};
  lnt::LoopConstants constants;
  lnt::DiscSettings disc_settings;
  lnt::SeqSettings seq_settings;
  lnt::DiscReference disc_ref;
  lnt::SeqReference seq_ref;
  lnt::LoopReference loop_ref;
  uint32_t nh_code = 0x00072B20u;
  uint32_t ctrl = 1;

  // Records on offer to lnt_disc, oldest first
  std::deque<Presented> offers;
  std::array<int64_t, kFieldCount> record{};
  std::vector<PhaseWrite> phase_writes;
  uint64_t stale_drops_seen = 0;
  uint64_t chan_events = 0;
  uint64_t disc_records = 0;
  uint64_t disc_mismatches = 0;
  uint64_t commits_checked = 0;
  uint64_t requests_checked = 0;
  std::vector<std::string> figures_missed;

  // Host access in progress
  Access *access = nullptr;
  bool access_taken = false;
  uint64_t access_start = 0;

  explicit Bench(uint64_t seed) : rng(seed) {}

  // Reporting
  void fail(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    ++errors;
    va_list args;
    va_start(args, format);
    std::printf("[%s] ERROR at cycle %llu: ", test_name(), static_cast<unsigned long long>(now));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  void note(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::printf("[%s] ", test_name());
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  void check(bool condition, const char *format, ...) __attribute__((format(printf, 3, 4))) {
    ++checks;
    if (condition) return;
    ++errors;
    va_list args;
    va_start(args, format);
    std::printf("[%s] ERROR at cycle %llu: ", test_name(), static_cast<unsigned long long>(now));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  // A figure against its target, reported at the end so that every figure of
  // the run is measured before the simulator stops on the first error
  void check_figure(bool condition, const char *format, ...) __attribute__((format(printf, 3, 4))) {
    ++checks;
    if (condition) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    figures_missed.push_back(text);
  }
  void report_figures() {
    for (const std::string &text : figures_missed) fail("%s", text.c_str());
    figures_missed.clear();
  }

  void tick(unsigned cycles = 1) {
    for (unsigned i = 0; i < cycles; ++i) task.yield();
  }

  // Host access over the register bus of the window
  Access host(bool write, uint32_t addr, uint32_t wdata = 0) {
    Access a;
    a.write = write;
    a.addr = addr;
    a.wdata = wdata;
    access = &a;
    access_taken = false;
    access_start = now;
    while (!a.done) {
      tick();
      if (now - access_start > kAccessTimeout) {
        fail("register access to 0x%05x got no response", addr);
        break;
      }
    }
    access = nullptr;
    return a;
  }
  uint32_t read(uint32_t addr) {
    const Access a = host(false, addr);
    check(!a.error, "read of 0x%05x refused", addr);
    return a.rdata;
  }
  void write(uint32_t addr, uint32_t data) {
    const Access a = host(true, addr, data);
    check(!a.error, "write of 0x%08x to 0x%05x refused", data, addr);
  }
  void expect_read(uint32_t addr, uint32_t value, const char *what) {
    const uint32_t got = read(addr);
    check(got == value, "%s reads 0x%08x, expected 0x%08x", what, got, value);
  }
  void expect_refused(bool write_access, uint32_t addr, uint32_t data, const char *what) {
    const Access a = host(write_access, addr, data);
    check(a.error, "%s was not refused", what);
    check(a.rdata == 0, "%s returned data 0x%08x", what, a.rdata);
  }

  // One clock edge: outputs of the last cycle in, inputs of the next out
  int cycle() {
    ++now;
    if (!out.rst_n) {
      out.rsp_valid = false;
      out.loop_ack = false;
      out.stop = 0;
      out.stale_drop_loop = 0;
      out.chan_event = false;
    }

    // Record taken by lnt_disc
    if (in.intg_valid && out.intg_ready && !offers.empty()) {
      Presented p = offers.front();
      offers.pop_front();
      p.single_epoch = (out.single_epoch >> p.intg.channel) & 1u;
      p.pilot_confirmed = (out.pilot_confirmed >> p.intg.channel) & 1u;
      channels[p.intg.channel].presented.push_back(p);
    }

    // Host port
    if (access && in.req_valid && out.req_ready) access_taken = true;
    if (out.rsp_valid) {
      if (access && access_taken && !access->done) {
        access->done = true;
        access->error = out.rsp_error;
        access->rdata = out.rsp_rdata;
      } else {
        fail("register response with no access open");
      }
    }

    // Stop pulses act as an NCO_START STOP
    for (unsigned c = 0; c < kChannels; ++c) {
      if (!((out.stop >> c) & 1u)) continue;
      Channel &ch = channels[c];
      ++ch.stops_seen;
      if (ch.stops_seen > ch.stops_expected) {
        fail("stop pulse of channel %u that the sequencer reference did not ask for", c);
        ch.stops_expected = ch.stops_seen;
      }
      if (ch.run != 0) {
        ch.run = 0;
        ch.gen = (ch.gen + 1) & 0xFFu;
        ch.nco.stop();
        seq_ref.on_run(c, 0, false);
        channels_changed = true;
      }
    }
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel &ch = channels[c];
      if (ch.stops_seen < ch.stops_expected && now > ch.stop_due) {
        fail("channel %u: no stop pulse within %llu cycles of the record that left tracking", c,
             static_cast<unsigned long long>(kStopWindow));
        ch.stops_seen = ch.stops_expected;
      }
    }
    stale_drops_seen += out.stale_drop_loop;
    if (out.chan_event) ++chan_events;

    task.resume();
    if (task.done()) finished = true;

    // Drive the next cycle
    in.req_valid = false;
    if (access && !access_taken && !access->done && in.rst_n) {
      in.req_valid = true;
      in.req_write = access->write;
      in.req_addr = access->addr;
      in.req_wdata = access->wdata;
      in.req_wstrb = 0xF;
    }
    in.intg_valid = !offers.empty() && in.rst_n;
    if (!finished && now > watchdog_cycles()) {
      fail("cycle watchdog: the scenario did not end within %llu cycles",
            static_cast<unsigned long long>(watchdog_cycles()));
      finished = true;
    }
    return finished ? 1 : 0;
  }

  // Records from the design

  void on_disc() {
    ++disc_records;
    DiscRecord d;
    d.channel = unsigned(record[kFChannel]);
    d.gen = unsigned(record[kFGen]);
    d.epoch = unsigned(record[kFEpoch]);
    d.epochs = unsigned(record[kFEpochs]);
    d.mode = unsigned(record[kFMode]);
    d.first = record[kFFlags] & 1;
    d.underrun = (record[kFFlags] >> 1) & 1;
    d.lost = (record[kFFlags] >> 2) & 1;
    d.wipe = unpack_wipe(uint64_t(record[kFWipe]));
    d.force = force_of(record);
    d.pref_pilot = record[kFPrefPilot] != 0;
    d.four_quadrant = record[kFFourQuadrant] != 0;
    d.e_pll = int32_t(record[kFEPll]);
    d.e_fll = int32_t(record[kFEFll]);
    d.e_fll_long = int32_t(record[kFEFllLong]);
    d.dll = int32_t(record[kFDll]);
    d.e_sc_coherent = int32_t(record[kFEScCoherent]);
    d.e_sc_noncoherent = int32_t(record[kFEScNoncoherent]);
    d.cn0 = unsigned(record[kFCn0]);
    d.pll_metric = int32_t(int16_t(record[kFPllMetric]));
    d.sc_metric = int32_t(int16_t(record[kFScMetric]));
    d.prompt_i_re = int32_t(record[kFPromptIRe]);
    d.prompt_i_im = int32_t(record[kFPromptIIm]);
    d.prompt_c_re = int32_t(record[kFPromptCRe]);
    d.prompt_c_im = int32_t(record[kFPromptCIm]);

    if (d.channel >= kChannels) {
      fail("discriminator record of channel %u", d.channel);
      return;
    }
    Channel &ch = channels[d.channel];
    if (ch.presented.empty()) {
      fail("discriminator record of channel %u with no integration taken", d.channel);
      return;
    }
    const Presented p = ch.presented.front();
    ch.presented.pop_front();
    const lnt::DiscExpect x = disc_ref.compute(p.intg, p.single_epoch, p.pilot_confirmed, disc_settings);
    const std::string why = lnt::DiscReference::compare(x, d, p.intg);
    ++checks;
    if (!why.empty()) {
      ++disc_mismatches;
      fail("channel %u epoch %u discriminators: %s", d.channel, d.epoch, why.c_str());
    }
    ch.last_disc = d;
    ch.discs.push_back(d);
    if (ch.discs.size() > 64) ch.discs.pop_front();

    // The record that stops the channel sends no loop request
    const lnt::SeqStep s = seq_ref.on_disc(d, ch.gen, seq_settings);
    if (s.stop) {
      ++ch.stops_expected;
      ch.stop_due = now + kStopWindow;
      if (ch.outstanding > 0) --ch.outstanding;
    } else {
      Expected e;
      e.request = s.request;
      e.stop = s.stop;
      ch.expected.push_back(e);
    }
    if (s.declared && ch.lock_epoch < 0) ch.lock_epoch = int(ch.epochs + d.epochs);
    if (verbose && (s.declared || s.stop)) {
      note("ch %u epoch %u: reference %s", d.channel, d.epoch, s.declared ? "declares PLL lock" : "leaves tracking");
    }
  }

  void on_loop_request() {
    LoopRequest r;
    r.channel = unsigned(record[kFChannel]);
    r.gen = unsigned(record[kFGen]);
    r.epoch = unsigned(record[kFEpoch]);
    r.epochs = unsigned(record[kFEpochs]);
    r.mode = unsigned(record[kFMode]);
    r.first = record[kFFlags] & 1;
    r.force = force_of(record);
    r.state = unsigned(record[kFState]);
    r.commit = record[kFCommit] != 0;
    r.sc_closed = record[kFScClosed] != 0;
    r.step_b1c = record[kFStepB1c] != 0;
    r.e_pll = int32_t(record[kFReqEPll]);
    r.e_fll = int32_t(record[kFReqEFll]);
    r.dll = int32_t(record[kFReqDll]);
    r.e_sc = int32_t(record[kFReqESc]);
    r.e_fll_long = int32_t(record[kFEFllLong]);
    r.freq_pull = record[kFFreqPull] != 0;
    if (r.channel >= kChannels) {
      fail("loop request of channel %u", r.channel);
      return;
    }
    Channel &ch = channels[r.channel];
    ++requests_checked;
    if (ch.expected.empty()) {
      fail("loop request of channel %u with no discriminator record before it", r.channel);
    } else {
      const LoopRequest &x = ch.expected.front().request;
      const bool header = r.gen == x.gen && r.epoch == x.epoch && r.epochs == x.epochs &&
                          r.mode == x.mode && r.first == x.first;
      check(header, "channel %u loop request header gen %u epoch %u N %u mode %u, expected gen %u epoch %u "
            "N %u mode %u", r.channel, r.gen, r.epoch, r.epochs, r.mode, x.gen, x.epoch, x.epochs, x.mode);
      check(same_force(r.force, x.force), "channel %u loop request force words differ from the record",
            r.channel);
      check(r.e_pll == x.e_pll && r.e_fll == x.e_fll && r.e_fll_long == x.e_fll_long && r.dll == x.dll,
            "channel %u loop request errors differ from the discriminators", r.channel);
      check(r.state == x.state, "channel %u epoch %u: loop request state %s, expected %s", r.channel, r.epoch,
            lnt::state_name(r.state), lnt::state_name(x.state));
      check(r.commit == x.commit, "channel %u epoch %u state %s: commit %d, expected %d", r.channel, r.epoch,
            lnt::state_name(x.state), r.commit, x.commit);
      check(r.freq_pull == x.freq_pull, "channel %u epoch %u state %s: freq_pull %d, expected %d", r.channel,
            r.epoch, lnt::state_name(x.state), r.freq_pull, x.freq_pull);
      check(r.sc_closed == x.sc_closed, "channel %u epoch %u: subcarrier branch %s in state %s", r.channel,
            r.epoch, r.sc_closed ? "closed" : "open", lnt::state_name(r.state));
      check(!x.sc_closed || r.e_sc == x.e_sc, "channel %u epoch %u state %s: e_sc %d, expected %d", r.channel,
            r.epoch, lnt::state_name(r.state), r.e_sc, x.e_sc);
      if (r.step_b1c) {
        ++ch.step_requests;
        check(ch.allow_step, "channel %u epoch %u: B1C step requested with no pilot check running",
              r.channel, r.epoch);
      }
      ch.expected.pop_front();
    }
    ch.last_request = r;
    ch.epochs += r.epochs;
    if (verbose) {
      note("ch %u epoch %5u N %2u %-8s commit %d step %d cn0 %6.2f pll %6.3f sc %6.3f e_pll %+.4f e_fll %+.4f "
           "e_fl %+.4f dll %+.4f r %+.3f",
           r.channel, r.epoch, r.epochs, lnt::state_name(r.state), r.commit, r.step_b1c, ch.last_disc.cn0 / 256.0,
           ch.last_disc.pll_metric / 32768.0, ch.last_disc.sc_metric / 32768.0, r.e_pll / lnt::kAngleScale,
           r.e_fll / lnt::kAngleScale, r.e_fll_long / lnt::kAngleScale, r.dll / lnt::kRatioScale,
           r.force.delay_resid / lnt::kAngleScale);
    }

    if (ch.twin_on) twin_update(ch, r);

    LoopCommit c;
    switch (loop_ref.update(r, profiles, constants, c)) {
      case lnt::LoopReference::Outcome::kCommit:
        ch.commits.push_back(c);
        break;
      case lnt::LoopReference::Outcome::kStale:
      case lnt::LoopReference::Outcome::kHeld:
        if (ch.outstanding > 0) --ch.outstanding;
        break;
    }
  }

  void on_shadow(unsigned channel, unsigned gen, unsigned field, uint32_t data) {
    if (channel >= kChannels) {
      fail("shadow write of channel %u", channel);
      return;
    }
    Channel &ch = channels[channel];
    if (field != kShadowCommit) {
      if (ch.shadow_fields == 0) ch.shadow = LoopCommit{};
      ch.shadow.gen = gen;
      switch (field) {
        case kShadowB1cFreq: ch.shadow.b1c_freq = data; break;
        case kShadowB1iFreq: ch.shadow.b1i_freq = data; break;
        case kShadowCodeFreq: ch.shadow.code_freq = data; break;
        case kShadowSlewRate: ch.shadow.slew_rate = int32_t(data); break;
        case kShadowSlewCount: ch.shadow.slew_count = data; break;
        case kShadowStep: ch.shadow.step = data; break;
        default: fail("shadow write of channel %u to field %u", channel, field); break;
      }
      ch.shadow_fields |= 1u << field;
      return;
    }

    LoopCommit got = ch.shadow;
    got.channel = channel;
    got.fields = data & 0x1Fu;
    got.gen = (data >> 8) & 0xFFu;
    got.tag = (data >> 16) & 0x7FFFu;
    const unsigned written = ch.shadow_fields;
    ch.shadow_fields = 0;
    check(gen == got.gen, "channel %u commit carries gen %u in the write and %u in its data", channel, gen,
          got.gen);
    ch.last_commit_cycle = now;
    if (ch.commits.empty()) {
      fail("channel %u committed fields 0x%02x with no update expected", channel, got.fields);
      return;
    }
    const LoopCommit x = ch.commits.front();
    ch.commits.pop_front();
    if (ch.outstanding > 0) --ch.outstanding;
    ++commits_checked;
    check_commit(channel, got, written, x);
    if (got.fields & lnt::kFieldStep) ++ch.step_commits;
    if (ch.run == 2) ch.nco.commit(got, int(got.tag));
  }

  void check_commit(unsigned channel, const LoopCommit &got, unsigned written, const LoopCommit &x) {
    std::string why;
    auto add = [&why](const char *format, auto... values) {
      char text[160];
      std::snprintf(text, sizeof text, format, values...);
      why += (why.empty() ? "" : ", ") + std::string(text);
    };
    if (got.fields != x.fields) add("fields 0x%02x expected 0x%02x", got.fields, x.fields);
    if (got.gen != x.gen) add("gen %u expected %u", got.gen, x.gen);
    if (got.tag != x.tag) add("tag %u expected %u", got.tag, x.tag);
    if ((x.fields & lnt::kFieldB1cFreq) && got.b1c_freq != x.b1c_freq) {
      add("B1C_FREQ 0x%08x expected 0x%08x", got.b1c_freq, x.b1c_freq);
    }
    if ((x.fields & lnt::kFieldB1iFreq) && got.b1i_freq != x.b1i_freq) {
      add("B1I_FREQ 0x%08x expected 0x%08x", got.b1i_freq, x.b1i_freq);
    }
    if ((x.fields & lnt::kFieldCodeFreq) && got.code_freq != x.code_freq) {
      add("CODE_FREQ 0x%08x expected 0x%08x", got.code_freq, x.code_freq);
    }
    if ((x.fields & lnt::kFieldSlew) && (got.slew_rate != x.slew_rate || got.slew_count != x.slew_count)) {
      add("slew %d x %u expected %d x %u", got.slew_rate, got.slew_count, x.slew_rate, x.slew_count);
    }
    if ((x.fields & lnt::kFieldStep) && got.step != x.step) add("step %u expected %u", got.step, x.step);
    // Every committed field must have been written with this update
    const unsigned needed = field_writes(got.fields);
    if ((written & needed) != needed) add("fields committed without their writes (written 0x%02x)", written);
    ++checks;
    if (!why.empty()) fail("channel %u update of epoch %u: %s", channel, x.tag, why.c_str());
  }

  static unsigned field_writes(unsigned fields) {
    unsigned w = 0;
    if (fields & lnt::kFieldB1cFreq) w |= 1u << kShadowB1cFreq;
    if (fields & lnt::kFieldB1iFreq) w |= 1u << kShadowB1iFreq;
    if (fields & lnt::kFieldCodeFreq) w |= 1u << kShadowCodeFreq;
    if (fields & lnt::kFieldSlew) w |= (1u << kShadowSlewRate) | (1u << kShadowSlewCount);
    if (fields & lnt::kFieldStep) w |= 1u << kShadowStep;
    return w;
  }

  static Wipe unpack_wipe(uint64_t word) {
    Wipe w;
    w.sec_offset = unsigned(word & 0x7FFu);
    w.nh_offset = unsigned((word >> 11) & 0x1Fu);
    w.nh_valid = (word >> 16) & 1u;
    w.sec_valid = (word >> 17) & 1u;
    return w;
  }
  static uint64_t pack_wipe(const Wipe &w) {
    return uint64_t(w.sec_offset & 0x7FFu) | (uint64_t(w.nh_offset & 0x1Fu) << 11) |
           (uint64_t(w.nh_valid) << 16) | (uint64_t(w.sec_valid) << 17);
  }
  static lnt::ForceWords force_of(const std::array<int64_t, kFieldCount> &f) {
    lnt::ForceWords w;
    w.b1c_freq = uint32_t(f[kFB1cFreq]);
    w.b1i_freq = uint32_t(f[kFB1iFreq]);
    w.code_freq = uint32_t(f[kFCodeFreq]);
    w.slew_rate = int32_t(f[kFSlewRate]);
    w.slew_count = uint32_t(f[kFSlewCount]) & 0xFFFFu;
    w.step_b1c = f[kFSteps] & 1;
    w.step_b1i = (f[kFSteps] >> 1) & 1;
    w.next_b1c_freq = uint32_t(f[kFNextB1c]);
    w.next_b1i_freq = uint32_t(f[kFNextB1i]);
    w.next_epochs = unsigned(f[kFNextEpochs]);
    w.delay_resid = int32_t(f[kFDelayResid]);
    return w;
  }
  static bool same_force(const lnt::ForceWords &a, const lnt::ForceWords &b) {
    return a.b1c_freq == b.b1c_freq && a.b1i_freq == b.b1i_freq && a.code_freq == b.code_freq &&
           a.slew_rate == b.slew_rate && a.slew_count == b.slew_count && a.step_b1c == b.step_b1c &&
           a.step_b1i == b.step_b1i && a.next_b1c_freq == b.next_b1c_freq &&
           a.next_b1i_freq == b.next_b1i_freq && a.next_epochs == b.next_epochs &&
           a.delay_resid == b.delay_resid;
  }

  int64_t intg_field(unsigned field) const {
    if (offers.empty()) return 0;
    const IntgRecord &r = offers.front().intg;
    switch (field) {
      case kFChannel: return r.channel;
      case kFGen: return r.gen;
      case kFEpoch: return r.epoch;
      case kFEpochs: return r.epochs;
      case kFMode: return r.mode;
      case kFFlags: return int64_t(r.first) | (int64_t(r.underrun) << 1) | (int64_t(r.lost) << 2);
      case kFWipe: return int64_t(pack_wipe(r.wipe));
      case kFB1cFreq: return r.force.b1c_freq;
      case kFB1iFreq: return r.force.b1i_freq;
      case kFCodeFreq: return r.force.code_freq;
      case kFSlewRate: return r.force.slew_rate;
      case kFSlewCount: return r.force.slew_count;
      case kFSteps: return int64_t(r.force.step_b1c) | (int64_t(r.force.step_b1i) << 1);
      case kFNextB1c: return r.force.next_b1c_freq;
      case kFNextB1i: return r.force.next_b1i_freq;
      case kFNextEpochs: return r.force.next_epochs;
      case kFDelayResid: return r.force.delay_resid;
      case kFFllCross: return r.fll_cross;
      case kFFllDot: return r.fll_dot;
      default:
        if (field >= kFSumI && field < kFSumI + lnt::kCorrelators) return r.re[field - kFSumI];
        if (field >= kFSumQ && field < kFSumQ + lnt::kCorrelators) return r.im[field - kFSumQ];
        return 0;
    }
  }

  // Scenario helpers

  void reset() {
    in.rst_n = false;
    channels_changed = true;
    tick(4);
    in.rst_n = true;
    tick(4);
  }

  void program_profile(unsigned p) {
    const LoopProfile &x = profiles[p];
    write(LNT_PROF_PLL_K1(p), x.pll_k1.reg());
    write(LNT_PROF_PLL_K2(p), x.pll_k2.reg());
    write(LNT_PROF_PLL_K3(p), x.pll_k3.reg());
    write(LNT_PROF_FLL_K1(p), x.fll_k1.reg());
    write(LNT_PROF_FLL_K2(p), x.fll_k2.reg());
    write(LNT_PROF_DLL_K1(p), x.dll_k1.reg());
    write(LNT_PROF_DLL_K2(p), x.dll_k2.reg());
    write(LNT_PROF_SC_K1(p), x.sc_k1.reg());
    write(LNT_PROF_SC_K2(p), x.sc_k2.reg());
    write(LNT_PROF_PULLIN_AVG(p), x.pullin_reg());
  }
  void program_profiles() {
    for (unsigned p = 0; p < lnt::kProfiles; ++p) program_profile(p);
  }

  void set_disc_settings(int32_t scale, unsigned shift) {
    write(LNT_DISC_CN0_SCALE, uint32_t(scale) & 0xFFFFu);
    write(LNT_DISC_LOCK_FILTER, shift);
    disc_settings.cn0_scale = scale;
    disc_settings.shift = shift;
  }

  // Configuration of a channel as lnt_regs would hold it
  void configure(unsigned c, unsigned mode, unsigned epochs, unsigned profile_word) {
    ChannelConfig &k = channels[c].config;
    k.mode = mode;
    k.epochs = epochs;
    k.spacing_b1i = 8;
    k.spacing_b1c = 4;
    k.profile = profile_word;
    channels_changed = true;
  }

  // A GO as lnt_nco runs it: generation, starting, the loop's start handshake, running at S0
  bool start_channel(unsigned c, const lnt::NcoStart &staged, const lnt::SignalTruth &truth,
                     bool twin = false) {
    Channel &ch = channels[c];
    drain(c);
    ch.gen = (ch.gen + 1) & 0xFFu;
    ch.run = 1;
    ch.start_late = false;
    channels_changed = true;
    seq_ref.on_run(c, 1, false);
    tick(2);
    in.start_valid = true;
    in.start_channel = c;
    in.start_gen = ch.gen;
    in.start_mode = ch.config.mode;
    in.start_tick = staged.code_tick;
    in.start_b1c = staged.b1c_freq;
    in.start_b1i = staged.b1i_freq;
    const uint64_t since = now;
    bool acked = false;
    while (!acked) {
      tick();
      acked = out.loop_ack;
      if (now - since > kAckTimeout) break;
    }
    in.start_valid = false;
    check(acked, "channel %u: no loop_ack for the start of generation %u", c, ch.gen);
    loop_ref.start(c, ch.gen, ch.config.mode, staged.b1c_freq, staged.b1i_freq, staged.code_freq, ch.config);
    tick(4);

    // Start sample
    lnt::NcoStart s = staged;
    s.mode = ch.config.mode;
    ch.nco.set_phase_registers(ch.phases);
    ch.nco.start(s, ch.gen);
    ch.generator = std::make_unique<CorrelatorGenerator>(truth);
    ch.generator->start(ch.nco, ch.config.spacing_b1i, ch.config.spacing_b1c);
    ch.twin_on = twin;
    ch.twin_presented.clear();
    if (twin) {
      ch.twin_nco.set_phase_registers(ch.phases);
      ch.twin_nco.start(s, ch.gen);
      ch.twin_generator = std::make_unique<CorrelatorGenerator>(truth);
      ch.twin_generator->start(ch.twin_nco, ch.config.spacing_b1i, ch.config.spacing_b1c);
      ch.twin_disc.reset();
      ch.twin_loop.start(ch.config.mode, staged.b1c_freq, staged.b1i_freq, staged.code_freq, ch.config);
    }
    ch.run = 2;
    ch.epochs = 0;
    ch.lock_epoch = -1;
    ch.step_requests = 0;
    ch.step_commits = 0;
    channels_changed = true;
    seq_ref.on_run(c, 2, false);
    tick(4);
    return acked;
  }

  // The next integration of a running channel, offered to lnt_disc
  void offer_integration(unsigned c) {
    Channel &ch = channels[c];
    const bool single_epoch = (out.single_epoch >> c) & 1u;
    const bool pilot_confirmed = (out.pilot_confirmed >> c) & 1u;
    ch.nco.set_phase_registers(ch.phases);
    ch.nco.set_levels(single_epoch, pilot_confirmed);
    ch.nco.set_epochs(ch.config.epochs);
    Presented p;
    p.intg = ch.generator->integrate(ch.nco, c, single_epoch);
    offer(p.intg);
    if (ch.twin_on) {
      ch.twin_nco.set_phase_registers(ch.phases);
      ch.twin_nco.set_levels(single_epoch, pilot_confirmed);
      ch.twin_nco.set_epochs(ch.config.epochs);
      Presented t;
      t.intg = ch.twin_generator->integrate(ch.twin_nco, c, single_epoch);
      t.single_epoch = single_epoch;
      t.pilot_confirmed = pilot_confirmed;
      ch.twin_presented.push_back(t);
    }
  }

  // The floating-point twin takes the design's sequencer decisions for the
  // integration at the same place, with its own errors and words
  void twin_update(Channel &ch, const LoopRequest &design) {
    if (ch.twin_presented.empty()) {
      fail("channel %u: loop request with no integration of the floating-point twin", design.channel);
      return;
    }
    const Presented t = ch.twin_presented.front();
    ch.twin_presented.pop_front();
    if (t.intg.epoch != design.epoch || t.intg.epochs != design.epochs) {
      fail("channel %u: floating-point twin integration epoch %u N %u beside the design's epoch %u N %u",
           design.channel, t.intg.epoch, t.intg.epochs, design.epoch, design.epochs);
    }
    const lnt::DiscExpect x = ch.twin_disc.compute(t.intg, t.single_epoch, t.pilot_confirmed, disc_settings);
    LoopRequest r = design;
    r.force = t.intg.force;
    LoopCommit c;
    if (ch.twin_loop.update(r, x, bandwidths, constants, c)) ch.twin_nco.commit(c, int(r.epoch));
  }

  void offer(const IntgRecord &r) {
    Presented p;
    p.intg = r;
    offers.push_back(p);
    ++channels[r.channel].outstanding;
  }

  // Wait until every offered record is through the loop
  bool drain_all(uint64_t limit = kRecordTimeout) {
    const uint64_t since = now;
    for (;;) {
      bool busy = !offers.empty();
      for (const Channel &ch : channels) busy = busy || ch.outstanding > 0;
      if (!busy) break;
      if (now - since > limit) {
        for (unsigned c = 0; c < kChannels; ++c) {
          if (channels[c].outstanding) {
            fail("channel %u: %u record(s) not through the loop after %llu cycles", c,
                 channels[c].outstanding, static_cast<unsigned long long>(limit));
            channels[c].outstanding = 0;
            channels[c].presented.clear();
            channels[c].expected.clear();
            channels[c].commits.clear();
          }
        }
        offers.clear();
        return false;
      }
      tick();
    }
    tick(8);
    return true;
  }
  void drain(unsigned) { drain_all(); }

  // One integration of one channel through the whole path
  void step_channel(unsigned c) {
    offer_integration(c);
    drain_all();
  }

  unsigned seq_state(unsigned c) { return read(LNT_SEQ_CH_STATE(c)); }

  void command(unsigned c, unsigned cmd, bool expect_ok = true) {
    const Access a = host(true, LNT_SEQ_CH_CMD(c), cmd);
    check(a.error != expect_ok, "SEQ_CH_CMD %u of channel %u: %s", cmd, c,
          a.error ? "refused" : "taken");
    if (a.error) return;
    Channel &ch = channels[c];
    const bool running = ch.run != 0;
    seq_ref.command(c, cmd, ch.config.mode);
    if ((cmd == lnt::kCmdStop || cmd == lnt::kCmdAcquire) && running) {
      ++ch.stops_expected;
      ch.stop_due = now + kStopWindow;
    }
    tick(kStopWindow);
  }

  // Test profiles designed with the firmware formulas
  //
  // Every scenario has the recommended pull-in structure: a FREQ profile with a
  // 20 Hz FLL on e_f, a PULLIN profile with a 40 Hz second-order PLL beside a
  // 20 Hz FLL on e_fl and two code corrections, and a LOCK profile with a 30 Hz
  // third-order PLL and a 2 Hz FLL on e_fl. Profiles 0 to 2 are those of the
  // pilot DLL, 4 to 6 of the B1I DLL. loop_unit keeps second-order 20 Hz lock
  // profiles in 3 and 5 for its runs of up to 20 ms, and random coefficients in
  // 7. The target scenarios put a mode 5 COHERENT profile in 7 and leave 3 unused.
  void design_profiles() {
    lnt::LoopBandwidths freq;
    freq.fll_hz = 20.0;
    freq.fll_second_order = false;
    freq.dll_hz = 5.0;
    lnt::LoopBandwidths pull;
    pull.pll_hz = 40.0;
    pull.pll_second_order = true;
    pull.fll_hz = 20.0;
    pull.fll_second_order = false;
    pull.fll_long = true;
    pull.dll_hz = 5.0;
    pull.pullin_log2 = 4;
    pull.rounds = 2;
    lnt::LoopBandwidths lock;
    lock.pll_hz = 30.0;
    lock.fll_hz = 2.0;
    lock.fll_second_order = false;
    lock.fll_long = true;
    lock.dll_hz = 2.0;
    lock.sc_hz = 20.0;
    lnt::LoopBandwidths quick_lock;
    quick_lock.pll_hz = 20.0;
    quick_lock.pll_second_order = true;
    quick_lock.dll_hz = 2.0;
    quick_lock.sc_hz = 10.0;
    // The coherent profile keeps B T at 0.2 for 20 ms integrations
    lnt::LoopBandwidths coherent;
    coherent.pll_hz = 10.0;
    coherent.dll_hz = 1.0;
    coherent.sc_hz = 5.0;

    // Target 3 and the loop-end rows start next to the truth and measure
    // tracking down to 30 dB-Hz, so the channel pulls in on narrow loops
    // without a frequency-pull phase
    lnt::LoopBandwidths track_pull;
    track_pull.pll_hz = 15.0;
    track_pull.pll_second_order = true;
    track_pull.dll_hz = 2.0;
    track_pull.pullin_log2 = 7;
    track_pull.rounds = 1;
    lnt::LoopBandwidths track_lock;
    track_lock.pll_hz = 15.0;
    track_lock.dll_hz = 1.0;
    track_lock.sc_hz = 5.0;

    const double pilot = lnt::dll_gain_pilot(4);
    const double b1i = lnt::dll_gain_b1i(8);
    const bool loop = scenario == kScenarioLoop;
    bandwidths = {pull, lock, freq, quick_lock, pull, loop ? quick_lock : lock, freq, coherent};
    if (scenario == kScenarioTarget3 || scenario == kScenarioLoopEnds) {
      bandwidths[4] = track_pull;
      bandwidths[5] = track_lock;
    }
    const double gains[lnt::kProfiles] = {pilot, pilot, pilot, pilot, b1i, b1i, b1i, b1i};
    for (unsigned p = 0; p < lnt::kProfiles; ++p) profiles[p] = lnt::design_profile(bandwidths[p], gains[p]);
    if (loop) randomize_profile(7);
  }

  void randomize_profile(unsigned p) {
    lnt::LoopBandwidths r;
    r.pll_hz = 1.0 + 39.0 * rng.uniform();
    r.fll_hz = 1.0 + 19.0 * rng.uniform();
    r.dll_hz = 0.05 + 4.95 * rng.uniform();
    r.sc_hz = 0.5 + 4.5 * rng.uniform();
    r.pullin_log2 = unsigned(rng.below(8));
    r.fll_long = rng.below(2) != 0;
    r.rounds = 1 + unsigned(rng.below(3));
    profiles[p] = lnt::design_profile(r, lnt::dll_gain_pilot(4));
    bandwidths[p] = r;
  }

  // Sequencer settings: thresholds, the pull-in dwell and the frequency-pull phase
  void set_seq_settings(unsigned dwell_fll, unsigned dwell_pullin, int32_t pll_thr, int32_t sc_thr,
                        uint32_t code_thr) {
    write(LNT_SEQ_DWELL_FLL, dwell_fll);
    seq_settings.dwell_fll = dwell_fll;
    write(LNT_SEQ_DWELL_PULLIN, dwell_pullin);
    seq_settings.dwell_pullin = dwell_pullin;
    write(LNT_SEQ_PLL_LOCK_THR, uint32_t(pll_thr) & 0xFFFFu);
    seq_settings.pll_thr = pll_thr;
    write(LNT_SEQ_SC_LOCK_THR, uint32_t(sc_thr) & 0xFFFFu);
    seq_settings.sc_thr = sc_thr;
    write(LNT_SEQ_CODE_LOCK_THR, code_thr);
    seq_settings.code_thr = code_thr;
  }

  static uint32_t profile_word(unsigned pullin, unsigned lock, unsigned coherent, unsigned freq) {
    return pullin | (lock << 4) | (coherent << 8) | (freq << 12);
  }

  // Staged context of a handoff with the given errors against the truth
  static lnt::NcoStart handoff(unsigned mode, double doppler_hz, double doppler_error_hz, unsigned epoch,
                               uint32_t phase) {
    lnt::NcoStart s;
    s.mode = mode;
    const double f = doppler_hz + doppler_error_hz;
    const uint32_t wc = uint32_t(int32_t(std::floor(f * lnt::kHzToWord + 0.5)));
    const uint32_t wi = uint32_t(int32_t(std::floor((f * 109.0 / 110.0 - lnt::kFSc) * lnt::kHzToWord + 0.5)));
    s.b1c_freq = wc;
    s.b1c_phase = phase;
    s.b1i_freq = wi;
    s.b1i_phase = phase ^ 0x5A5A5A5Au;
    if (mode == lnt::kModeB1iLegacy) {
      s.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q763(wi + lnt::kLoopFScReset));
    } else {
      s.code_freq = lnt::kLoopFTickReset + uint32_t(lnt::q770(wc));
    }
    s.epoch = epoch;
    s.code_tick = mode == lnt::kModeB1iLegacy ? 0 : (epoch % 10) * lnt::kTicksPerEpoch;
    s.code_frac = 0;
    return s;
  }

  // Tests, in the order of the checks they serve

  void test_registers();
  void test_discriminators();
  void test_throughput();
  void test_modes();
  void test_sequencer();
  void test_b1i_loss();
  void set_dwells(unsigned dwell_pll, unsigned loss_count, unsigned dwell_sc, unsigned ambig_epochs,
                  unsigned fallback_dwell);
  void test_subcarrier_edge();
  void test_pull_in();
  void test_reacquire();
  void pull_in_trials(unsigned mode, double cn0, unsigned trials);
  void range_run(double cn0, unsigned epochs_per_intg, unsigned measure_epochs, struct JitterResult &result,
                 unsigned leave_limit = 0, unsigned lock_profile = 5, unsigned settle = kCoherentSettle,
                 unsigned coherent_profile = 7);
  void test_range();
  void test_loop_ends();
  void test_weak_signal();
  void scenario_run();
  unsigned finish_report();
  const char *test_name() const;
};

void Bench::test_registers() {
  note("registers");
  expect_read(LNT_DISC_CN0_SCALE, 0, "DISC_CN0_SCALE");
  expect_read(LNT_DISC_LOCK_FILTER, LNT_DISC_LOCK_FILTER_RESET, "DISC_LOCK_FILTER");
  expect_refused(true, LNT_DISC_LOCK_FILTER, 0, "DISC_LOCK_FILTER SHIFT 0");
  expect_refused(true, LNT_DISC_LOCK_FILTER, 11, "DISC_LOCK_FILTER SHIFT 11");
  expect_read(LNT_DISC_LOCK_FILTER, LNT_DISC_LOCK_FILTER_RESET, "DISC_LOCK_FILTER after refusals");
  write(LNT_DISC_CN0_SCALE, 0xFFFF8123u);
  expect_read(LNT_DISC_CN0_SCALE, 0x8123u, "DISC_CN0_SCALE undefined bits");
  write(LNT_DISC_CN0_SCALE, 0);
  expect_refused(false, LNT_DISC_BASE + 0x008u, 0, "read of unmapped 0x05008");

  for (unsigned p = 0; p < lnt::kProfiles; ++p) {
    expect_read(LNT_PROF_PLL_K1(p), 0, "PROF_PLL_K1");
    expect_read(LNT_PROF_SC_K2(p), 0, "PROF_SC_K2");
    expect_read(LNT_PROF_PULLIN_AVG(p), 0x00001004u, "PROF_PULLIN_AVG");
  }
  // ROUNDS of 0 is refused, and FLL_LONG and ROUNDS read back
  expect_refused(true, LNT_PROF_PULLIN_AVG(2), 0x00000104u, "PROF_PULLIN_AVG with ROUNDS 0");
  expect_read(LNT_PROF_PULLIN_AVG(2), 0x00001004u, "PROF_PULLIN_AVG after the refusal");
  write(LNT_PROF_PULLIN_AVG(2), 0xFFFFFFFFu);
  expect_read(LNT_PROF_PULLIN_AVG(2), 0x00003107u, "PROF_PULLIN_AVG undefined bits");
  write(LNT_PROF_PULLIN_AVG(2), 0x00001004u);
  write(LNT_PROF_DLL_K2(5), 0xFFFFFFFFu);
  expect_read(LNT_PROF_DLL_K2(5), 0xFFFFFF3Fu, "PROF_DLL_K2 undefined bits");
  write(LNT_PROF_DLL_K2(5), 0);
  expect_read(LNT_LOOP_F_SC, LNT_LOOP_F_SC_RESET, "LOOP_F_SC");
  expect_read(LNT_LOOP_F_TICK, LNT_LOOP_F_TICK_RESET, "LOOP_F_TICK");
  expect_refused(false, LNT_LOOP_BASE + 0x028u, 0, "read of unmapped profile offset 0x28");
  expect_refused(true, LNT_LOOP_BASE + 0x200u, 0, "write of unmapped 0x06200");

  expect_read(LNT_SEQ_PLL_LOCK_THR, LNT_SEQ_PLL_LOCK_THR_RESET, "SEQ_PLL_LOCK_THR");
  expect_read(LNT_SEQ_CODE_LOCK_THR, 0x1A00u, "SEQ_CODE_LOCK_THR");
  expect_read(LNT_SEQ_SC_LOCK_THR, 0x4CCDu, "SEQ_SC_LOCK_THR");
  expect_read(LNT_SEQ_DWELL_PULLIN, 120, "SEQ_DWELL_PULLIN");
  expect_read(LNT_SEQ_DWELL_PLL, 50, "SEQ_DWELL_PLL");
  expect_read(LNT_SEQ_DWELL_SC, 50, "SEQ_DWELL_SC");
  expect_read(LNT_SEQ_AMBIG_EPOCHS, 50, "SEQ_AMBIG_EPOCHS");
  expect_read(LNT_SEQ_FALLBACK_DWELL, 1000, "SEQ_FALLBACK_DWELL");
  expect_read(LNT_SEQ_RETRY_LIMIT, 0x303u, "SEQ_RETRY_LIMIT");
  expect_read(LNT_SEQ_LOSS_COUNT, 20, "SEQ_LOSS_COUNT");
  expect_read(LNT_SEQ_DWELL_FLL, 0, "SEQ_DWELL_FLL");
  write(LNT_SEQ_DWELL_FLL, 0xFFFFu);
  expect_read(LNT_SEQ_DWELL_FLL, 0xFFFFu, "SEQ_DWELL_FLL of 65,535");
  write(LNT_SEQ_DWELL_FLL, 0);
  expect_refused(true, LNT_SEQ_DWELL_PULLIN, 0, "SEQ_DWELL_PULLIN of 0");
  expect_refused(true, LNT_SEQ_LOSS_COUNT, 0, "SEQ_LOSS_COUNT of 0");
  expect_refused(true, LNT_SEQ_RETRY_LIMIT, 0x003u, "SEQ_RETRY_LIMIT with ACQ 0");
  expect_refused(true, LNT_SEQ_CH_STATE(3), 0, "write of SEQ_CH_STATE");
  expect_refused(true, LNT_SEQ_EVENT_SUMMARY, 0, "write of SEQ_EVENT_SUMMARY");
  expect_refused(true, LNT_SEQ_CH_CMD(3), 0, "SEQ_CH_CMD 0");
  expect_refused(true, LNT_SEQ_CH_CMD(3), 5, "SEQ_CH_CMD 5");
  expect_read(LNT_SEQ_CH_CMD(3), 0, "read of SEQ_CH_CMD");
  for (unsigned c = 0; c < kChannels; c += 7) {
    expect_read(LNT_SEQ_CH_STATE(c), 0, "SEQ_CH_STATE");
    expect_read(LNT_SEQ_CH_EVENT(c), 0, "SEQ_CH_EVENT");
    expect_read(LNT_SEQ_CH_EVENT_EN(c), 0, "SEQ_CH_EVENT_EN");
  }
  expect_read(LNT_SEQ_EVENT_SUMMARY, 0, "SEQ_EVENT_SUMMARY");
}

// Random and corner records of a channel in manual operation, whose records are not committed
void Bench::test_discriminators() {
  note("discriminators");
  const unsigned c = 20;
  const uint64_t mismatches_before = disc_mismatches;
  configure(c, lnt::kModeB1cPilot, 1, profile_word(0, 3, 3, 2));
  command(c, lnt::kCmdManual);
  lnt::SignalTruth quiet;
  start_channel(c, handoff(lnt::kModeB1cPilot, 0.0, 0.0, 0, 0), quiet);
  const int32_t kMax = 2147483647;
  const int32_t kMin = int32_t(0x80000000u);
  for (unsigned n = 0; n < 400; ++n) {
    if (n % 50 == 0) {
      const unsigned shift = 1 + unsigned(rng.below(10));
      const int32_t scale = int32_t(int16_t(uint16_t(rng.next())));
      set_disc_settings(scale, shift);
    }
    IntgRecord r;
    r.channel = c;
    r.gen = channels[c].gen;
    r.epoch = unsigned(rng.below(lnt::kEpochsPerFrame));
    r.epochs = 1 + unsigned(rng.below(20));
    r.mode = 1 + unsigned(rng.below(5));
    r.first = n == 0 || rng.below(8) == 0;
    r.wipe.nh_valid = rng.below(2);
    r.wipe.nh_offset = unsigned(rng.below(20));
    r.wipe.sec_valid = rng.below(2);
    r.wipe.sec_offset = unsigned(rng.below(1800));
    r.force.b1c_freq = uint32_t(rng.next());
    r.force.b1i_freq = uint32_t(rng.next());
    r.force.code_freq = uint32_t(rng.next());
    r.force.slew_rate = int32_t(rng.next());
    r.force.slew_count = uint32_t(rng.below(65536));
    r.force.step_b1c = rng.below(2);
    r.force.step_b1i = rng.below(2);
    r.force.next_b1c_freq = uint32_t(rng.next());
    r.force.next_b1i_freq = uint32_t(rng.next());
    r.force.next_epochs = 1 + unsigned(rng.below(20));
    // Magnitudes spread over the whole range, and corners
    const int scale_bits = 8 + int(rng.below(24));
    for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
      r.re[k] = int32_t(int64_t(rng.next()) >> (64 - scale_bits));
      r.im[k] = int32_t(int64_t(rng.next()) >> (64 - scale_bits));
    }
    r.fll_cross = int64_t(rng.next()) >> rng.below(40);
    r.fll_dot = int64_t(rng.next()) >> rng.below(40);
    switch (n % 16) {
      case 1: r.re.fill(0); r.im.fill(0); r.fll_cross = 0; r.fll_dot = 0; break;
      case 2: r.re[lnt::kB1iP] = 0; r.re[lnt::kPilotP] = 0; r.im[lnt::kBoc6P] = 0; break;
      case 3: r.re.fill(kMax); r.im.fill(kMin); break;
      case 4: r.re.fill(kMin); r.im.fill(kMax); break;
      case 5: r.fll_cross = INT64_MIN; r.fll_dot = INT64_MIN; break;
      case 6: r.fll_cross = INT64_MAX; r.fll_dot = 0; break;
      case 7: r.fll_cross = 0; r.fll_dot = INT64_MIN; break;
      case 8: r.re[lnt::kB1iE] = 0; r.im[lnt::kB1iE] = 0; r.re[lnt::kB1iL] = 0; r.im[lnt::kB1iL] = 0;
              r.re[lnt::kPilotE] = 0; r.im[lnt::kPilotE] = 0; r.re[lnt::kPilotL] = 0; r.im[lnt::kPilotL] = 0; break;
      case 9: r.re[lnt::kNoise] = 0; r.im[lnt::kNoise] = 0; break;
      case 10: r.re[lnt::kB1iP] = 0; r.im[lnt::kB1iP] = -5; r.re[lnt::kPilotP] = 0; r.im[lnt::kPilotP] = 7;
               r.re[lnt::kBoc6P] = 0; r.im[lnt::kBoc6P] = 0; break;
      case 11: r.re[lnt::kB1iE] = kMax; r.im[lnt::kB1iE] = kMax; r.re[lnt::kB1iL] = 1; r.im[lnt::kB1iL] = 0;
               r.re[lnt::kPilotE] = 0; r.im[lnt::kPilotE] = 1; r.re[lnt::kPilotL] = kMin; r.im[lnt::kPilotL] = kMin; break;
      default: break;
    }
    offer(r);
    drain_all();
  }
  check(disc_mismatches == mismatches_before, "%llu discriminator record(s) outside the tolerances",
        static_cast<unsigned long long>(disc_mismatches - mismatches_before));
  set_disc_settings(0, 4);
  command(c, lnt::kCmdStop);
  command(c, lnt::kCmdAuto);
}

// All 24 channels close an integration in the same sample
void Bench::test_throughput() {
  note("throughput");
  for (unsigned c = 0; c < kChannels; ++c) {
    configure(c, lnt::kModeB1cPilot, 1, profile_word(7, 7, 7, 7));
    lnt::SignalTruth t;
    t.cn0_dbhz = 45.0;
    t.doppler_hz = 4000.0 * rng.uniform() - 2000.0;
    t.code_offset_ticks = 0.2 * rng.uniform() - 0.1;
    t.seed = rng.next();
    start_channel(c, handoff(lnt::kModeB1cPilot, t.doppler_hz, 30.0, 1000 + 10 * c, uint32_t(rng.next())), t);
  }
  uint64_t worst = 0;
  for (unsigned round = 0; round < 4; ++round) {
    for (unsigned c = 0; c < kChannels; ++c) offer_integration(c);
    const uint64_t begin = now;
    drain_all(4 * kThroughputLimit);
    uint64_t last = 0;
    for (unsigned c = 0; c < kChannels; ++c) last = std::max(last, channels[c].last_commit_cycle);
    const uint64_t span = last > begin ? last - begin : 0;
    worst = std::max(worst, span);
    check(span <= kThroughputLimit, "24 records took %llu cycles to their last commit, limit %llu",
          static_cast<unsigned long long>(span), static_cast<unsigned long long>(kThroughputLimit));
  }
  unsigned late = 0;
  for (unsigned c = 0; c < kChannels; ++c) late += channels[c].nco.late_updates();
  check(late == 0, "%u late updates in the model NCO", late);
  note("throughput: 24 records through the loop in at most %llu cycles",
       static_cast<unsigned long long>(worst));
  for (unsigned c = 0; c < kChannels; ++c) command(c, lnt::kCmdStop);
}

void Bench::test_modes() {
  struct Case {
    unsigned mode;
    unsigned epochs;
    int epoch_offset;
    unsigned records;
  };
  const Case cases[] = {{lnt::kModeB1iLegacy, 20, 7, 420},
                        {lnt::kModeB1iBpskLike, 4, 10, 380},
                        {lnt::kModeB1cPilot, 5, 0, 260},
                        {lnt::kModeB1cDataPilot, 1, 20, 280},
                        {lnt::kModeJoint, 2, 30, 380}};
  for (const Case &k : cases) {
    const unsigned c = 3 + k.mode;
    note("mode %u closed loop on channel %u, N = %u", k.mode, c, k.epochs);
    const bool b1i = lnt::mode_has_b1i_data(k.mode);
    configure(c, k.mode, k.epochs, b1i ? profile_word(4, 5, 5, 6) : profile_word(0, 3, 3, 2));
    lnt::SignalTruth t;
    t.cn0_dbhz = 50.0;
    t.doppler_hz = 1500.0;
    t.code_offset_ticks = 0.15;
    t.epoch_offset = k.epoch_offset;
    t.carrier_phase_cycles = rng.uniform();
    t.b1i_phase_cycles = rng.uniform();
    t.seed = rng.next();
    const unsigned epoch = 2000 + 10 * unsigned(rng.below(100));
    lnt::NcoStart staged = handoff(k.mode, t.doppler_hz, 15.0, epoch, 0);
    // The subcarrier ties the B1I phase to the B1C phase and the code, which AMBIGUITY checks
    if (k.mode == lnt::kModeJoint) t.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(t, staged);
    // Both carriers start in phase with the signal, so the PLL keeps its phase when
    // modes 2 and 5 move it from the B1I prompt to the pilot at PLL_LOCK
    staged.b1c_phase = uint32_t(int64_t(std::floor((t.carrier_phase_cycles + 0.25 - 1.0 / 64.0) * lnt::kAngleScale)));
    staged.b1i_phase = uint32_t(int64_t(std::floor((t.b1i_phase_cycles - 1.0 / 64.0) * lnt::kAngleScale)));
    start_channel(c, staged, t);
    Channel &ch = channels[c];
    const size_t writes_before = phase_writes.size();
    bool sec_written = false;
    bool nh_seen = false;
    unsigned n_max = 1;
    bool coherent_seen = false;
    for (unsigned r = 0; r < k.records && ch.run == 2; ++r) {
      step_channel(c);
      n_max = std::max(n_max, ch.last_request.epochs);
      coherent_seen = coherent_seen || ch.last_request.state == lnt::kStateCoherent;

      // Pilot polarity: the host writes the secondary phase once the PLL is locked, with the
      // carrier put on the negative half-cycle in mode 3 and left where it is in mode 4
      if (lnt::mode_has_b1c(k.mode) && k.mode != lnt::kModeB1iBpskLike && !sec_written &&
          seq_ref.declared(c)) {
        const double polarity = ch.generator->carrier_error_cycles(ch.nco);
        const bool negative = std::fabs(polarity) > 0.25;
        if ((k.mode == lnt::kModeB1cPilot) != negative) ch.generator->add_carrier_cycles(0.5);
        ch.allow_step = k.mode == lnt::kModeB1cPilot;
        const unsigned sec_offset = unsigned(k.epoch_offset / 10) % lnt::kSecondaryChips;
        ch.phases.sec_valid = true;
        ch.phases.sec_offset = sec_offset;
        channels_changed = true;
        sec_written = true;
        note("mode %u: secondary phase %u written at epoch %u, carrier on the %s half-cycle", k.mode,
             sec_offset, ch.epochs, k.mode == lnt::kModeB1cPilot ? "negative" : "positive");
      }
    }
    for (size_t i = writes_before; i < phase_writes.size(); ++i) {
      const PhaseWrite &w = phase_writes[i];
      if (w.channel != c || !w.nh || !w.valid) continue;
      nh_seen = true;
      const unsigned truth = unsigned(((k.epoch_offset % 20) + 20) % 20);
      check(w.offset == truth, "mode %u: bit sync wrote NH offset %u, the signal has %u", k.mode, w.offset,
            truth);
    }
    check(seq_ref.declared(c), "mode %u: PLL lock never declared at 50 dB-Hz", k.mode);
    if (k.mode == lnt::kModeJoint) {
      check(coherent_seen, "mode 5: COHERENT not reached at 50 dB-Hz from 15 Hz and 0.15 tick (state %s)",
            lnt::state_name(ch.last_request.state));
    }
    if (b1i) {
      check(nh_seen, "mode %u: no DUMP_NH_PHASE write from bit sync", k.mode);
      const uint32_t events = read(LNT_SEQ_CH_EVENT(c));
      check(!nh_seen || (events & lnt::kEventBitSync), "mode %u: BIT_SYNC event not set (0x%02x)", k.mode,
            events);
    }
    if (k.mode == lnt::kModeB1cPilot || k.mode == lnt::kModeB1cDataPilot) {
      const uint32_t state = read(LNT_SEQ_CH_STATE(c));
      const uint32_t events = read(LNT_SEQ_CH_EVENT(c));
      check(state & lnt::kStatePilotConfirmed, "mode %u: pilot polarity not confirmed (state 0x%05x)",
            k.mode, state);
      check(events & lnt::kEventPilot, "mode %u: PILOT event not set (0x%02x)", k.mode, events);
      const unsigned steps_expected = k.mode == lnt::kModeB1cPilot ? 1 : 0;
      check(ch.step_requests == steps_expected && ch.step_commits == steps_expected,
            "mode %u: %u step request(s) and %u STEP commit(s), expected %u", k.mode, ch.step_requests,
            ch.step_commits, steps_expected);
      check(ch.last_disc.four_quadrant, "mode %u: PLL still two-quadrant after the confirmation", k.mode);
      const double polarity = ch.generator->carrier_error_cycles(ch.nco);
      check(std::fabs(polarity) < 0.2, "mode %u: carrier %.3f cycle off after the pilot check", k.mode,
            polarity);
    }
    if (k.epochs > 1) {
      // Before the pilot is confirmed, B1C modes keep to divisors of 10
      unsigned n_expected = k.epochs;
      if (lnt::mode_has_b1c(k.mode) && !(ch.last_disc.four_quadrant)) {
        while (10 % n_expected != 0) --n_expected;
      }
      check(n_max == n_expected, "mode %u: longest integration %u epochs, expected %u (CH_MODE.EPOCHS %u)",
            k.mode, n_max, n_expected, k.epochs);
    }
    ch.allow_step = false;
    command(c, lnt::kCmdStop);
  }
}

void Bench::test_sequencer() {
  note("sequencer commands, losses and events");
  const unsigned c = 2;
  configure(c, lnt::kModeB1cPilot, 1, profile_word(0, 3, 3, 2));
  write(LNT_SEQ_CH_EVENT_EN(c), 0xFFu);
  lnt::SignalTruth t;
  t.cn0_dbhz = 50.0;
  t.doppler_hz = -800.0;
  t.code_offset_ticks = 0.1;
  t.seed = rng.next();
  start_channel(c, handoff(lnt::kModeB1cPilot, t.doppler_hz, 10.0, 3000, uint32_t(rng.next())), t);
  Channel &ch = channels[c];
  const uint64_t events_before = chan_events;
  for (unsigned r = 0; r < 300 && ch.run == 2 && !seq_ref.declared(c); ++r) step_channel(c);
  check(seq_ref.declared(c), "no PLL lock at 50 dB-Hz for the sequencer test");
  check(chan_events > events_before, "no chan_event pulse for enabled STATE events");
  uint32_t state = read(LNT_SEQ_CH_STATE(c));
  check((state & 0xFu) == lnt::kStatePllLock, "SEQ_CH_STATE 0x%05x, expected PLL_LOCK", state);
  check((state & lnt::kStatePllLocked) && (state & lnt::kStateCodeLocked),
        "SEQ_CH_STATE 0x%05x without PLL_LOCKED and CODE_LOCKED", state);
  uint32_t events = read(LNT_SEQ_CH_EVENT(c));
  check(events & lnt::kEventState, "STATE event not set (0x%02x)", events);
  uint32_t summary = read(LNT_SEQ_EVENT_SUMMARY);
  check(summary == (1u << c), "SEQ_EVENT_SUMMARY 0x%06x, expected 0x%06x", summary, 1u << c);
  write(LNT_SEQ_CH_EVENT(c), 0xFFu);
  expect_read(LNT_SEQ_CH_EVENT(c), 0, "SEQ_CH_EVENT after clearing");
  expect_read(LNT_SEQ_EVENT_SUMMARY, 0, "SEQ_EVENT_SUMMARY after clearing");

  // Manual operation: no commits and no state changes, then resume
  command(c, lnt::kCmdManual);
  state = read(LNT_SEQ_CH_STATE(c));
  check(state & lnt::kStateManual, "MANUAL not shown in SEQ_CH_STATE 0x%05x", state);
  const uint64_t commits_before = commits_checked;
  for (unsigned r = 0; r < 30 && ch.run == 2; ++r) step_channel(c);
  check(commits_checked == commits_before, "%llu commit(s) in manual operation",
        static_cast<unsigned long long>(commits_checked - commits_before));
  command(c, lnt::kCmdAuto);
  state = read(LNT_SEQ_CH_STATE(c));
  check(!(state & lnt::kStateManual), "MANUAL still shown after AUTO (0x%05x)", state);
  for (unsigned r = 0; r < 10 && ch.run == 2; ++r) step_channel(c);
  check(commits_checked > commits_before, "no commits after AUTO");

  // Stale generation: a record of the run before a restart reaches the loop
  offer_integration(c);
  const IntgRecord old = offers.back().intg;
  offers.pop_back();
  --ch.outstanding;
  start_channel(c, handoff(lnt::kModeB1cPilot, t.doppler_hz, 10.0, 3100, uint32_t(rng.next())), t);
  const uint64_t stale_before = stale_drops_seen;
  offer(old);
  drain_all();
  check(stale_drops_seen == stale_before + 1, "stale record counted %llu time(s) on stale_drop_loop",
        static_cast<unsigned long long>(stale_drops_seen - stale_before));
  for (unsigned r = 0; r < 300 && ch.run == 2 && !seq_ref.declared(c); ++r) step_channel(c);

  // Loss of the signal: CODE_LOSS, REACQ and the stop pulse
  ch.generator = std::make_unique<CorrelatorGenerator>([&] {
    lnt::SignalTruth weak = ch.generator->truth();
    weak.cn0_dbhz = 5.0;
    return weak;
  }());
  ch.generator->start(ch.nco, ch.config.spacing_b1i, ch.config.spacing_b1c);
  write(LNT_SEQ_CH_EVENT(c), 0xFFu);
  for (unsigned r = 0; r < 100 && ch.run == 2; ++r) step_channel(c);
  tick(kStopWindow);
  check(ch.run == 0, "channel still running after the signal was lost");
  state = read(LNT_SEQ_CH_STATE(c));
  check((state & 0xFu) == lnt::kStateReacq && (state & lnt::kStateReqPending),
        "SEQ_CH_STATE 0x%05x after the loss, expected REACQ with REQ_PENDING", state);
  events = read(LNT_SEQ_CH_EVENT(c));
  check((events & (lnt::kEventCodeLoss | lnt::kEventCarrierLoss)) != 0 && (events & lnt::kEventState),
        "SEQ_CH_EVENT 0x%02x after the loss", events);
  command(c, lnt::kCmdStop);
  state = read(LNT_SEQ_CH_STATE(c));
  check((state & 0xFu) == lnt::kStateIdle, "SEQ_CH_STATE 0x%05x after STOP, expected IDLE", state);

  // ACQUIRE is refused in mode 0 and otherwise leaves a pending request
  configure(21, lnt::kModeOff, 1, 0);
  tick(4);
  command(21, lnt::kCmdAcquire, false);
  configure(21, lnt::kModeB1cPilot, 1, 0);
  tick(4);
  command(21, lnt::kCmdAcquire, true);
  state = read(LNT_SEQ_CH_STATE(21));
  check((state & 0xFu) == lnt::kStateReacq && (state & lnt::kStateReqPending),
        "SEQ_CH_STATE 0x%05x after ACQUIRE, expected REACQ with REQ_PENDING", state);
  command(21, lnt::kCmdStop);
  write(LNT_SEQ_CH_EVENT_EN(c), 0);
}

// Subcarrier lock in COHERENT: SC_LOCKED held at full B1I power from 30 to 60
// dB-Hz, each row with an integration length and lock filter fit for its C/N0,
// and a 35 dB drop of B1I power alone at 60 dB-Hz after the first row.
// SC_LOCKED must clear within SEQ_LOSS_COUNT epochs of the drop, the channel
// falls back with SC_LOSS and no code or carrier loss, and its retry reaches
// COHERENT again once the power is back. The rows then step down in C/N0.
void Bench::test_b1i_loss() {
  struct Row {
    double cn0;
    unsigned epochs;
    unsigned shift;
    unsigned window;
  };
  const Row rows[] = {{60.0, 1, 2, 400}, {50.0, 1, 2, 400}, {40.0, 2, 3, 400}, {30.0, 10, 4, 600}};
  // The 30 dB-Hz row runs with target 3, whose 30 dB-Hz rows are a known
  // issue: on some noise the channel falls back within 50 epochs of the step
  // down from 40 dB-Hz.
  const size_t row_count = scenario == kScenarioTarget3 ? std::size(rows) : std::size(rows) - 1;
  constexpr unsigned kSettleEpochs = 100;
  constexpr unsigned kLossCount = 10;
  constexpr unsigned kFallbackDwell = 15;
  constexpr unsigned kDwellSc = 10;
  constexpr unsigned kAmbiguityEpochs = 10;
  constexpr double kDropDb = -35.0;
  const unsigned c = 10;
  note("subcarrier lock in COHERENT at full B1I power, then a %.0f dB drop of B1I power, mode 5", -kDropDb);

  const lnt::SeqSettings saved_seq = seq_settings;
  const lnt::DiscSettings saved_disc = disc_settings;
  write(LNT_SEQ_LOSS_COUNT, kLossCount);
  seq_settings.loss_count = kLossCount;
  write(LNT_SEQ_FALLBACK_DWELL, kFallbackDwell);
  seq_settings.fallback_dwell = kFallbackDwell;
  write(LNT_SEQ_DWELL_SC, kDwellSc);
  seq_settings.dwell_sc = kDwellSc;
  write(LNT_SEQ_AMBIG_EPOCHS, kAmbiguityEpochs);
  seq_settings.ambig_epochs = kAmbiguityEpochs;
  set_disc_settings(0, 2);
  write(LNT_SEQ_CH_EVENT_EN(c), 0xFFu);

  configure(c, lnt::kModeJoint, 1, profile_word(4, 5, 5, 6));
  Channel &ch = channels[c];
  lnt::SignalTruth t;
  t.cn0_dbhz = 50.0;
  t.doppler_hz = -1200.0;
  t.carrier_phase_cycles = rng.uniform();
  t.code_offset_ticks = 0.05;
  t.epoch_offset = 0;
  t.seed = rng.next();
  lnt::NcoStart staged = handoff(lnt::kModeJoint, t.doppler_hz, 5.0, 10 * unsigned(rng.below(1700)), 0);
  t.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(t, staged);
  staged.b1c_phase = uint32_t(int64_t(std::floor((t.carrier_phase_cycles + 0.25 - 1.0 / 64.0) * lnt::kAngleScale)));
  staged.b1i_phase = uint32_t(int64_t(std::floor((t.b1i_phase_cycles - 1.0 / 64.0) * lnt::kAngleScale)));
  ch.phases.nh_valid = true;
  ch.phases.nh_offset = 0;
  ch.phases.sec_valid = true;
  ch.phases.sec_offset = 0;
  channels_changed = true;
  start_channel(c, staged, t);

  auto sc_locked = [&] { return ch.last_disc.sc_metric >= seq_settings.sc_thr; };
  auto restore = [&] {
    command(c, lnt::kCmdStop);
    write(LNT_SEQ_CH_EVENT_EN(c), 0);
    write(LNT_SEQ_LOSS_COUNT, saved_seq.loss_count);
    write(LNT_SEQ_FALLBACK_DWELL, saved_seq.fallback_dwell);
    write(LNT_SEQ_DWELL_SC, saved_seq.dwell_sc);
    write(LNT_SEQ_AMBIG_EPOCHS, saved_seq.ambig_epochs);
    write(LNT_SEQ_CODE_LOCK_THR, saved_seq.code_thr);
    write(LNT_SEQ_PLL_LOCK_THR, uint32_t(saved_seq.pll_thr) & 0xFFFFu);
    seq_settings = saved_seq;
    set_disc_settings(saved_disc.cn0_scale, saved_disc.shift);
    ch.phases = Wipe{};
    ch.config.epochs = 1;
    channels_changed = true;
  };
  // Steps until the channel is in a state, within a number of epochs
  auto step_until = [&](unsigned state, unsigned limit) {
    unsigned spent = 0;
    while (ch.run == 2 && spent < limit) {
      step_channel(c);
      spent += ch.last_request.epochs;
      if (ch.last_request.state == state) return true;
    }
    return false;
  };

  if (!step_until(lnt::kStateCoherent, 1500)) {
    fail("B1I loss: COHERENT not reached at 50 dB-Hz (state %s)", lnt::state_name(ch.last_request.state));
    restore();
    return;
  }
  write(LNT_SEQ_CH_EVENT(c), 0xFFu);

  // Full power: no record without SC_LOCKED and no fallback
  auto hold = [&](const Row &row) {
    ch.generator->set_cn0(row.cn0);
    ch.config.epochs = row.epochs;
    channels_changed = true;
    set_disc_settings(0, row.shift);
    unsigned spent = 0;
    unsigned measured = 0;
    unsigned clear = 0;
    int lowest = 32767;
    while (ch.run == 2 && spent < kSettleEpochs + row.window) {
      step_channel(c);
      spent += ch.last_request.epochs;
      if (ch.last_request.state != lnt::kStateCoherent) break;
      if (spent <= kSettleEpochs || ch.last_request.epochs != row.epochs) continue;
      measured += row.epochs;
      lowest = std::min(lowest, ch.last_disc.sc_metric);
      if (!sc_locked()) ++clear;
    }
    note("B1I loss: %.0f dB-Hz, N = %u, SHIFT %u: %u epochs measured, %u records without SC_LOCKED, lowest "
         "metric %.3f (threshold %.3f)", row.cn0, row.epochs, row.shift, measured, clear, lowest / 32768.0,
         seq_settings.sc_thr / 32768.0);
    const unsigned state = ch.run == 2 ? ch.last_request.state : seq_ref.state(c);
    const bool held = state == lnt::kStateCoherent && measured >= row.window && clear == 0;
    check(held, "B1I loss: at full power, %.0f dB-Hz, N = %u: state %s after %u epochs, %u of %u epochs measured, "
          "%u records without SC_LOCKED, SEQ_CH_EVENT 0x%02x", row.cn0, row.epochs, lnt::state_name(state), spent,
          measured, row.window, clear, read(LNT_SEQ_CH_EVENT(c)));
    if (held) return true;

    // The records that led out of COHERENT
    const size_t first = ch.discs.size() > 8 ? ch.discs.size() - 8 : 0;
    for (size_t i = first; i < ch.discs.size(); ++i) {
      const DiscRecord &d = ch.discs[i];
      note("B1I loss: record epoch %u N %u: sc_metric %.3f pll_metric %.3f cn0 %.2f P_I (%d, %d) P_C (%d, %d)",
           d.epoch, d.epochs, d.sc_metric / 32768.0, d.pll_metric / 32768.0, d.cn0 / 256.0, d.prompt_i_re,
           d.prompt_i_im, d.prompt_c_re, d.prompt_c_im);
    }
    restore();
    return false;
  };
  if (!hold(rows[0])) return;
  const uint32_t events_full = read(LNT_SEQ_CH_EVENT(c));
  check(!(events_full & (lnt::kEventScLoss | lnt::kEventCodeLoss | lnt::kEventCarrierLoss)),
        "B1I loss: SEQ_CH_EVENT 0x%02x at full power", events_full);

  // The drop, from the next integration on
  ch.generator->set_b1i_to_b1c(kDropDb);
  unsigned after = 0;
  int cleared_at = -1;
  int fallback_at = -1;
  while (ch.run == 2 && after < 4 * kLossCount) {
    step_channel(c);
    after += ch.last_request.epochs;
    if (cleared_at < 0 && !sc_locked()) {
      cleared_at = int(after);
      const uint32_t state = read(LNT_SEQ_CH_STATE(c));
      check(!(state & lnt::kStateScLocked), "B1I loss: SEQ_CH_STATE 0x%05x shows SC_LOCKED with the metric %.3f "
            "below the threshold", state, ch.last_disc.sc_metric / 32768.0);
    }
    if (ch.last_request.state == lnt::kStateFallback) {
      fallback_at = int(after);
      break;
    }
  }
  note("B1I loss: SC_LOCKED clear %d epochs after the drop, FALLBACK after %d (SEQ_LOSS_COUNT %u)", cleared_at,
       fallback_at, kLossCount);
  check(cleared_at > 0 && cleared_at <= int(kLossCount),
        "B1I loss: SC_LOCKED cleared %d epochs after the drop, limit SEQ_LOSS_COUNT = %u", cleared_at, kLossCount);
  check(fallback_at > 0 && fallback_at <= cleared_at + int(kLossCount),
        "B1I loss: FALLBACK %d epochs after the drop, SC_LOCKED clear from %d and SEQ_LOSS_COUNT %u", fallback_at,
        cleared_at, kLossCount);
  const uint32_t events = read(LNT_SEQ_CH_EVENT(c));
  check((events & lnt::kEventScLoss) && !(events & (lnt::kEventCodeLoss | lnt::kEventCarrierLoss)),
        "B1I loss: SEQ_CH_EVENT 0x%02x after the drop, expected SC_LOSS without CODE_LOSS or CARRIER_LOSS", events);

  // Power back: the retry closes the branch again and reaches COHERENT
  ch.generator->set_b1i_to_b1c(0.0);
  const bool retried = step_until(lnt::kStateScEnable, kFallbackDwell + 4);
  const uint32_t state = read(LNT_SEQ_CH_STATE(c));
  const unsigned retries = (state >> LNT_SEQ_CH_STATE_SC_RETRIES_SHIFT) & LNT_SEQ_CH_STATE_SC_RETRIES_MASK;
  check(retried && retries == 1, "B1I loss: no retry within %u epochs of FALLBACK (SEQ_CH_STATE 0x%05x)",
        kFallbackDwell + 4, state);
  const bool back = retried && step_until(lnt::kStateCoherent, kDwellSc + 2 * kAmbiguityEpochs + 10);
  check(back, "B1I loss: COHERENT not reached again after the retry (state %s)",
        lnt::state_name(ch.last_request.state));
  const uint32_t events_end = read(LNT_SEQ_CH_EVENT(c));
  check(!(events_end & (lnt::kEventCodeLoss | lnt::kEventCarrierLoss)),
        "B1I loss: SEQ_CH_EVENT 0x%02x after the retry", events_end);
  if (!back) {
    restore();
    return;
  }
  // The PLL and code thresholds are those of target 3, because at 30 dB-Hz the
  // PLL metric of this bench's lock profile dips below 0.6 and the C/N0
  // estimate reads near 27.5 dB-Hz, and a single 10 ms record below either
  // is a loss. The subcarrier threshold stays at 0.6.
  write(LNT_SEQ_PLL_LOCK_THR, 0x2000);
  seq_settings.pll_thr = 0x2000;
  write(LNT_SEQ_CODE_LOCK_THR, 0x1400);
  seq_settings.code_thr = 0x1400;
  write(LNT_SEQ_CH_EVENT(c), 0xFFu);
  for (size_t r = 1; r < row_count; ++r) {
    if (!hold(rows[r])) return;
  }
  const uint32_t events_rows = read(LNT_SEQ_CH_EVENT(c));
  check(!(events_rows & (lnt::kEventScLoss | lnt::kEventCodeLoss | lnt::kEventCarrierLoss)),
        "B1I loss: SEQ_CH_EVENT 0x%02x at full power after the retry", events_rows);
  restore();
}

void Bench::set_dwells(unsigned dwell_pll, unsigned loss_count, unsigned dwell_sc, unsigned ambig_epochs,
                       unsigned fallback_dwell) {
  write(LNT_SEQ_DWELL_PLL, dwell_pll);
  write(LNT_SEQ_LOSS_COUNT, loss_count);
  write(LNT_SEQ_DWELL_SC, dwell_sc);
  write(LNT_SEQ_AMBIG_EPOCHS, ambig_epochs);
  write(LNT_SEQ_FALLBACK_DWELL, fallback_dwell);
  seq_settings.dwell_pll = dwell_pll;
  seq_settings.loss_count = loss_count;
  seq_settings.dwell_sc = dwell_sc;
  seq_settings.ambig_epochs = ambig_epochs;
  seq_settings.fallback_dwell = fallback_dwell;
}

// Mode 5 on the loops and dwells of the top-level joint tests (joint_coherent),
// started with the B1I replica phase about a quarter cycle off the one the
// subcarrier ties to the B1C phase and the code. SC_ENABLE then begins with
// e_s near the edge of the non-coherent discriminator, the slowest start for
// the subcarrier branch, and PLL_LOCK with the largest phase step when the PLL
// moves from the B1I prompt to P_C. The channel must reach COHERENT without a
// fallback within the epochs the joint tests allow.
void Bench::test_subcarrier_edge() {
  constexpr unsigned kChannel = 10;
  constexpr double kCn0 = 60.0;
  constexpr unsigned kEpochLimit = 140;
  const double offsets[] = {0.23, -0.23, 0.25};
  note("mode 5 at %.0f dB-Hz from the edge of the non-coherent subcarrier discriminator", kCn0);

  const std::array<LoopProfile, lnt::kProfiles> saved_profiles = profiles;
  const auto saved_bandwidths = bandwidths;
  const lnt::SeqSettings saved_seq = seq_settings;
  const lnt::DiscSettings saved_disc = disc_settings;

  // Profiles 4 to 6 as the joint tests write them
  lnt::LoopBandwidths pull;
  pull.pll_hz = 40.0;
  pull.pll_second_order = true;
  pull.fll_hz = 15.0;
  pull.fll_second_order = false;
  pull.dll_hz = 5.0;
  pull.pullin_log2 = 2;
  pull.rounds = 1;
  lnt::LoopBandwidths lock;
  lock.pll_hz = 30.0;
  lock.dll_hz = 2.0;
  lock.sc_hz = 25.0;
  lnt::LoopBandwidths coherent = lock;
  coherent.sc_hz = 10.0;
  const double gain = lnt::dll_gain_b1i(8);
  bandwidths[4] = pull;
  bandwidths[5] = lock;
  bandwidths[6] = coherent;
  for (unsigned p = 4; p < 7; ++p) profiles[p] = lnt::design_profile(bandwidths[p], gain);
  program_profiles();
  set_seq_settings(0, 50, 0x3333, 0x4CCD, 0x1A00);
  set_dwells(6, 40, 10, 10, 15);
  set_disc_settings(saved_disc.cn0_scale, 2);
  configure(kChannel, lnt::kModeJoint, 1, profile_word(4, 5, 6, 4));

  for (const double offset : offsets) {
    lnt::SignalTruth t;
    t.cn0_dbhz = kCn0;
    t.doppler_hz = 6000.0 * rng.uniform() - 3000.0;
    t.code_offset_ticks = offset > 0.0 ? 0.1 : -0.1;
    t.carrier_phase_cycles = rng.uniform();
    t.seed = rng.next();
    const unsigned epoch = 10 * unsigned(rng.below(1700));
    lnt::NcoStart staged = handoff(lnt::kModeJoint, t.doppler_hz, offset > 0.0 ? 40.0 : -40.0, epoch, 0);
    t.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(t, staged);
    staged.b1c_phase = uint32_t(int64_t(std::floor((t.carrier_phase_cycles + 0.25 - 1.0 / 64.0) * lnt::kAngleScale)));
    staged.b1i_phase =
        uint32_t(int64_t(std::floor((t.b1i_phase_cycles - 1.0 / 64.0 + offset) * lnt::kAngleScale)));
    start_channel(kChannel, staged, t);
    Channel &ch = channels[kChannel];
    int coherent_epoch = -1;
    bool fell_back = false;
    while (ch.run == 2 && ch.epochs < kEpochLimit && coherent_epoch < 0) {
      step_channel(kChannel);
      if (ch.last_request.state == lnt::kStateFallback) fell_back = true;
      if (ch.last_request.state == lnt::kStateCoherent) coherent_epoch = int(ch.epochs);
    }
    note("B1I replica %+.2f cycle off: PLL lock declared at epoch %d, COHERENT at epoch %d%s", offset,
         ch.lock_epoch, coherent_epoch, fell_back ? ", after a fallback" : "");
    check(coherent_epoch >= 0 && !fell_back,
          "mode 5 from a B1I replica %+.2f cycle off at %.0f dB-Hz: %s within %u epochs (state %s)", offset, kCn0,
          fell_back ? "fell back" : "no COHERENT", kEpochLimit, lnt::state_name(ch.last_request.state));
    command(kChannel, lnt::kCmdStop);
  }

  profiles = saved_profiles;
  bandwidths = saved_bandwidths;
  program_profiles();
  set_seq_settings(saved_seq.dwell_fll, saved_seq.dwell_pullin, saved_seq.pll_thr, saved_seq.sc_thr,
                   saved_seq.code_thr);
  set_dwells(saved_seq.dwell_pll, saved_seq.loss_count, saved_seq.dwell_sc, saved_seq.ambig_epochs,
             saved_seq.fallback_dwell);
  set_disc_settings(saved_disc.cn0_scale, saved_disc.shift);
}

void Bench::test_pull_in() {
  if (scenario == kScenarioTarget4) {
    pull_in_trials(lnt::kModeB1cPilot, kPullInTargetCn0, kTargetTrials);
    pull_in_trials(lnt::kModeJoint, kPullInTargetCn0, kTargetTrials);
  } else {
    pull_in_trials(lnt::kModeB1cPilot, scenario == kScenarioPullIn ? kPullInTargetCn0 : kPullInLoopCn0,
                   kPullInTrials);
  }
}

unsigned pull_in_trial_count() {
  unsigned trials = scenario == kScenarioTarget4 ? 2 * kTargetTrials : kPullInTrials;
  if (const char *text = std::getenv("LOOP_TRIALS")) trials = unsigned(std::atoi(text));
  return trials;
}

uint64_t watchdog_cycles() {
  if (scenario == kScenarioTarget3) {
    return kWatchdogBase + kWatchdogPerEpoch * (kRightChipEpochs + 9 * (kJitterEpochs + 1000));
  }
  // A row takes at most 2000 epochs to reach COHERENT, the settling and
  // measured epochs, and the records outside COHERENT that end it
  if (scenario == kScenarioLoopEnds) {
    uint64_t epochs = 0;
    for (const LoopEndsRow &row : kLoopEndsRows) {
      epochs += 2000 + loop_ends_settle(row) + kJitterEpochs + 20 * kLoopEndsLeaveLimit;
    }
    epochs += 2000 + kCoherentSettle + kJitterEpochs + 20 * kLoopEndsLeaveLimit;
    return kWatchdogBase + kWatchdogPerEpoch * epochs;
  }
  return kWatchdogBase + kWatchdogPerTrial * pull_in_trial_count();
}

// Each trial draws its truth from its own seed, and the signs of the handoff
// errors follow the trial number, so LOOP_TRIAL runs one trial again alone
void Bench::pull_in_trials(unsigned mode, double cn0, unsigned trials) {
  if (const char *text = std::getenv("LOOP_TRIALS")) trials = unsigned(std::atoi(text));
  const char *only = std::getenv("LOOP_TRIAL");
  const bool joint = mode == lnt::kModeJoint;
  const char *goal = joint ? "COHERENT" : "PLL lock declared";
  note("pull-in: %u trials in mode %u at %.0f dB-Hz from +-500 Hz and +-0.5 tick, success is %s within %u epochs",
       trials, mode, cn0, goal, kLockEpochLimit);
  const unsigned c = 0;
  configure(c, mode, 1, joint ? profile_word(4, 5, 7, 6) : profile_word(0, 1, 1, 2));
  Channel &ch = channels[c];
  ch.phases = Wipe{};
  channels_changed = true;
  unsigned hits = 0;
  unsigned model_hits = 0;
  std::vector<unsigned> epochs_to_goal;
  std::string misses;
  const uint64_t base_seed = rng.next();
  unsigned run = 0;
  for (unsigned trial = 0; trial < trials; ++trial) {
    if (only && trial != unsigned(std::atoi(only))) continue;
    ++run;
    const uint64_t seed = base_seed + 0x9E3779B97F4A7C15ull * (trial + 1);
    lnt::Rng draw(seed);
    lnt::SignalTruth t;
    t.cn0_dbhz = cn0;
    t.doppler_hz = 6000.0 * draw.uniform() - 3000.0;
    t.carrier_phase_cycles = draw.uniform();
    t.code_offset_ticks = (trial & 2) ? 0.5 : -0.5;
    t.seed = draw.next();
    const double error = (trial & 1) ? 500.0 : -500.0;
    const lnt::NcoStart staged =
        handoff(mode, t.doppler_hz, error, 10 * unsigned(draw.below(1700)), uint32_t(draw.next()));
    t.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(t, staged);
    start_channel(c, staged, t);
    int goal_epoch = -1;
    while (ch.run == 2 && ch.epochs < kLockEpochLimit && goal_epoch < 0) {
      step_channel(c);
      if (joint && ch.last_request.state == lnt::kStateCoherent) goal_epoch = int(ch.epochs);
      if (!joint && ch.lock_epoch >= 0) goal_epoch = ch.lock_epoch;
    }

    // The floating-point model on the same noise, with the sequencer reference
    lnt::ChannelSetup setup;
    setup.channel = c;
    setup.config = ch.config;
    setup.start = staged;
    setup.truth = t;
    setup.bandwidths = bandwidths;
    setup.profiles = profiles;
    setup.disc = disc_settings;
    setup.seq = seq_settings;
    setup.float_loop = true;
    lnt::ReferenceChannel model(setup);
    int model_epoch = -1;
    while (model.epochs() < kLockEpochLimit && model_epoch < 0 && model.step()) {
      if (joint && model.state() == lnt::kStateCoherent) model_epoch = int(model.epochs());
      if (!joint && model.lock_epoch() >= 0) model_epoch = model.lock_epoch();
    }

    const bool hit = goal_epoch >= 0 && unsigned(goal_epoch) <= kLockEpochLimit;
    if (hit) {
      ++hits;
      epochs_to_goal.push_back(unsigned(goal_epoch));
    }
    if (model_epoch >= 0) ++model_hits;
    if (hit) {
      note("trial %3u seed 0x%016llx: %+4.0f Hz %+4.1f tick, %s at epoch %d, floating-point model %d", trial,
           static_cast<unsigned long long>(seed), error, t.code_offset_ticks, goal, goal_epoch, model_epoch);
    } else {
      // Errors at the end: carrier frequency and phase, code and combined delay
      const double freq_error = ch.generator->truth().doppler_hz -
                                double(int32_t(joint || mode != lnt::kModeB1iLegacy ? ch.nco.b1c_word()
                                                                                      : ch.nco.b1i_word())) /
                                    lnt::kHzToWord;
      note("MISS trial %3u seed 0x%016llx: %+4.0f Hz %+4.1f tick, %u epochs, state %s, C/N0 %.1f dB-Hz, "
           "PLL metric %.2f, SC metric %.2f, frequency error %+.1f Hz, carrier %+.3f cycle, code %+.3f tick, "
           "combined delay %+.2f T_s (mode 5); floating-point model %s",
           trial, static_cast<unsigned long long>(seed), error, t.code_offset_ticks, ch.epochs,
           lnt::state_name(ch.run == 2 ? ch.last_request.state : seq_ref.state(c)), ch.last_disc.cn0 / 256.0,
           ch.last_disc.pll_metric / 32768.0, ch.last_disc.sc_metric / 32768.0, freq_error,
           ch.generator->carrier_error_cycles(ch.nco), ch.generator->code_error_ticks(ch.nco),
           ch.generator->combined_error(ch.nco), model_epoch >= 0 ? "hit" : "miss");
      misses += " " + std::to_string(trial);
    }
    command(c, lnt::kCmdStop);
  }
  std::sort(epochs_to_goal.begin(), epochs_to_goal.end());
  const unsigned median = epochs_to_goal.empty() ? 0 : epochs_to_goal[epochs_to_goal.size() / 2];
  const unsigned p95 = epochs_to_goal.empty() ? 0 : epochs_to_goal[(epochs_to_goal.size() * 95) / 100];
  const double rate = run ? double(hits) / run : 0.0;
  note("pull-in mode %u at %.0f dB-Hz: %u of %u trials reached %s within %u epochs (%.1f%%, target %.0f%%), "
       "median %u, 95th percentile %u epochs; floating-point model %u of %u; misses:%s",
       mode, cn0, hits, run, goal, kLockEpochLimit, 100.0 * rate, 100.0 * kLockRateRequired, median, p95,
       model_hits, run, misses.empty() ? " none" : misses.c_str());
  check_figure(run != 0 && rate >= kLockRateRequired,
               "mode %u: pull-in success %.1f%% at %.0f dB-Hz is below %.0f%%", mode, 100.0 * rate, cn0,
               100.0 * kLockRateRequired);
}

// Target 3 in mode 5: the design's loops and a floating-point twin on the same
// noise, the twin taking the design's sequencer decisions. The range error is
// the combined delay minus the true delay at each dump in COHERENT, and its
// RMS about zero counts the bias.
struct JitterResult {
  bool coherent = false;
  unsigned samples = 0;
  unsigned epochs = 0;
  unsigned right_chip = 0;
  double sum = 0.0;
  double sum_sq = 0.0;
  double twin_sum = 0.0;
  double twin_sum_sq = 0.0;
  // Code delay (ticks) and B1C carrier phase (cycles) against the truth
  double code_sum_sq = 0.0;
  double twin_code_sum_sq = 0.0;
  double carrier_sum_sq = 0.0;
  double twin_carrier_sum_sq = 0.0;
  unsigned left_coherent = 0;
  unsigned final_state = lnt::kStateIdle;
};

void Bench::range_run(double cn0, unsigned epochs_per_intg, unsigned measure_epochs, JitterResult &res,
                      unsigned leave_limit, unsigned lock_profile, unsigned settle, unsigned coherent_profile) {
  const unsigned c = 1;
  configure(c, lnt::kModeJoint, 1, profile_word(4, lock_profile, coherent_profile, 6));
  Channel &ch = channels[c];
  lnt::Rng draw(rng.next());
  // The channel pulls in at the chip row's C/N0, and the signal moves to the
  // row's C/N0 when COHERENT is reached, in the design's channel and the twin alike
  lnt::SignalTruth t;
  t.cn0_dbhz = kRightChipCn0;
  t.doppler_hz = 4000.0 * draw.uniform() - 2000.0;
  t.carrier_phase_cycles = draw.uniform();
  t.code_offset_ticks = 0.05;
  t.epoch_offset = 0;
  t.seed = draw.next();
  lnt::NcoStart staged = handoff(lnt::kModeJoint, t.doppler_hz, 5.0, 10 * unsigned(draw.below(1700)), 0);
  t.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(t, staged);
  // Both carriers in phase with the signal, and both secondary phases written
  // before the start, so that the pilot check confirms without a step
  staged.b1c_phase = uint32_t(int64_t(std::floor((t.carrier_phase_cycles + 0.25 - 1.0 / 64.0) * lnt::kAngleScale)));
  staged.b1i_phase = uint32_t(int64_t(std::floor((t.b1i_phase_cycles - 1.0 / 64.0) * lnt::kAngleScale)));
  ch.phases.nh_valid = true;
  ch.phases.nh_offset = 0;
  ch.phases.sec_valid = true;
  ch.phases.sec_offset = 0;
  channels_changed = true;
  start_channel(c, staged, t, true);

  unsigned coherent_epochs = 0;
  unsigned guard = 0;
  while (ch.run == 2 && coherent_epochs < settle + measure_epochs) {
    step_channel(c);
    guard += ch.last_request.epochs;
    if (ch.last_request.state != lnt::kStateCoherent) {
      if (res.coherent) ++res.left_coherent;
      if (leave_limit != 0 && res.left_coherent >= leave_limit) break;
      if (!res.coherent && guard > 2000) break;
      if (guard > 2000 + 4 * (settle + measure_epochs)) break;
      continue;
    }
    if (!res.coherent) {
      res.coherent = true;
      ch.config.epochs = epochs_per_intg;
      channels_changed = true;
      ch.generator->set_cn0(cn0);
      ch.twin_generator->set_cn0(cn0);
    }
    coherent_epochs += ch.last_request.epochs;
    if (coherent_epochs <= settle) continue;
    const double error = ch.generator->combined_error(ch.nco);
    const double twin = ch.twin_generator->combined_error(ch.twin_nco);
    ++res.samples;
    res.epochs += ch.last_request.epochs;
    res.sum += error;
    res.sum_sq += error * error;
    res.twin_sum += twin;
    res.twin_sum_sq += twin * twin;
    const double code = ch.generator->code_error_ticks(ch.nco);
    const double twin_code = ch.twin_generator->code_error_ticks(ch.twin_nco);
    const double carrier = ch.generator->carrier_error_cycles(ch.nco);
    const double twin_carrier = ch.twin_generator->carrier_error_cycles(ch.twin_nco);
    res.code_sum_sq += code * code;
    res.twin_code_sum_sq += twin_code * twin_code;
    res.carrier_sum_sq += carrier * carrier;
    res.twin_carrier_sum_sq += twin_carrier * twin_carrier;
    if (std::fabs(error) < 0.5) res.right_chip += ch.last_request.epochs;
  }
  res.final_state = ch.run == 2 ? ch.last_request.state : seq_ref.state(c);
  ch.twin_on = false;
  command(c, lnt::kCmdStop);
  ch.phases = Wipe{};
  ch.config.epochs = 1;
  channels_changed = true;
}

void Bench::test_range() {
  note("range jitter in COHERENT against the floating-point loops on the same noise, mode 5, pull-in at %.0f dB-Hz, "
       "%u epochs per row after %u epochs of COHERENT at the row's C/N0", kRightChipCn0, kJitterEpochs,
       kCoherentSettle);
  const double cn0s[] = {30.0, 40.0, 50.0};
  const unsigned lengths[] = {1, 5, 20};
  for (double cn0 : cn0s) {
    for (unsigned n : lengths) {
      JitterResult r;
      range_run(cn0, n, kJitterEpochs, r);
      if (!r.coherent || r.samples == 0) {
        check_figure(false, "range jitter at %.0f dB-Hz and %u ms: COHERENT not reached within 2000 epochs (state %s)",
                     cn0, n, lnt::state_name(r.final_state));
        continue;
      }
      const double rms = std::sqrt(r.sum_sq / r.samples);
      const double twin = std::sqrt(r.twin_sum_sq / r.samples);
      const double ratio = twin > 0.0 ? rms / twin : INFINITY;
      note("range %2.0f dB-Hz %2u ms: RMS %.4f T_s (%.3f m, bias %+.4f T_s), floating-point %.4f T_s (%.3f m, "
           "bias %+.4f T_s), ratio %.3f (limit %.2f), %u dumps over %u epochs%s",
           cn0, n, rms, rms * kMetresPerTs, r.sum / r.samples, twin, twin * kMetresPerTs, r.twin_sum / r.samples,
           ratio, kJitterRatioLimit, r.samples, r.epochs,
           r.left_coherent || r.epochs < kJitterEpochs ? ", left COHERENT during the measurement" : "");
      check_figure(ratio <= kJitterRatioLimit,
                   "range jitter at %.0f dB-Hz and %u ms is %.3f of the floating-point model's, limit %.2f", cn0, n,
                   ratio, kJitterRatioLimit);
      check_figure(r.left_coherent == 0 && r.epochs >= kJitterEpochs,
                   "range jitter at %.0f dB-Hz and %u ms: %u of %u epochs measured, %u records outside COHERENT "
                   "after it, final state %s", cn0, n, r.epochs, kJitterEpochs, r.left_coherent,
                   lnt::state_name(r.final_state));
    }
  }

  JitterResult chip;
  range_run(kRightChipCn0, 1, kRightChipEpochs, chip);
  if (!chip.coherent || chip.epochs == 0) {
    check_figure(false, "subcarrier chip at %.0f dB-Hz: COHERENT not reached within 2000 epochs (state %s)",
                 kRightChipCn0, lnt::state_name(chip.final_state));
    return;
  }
  const double rate = double(chip.right_chip) / chip.epochs;
  note("subcarrier chip at %.0f dB-Hz: right in %u of %u epochs (%.3f%%, target %.1f%%), RMS %.4f T_s",
       kRightChipCn0, chip.right_chip, chip.epochs, 100.0 * rate, 100.0 * kRightChipRequired,
       std::sqrt(chip.sum_sq / chip.samples));
  check_figure(chip.epochs >= kRightChipEpochs && rate >= kRightChipRequired,
               "right subcarrier chip in %.3f%% of %u epochs at %.0f dB-Hz, target %.1f%% of %u", 100.0 * rate,
               chip.epochs, kRightChipCn0, 100.0 * kRightChipRequired, kRightChipEpochs);
}

// Each row puts one loop at one end of its range in the COHERENT profile,
// beside the other loops of the target 3 coherent profile, and measures the
// channel as target 3 does. The jitter of the loop under test is the B1C
// carrier phase for the PLL and FLL rows and the code delay for the DLL rows.
// Its ratio to the floating-point twin's and the range jitter ratio must both
// be within 10%, with the channel in COHERENT throughout.
//
// The channel locks on a second-order PLL, so that the frequency-rate state
// is zero when COHERENT begins. With the third-order LOCK profile of target 3
// the 1 Hz PLL row lost lock within 300 epochs of COHERENT, in the design and
// the floating-point twin alike, on the rate noise that the 15 Hz loop had
// left in that state. The FLL rows run a second-order FLL, on e_fl at 1 ms
// and on e_f at 20 ms, where e_fl is not formed.
void Bench::test_loop_ends() {
  static const char *const kLoopNames[] = {"PLL", "DLL", "FLL"};
  const unsigned p = 7;
  const unsigned lock_p = 3;
  const lnt::LoopBandwidths base = bandwidths[p];
  const lnt::LoopBandwidths saved_lock = bandwidths[lock_p];
  const double gain = lnt::dll_gain_b1i(8);
  lnt::LoopBandwidths lock = bandwidths[5];
  lock.pll_second_order = true;
  bandwidths[lock_p] = lock;
  profiles[lock_p] = lnt::design_profile(lock, gain);
  program_profile(lock_p);
  note("loop bandwidths at the ends of their ranges in the COHERENT profile (PLL %.0f Hz third order, DLL %.0f Hz, "
       "subcarrier %.0f Hz, no FLL, but for the loop of the row), mode 5 at %.0f dB-Hz after a pull-in at %.0f dB-Hz "
       "and a lock on a %.0f Hz second-order PLL, %u epochs per row after at least %u epochs of COHERENT",
       base.pll_hz, base.dll_hz, base.sc_hz, kLoopEndsCn0, kRightChipCn0, lock.pll_hz, kJitterEpochs,
       kCoherentSettle);
  const char *only = std::getenv("LOOP_ENDS_ROW");
  if (only && unsigned(std::atoi(only)) == kWeakRow) return;
  unsigned missed_rows = 0;
  unsigned rows_run = 0;
  for (unsigned k = 0; k < std::size(kLoopEndsRows); ++k) {
    if (only && k != unsigned(std::atoi(only))) continue;
    ++rows_run;
    const LoopEndsRow &row = kLoopEndsRows[k];
    lnt::LoopBandwidths b = base;
    switch (row.loop) {
      case kEndsPll: b.pll_hz = row.hz; break;
      case kEndsDll: b.dll_hz = row.hz; break;
      case kEndsFll:
        b.fll_hz = row.hz;
        b.fll_second_order = true;
        b.fll_long = row.epochs == 1;
        break;
    }
    bandwidths[p] = b;
    profiles[p] = lnt::design_profile(b, gain);
    program_profile(p);

    JitterResult r;
    const unsigned settle = loop_ends_settle(row);
    range_run(kLoopEndsCn0, row.epochs, kJitterEpochs, r, kLoopEndsLeaveLimit, lock_p, settle);
    const char *name = kLoopNames[row.loop];
    if (!r.coherent || r.samples == 0) {
      ++missed_rows;
      const char *what =
          r.coherent ? "COHERENT left before the measurement" : "COHERENT not reached within 2000 epochs";
      note("MISS row %2u %s %5.2f Hz %2u ms: %s (state %s)", k, name, row.hz, row.epochs, what,
           lnt::state_name(r.final_state));
      check_figure(false, "loop ends %s %.2f Hz %u ms: %s (state %s)", name, row.hz, row.epochs, what,
                   lnt::state_name(r.final_state));
      continue;
    }
    const auto ratio = [](double design, double twin) { return twin > 0.0 ? design / twin : INFINITY; };
    const double n = r.samples;
    const double range = std::sqrt(r.sum_sq / n);
    const double twin_range = std::sqrt(r.twin_sum_sq / n);
    const double code = std::sqrt(r.code_sum_sq / n);
    const double twin_code = std::sqrt(r.twin_code_sum_sq / n);
    const double carrier = std::sqrt(r.carrier_sum_sq / n);
    const double twin_carrier = std::sqrt(r.twin_carrier_sum_sq / n);
    const double range_ratio = ratio(range, twin_range);
    const double own_ratio = row.loop == kEndsDll ? ratio(code, twin_code) : ratio(carrier, twin_carrier);
    const bool kept = r.left_coherent == 0 && r.epochs >= kJitterEpochs;
    const bool hit = kept && range_ratio <= kJitterRatioLimit && own_ratio <= kJitterRatioLimit;
    if (!hit) ++missed_rows;
    note("%srow %2u %s %5.2f Hz %2u ms: range RMS %.4f T_s, model %.4f, ratio %.3f; carrier RMS %.4f cycle, "
         "model %.4f, ratio %.3f; code RMS %.4f tick, model %.4f, ratio %.3f; loop under test %.3f (limit %.2f); "
         "right subcarrier chip in %.1f%% of the epochs; %u dumps over %u epochs after %u%s",
         hit ? "" : "MISS ", k, name, row.hz, row.epochs, range, twin_range, range_ratio, carrier, twin_carrier,
         ratio(carrier, twin_carrier), code, twin_code, ratio(code, twin_code), own_ratio, kJitterRatioLimit,
         r.epochs ? 100.0 * r.right_chip / r.epochs : 0.0, r.samples, r.epochs, settle,
         kept ? "" : ", left COHERENT");
    check_figure(kept,
                 "loop ends %s %.2f Hz %u ms: %u of %u epochs measured, %u records outside COHERENT after it, "
                 "final state %s", name, row.hz, row.epochs, r.epochs, kJitterEpochs, r.left_coherent,
                 lnt::state_name(r.final_state));
    check_figure(range_ratio <= kJitterRatioLimit,
                 "loop ends %s %.2f Hz %u ms: range jitter %.3f of the floating-point model's, limit %.2f", name,
                 row.hz, row.epochs, range_ratio, kJitterRatioLimit);
    check_figure(own_ratio <= kJitterRatioLimit,
                 "loop ends %s %.2f Hz %u ms: %s jitter %.3f of the floating-point model's, limit %.2f", name,
                 row.hz, row.epochs, row.loop == kEndsDll ? "code" : "carrier", own_ratio, kJitterRatioLimit);
  }
  note("loop ends: %u of %u rows missed", missed_rows, rows_run);
  check_figure(rows_run != 0, "loop ends: no row run (LOOP_ENDS_ROW=%s)", only ? only : "");
  bandwidths[p] = base;
  profiles[p] = lnt::design_profile(base, gain);
  program_profile(p);
  bandwidths[lock_p] = saved_lock;
  profiles[lock_p] = lnt::design_profile(saved_lock, lnt::dll_gain_pilot(4));
  program_profile(lock_p);
}

// Target 3 at 30 dB-Hz and 1 ms. On target 3's setting the 1 ms lock metrics
// there fall below their thresholds for runs of over SEQ_LOSS_COUNT (20)
// epochs, so the channel goes to REACQ about 100 epochs into the measurement,
// in the RTL and the floating-point model alike. The weak-signal setting
// smooths the metrics over 2^8 records instead (DISC_LOCK_FILTER.SHIFT 8),
// which keeps target 3's thresholds and loss count, and tracks on the
// floating-point model's weak-signal COHERENT loops: a 10 Hz second-order
// PLL, a 0.1 Hz DLL and a 2 Hz subcarrier branch.
//
// With the usual dwells COHERENT begins some 100 epochs after the pull-in,
// whose 2 Hz DLL leaves the DLL's rate state about 0.04 tick/s off. A 0.1 Hz
// DLL works that off over seconds, and even at 45 dB-Hz it left the right
// chip some 700 epochs into COHERENT. The channel therefore holds subcarrier
// lock for SEQ_DWELL_SC = 1,500 epochs on the LOCK profile's 1 Hz DLL, which
// settles the rate first (with 1,000 epochs 3 of 8 seeds still left the
// chip). The LOCK profile has a second-order PLL, so that no frequency-rate
// state is left for the second-order COHERENT PLL to add at every update.
void Bench::test_weak_signal() {
  const char *only = std::getenv("LOOP_ENDS_ROW");
  if (only && unsigned(std::atoi(only)) != kWeakRow) return;
  const unsigned lock_p = 3;
  const unsigned coherent_p = 7;
  const lnt::SeqSettings saved = seq_settings;
  const lnt::DiscSettings saved_disc = disc_settings;
  const lnt::LoopBandwidths saved_lock = bandwidths[lock_p];
  const lnt::LoopBandwidths saved_coherent = bandwidths[coherent_p];
  const double gain = lnt::dll_gain_b1i(8);
  lnt::LoopBandwidths lock = bandwidths[5];
  lock.pll_hz = kWeakLockPllHz;
  lock.pll_second_order = true;
  lock.dll_hz = kWeakLockDllHz;
  lock.sc_hz = kWeakScHz;
  lnt::LoopBandwidths coherent = saved_coherent;
  coherent.pll_hz = kWeakPllHz;
  coherent.pll_second_order = true;
  coherent.dll_hz = kWeakDllHz;
  coherent.sc_hz = kWeakScHz;
  note("weak-signal setting: target 3 at %.0f dB-Hz and 1 ms with DISC_LOCK_FILTER.SHIFT %u instead of %u and "
       "SEQ_DWELL_SC %u instead of %u; LOCK PLL %.0f Hz second order, DLL %.0f Hz, subcarrier %.0f Hz; COHERENT PLL "
       "%.0f Hz second order, DLL %.2f Hz, subcarrier %.0f Hz",
       kWeakCn0, kWeakShift, saved_disc.shift, kWeakDwellSc, saved.dwell_sc, lock.pll_hz, lock.dll_hz, lock.sc_hz,
       coherent.pll_hz, coherent.dll_hz, coherent.sc_hz);
  bandwidths[lock_p] = lock;
  profiles[lock_p] = lnt::design_profile(lock, gain);
  program_profile(lock_p);
  bandwidths[coherent_p] = coherent;
  profiles[coherent_p] = lnt::design_profile(coherent, gain);
  program_profile(coherent_p);
  set_disc_settings(saved_disc.cn0_scale, kWeakShift);
  set_dwells(saved.dwell_pll, saved.loss_count, kWeakDwellSc, saved.ambig_epochs, saved.fallback_dwell);
  JitterResult r;
  range_run(kWeakCn0, 1, kJitterEpochs, r, 0, lock_p, kCoherentSettle, coherent_p);
  set_dwells(saved.dwell_pll, saved.loss_count, saved.dwell_sc, saved.ambig_epochs, saved.fallback_dwell);
  set_disc_settings(saved_disc.cn0_scale, saved_disc.shift);
  bandwidths[lock_p] = saved_lock;
  profiles[lock_p] = lnt::design_profile(saved_lock, lnt::dll_gain_pilot(4));
  program_profile(lock_p);
  bandwidths[coherent_p] = saved_coherent;
  profiles[coherent_p] = lnt::design_profile(saved_coherent, gain);
  program_profile(coherent_p);
  if (!r.coherent || r.samples == 0) {
    note("MISS row %2u weak signal %.0f dB-Hz 1 ms: COHERENT not held to the measurement (state %s)", kWeakRow,
         kWeakCn0, lnt::state_name(r.final_state));
    check_figure(false, "weak signal %.0f dB-Hz 1 ms: COHERENT not held to the measurement (state %s)", kWeakCn0,
                 lnt::state_name(r.final_state));
    return;
  }
  const double n = r.samples;
  const double rms = std::sqrt(r.sum_sq / n);
  const double twin = std::sqrt(r.twin_sum_sq / n);
  const double ratio = twin > 0.0 ? rms / twin : INFINITY;
  const double chip_rate = r.epochs ? double(r.right_chip) / r.epochs : 0.0;
  const bool kept = r.left_coherent == 0 && r.epochs >= kJitterEpochs;
  const bool hit = kept && ratio <= kJitterRatioLimit && chip_rate >= kRightChipRequired;
  note("%srow %2u weak signal %.0f dB-Hz 1 ms: range RMS %.4f T_s (%.3f m, bias %+.4f T_s), model %.4f T_s "
       "(%.3f m, bias %+.4f T_s), ratio %.3f (limit %.2f); code RMS %.4f tick, model %.4f; carrier RMS %.4f cycle, "
       "model %.4f; right subcarrier chip in %u of %u epochs (%.1f%%); %u dumps over %u epochs%s",
       hit ? "" : "MISS ", kWeakRow, kWeakCn0, rms, rms * kMetresPerTs, r.sum / n, twin, twin * kMetresPerTs,
       r.twin_sum / n, ratio, kJitterRatioLimit, std::sqrt(r.code_sum_sq / n), std::sqrt(r.twin_code_sum_sq / n),
       std::sqrt(r.carrier_sum_sq / n), std::sqrt(r.twin_carrier_sum_sq / n), r.right_chip, r.epochs,
       100.0 * chip_rate, r.samples, r.epochs, kept ? "" : ", left COHERENT");
  check_figure(kept,
               "weak signal %.0f dB-Hz 1 ms: %u of %u epochs measured, %u records outside COHERENT after it, final "
               "state %s", kWeakCn0, r.epochs, kJitterEpochs, r.left_coherent, lnt::state_name(r.final_state));
  check_figure(ratio <= kJitterRatioLimit,
               "weak signal %.0f dB-Hz 1 ms: range jitter %.3f of the floating-point model's, limit %.2f", kWeakCn0,
               ratio, kJitterRatioLimit);
  // The right chip at target 3's rate for 45 dB-Hz, over the row's epochs
  check_figure(chip_rate >= kRightChipRequired,
               "weak signal %.0f dB-Hz 1 ms: right subcarrier chip in %.2f%% of %u epochs, at least %.1f%% needed",
               kWeakCn0, 100.0 * chip_rate, r.epochs, 100.0 * kRightChipRequired);
}

// A mode 1 channel run from a handoff 485.6 Hz and 0.015 tick off, and the
// same handoff again, on the same noise, after the channel has locked and
// lost its signal. The second run must see exactly the loop requests, words
// and PLL lock of the first, so nothing of the earlier runs reaches it.
void Bench::test_reacquire() {
  note("mode 1: a handoff after a loss of lock against the same handoff as the channel's first run");
  const unsigned c = 5;
  const unsigned mode = lnt::kModeB1iLegacy;
  configure(c, mode, 1, profile_word(4, 5, 5, 6));
  Channel &ch = channels[c];
  ch.phases = Wipe{};
  channels_changed = true;
  lnt::SignalTruth t;
  t.cn0_dbhz = 60.0;
  t.doppler_hz = 3400.0 * rng.uniform() - 1700.0;
  t.carrier_phase_cycles = rng.uniform();
  t.code_offset_ticks = 0.015;
  t.seed = rng.next();
  const lnt::NcoStart staged = handoff(mode, t.doppler_hz, kReacqErrorHz, 0, 0);
  t.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(t, staged);

  struct Trace {
    std::vector<LoopRequest> requests;
    std::vector<uint32_t> words;
    int lock_epoch = -1;
  };
  // Each run starts with the phase registers cleared, as a handoff leaves them
  auto run = [&](Trace &trace) {
    ch.phases = Wipe{};
    channels_changed = true;
    start_channel(c, staged, t);
    while (ch.run == 2 && ch.epochs < kReacqEpochs && ch.lock_epoch < 0) {
      step_channel(c);
      trace.requests.push_back(ch.last_request);
      trace.words.push_back(ch.nco.b1i_word());
      trace.words.push_back(ch.nco.code_word());
    }
    trace.lock_epoch = ch.lock_epoch;
  };

  Trace first;
  run(first);
  check(first.lock_epoch >= 0, "channel %u: no PLL lock within %u epochs of a first handoff %.1f Hz off", c,
        kReacqEpochs, kReacqErrorHz);
  command(c, lnt::kCmdStop);

  // A run at the truth, locked, then a loss of the signal
  lnt::SignalTruth truth = t;
  truth.code_offset_ticks = 0.0;
  truth.seed = rng.next();
  const lnt::NcoStart exact = handoff(mode, t.doppler_hz, 0.0, 0, uint32_t(rng.next()));
  truth.b1i_phase_cycles = CorrelatorGenerator::tied_b1i_phase(truth, exact);
  start_channel(c, exact, truth);
  for (unsigned r = 0; r < 2 * kReacqEpochs && ch.run == 2 && ch.lock_epoch < 0; ++r) step_channel(c);
  check(ch.lock_epoch >= 0, "channel %u: no PLL lock from a start at the truth", c);
  for (unsigned r = 0; r < 20 && ch.run == 2; ++r) step_channel(c);
  ch.generator = std::make_unique<CorrelatorGenerator>([&] {
    lnt::SignalTruth weak = ch.generator->truth();
    weak.cn0_dbhz = 5.0;
    return weak;
  }());
  ch.generator->start(ch.nco, ch.config.spacing_b1i, ch.config.spacing_b1c);
  for (unsigned r = 0; r < 200 && ch.run == 2; ++r) step_channel(c);
  tick(kStopWindow);
  const uint32_t state = read(LNT_SEQ_CH_STATE(c));
  check(ch.run == 0 && (state & 0xFu) == lnt::kStateReacq, "channel %u: SEQ_CH_STATE 0x%05x, run %u after the "
        "loss, expected REACQ and stopped", c, state, ch.run);

  Trace second;
  run(second);
  command(c, lnt::kCmdStop);
  ch.phases = Wipe{};
  channels_changed = true;
  note("mode 1 handoff %.1f Hz off: PLL lock at epoch %d in the first run and %d after the loss, %zu and %zu "
       "records", kReacqErrorHz, first.lock_epoch, second.lock_epoch, first.requests.size(), second.requests.size());
  bool same = first.requests.size() == second.requests.size() && first.words == second.words;
  for (size_t k = 0; same && k < first.requests.size(); ++k) {
    const LoopRequest &x = first.requests[k];
    const LoopRequest &y = second.requests[k];
    same = x.epoch == y.epoch && x.state == y.state && x.commit == y.commit && x.freq_pull == y.freq_pull &&
           x.e_pll == y.e_pll && x.e_fll == y.e_fll && x.e_fll_long == y.e_fll_long && x.dll == y.dll;
    if (!same) {
      note("record %zu differs: epoch %u/%u state %s/%s e_pll %d/%d e_fll %d/%d dll %d/%d", k, x.epoch, y.epoch,
           lnt::state_name(x.state), lnt::state_name(y.state), x.e_pll, y.e_pll, x.e_fll, y.e_fll, x.dll, y.dll);
    }
  }
  check(same && first.lock_epoch == second.lock_epoch,
        "channel %u: the run after a loss of lock differs from the first run from the same handoff", c);
}

void Bench::scenario_run() {

  reset();
  seq_ref.reset();
  disc_ref.reset();
  design_profiles();
  if (scenario != kScenarioLoop) {
    program_profiles();
    if (scenario == kScenarioLoopEnds) {
      set_seq_settings(0, kDwellPullIn, 0x2000, 0x2000, 0x1400);
      test_loop_ends();
      test_weak_signal();
    } else if (scenario == kScenarioTarget3) {
      // Thresholds low enough for 30 dB-Hz, where the 1 ms metrics sit near 0.5
      set_seq_settings(0, kDwellPullIn, 0x2000, 0x2000, 0x1400);
      test_range();
      set_seq_settings(kDwellFll, kDwellPullIn, 0x4CCD, 0x4CCD, 0x1A00);
      test_b1i_loss();
    } else {
      set_seq_settings(kDwellFll, kDwellPullIn, 0x4CCD, 0x4CCD, 0x1A00);
      test_pull_in();
    }
    report_figures();
    return;
  }
  test_registers();
  program_profiles();
  set_seq_settings(kDwellFll, kDwellPullIn, 0x4CCD, 0x4CCD, 0x1A00);
  test_reacquire();
  test_discriminators();
  test_throughput();
  test_modes();
  test_b1i_loss();
  test_sequencer();
  test_subcarrier_edge();
  test_pull_in();
  report_figures();
  tick(16);
  check(stale_drops_seen == loop_ref.stale_drops(), "stale_drop_loop counted %llu, the reference %u",
        static_cast<unsigned long long>(stale_drops_seen), loop_ref.stale_drops());
}

const char *Bench::test_name() const {
  static const char *const kNames[] = {"loop_unit", "pullin_unit", "target3_unit", "target4_unit", "loopends_unit"};
  return kNames[scenario < std::size(kNames) ? scenario : 0];
}

unsigned Bench::finish_report() {
  if (errors == 0) {
    std::printf("PASS: test %s, %llu checks, %llu discriminator records, %llu loop requests, "
                "%llu commits\n",
                test_name(), static_cast<unsigned long long>(checks), static_cast<unsigned long long>(disc_records),
                static_cast<unsigned long long>(requests_checked),
                static_cast<unsigned long long>(commits_checked));
    return 0;
  }
  std::printf("FAIL: test %s, %llu error(s) in %llu checks\n", test_name(), static_cast<unsigned long long>(errors),
              static_cast<unsigned long long>(checks));
  return 1;
}

}  // namespace

extern "C" {

int lt_start(unsigned long long seed, svBit verbose, unsigned scenario_number) {
  scenario = scenario_number;
  bench = new Bench(seed);
  bench->verbose = verbose != 0;
  std::printf("[%s] seed %llu\n", bench->test_name(), seed);
  bench->task.start([] { bench->scenario_run(); });
  return int(watchdog_cycles());
}

int lt_cycle(svBit rst_n, svBit intg_ready, svBit loop_ack, unsigned stop, unsigned single_epoch,
             unsigned pilot_confirmed, unsigned stale_drop_loop, svBit chan_event, svBit req_ready,
             svBit rsp_valid, svBit rsp_error, unsigned rsp_rdata, svBit *next_rst_n,
             svBit *next_intg_valid, svBit *next_shadow_ready, svBit *next_start_valid,
             unsigned *next_start_channel, unsigned *next_start_gen, unsigned *next_start_mode,
             unsigned *next_start_tick, unsigned *next_start_b1c, unsigned *next_start_b1i,
             svBit *next_req_valid, svBit *next_req_write,
             unsigned *next_req_addr, unsigned *next_req_wdata, unsigned *next_req_wstrb,
             svBit *channels_changed) {
  Outputs &o = bench->out;
  o.rst_n = rst_n != 0;
  o.intg_ready = intg_ready != 0;
  o.loop_ack = loop_ack != 0;
  o.stop = stop;
  o.single_epoch = single_epoch;
  o.pilot_confirmed = pilot_confirmed;
  o.stale_drop_loop = stale_drop_loop;
  o.chan_event = chan_event != 0;
  o.req_ready = req_ready != 0;
  o.rsp_valid = rsp_valid != 0;
  o.rsp_error = rsp_error != 0;
  o.rsp_rdata = rsp_rdata;

  const int finished = bench->cycle();

  const Inputs &i = bench->in;
  *next_rst_n = i.rst_n;
  *next_intg_valid = i.intg_valid;
  *next_shadow_ready = i.shadow_ready;
  *next_start_valid = i.start_valid;
  *next_start_channel = i.start_channel;
  *next_start_gen = i.start_gen;
  *next_start_mode = i.start_mode;
  *next_start_tick = i.start_tick;
  *next_start_b1c = i.start_b1c;
  *next_start_b1i = i.start_b1i;
  *next_req_valid = i.req_valid;
  *next_req_write = i.req_write;
  *next_req_addr = i.req_addr;
  *next_req_wdata = i.req_wdata;
  *next_req_wstrb = i.req_wstrb;
  *channels_changed = bench->channels_changed;
  bench->channels_changed = false;
  return finished;
}

long long lt_intg_field(unsigned field) { return bench->intg_field(field); }

void lt_channel(unsigned channel, unsigned *run, svBit *start_late, unsigned *gen, unsigned *phases,
                unsigned *mode, unsigned *epochs, unsigned *spacing, unsigned *profiles) {
  const Channel &ch = bench->channels[channel % kChannels];
  *run = ch.run;
  *start_late = ch.start_late;
  *gen = ch.gen;
  *phases = unsigned(Bench::pack_wipe(ch.phases));
  *mode = ch.config.mode;
  *epochs = ch.config.epochs;
  *spacing = ch.config.spacing_b1i | (ch.config.spacing_b1c << 8);
  *profiles = ch.config.profile;
}

unsigned lt_globals(unsigned *nh_code) {
  *nh_code = bench->nh_code;
  return bench->ctrl;
}

void lt_record_field(unsigned field, long long value) {
  if (field < kFieldCount) bench->record[field] = value;
}

void lt_disc_done() { bench->on_disc(); }

void lt_loop_req_done() { bench->on_loop_request(); }

void lt_shadow(unsigned channel, unsigned gen, unsigned field, unsigned data) {
  bench->on_shadow(channel, gen, field, data);
}

void lt_phase_write(unsigned channel, svBit nh, svBit phase_valid, unsigned offset) {
  Bench &b = *bench;
  b.phase_writes.push_back(PhaseWrite{b.now, channel, nh != 0, phase_valid != 0, offset});
  if (channel >= kChannels) {
    b.fail("phase write of channel %u", channel);
    return;
  }
  Channel &ch = b.channels[channel];
  if (nh) {
    b.check(offset < 20, "DUMP_NH_PHASE write of channel %u with offset %u", channel, offset);
    ch.phases.nh_valid = phase_valid != 0;
    ch.phases.nh_offset = offset & 0x1Fu;
  } else {
    b.check(offset < 1800, "DUMP_SEC_PHASE write of channel %u with offset %u", channel, offset);
    ch.phases.sec_valid = phase_valid != 0;
    ch.phases.sec_offset = offset & 0x7FFu;
  }
  b.channels_changed = true;
  if (b.verbose) {
    b.note("channel %u writes %s phase valid %d offset %u", channel, nh ? "NH" : "secondary", phase_valid,
           offset);
  }
}

unsigned lt_errors() { return unsigned(bench->errors); }

unsigned lt_finish() { return bench->finish_report(); }

}  // extern "C"
