// Unit bench of lnt_acq against the acquisition model and the synthesized truth
#include <ucontext.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "lnt_acq_model.h"
#include "lnt_regs.h"
#include "svdpi.h"

namespace {

using lnt::AcqGrid;
using lnt::AcqRequest;
using lnt::AcqResult;
using lnt::AcqSample;
using lnt::AcqSnapshot;
using lnt::Chips;

constexpr unsigned kChannels = 24;
constexpr unsigned kEntries = 64;
constexpr unsigned kRoundCycles = 10;
constexpr unsigned kModeLegacy = 1;
constexpr unsigned kModePilot = 3;
constexpr uint64_t kCaptureCycles = uint64_t(lnt::kAcqCaptureSamples) * kRoundCycles;
constexpr uint64_t kPassCycles = 32768;
constexpr uint32_t kPairStep = 30000;

// A search's capture starts with the first sample delivered after it begins.
// The begin itself is seen only through the event that allows it, so the
// bench accepts this many cycles of latency on either side.
constexpr uint64_t kBeginSlack = 40;

// Cycles from a register write's response until step_ok must follow it
constexpr uint64_t kStepOkLatency = 8;

// Cooperative scenario thread, resumed once per core cycle
class Task {
 public:
  void start(std::function<void()> body) {
    body_ = std::move(body);
    stack_.resize(1 << 22);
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

// DUT outputs seen at one edge
struct Inputs {
  bool rst_n = false;
  bool req_ready = false;
  bool rsp_valid = false;
  bool rsp_error = false;
  uint32_t rsp_rdata = 0;
  bool chip_req_valid = false;
  unsigned chip_req_entry = 0;
  uint32_t chip_req_chip = 0;
  uint32_t take = 0;
  bool res_valid = false;
  unsigned res_channel = 0;
  bool res_detected = false;
  uint32_t res_code_phase = 0;
  uint32_t res_doppler = 0;
  uint64_t res_index = 0;
  bool step_ok = false;
  unsigned acq_refused = 0;
  bool acq_done = false;
};

// Values driven for the next cycle
struct Outputs {
  bool rst_n = false;
  bool smp_valid = false;
  bool smp_ready = false;
  AcqSample sample;
  uint64_t smp_index = 0;
  bool req_valid = false;
  bool req_write = false;
  uint32_t req_addr = 0;
  uint32_t req_wdata = 0;
  uint32_t req_wstrb = 0;
  bool chip_req_ready = false;
  bool chip_rsp_valid = false;
  uint32_t chip_rsp_chips = 0;
  uint32_t cancel = 0;
};

struct Access {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint32_t strb = 0xF;
  bool done = false;
  bool error = false;
  uint32_t rdata = 0;
};

struct Channel {
  unsigned mode = 0;
  unsigned code_b1i = 0;
  unsigned code_pilot = 0;
  bool pending = false;
  bool from_loss = false;
  uint32_t d_last = 0;
};

struct SeqResult {
  unsigned channel = 0;
  bool detected = false;
  uint32_t code_phase = 0;
  uint32_t doppler = 0;
  uint64_t index = 0;
  uint64_t cycle = 0;
};

// A satellite of a scene, given by its parameters and codes
struct SceneSatellite {
  lnt::SatelliteParams params;
  lnt::CodeSet codes;
};

// Satellites of the signal from sample index origin on
struct Scene {
  std::vector<lnt::Satellite> satellites;
  uint64_t origin = 0;
};

struct Bench {
  lnt::Rng rng;
  bool verbose = false;
  uint64_t now = 0;
  uint64_t errors = 0;
  uint64_t checks = 0;
  Task task;
  Inputs in;
  Outputs out;

  // Sample stream, every delivered sample by index
  std::vector<AcqSample> stream;
  std::vector<uint64_t> stream_cycle;
  std::unique_ptr<lnt::Synthesizer> synth;
  std::shared_ptr<Scene> scene;
  double gain = 18.0;
  std::set<uint64_t> gaps;
  unsigned round_position = 0;

  // Levels
  bool acq_en = false;
  uint32_t f_tick = lnt::kLoopFTickReset;
  uint32_t f_sc = lnt::kLoopFScReset;
  std::array<Channel, kChannels> chan{};
  bool levels_changed = true;
  uint32_t cancel_next = 0;

  // Code table
  std::array<Chips, kEntries> codes{};
  std::array<uint32_t, kEntries> length{};
  std::array<std::vector<uint32_t>, kEntries> words{};

  // Register port
  Access *access = nullptr;
  bool access_sent = false;
  bool access_taken = false;
  uint64_t last_write = 0;
  bool step_settled = true;
  uint64_t step_latency = 0;
  uint32_t reg_center = 0;
  uint32_t reg_code = 0;
  uint32_t reg_start = 0;
  uint32_t reg_step = 0;
  uint32_t reg_grid = lnt::kAcqGridReset;
  uint32_t reg_ratio = lnt::kAcqRatioReset;
  uint32_t reg_tag = 0;

  // Chip port
  unsigned chip_stall_percent = 30;
  std::deque<std::pair<uint64_t, uint32_t>> chip_due;
  uint64_t chip_reads = 0;

  // Observed outputs
  std::vector<uint64_t> done_cycles;
  std::deque<SeqResult> seq_results;
  std::vector<std::pair<unsigned, uint64_t>> takes;
  std::vector<AcqRequest> taken_requests;
  uint64_t refused = 0;
  int last_take = -1;

  // Measured replay cycles per bin and pass
  std::vector<double> pass_cycles_b1i;
  std::vector<double> pass_cycles_b1c;

  explicit Bench(uint64_t seed) : rng(seed) {}

  // Reporting
  void fail(const char *format, ...) {
    ++errors;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("lnt_acq_tb: cycle %llu: %s\n", static_cast<unsigned long long>(now), text);
  }

  void check(bool condition, const char *format, ...) {
    ++checks;
    if (condition) return;
    ++errors;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("lnt_acq_tb: cycle %llu: %s\n", static_cast<unsigned long long>(now), text);
  }

  void note(const char *format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("lnt_acq_tb: %s\n", text);
  }

  // Scenes
  std::shared_ptr<Scene> set_scene(const std::vector<SceneSatellite> &sats, uint64_t noise_seed) {
    synth = std::make_unique<lnt::Synthesizer>(noise_seed, 1.0);
    scene = std::make_shared<Scene>();
    for (const auto &s : sats) {
      synth->add(s.params, s.codes);
      scene->satellites.emplace_back(s.params, s.codes);
    }
    scene->origin = stream.size();
    return scene;
  }

  AcqSample next_sample() {
    AcqSample s = lnt::acq_sample_of(synth->next(), gain);
    s.gap = gaps.count(stream.size()) != 0;
    return s;
  }

  // Index of the first sample delivered at or after a cycle
  uint64_t first_sample_after(uint64_t cycle) const {
    auto it = std::lower_bound(stream_cycle.begin(), stream_cycle.end(), cycle);
    return uint64_t(it - stream_cycle.begin());
  }

  // Code table: bits past the end of a code are random, so a read beyond
  // the code shows up in the result
  void load_code(unsigned entry, const Chips &chips) {
    codes[entry] = chips;
    length[entry] = uint32_t(chips.size());
    words[entry] = lnt::pack_chips(chips);
    const uint32_t used = uint32_t(chips.size() % 32);
    if (used != 0) words[entry].back() |= uint32_t(rng.next()) & ~((1u << used) - 1);
    levels_changed = true;
  }

  uint64_t entry_mask(uint32_t chips) const {
    uint64_t mask = 0;
    for (unsigned e = 0; e < kEntries; ++e) {
      if (length[e] == chips) mask |= uint64_t(1) << e;
    }
    return mask;
  }

  // One clock edge: DUT outputs in, next inputs out
  int cycle() {
    ++now;
    const bool live = in.rst_n && out.rst_n;

    // Register port
    if (access && access_sent && !access_taken && in.req_ready && out.req_valid) access_taken = true;
    if (in.rsp_valid && live) {
      if (access && access_taken && !access->done) {
        access->done = true;
        access->error = in.rsp_error;
        access->rdata = in.rsp_rdata;
      } else {
        fail("register response with no access open");
      }
    }

    if (live) observe();

    // Scenario
    task.resume();

    // Drive the register access
    out.req_valid = false;
    if (access && !access_taken && out.rst_n) {
      out.req_valid = true;
      out.req_write = access->write;
      out.req_addr = access->addr;
      out.req_wdata = access->wdata;
      out.req_wstrb = access->strb;
      access_sent = true;
    }

    // Sample stream: the slot scheduler takes one sample per round
    out.smp_valid = out.rst_n;
    out.smp_ready = false;
    if (out.rst_n && in.rst_n) {
      if (++round_position == kRoundCycles) {
        round_position = 0;
        out.smp_ready = true;
        out.sample = next_sample();
        out.smp_index = stream.size();
        stream.push_back(out.sample);
        stream_cycle.push_back(now + 1);
      }
    }

    // Chip port: two cycles from request to word, ready stalls at random
    out.chip_rsp_valid = false;
    if (!chip_due.empty() && chip_due.front().first == now) {
      out.chip_rsp_valid = true;
      out.chip_rsp_chips = chip_due.front().second;
      chip_due.pop_front();
    }
    out.chip_req_ready = out.rst_n && rng.below(100) >= chip_stall_percent;

    out.cancel = cancel_next;
    cancel_next = 0;
    return task.done() ? 1 : 0;
  }

  void observe() {
    // Chip port requests
    if (in.chip_req_valid && out.chip_req_ready) {
      const unsigned e = in.chip_req_entry;
      const uint32_t chip = in.chip_req_chip;
      uint32_t word = 0;
      if (e >= kEntries || length[e] == 0 || chip >= length[e]) {
        fail("chip port read of entry %u chip %u outside its code of %u chips", e, chip, e < kEntries ? length[e] : 0);
      } else {
        word = words[e][chip >> 5];
      }
      chip_due.emplace_back(now + 1, word);
      ++chip_reads;
    }

    // Sequencer takes
    if (in.take != 0) {
      const uint32_t take = in.take;
      check((take & (take - 1)) == 0, "take 0x%06x has more than one channel", take);
      for (unsigned c = 0; c < kChannels; ++c) {
        if (!((take >> c) & 1)) continue;
        if (!chan[c].pending) {
          fail("take of channel %u, which has no pending request", c);
          continue;
        }
        // Round-robin: no pending channel lies between the last take and this one
        if (last_take >= 0) {
          for (unsigned k = 1; k < kChannels; ++k) {
            const unsigned d = (unsigned(last_take) + k) % kChannels;
            if (d == c) break;
            check(!chan[d].pending, "take of channel %u passes over pending channel %d after channel %d", c, d,
                  last_take);
          }
        }
        last_take = int(c);
        takes.emplace_back(c, now);
        taken_requests.push_back(sequencer_request(c));
        chan[c].pending = false;
        levels_changed = true;
      }
    }

    if (in.res_valid) {
      SeqResult r;
      r.channel = in.res_channel;
      r.detected = in.res_detected;
      r.code_phase = in.res_code_phase;
      r.doppler = in.res_doppler;
      r.index = in.res_index;
      r.cycle = now;
      seq_results.push_back(r);
      if (verbose) {
        note("sequencer result: channel %u detected %d h %u doppler %d S0 %llu", r.channel, r.detected, r.code_phase,
             int32_t(r.doppler), static_cast<unsigned long long>(r.index));
      }
    }
    if (in.acq_done) done_cycles.push_back(now);
    refused += in.acq_refused;

    // STEP_OK follows the registers within a few cycles of a write
    const bool want = lnt::acq_step_ok(reg_step & 0xFFFF, (reg_grid >> 8) & 3);
    if (access && access->write) {
      // the register shadow changes when the write's response arrives
    } else if (in.step_ok == want) {
      step_settled = true;
    } else if (step_settled || now > last_write + kStepOkLatency) {
      fail("step_ok reads %d with DOPP_STEP %u and COH %u, %llu cycles after the last write", in.step_ok,
           reg_step & 0xFFFF, (reg_grid >> 8) & 3, static_cast<unsigned long long>(now - last_write));
    } else {
      step_latency = std::max(step_latency, now - last_write);
    }
  }

  // The request a take builds from the channel and the registers
  AcqRequest sequencer_request(unsigned c) const {
    AcqRequest r;
    r.host = false;
    r.channel = c;
    const bool legacy = chan[c].mode == kModeLegacy;
    r.boc = !legacy;
    r.entry = legacy ? chan[c].code_b1i : chan[c].code_pilot;
    r.center = legacy ? 0u - f_sc : 0u;
    r.dopp_step = reg_step & 0xFFFF;
    r.bins = reg_grid & 0xFF;
    r.coh = (reg_grid >> 8) & 3;
    r.ratio = reg_ratio & 0xFFFF;
    r.dopp_start =
        lnt::acq_sequencer_start(chan[c].from_loss, chan[c].d_last, reg_start, r.dopp_step, r.bins);
    return r;
  }

  AcqRequest host_request() const {
    AcqRequest r;
    r.host = true;
    r.center = reg_center;
    r.entry = reg_code & 0x3F;
    r.boc = (reg_code >> 8) & 1;
    r.dopp_start = reg_start;
    r.dopp_step = reg_step & 0xFFFF;
    r.bins = reg_grid & 0xFF;
    r.coh = (reg_grid >> 8) & 3;
    r.ratio = reg_ratio & 0xFFFF;
    r.tag = reg_tag & 0xFF;
    return r;
  }

  // Scenario helpers
  void tick(uint64_t cycles = 1) {
    for (uint64_t k = 0; k < cycles; ++k) task.yield();
  }

  bool wait_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
    for (uint64_t k = 0; k < limit; ++k) {
      if (done()) return true;
      tick();
    }
    fail("no %s within %llu cycles", what, static_cast<unsigned long long>(limit));
    return false;
  }

  Access run(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
    Access a;
    a.write = write;
    a.addr = addr;
    a.wdata = data;
    a.strb = strb;
    access = &a;
    access_sent = false;
    access_taken = false;
    if (write) {
      last_write = now;
      step_settled = false;
    }
    for (int k = 0; k < 200 && !a.done; ++k) tick();
    access = nullptr;
    if (!a.done) fail("register access to 0x%05x got no response", addr);
    if (write) {
      last_write = now;
      step_settled = false;
    }
    return a;
  }

  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    const Access a = run(true, addr, data, strb);
    if (a.done && !a.error) {
      switch (addr) {
        case LNT_ACQ_CENTER: reg_center = data; break;
        case LNT_ACQ_CODE: reg_code = data & 0x13F; break;
        case LNT_ACQ_DOPP_START: reg_start = data; break;
        case LNT_ACQ_DOPP_STEP: reg_step = data & 0xFFFF; break;
        case LNT_ACQ_GRID: reg_grid = data & 0x3FF; break;
        case LNT_ACQ_RATIO: reg_ratio = data & 0xFFFF; break;
        case LNT_ACQ_TAG: reg_tag = data & 0xFF; break;
        default: break;
      }
    }
    return a.done && !a.error;
  }

  uint32_t read(uint32_t addr, bool *error = nullptr) {
    const Access a = run(false, addr, 0, 0xF);
    if (error) *error = a.error;
    return a.rdata;
  }

  void expect_write(uint32_t addr, uint32_t data, bool ok, const char *what, uint32_t strb = 0xF) {
    const bool done = write(addr, data, strb);
    check(done == ok, "%s: write 0x%08x to 0x%05x %s, expected %s", what, data, addr, done ? "accepted" : "refused",
          ok ? "OKAY" : "SLVERR");
  }

  void expect_read(uint32_t addr, uint32_t want, const char *what, bool error_expected = false) {
    bool error = false;
    const uint32_t value = read(addr, &error);
    check(error == error_expected && value == want, "%s: read 0x%05x gives 0x%08x%s, expected 0x%08x%s", what, addr,
          value, error ? " SLVERR" : "", want, error_expected ? " SLVERR" : "");
  }

  void program(const AcqRequest &r) {
    write(LNT_ACQ_CENTER, r.center);
    write(LNT_ACQ_CODE, r.entry | (r.boc ? LNT_ACQ_CODE_BOC : 0));
    write(LNT_ACQ_DOPP_START, r.dopp_start);
    write(LNT_ACQ_DOPP_STEP, r.dopp_step);
    write(LNT_ACQ_GRID, (r.bins & 0xFF) | ((r.coh & 3) << 8));
    write(LNT_ACQ_RATIO, r.ratio);
    write(LNT_ACQ_TAG, r.tag);
  }

  // Push a programmed request and check the outcome and ACQ_REFUSED
  bool push(const AcqRequest &r, bool ok, const char *what) {
    program(r);
    const uint64_t before = refused;
    const bool done = write(LNT_ACQ_PUSH, LNT_ACQ_PUSH_GO);
    tick(3);
    check(done == ok, "%s: push %s, expected %s", what, done ? "accepted" : "refused", ok ? "accepted" : "refused");
    check(refused - before == (ok ? 0u : 1u), "%s: ACQ_REFUSED counted %llu, expected %u", what,
          static_cast<unsigned long long>(refused - before), ok ? 0u : 1u);
    return done;
  }

  void expect_status(unsigned queued, bool busy, unsigned results, unsigned host, const char *what) {
    const uint32_t want = queued | (busy ? LNT_ACQ_STATUS_BUSY : 0) | (results << 4) | (host << 8);
    expect_read(LNT_ACQ_STATUS, want, what);
  }

  void set_acq_en(bool enable) {
    acq_en = enable;
    levels_changed = true;
    tick(2);
  }

  // Model
  AcqGrid grid_of(const AcqRequest &r) const {
    AcqGrid g;
    g.dopp_start = r.dopp_start;
    g.dopp_step = r.dopp_step;
    g.bins = r.bins;
    g.coh = r.coh;
    g.boc = r.boc;
    g.f_tick = f_tick;
    return g;
  }

  AcqResult model(const AcqRequest &r, uint64_t s0) const {
    const AcqSnapshot snap = lnt::acq_capture(stream, 0, s0, r.center);
    if (snap.re.empty() || snap.start != s0) return AcqResult{};
    return lnt::acq_search(snap, codes[r.entry], grid_of(r), r.ratio);
  }


  static double wrap_distance(double a, double b, double period) {
    const double d = std::fmod(std::fabs(a - b), period);
    return std::min(d, period - d);
  }

  // A result against truth: code phase within a tolerance plus half the code
  // drift over the snapshot, Doppler within a tolerance in carrier words
  void check_truth(const char *what, const Scene &sc, unsigned sat, bool boc, uint32_t h, uint32_t doppler,
                   uint64_t s0, double word_tolerance, double tick_tolerance) {
    const lnt::Satellite &satellite = sc.satellites[sat];
    const double hyps = 2.0 * lnt::acq_code_ticks(boc);
    const double truth_h = lnt::acq_true_hypothesis(satellite, s0 - sc.origin, boc);
    const double drift = std::fabs(lnt::acq_code_drift(satellite));
    const double truth_w = lnt::acq_true_doppler(satellite, !boc);
    const double error_ticks = wrap_distance(h, truth_h, hyps) / 2.0;
    const double error_w = std::fabs(double(int32_t(doppler)) - truth_w);
    check(error_ticks <= tick_tolerance + drift / 2.0,
          "%s: code phase h %u is %.3f tick from truth %.2f (tolerance %.3f)", what, h, error_ticks, truth_h,
          tick_tolerance + drift / 2.0);
    check(error_w <= word_tolerance, "%s: Doppler word %d is %.0f from truth %.0f (tolerance %.0f)", what,
          int32_t(doppler), error_w, truth_w, word_tolerance);
    note("%s: truth h %.2f, W %.0f; found h %u, W %d", what, truth_h, truth_w, h, int32_t(doppler));
  }

  // Head of the result FIFO against the model
  struct HostCheck {
    const char *name;
    AcqRequest request;
    uint64_t begin = 0;       // cycle from which the search could begin
    int64_t want_s0 = -1;     // exact S0 when known (gap restart)
    int truth = -1;           // satellite of the scene, or -1
    bool must_detect = false;
    bool must_miss = false;
    std::shared_ptr<Scene> scene;
  };

  AcqResult check_head(const HostCheck &c) {
    const uint32_t status = read(LNT_ACQ_RES_STATUS);
    const uint32_t peak = read(LNT_ACQ_RES_PEAK);
    const uint32_t second = read(LNT_ACQ_RES_SECOND);
    const uint32_t phase = read(LNT_ACQ_RES_CODE_PHASE);
    const uint32_t doppler = read(LNT_ACQ_RES_DOPPLER);
    const uint32_t lo = read(LNT_ACQ_RES_INDEX_LO);
    const uint32_t hi = read(LNT_ACQ_RES_INDEX_HI);
    const uint64_t s0 = (uint64_t(hi & 0xFFFF) << 32) | lo;

    if (c.want_s0 >= 0) {
      check(s0 == uint64_t(c.want_s0), "%s: S0 %llu, expected %lld", c.name, static_cast<unsigned long long>(s0),
            static_cast<long long>(c.want_s0));
    } else {
      const uint64_t earliest = first_sample_after(c.begin > kBeginSlack ? c.begin - kBeginSlack : 0);
      const uint64_t latest = first_sample_after(c.begin + kBeginSlack);
      check(s0 >= earliest && s0 <= latest, "%s: S0 %llu outside the samples %llu to %llu after the search could begin",
            c.name, static_cast<unsigned long long>(s0), static_cast<unsigned long long>(earliest),
            static_cast<unsigned long long>(latest));
    }

    const AcqResult m = model(c.request, s0);
    const uint32_t want_status = 1u | (m.detected ? 2u : 0u) | (c.request.tag << 8) | ((m.bin & 0xFF) << 16);
    const bool same = status == want_status && peak == m.peak && second == m.second && phase == m.code_phase &&
                      doppler == m.doppler;
    check(same,
          "%s: result against the model at S0 %llu:\n"
          "    seen     status 0x%08x peak %u second %u h %u doppler %d\n"
          "    expected status 0x%08x peak %u second %u h %u doppler %d",
          c.name, static_cast<unsigned long long>(s0), status, peak, second, phase, int32_t(doppler), want_status,
          m.peak, m.second, m.code_phase, int32_t(m.doppler));
    note("%s: S0 %llu, detected %d, peak %u, second %u, h %u, bin %u", c.name, static_cast<unsigned long long>(s0),
         m.detected, m.peak, m.second, m.code_phase, m.bin);
    if (c.must_detect) check(m.detected && (status & 2), "%s: the signal is not detected", c.name);
    if (c.must_miss) check(!m.detected && !(status & 2), "%s: an absent code is detected", c.name);
    if (c.truth >= 0 && m.detected) {
      check_truth(c.name, *c.scene, unsigned(c.truth), c.request.boc, phase, doppler, s0, 0.75 * c.request.dopp_step,
                  0.5);
    }
    AcqResult seen = m;
    seen.index = s0;
    return seen;
  }

  void pop_head(const char *what) { expect_write(LNT_ACQ_RES_POP, 1, true, what); }

  // Replay time of a host search, from its last captured sample to ACQ_DONE
  void measure(const AcqRequest &r, uint64_t s0, uint64_t done) {
    const uint64_t last = s0 + lnt::kAcqCaptureSamples - 1;
    if (last >= stream_cycle.size() || done < stream_cycle[last]) return;
    const double passes = r.boc ? 80.0 : 8.0;
    const double per_pass = double(done - stream_cycle[last]) / (r.bins * passes);
    (r.boc ? pass_cycles_b1c : pass_cycles_b1i).push_back(per_pass);
    note("replay of %u bin(s) x %.0f passes took %llu cycles, %.0f per bin and pass", r.bins, passes,
         static_cast<unsigned long long>(done - stream_cycle[last]), per_pass);
    check(per_pass <= 1.1 * kPassCycles, "a bin and pass took %.0f cycles, more than 10%% over %llu", per_pass,
          static_cast<unsigned long long>(kPassCycles));
  }

  // Scenario
  void body();
  void test_registers();
  void test_queue();
  void test_host_searches();
  void check_pair(const HostCheck &c, const AcqResult &r);
  bool check_sequencer(const char *name, const AcqRequest &request, uint64_t begin, const SeqResult &r);
  void test_sequencer();
  void test_cancel();
  unsigned finish_report();

  // Satellites of the bench
  std::vector<SceneSatellite> main_scene;
  std::vector<SceneSatellite> pair_scene;
  std::array<HostCheck, 4> host_checks{};
};

Bench *bench = nullptr;

SceneSatellite satellite(uint64_t code_seed, double cn0, double doppler, double start_tick) {
  SceneSatellite s;
  s.codes = lnt::make_codes(code_seed);
  s.params.cn0_dbhz = cn0;
  s.params.doppler_hz = doppler;
  s.params.start_tick = start_tick;
  return s;
}

// Start tick that puts the best hypothesis midway between two at S0, the
// first sample of the scene plus latency
double midway_start(double doppler, double target_hyp, uint64_t latency) {
  const double n = double(latency + 2);
  const double drift = doppler / lnt::kFB1 * lnt::kTickRate * double(lnt::kAcqCaptureSamples) / lnt::kSampleRate;
  const double moved = n * (1023.0 / 20000.0) + doppler * n / lnt::kSampleRate / 770.0;
  return target_hyp / 2.0 - moved - drift / 2.0;
}

// DOPP_START that puts a carrier word midway between bins b and b + 1
uint32_t midway_bins(double truth_w, uint32_t step, unsigned b) {
  return uint32_t(int32_t(std::floor(truth_w - (b + 0.5) * step + 0.5)));
}

void Bench::test_registers() {
  note("registers: reset values, access types and refusals");
  expect_read(LNT_ACQ_CENTER, 0, "ACQ_CENTER reset");
  expect_read(LNT_ACQ_CODE, 0, "ACQ_CODE reset");
  expect_read(LNT_ACQ_DOPP_START, 0, "ACQ_DOPP_START reset");
  expect_read(LNT_ACQ_DOPP_STEP, 0, "ACQ_DOPP_STEP reset");
  expect_read(LNT_ACQ_GRID, 1, "ACQ_GRID reset");
  expect_read(LNT_ACQ_RATIO, 0x180, "ACQ_RATIO reset");
  expect_read(LNT_ACQ_TAG, 0, "ACQ_TAG reset");
  expect_read(LNT_ACQ_PUSH, 0, "ACQ_PUSH reads 0");
  expect_read(LNT_ACQ_STATUS, 0, "ACQ_STATUS reset");
  for (uint32_t a = LNT_ACQ_RES_STATUS; a <= LNT_ACQ_RES_INDEX_HI; a += 4) expect_read(a, 0, "result register, FIFO empty");
  expect_read(LNT_ACQ_RES_POP, 0, "ACQ_RES_POP reads 0");

  // Read and write with undefined bits ignored
  struct Rw {
    uint32_t addr;
    uint32_t mask;
  };
  const Rw rw[] = {{LNT_ACQ_CENTER, 0xFFFFFFFFu}, {LNT_ACQ_CODE, 0x13Fu},  {LNT_ACQ_DOPP_START, 0xFFFFFFFFu},
                   {LNT_ACQ_DOPP_STEP, 0xFFFFu},  {LNT_ACQ_GRID, 0x3FFu},  {LNT_ACQ_RATIO, 0xFFFFu},
                   {LNT_ACQ_TAG, 0xFFu}};
  for (const auto &r : rw) {
    for (int k = 0; k < 3; ++k) {
      uint32_t value = uint32_t(rng.next());
      if (r.addr == LNT_ACQ_GRID && (value & 0xFF) == 0) value |= 1;
      expect_write(r.addr, value, true, "RW register");
      expect_read(r.addr, value & r.mask, "RW register read back");
    }
  }

  // Refusals
  expect_write(LNT_ACQ_GRID, 0x205, true, "ACQ_GRID BINS 5 COH 2");
  expect_write(LNT_ACQ_GRID, 0x100, false, "ACQ_GRID with BINS 0");
  expect_read(LNT_ACQ_GRID, 0x205, "a refused ACQ_GRID keeps every field");
  expect_write(LNT_ACQ_STATUS, 0, false, "write to RO ACQ_STATUS");
  for (uint32_t a = LNT_ACQ_RES_STATUS; a <= LNT_ACQ_RES_INDEX_HI; a += 4) expect_write(a, 0, false, "write to RO result");
  const uint32_t unmapped[] = {LNT_ACQ_BASE + 0x024, LNT_ACQ_BASE + 0x03C, LNT_ACQ_BASE + 0x060, LNT_ACQ_BASE + 0xFFC};
  for (uint32_t a : unmapped) {
    expect_write(a, 1, false, "write to an unmapped address");
    expect_read(a, 0, "read of an unmapped address", true);
  }
  expect_write(LNT_ACQ_TAG + 1, 0x55, false, "unaligned write");
  expect_read(LNT_ACQ_TAG + 2, 0, "unaligned read", true);
  expect_write(LNT_ACQ_TAG, 0x55, false, "partial strobes", 0x1);
  expect_read(LNT_ACQ_TAG, reg_tag, "a refused write leaves ACQ_TAG");
  expect_write(LNT_ACQ_RES_POP, 1, false, "ACQ_RES_POP with the FIFO empty");
  expect_write(LNT_ACQ_RES_POP, 0, true, "ACQ_RES_POP with bit 0 clear");
  expect_write(LNT_ACQ_PUSH, 0, true, "ACQ_PUSH with bit 0 clear");
  tick(4);
  expect_status(0, false, 0, 0, "ACQ_PUSH with bit 0 clear queues nothing");
  check(refused == 0, "ACQ_REFUSED counted %llu for register refusals", static_cast<unsigned long long>(refused));

  // STEP_OK at the limits of each coherent block (checked every cycle)
  const uint32_t limits[] = {53687, 26843, 17895, 13421};
  for (unsigned coh = 0; coh < 4; ++coh) {
    write(LNT_ACQ_GRID, 1 | (coh << 8));
    write(LNT_ACQ_DOPP_STEP, limits[coh]);
    tick(2 * kStepOkLatency);
    write(LNT_ACQ_DOPP_STEP, limits[coh] + 1);
    tick(2 * kStepOkLatency);
  }
}

// With ACQ_EN clear nothing runs, so the queue counts are exact
void Bench::test_queue() {
  note("queue: refusals, round-robin takes, queue full, cancel, host limit");
  const Scene &main = *scene;

  // Requests of the host searches that run next
  AcqRequest r4;
  r4.center = 0;
  r4.entry = 35;
  r4.boc = true;
  r4.coh = 3;
  r4.dopp_step = 13421;
  r4.bins = 1;
  r4.dopp_start = midway_bins(lnt::acq_true_doppler(main.satellites[2], false), r4.dopp_step, 0);
  r4.tag = 0x44;
  AcqRequest r1;
  r1.center = 0u - f_sc;
  r1.entry = 1;
  r1.dopp_step = 50000;
  r1.bins = 2;
  r1.coh = 0;
  r1.dopp_start = midway_bins(lnt::acq_true_doppler(main.satellites[0], true), r1.dopp_step, 0);
  r1.tag = 0x11;
  AcqRequest r2 = r1;
  r2.entry = 4;
  r2.bins = 1;
  r2.dopp_step = 40000;
  r2.dopp_start = uint32_t(int32_t(std::floor(lnt::acq_true_doppler(main.satellites[3], true) + 0.5)));
  r2.tag = 0x22;
  AcqRequest pair = r1;
  pair.entry = 10;
  pair.dopp_step = kPairStep;
  pair.bins = 2;
  pair.dopp_start = uint32_t(int32_t(std::floor(lnt::acq_true_doppler(lnt::Satellite(pair_scene[0].params,
                                                                                      pair_scene[0].codes), true) +
                                                0.5)));
  pair.tag = 0x66;

  // Refused pushes
  AcqRequest bad = r1;
  bad.dopp_step = 53688;
  push(bad, false, "DOPP_STEP one over the 1 ms limit");
  bad = r4;
  bad.dopp_step = 13422;
  push(bad, false, "DOPP_STEP one over the 4 ms limit");
  bad = r1;
  bad.boc = true;
  push(bad, false, "BOC with a 2,046-chip entry");
  bad = r4;
  bad.boc = false;
  push(bad, false, "no BOC with a 10,230-chip entry");
  bad = r1;
  bad.entry = 0;
  push(bad, false, "an unused entry");
  expect_status(0, false, 0, 0, "refused pushes queue nothing");

  // Three sequencer requests enter one per cycle in round-robin order
  write(LNT_ACQ_GRID, 1);
  write(LNT_ACQ_DOPP_STEP, 1000);
  for (unsigned c : {5u, 9u, 2u}) {
    chan[c].mode = kModeLegacy;
    chan[c].code_b1i = 1;
    chan[c].pending = true;
  }
  levels_changed = true;
  const size_t takes_before = takes.size();
  wait_until([&] { return takes.size() == takes_before + 3; }, 100, "three takes");
  if (takes.size() == takes_before + 3) {
    check(takes[takes_before + 1].second > takes[takes_before].second &&
              takes[takes_before + 2].second > takes[takes_before + 1].second,
          "pending channels enter one per cycle");
  }
  expect_status(3, false, 0, 0, "three sequencer requests queued");

  push(r4, true, "R4 at the 4 ms step limit fills the queue");
  expect_status(4, false, 0, 1, "queue full with one host request");
  chan[20].mode = kModePilot;
  chan[20].code_pilot = 35;
  chan[20].pending = true;
  levels_changed = true;
  tick(40);
  check(chan[20].pending, "a pending channel is taken while the queue is full");
  push(r1, false, "a push to a full queue");

  // Cancel one queued request: the pending channel takes its place
  cancel_next = 1u << 9;
  wait_until([&] { return !chan[20].pending; }, 40, "take after a cancel");
  expect_status(4, false, 0, 1, "cancel and take");
  cancel_next = (1u << 5) | (1u << 2) | (1u << 20);
  tick(4);
  expect_status(1, false, 0, 1, "three queued channels cancelled");

  push(r1, true, "R1");
  push(r2, true, "R2");
  push(pair, true, "peak pair");
  expect_status(4, false, 0, 4, "four host requests queued");
  push(r1, false, "a fifth host request");

  host_checks[0] = HostCheck{"R4 B1C 45 dB-Hz at -12.4 kHz", r4, 0, -1, 2, true, false, nullptr};
  host_checks[1] = HostCheck{"R1 B1I 45 dB-Hz at +37.25 kHz", r1, 0, -1, 0, true, false, nullptr};
  host_checks[2] = HostCheck{"R2 B1I 35 dB-Hz at -3.1 kHz", r2, 0, -1, 3, false, false, nullptr};
  host_checks[3] = HostCheck{"peak pair", pair, 0, -1, 0, true, false, nullptr};
}

void Bench::test_host_searches() {
  note("host searches: four requests back to back, a gap restart, then the host limit");
  const size_t done_before = done_cycles.size();
  const size_t seq_before = seq_results.size();

  // The B1C search runs first, from a scene that starts with its capture
  const auto main = set_scene(main_scene, 5);
  set_acq_en(true);
  host_checks[0].begin = now;
  for (unsigned k = 0; k < 3; ++k) host_checks[k].scene = main;
  tick(100);
  expect_status(3, true, 0, 4, "first search running");

  const uint64_t limit = 2 * kCaptureCycles + 80 * kPassCycles * 2;
  for (unsigned k = 1; k < 4; ++k) {
    if (!wait_until([&] { return done_cycles.size() >= done_before + k; }, limit, "ACQ_DONE of a host search")) return;
    host_checks[k].begin = now;
    if (k == 1) {
      // ACQ_EN cleared: R1 runs to its end and R2 waits for the enable
      tick(1000);
      set_acq_en(false);
      if (!wait_until([&] { return done_cycles.size() >= done_before + 2; }, limit, "ACQ_DONE of R1")) return;
      tick(2000);
      expect_status(2, false, 2, 4, "ACQ_EN clear holds the queue");
      set_acq_en(true);
      host_checks[2].begin = now;
      ++k;
    }
    if (k == 2) {
      // R2 captures the main scene, then the pair scene follows during its replay
      tick(kCaptureCycles + 2000);
      host_checks[3].scene = set_scene(pair_scene, 77);
    }
  }

  // A gap 5,000 samples into the capture of the pair restarts it
  const uint64_t gap = stream.size() + 5000;
  gaps.insert(gap);
  host_checks[3].want_s0 = int64_t(gap + 1);
  wait_until([&] { return done_cycles.size() >= done_before + 4; }, limit, "ACQ_DONE of the peak pair");
  tick(10);
  check(seq_results.size() == seq_before, "a host search gave a sequencer result");
  expect_status(0, false, 4, 4, "four unread results");
  push(host_checks[0].request, false, "a push at the host limit with the queue empty");

  for (unsigned k = 0; k < 4; ++k) {
    const HostCheck &c = host_checks[k];
    const AcqResult r = check_head(c);
    if (done_before + k < done_cycles.size()) measure(c.request, r.index, done_cycles[done_before + k]);
    if (k == 3) check_pair(c, r);
    pop_head("pop");
    expect_status(0, false, 3 - k, 3 - k, "after a pop");
  }
  for (uint32_t a = LNT_ACQ_RES_STATUS; a <= LNT_ACQ_RES_INDEX_HI; a += 4) {
    expect_read(a, 0, "result register after the last pop");
  }
  expect_write(LNT_ACQ_RES_POP, 1, false, "a pop of the empty FIFO");
}

// The weaker copy lies within 3 hypotheses of the stronger in the next bin,
// so it shares its entry and never becomes the second peak
void Bench::check_pair(const HostCheck &c, const AcqResult &r) {
  const AcqSnapshot snap = lnt::acq_capture(stream, 0, r.index, c.request.center);
  if (snap.re.empty()) return;
  const lnt::AcqBinSums bin1 = lnt::acq_bin(snap, codes[c.request.entry], grid_of(c.request), 1);
  const double weak_h = lnt::acq_true_hypothesis(c.scene->satellites[1], r.index - c.scene->origin, false);
  const uint32_t h_weak = uint32_t(std::floor(weak_h + 0.5)) % 4092;
  const uint32_t v_weak = bin1.values[h_weak];
  note("peak pair: weaker copy at h %u in bin 1 reads %u, strong peak at h %u reads %u, second %u", h_weak, v_weak,
       r.code_phase, r.peak, r.second);
  check(wrap_distance(h_weak, r.code_phase, 4092) <= 3.0, "peak pair: the copies are not neighbours (h %u and %u)",
        h_weak, r.code_phase);
  check(r.second < v_weak, "peak pair: second peak %u is not below the weaker copy %u", r.second, v_weak);
}

// A sequencer result against the model. The first search's S0 is not
// reported, so every S0 its begin allows is tried, and one of them must give
// the result seen: its own fields when it does not detect, the
// confirmation's otherwise.
bool Bench::check_sequencer(const char *name, const AcqRequest &request, uint64_t begin, const SeqResult &r) {
  const uint64_t earliest = first_sample_after(begin > kBeginSlack ? begin - kBeginSlack : 0);
  const uint64_t latest = first_sample_after(begin + kBeginSlack);
  for (uint64_t s0 = earliest; s0 <= latest; ++s0) {
    const AcqResult first = model(request, s0);
    if (!first.detected) {
      if (!r.detected && r.index == s0 && r.code_phase == first.code_phase && r.doppler == first.doppler) {
        note("%s: first search at S0 %llu does not detect (peak %u, second %u)", name,
             static_cast<unsigned long long>(s0), first.peak, first.second);
        return true;
      }
      continue;
    }
    const AcqGrid grid = lnt::acq_confirm_grid(grid_of(request), first.code_phase, first.doppler, s0, r.index);
    const AcqSnapshot snap = lnt::acq_capture(stream, 0, r.index, request.center);
    if (snap.re.empty() || snap.start != r.index) continue;
    const AcqResult confirm = lnt::acq_search(snap, codes[request.entry], grid, request.ratio);
    if (r.detected == confirm.detected && r.code_phase == confirm.code_phase && r.doppler == confirm.doppler) {
      note("%s: first search at S0 %llu detects h %u bin %u, confirmation at S0 %llu gives h %u doppler %d "
           "(peak %u, second %u)",
           name, static_cast<unsigned long long>(s0), first.code_phase, first.bin,
           static_cast<unsigned long long>(r.index), confirm.code_phase, int32_t(confirm.doppler), confirm.peak,
           confirm.second);
      check(r.index >= s0 + lnt::kAcqCaptureSamples, "%s: the confirmation reuses samples of the first snapshot",
            name);
      return true;
    }
  }
  fail("%s: result (channel %u detected %d h %u doppler %d S0 %llu) matches no search with S0 from %llu to %llu",
       name, r.channel, r.detected, r.code_phase, int32_t(r.doppler), static_cast<unsigned long long>(r.index),
       static_cast<unsigned long long>(earliest), static_cast<unsigned long long>(latest));
  return false;
}

void Bench::test_sequencer() {
  note("sequencer: a request after a loss of lock, with its confirmation");
  const size_t done_before = done_cycles.size();
  const uint32_t step = 45000;
  const auto main = set_scene(main_scene, 6);
  const double truth_w = lnt::acq_true_doppler(main->satellites[1], true);
  write(LNT_ACQ_DOPP_STEP, step);
  write(LNT_ACQ_GRID, 2);
  write(LNT_ACQ_RATIO, 0x180);
  write(LNT_ACQ_DOPP_START, 0x12345);

  // B1I at -44.85 kHz, with the truth midway between the two bins from
  // d_last. The first search ends about 5.4 ms after S0, so the code has
  // moved some 800 ticks, well outside the confirmation pass unless it is
  // carried to the fresh snapshot.
  Channel &c6 = chan[6];
  c6.mode = kModeLegacy;
  c6.code_b1i = 2;
  c6.from_loss = true;
  c6.d_last = uint32_t(int32_t(std::floor(truth_w - 0.5 * step + 0.5)));
  c6.pending = true;
  levels_changed = true;
  const size_t seq_before = seq_results.size();
  wait_until([&] { return !chan[6].pending; }, 100, "take of channel 6");
  const uint64_t take6 = now;
  const AcqRequest request = taken_requests.back();
  const uint64_t limit = 2 * kCaptureCycles + (2 * 8 + 5) * kPassCycles * 2;
  wait_until([&] { return seq_results.size() > seq_before; }, limit, "result of channel 6");
  if (seq_results.size() > seq_before) {
    const SeqResult r = seq_results[seq_before];
    check(r.channel == 6, "sequencer result for channel %u, expected 6", r.channel);
    check_sequencer("channel 6", request, take6, r);
    check(r.detected, "channel 6: a 45 dB-Hz signal is not confirmed");
    // Pull-in is designed for a handoff within 0.3 tick and 250 Hz
    if (r.detected) {
      check_truth("channel 6 confirmation", *main, 1, false, r.code_phase, r.doppler, r.index, 250.0 * 107.3741824,
                  0.3);
    }
  }

  check(done_cycles.size() == done_before, "ACQ_DONE pulsed for a sequencer result");
  expect_status(0, false, 0, 0, "sequencer request leaves no host result");
}

void Bench::test_cancel() {
  note("cancel of a request in its capture and in its replay, then a failed request");
  const size_t seq_before = seq_results.size();
  write(LNT_ACQ_GRID, 1);
  for (unsigned c : {8u, 9u}) {
    chan[c].mode = kModePilot;
    chan[c].code_pilot = 35;
    chan[c].from_loss = false;
  }

  // Channel 8 is cancelled while it captures
  chan[8].pending = true;
  levels_changed = true;
  wait_until([&] { return !chan[8].pending; }, 100, "take of channel 8");
  tick(20000);
  expect_status(0, true, 0, 0, "channel 8 search running");
  cancel_next = 1u << 8;
  tick(2);
  wait_until([&] { return (read(LNT_ACQ_STATUS) & LNT_ACQ_STATUS_BUSY) == 0; }, 2000, "end of the cancelled capture");
  expect_status(0, false, 0, 0, "engine free after the cancel");

  // Channel 9 is cancelled in its third pass, with channel 7 queued behind.
  // Channel 7 searches a code that is not in the signal and must match the
  // model exactly, so nothing of the cancelled replay may remain.
  chan[9].pending = true;
  levels_changed = true;
  wait_until([&] { return !chan[9].pending; }, 100, "take of channel 9");
  tick(kCaptureCycles + 2 * kPassCycles + kPassCycles / 3);
  Channel &c7 = chan[7];
  c7.mode = kModeLegacy;
  c7.code_b1i = 5;
  c7.from_loss = false;
  c7.pending = true;
  levels_changed = true;
  wait_until([&] { return !chan[7].pending; }, 100, "take of channel 7");
  const AcqRequest absent = taken_requests.back();
  expect_status(1, true, 0, 0, "channel 9 replays with channel 7 queued");
  cancel_next = 1u << 9;
  tick(1);
  const uint64_t cancel_cycle = now;
  wait_until([&] { return seq_results.size() > seq_before; }, kCaptureCycles + 8 * kPassCycles * 2,
             "result of channel 7");
  if (seq_results.size() > seq_before) {
    const SeqResult r = seq_results[seq_before];
    check(r.channel == 7, "sequencer result for channel %u, expected 7 (a cancelled request gave a result)",
          r.channel);
    check_sequencer("channel 7", absent, cancel_cycle, r);
    check(!r.detected, "channel 7: an absent code is detected");
  }
  tick(1000);
  check(seq_results.size() == seq_before + 1, "sequencer results after the cancels: %zu, expected 1",
        seq_results.size() - seq_before);
  expect_status(0, false, 0, 0, "engine idle at the end");
}

void Bench::body() {
  // Codes: B1I in entries 1 to 5, pilots in 33 to 37, the pair's B1I in 10
  for (unsigned k = 0; k < 5; ++k) {
    const lnt::CodeSet set = lnt::make_codes(101 + k);
    load_code(1 + k, set.b1i);
    load_code(33 + k, set.b1c_pilot);
  }
  load_code(10, lnt::make_codes(110).b1i);

  // Main scene: three satellites at 45 dB-Hz and one at 35 dB-Hz. The
  // B1C satellite is midway between hypotheses for a search that begins with
  // the scene, and so is the B1I one at -44.85 kHz.
  main_scene = {satellite(101, 45.0, 37250.0, 811.3),
                satellite(102, 45.0, -44850.0, midway_start(-44850.0, 2601.5, 1)),
                satellite(103, 45.0, -12400.0, midway_start(-12400.0, 10001.5, 1)),
                satellite(104, 35.0, -3100.0, 1500.7)};

  // Two copies of one code, one tick and one bin apart, the weaker 3 dB down
  const double doppler = 2000.0;
  const double bin_hz = kPairStep / 107.3741824 / (1.0 - lnt::kFSc / lnt::kFB1);
  pair_scene = {satellite(110, 50.0, doppler, 600.2), satellite(110, 47.0, doppler + bin_hz, 601.2)};
  pair_scene[1].params.carrier_phase_cycles = 0.3;

  set_scene(main_scene, 5);
  out.rst_n = false;
  tick(8);
  out.rst_n = true;
  tick(4);

  test_registers();
  test_queue();
  test_host_searches();
  test_sequencer();
  test_cancel();

  tick(100);
  note("step_ok followed a register write after at most %llu cycles", static_cast<unsigned long long>(step_latency));
  check(seq_results.size() == 2, "sequencer results: %zu, expected 2", seq_results.size());
  check(chip_due.empty(), "chip port responses still due at the end");

  // Full-grid search time from the measured replay rate
  const auto mean = [](const std::vector<double> &v) {
    double sum = 0.0;
    for (double x : v) sum += x;
    return v.empty() ? 0.0 : sum / double(v.size());
  };
  const double b1i = mean(pass_cycles_b1i);
  const double b1c = mean(pass_cycles_b1c);
  if (b1i > 0.0 && b1c > 0.0) {
    const double capture = double(kCaptureCycles);
    note("full grid of 201 bins at 400 MHz, capture + bins x passes x cycles per pass:");
    note("  B1I: (%.0f + 201 x 8 x %.0f) cycles = %.3f s", capture, b1i, (capture + 201.0 * 8.0 * b1i) / 400e6);
    note("  B1C: (%.0f + 201 x 80 x %.0f) cycles = %.3f s", capture, b1c, (capture + 201.0 * 80.0 * b1c) / 400e6);
  } else {
    fail("no replay time was measured");
  }
}

unsigned Bench::finish_report() {
  if (errors == 0) {
    std::printf("PASS: test acq_unit, %llu checks, %llu cycles, %llu samples, %llu code reads\n",
                static_cast<unsigned long long>(checks), static_cast<unsigned long long>(now),
                static_cast<unsigned long long>(stream.size()), static_cast<unsigned long long>(chip_reads));
    return 0;
  }
  std::printf("FAIL: test acq_unit, %llu error(s) in %llu checks\n", static_cast<unsigned long long>(errors),
              static_cast<unsigned long long>(checks));
  return 1;
}

}  // namespace

extern "C" {

int la_start(unsigned long long seed, svBit verbose) {
  bench = new Bench(seed);
  bench->verbose = verbose != 0;
  bench->task.start([] { bench->body(); });
  // Watchdog in thousands of cycles
  return 40000;
}

int la_cycle(svBit rst_n, svBit req_ready, svBit rsp_valid, svBit rsp_error, unsigned rsp_rdata, svBit chip_req_valid,
             unsigned chip_req_entry, unsigned chip_req_chip, unsigned take, svBit res_valid, unsigned res_channel,
             svBit res_detected, unsigned res_code_phase, unsigned res_doppler, unsigned long long res_index,
             svBit step_ok, unsigned acq_refused, svBit acq_done, svBit *next_rst_n, svBit *next_smp_valid,
             svBit *next_smp_ready, unsigned *next_smp_i, unsigned *next_smp_q, unsigned long long *next_smp_index,
             svBit *next_smp_gap, svBit *next_req_valid, svBit *next_req_write, unsigned *next_req_addr,
             unsigned *next_req_wdata, unsigned *next_req_wstrb, svBit *next_chip_req_ready,
             svBit *next_chip_rsp_valid, unsigned *next_chip_rsp_chips, unsigned *next_cancel,
             svBit *levels_changed) {
  Inputs &in = bench->in;
  in.rst_n = rst_n;
  in.req_ready = req_ready;
  in.rsp_valid = rsp_valid;
  in.rsp_error = rsp_error;
  in.rsp_rdata = rsp_rdata;
  in.chip_req_valid = chip_req_valid;
  in.chip_req_entry = chip_req_entry;
  in.chip_req_chip = chip_req_chip;
  in.take = take;
  in.res_valid = res_valid;
  in.res_channel = res_channel;
  in.res_detected = res_detected;
  in.res_code_phase = res_code_phase;
  in.res_doppler = res_doppler;
  in.res_index = res_index;
  in.step_ok = step_ok;
  in.acq_refused = acq_refused;
  in.acq_done = acq_done;

  const int finished = bench->cycle();

  const Outputs &out = bench->out;
  *next_rst_n = out.rst_n;
  *next_smp_valid = out.smp_valid;
  *next_smp_ready = out.smp_ready;
  *next_smp_i = unsigned(uint8_t(out.sample.i));
  *next_smp_q = unsigned(uint8_t(out.sample.q));
  *next_smp_index = out.smp_index;
  *next_smp_gap = out.sample.gap;
  *next_req_valid = out.req_valid;
  *next_req_write = out.req_write;
  *next_req_addr = out.req_addr;
  *next_req_wdata = out.req_wdata;
  *next_req_wstrb = out.req_wstrb;
  *next_chip_req_ready = out.chip_req_ready;
  *next_chip_rsp_valid = out.chip_rsp_valid;
  *next_chip_rsp_chips = out.chip_rsp_chips;
  *next_cancel = out.cancel;
  *levels_changed = bench->levels_changed;
  return finished;
}

void la_levels(svBit *acq_en, unsigned *f_tick, unsigned *f_sc, unsigned long long *entry_b1i,
               unsigned long long *entry_b1c) {
  *acq_en = bench->acq_en;
  *f_tick = bench->f_tick;
  *f_sc = bench->f_sc;
  *entry_b1i = bench->entry_mask(lnt::kB1iChips);
  *entry_b1c = bench->entry_mask(lnt::kB1cChips);
}

void la_channel(unsigned channel, unsigned *mode, unsigned *code_b1i, unsigned *code_pilot, svBit *pending,
                svBit *from_loss, unsigned *d_last) {
  const Channel &c = bench->chan[channel % kChannels];
  *mode = c.mode;
  *code_b1i = c.code_b1i;
  *code_pilot = c.code_pilot;
  *pending = c.pending;
  *from_loss = c.from_loss;
  *d_last = c.d_last;
  if (channel == kChannels - 1) bench->levels_changed = false;
}

unsigned la_errors() { return unsigned(bench->errors); }

unsigned la_finish() { return bench->finish_report(); }

}  // extern "C"
