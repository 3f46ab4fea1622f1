// Unit bench of lnt_code_mem, with expected chips and words taken from the codes it wrote
#include <ucontext.h>

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "lnt_regs.h"
#include "svdpi.h"

namespace {

constexpr int kChannels = 24;
constexpr int kEngines = 3;
constexpr int kSlots = 8;
constexpr int kRoundCycles = 10;
constexpr int kCodeEntries = 64;
constexpr int kSecEntries = 64;
constexpr uint32_t kCodeWords = LNT_CODE_RAM_WORDS;
constexpr uint32_t kSecWords = LNT_SEC_RAM_WORDS;
constexpr uint32_t kB1iChips = LNT_CODE_ENTRY_LEN_B1I;
constexpr uint32_t kB1cChips = LNT_CODE_ENTRY_LEN_B1C;
constexpr uint32_t kSecChips = LNT_SEC_ENTRY_LEN_PILOT;
constexpr uint32_t kTicksB1i = 2046;
constexpr uint32_t kTicksB1c = 20460;

// Code word of the nominal tick rate, 2.046 MHz at 40 Msps
constexpr uint32_t kNominalWord = 219687577u;

// Host access results and latency limits
constexpr int kAccessTimeout = 2000;
constexpr int kStartTimeout = 4000;

// A jump leaves the buffers behind; the refills must catch up within this many
// samples, or within the longer window when every channel jumps at once
constexpr int kJumpWindow = 12;
constexpr int kMassJumpWindow = 24;

// Longest host SRAM access the bench accepts, in core cycles
constexpr uint64_t kHostRamLatencyMax = 40;

// Slot record flag bits, as the SystemVerilog side packs them
constexpr int kFlagBits = 9;

enum Mode { kModeOff = 0, kModeLegacy = 1, kModeBpskLike = 2, kModePilot = 3, kModeDataPilot = 4,
            kModeJoint = 5 };

bool mode_has_b1c(int mode) { return mode >= kModeBpskLike && mode <= kModeJoint; }

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    state_ += 0x9E3779B97F4A7C15ull;
    uint64_t z = state_;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t n) { return uint32_t(next() % n); }
  bool chance(double p) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// Cooperative task: the scenario runs as a coroutine that gives the
// simulator back one clock edge at a time.
class Task {
 public:
  void start(std::function<void()> body) {
    body_ = std::move(body);
    stack_.resize(1 << 20);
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

// What the host window should hold, from the specification
struct Window {
  std::vector<uint32_t> code = std::vector<uint32_t>(kCodeWords, 0);
  std::vector<bool> code_known = std::vector<bool>(kCodeWords, false);
  std::vector<uint32_t> sec = std::vector<uint32_t>(kSecWords, 0);
  std::vector<bool> sec_known = std::vector<bool>(kSecWords, false);
  std::array<uint32_t, kCodeEntries> base{};
  std::array<uint32_t, kCodeEntries> len{};
  std::array<uint32_t, kSecEntries> sec_base{};
  std::array<uint32_t, kSecEntries> sec_len{};

  void reset_tables() {
    base.fill(0);
    len.fill(0);
    sec_base.fill(0);
    sec_len.fill(0);
  }

  uint32_t code_word(uint32_t base_word, uint32_t offset) const {
    return code[(base_word + offset) % kCodeWords];
  }
  int chip(uint32_t base_word, uint32_t a) const {
    return int((code_word(base_word, a >> 5) >> (a & 31)) & 1);
  }
  bool chip_known(uint32_t base_word, uint32_t a) const {
    return code_known[(base_word + (a >> 5)) % kCodeWords];
  }

  enum class Kind { kNone, kCodeBase, kCodeLen, kSecBase, kSecLen, kStatus, kCodeRam, kSecRam };

  struct Decoded {
    Kind kind = Kind::kNone;
    uint32_t index = 0;
  };

  static Decoded decode(uint32_t addr) {
    Decoded d;
    if (addr >= LNT_CODE_ENTRY_BASE(0) && addr < LNT_SEC_ENTRY_BASE(0)) {
      d.index = (addr - LNT_CODE_ENTRY_BASE(0)) / 8;
      d.kind = (addr & 4) ? Kind::kCodeLen : Kind::kCodeBase;
    } else if (addr >= LNT_SEC_ENTRY_BASE(0) && addr < LNT_SEC_ENTRY_BASE(kSecEntries)) {
      d.index = (addr - LNT_SEC_ENTRY_BASE(0)) / 8;
      d.kind = (addr & 4) ? Kind::kSecLen : Kind::kSecBase;
    } else if (addr == LNT_CODE_STATUS) {
      d.kind = Kind::kStatus;
    } else if (addr >= LNT_CODE_RAM(0) && addr < LNT_CODE_RAM(kCodeWords)) {
      d.kind = Kind::kCodeRam;
      d.index = (addr - LNT_CODE_RAM(0)) / 4;
    } else if (addr >= LNT_SEC_RAM(0) && addr < LNT_SEC_RAM(kSecWords)) {
      d.kind = Kind::kSecRam;
      d.index = (addr - LNT_SEC_RAM(0)) / 4;
    }
    return d;
  }

  struct Expect {
    bool error = false;
    bool data_known = true;
    uint32_t data = 0;
    bool status = false;
  };

  // Expected response of one access, applied to the model
  Expect access(bool write, uint32_t addr, uint32_t wdata, uint32_t strb) {
    Expect x;
    const Decoded d = decode(addr);
    if ((addr & 3) != 0 || (write && strb != 0xF) || d.kind == Kind::kNone ||
        (write && d.kind == Kind::kStatus)) {
      x.error = true;
      return x;
    }
    if (write) {
      switch (d.kind) {
        case Kind::kCodeBase:
          base[d.index] = wdata & LNT_CODE_ENTRY_BASE_MASK;
          break;
        case Kind::kCodeLen: {
          const uint32_t v = wdata & LNT_CODE_ENTRY_LEN_MASK;
          if (v != 0 && v != kB1iChips && v != kB1cChips) {
            x.error = true;
          } else {
            len[d.index] = v;
          }
          break;
        }
        case Kind::kSecBase:
          sec_base[d.index] = wdata & LNT_SEC_ENTRY_BASE_MASK;
          break;
        case Kind::kSecLen: {
          const uint32_t v = wdata & LNT_SEC_ENTRY_LEN_MASK;
          if (v != 0 && v != kSecChips) {
            x.error = true;
          } else {
            sec_len[d.index] = v;
          }
          break;
        }
        case Kind::kCodeRam:
          code[d.index] = wdata;
          code_known[d.index] = true;
          break;
        case Kind::kSecRam:
          sec[d.index] = wdata;
          sec_known[d.index] = true;
          break;
        default:
          break;
      }
      return x;
    }
    switch (d.kind) {
      case Kind::kCodeBase: x.data = base[d.index]; break;
      case Kind::kCodeLen: x.data = len[d.index]; break;
      case Kind::kSecBase: x.data = sec_base[d.index]; break;
      case Kind::kSecLen: x.data = sec_len[d.index]; break;
      case Kind::kStatus: x.status = true; break;
      case Kind::kCodeRam:
        x.data = code[d.index];
        x.data_known = code_known[d.index];
        break;
      case Kind::kSecRam:
        x.data = sec[d.index];
        x.data_known = sec_known[d.index];
        break;
      default: break;
    }
    return x;
  }
};

// One channel as the slot scheduler would run it
struct Channel {
  bool running = false;
  int gen = 0;
  int mode = kModeOff;
  uint32_t ticks = kTicksB1i;
  uint32_t t = 0;
  uint32_t f = 0;
  uint32_t word = kNominalWord;
  uint32_t spacing_b1i = 8;
  uint32_t spacing_b1c = 4;
  int entry_b1i = 0;
  int entry_pilot = 0;
  int entry_data = 0;
  int entry_sec = 0;

  // Taken from the code table at the start
  uint32_t base_b1i = 0;
  uint32_t base_pilot = 0;
  uint32_t base_data = 0;
  bool active_b1i = false;
  bool active_pilot = false;
  bool active_data = false;

  bool first_sample = false;
  std::array<int, 7> last{};
  int64_t jump_sample = -1;
  int jump_window = kJumpWindow;
  int jump_underruns = 0;
  bool watch_cross = false;
  uint64_t cross_callback = 0;
  uint32_t late_block = 0;
  int wraps = 0;
  bool wrap_wanted = false;
  uint64_t records = 0;
};

struct Positions {
  uint32_t b1i[3];
  uint32_t b1c[3];
};

// A slot record as the bench sends it and expects it back
struct Record {
  bool valid = false;
  int channel = 0;
  int gen = 0;
  int mode = 0;
  bool active = false;
  int flags = 0;
  int push_epoch = 0;
  int sample_i = 0;
  int sample_q = 0;
  int carriers = 0;
  Positions pos{};
  int chips_in = 0;
  // Expectation
  int64_t sample = 0;
  bool use_b1i = false;
  bool use_pilot = false;
  bool use_data = false;
  std::array<int, 7> chips{};
  bool underrun_allowed = false;
};

enum Replica { kB1iE, kB1iP, kB1iL, kPilotE, kPilotP, kPilotL, kDataP };

// chips_t bit positions, most significant field first
constexpr int kChipsB1iE = 10;
constexpr int kChipsB1iP = 9;
constexpr int kChipsB1iL = 8;
constexpr int kChipsPilotE = 7;
constexpr int kChipsPilotP = 6;
constexpr int kChipsPilotL = 5;
constexpr int kChipsDataP = 4;
constexpr int kChipsB1iActive = 3;
constexpr int kChipsPilotActive = 2;
constexpr int kChipsDataActive = 1;
constexpr int kChipsUnderrun = 0;
constexpr int kReplicaBit[7] = {kChipsB1iE, kChipsB1iP, kChipsB1iL, kChipsPilotE,
                                kChipsPilotP, kChipsPilotL, kChipsDataP};

struct Outputs {
  bool rst_n = false;
  bool req_ready = false;
  bool rsp_valid = false;
  bool rsp_error = false;
  uint32_t rsp_rdata = 0;
  bool code_ack = false;
  uint32_t ok[4] = {0, 0, 0, 0};
  bool acq_ready = false;
  bool acq_rsp_valid = false;
  uint32_t acq_rsp_chips = 0;
  bool sec_ready = false;
  bool sec_rsp_valid = false;
  uint32_t sec_rsp_chips = 0;
  int underrun_inc = 0;
};

struct Inputs {
  bool rst_n = false;
  bool req_valid = false;
  bool req_write = false;
  uint32_t req_addr = 0;
  uint32_t req_wdata = 0;
  uint32_t req_wstrb = 0;
  bool start_valid = false;
  int start_channel = 0;
  int start_gen = 0;
  int start_mode = 0;
  int start_tick = 0;
  bool acq_valid = false;
  int acq_entry = 0;
  int acq_chip = 0;
  bool sec_valid = false;
  int sec_entry = 0;
  int sec_chip = 0;
};

// Requests on a chip port (acquisition or secondary) and their expected words
struct ChipPort {
  const char *name = "";
  int load = 0;  // percent of cycles with a new request
  bool valid = false;
  int entry = 0;
  int chip = 0;
  struct Pending {
    uint64_t due;
    uint32_t word;
    bool known;
  };
  std::deque<Pending> pending;
  uint64_t requests = 0;
  uint64_t responses = 0;
  uint64_t waits = 0;
};

struct Bench;
Bench *bench = nullptr;

struct Bench {
  Rng rng;
  bool verbose = false;
  uint64_t now = 0;
  uint64_t errors = 0;
  uint64_t checks = 0;
  Task task;
  Window win;
  std::array<Channel, kChannels> chan{};
  Outputs out;
  Inputs in;

  // Outputs mean something once a reset edge has passed and the last edge was
  // out of reset; before that they hold the registers' start values
  bool reset_seen = false;
  bool outputs_live = false;

  // Slot stream
  bool stream_on = false;
  int round_cycle = 0;
  int round_gap = 0;
  int64_t sample = 0;
  std::array<std::array<Record, kSlots>, kEngines> round{};
  std::array<std::deque<Record>, kEngines> expected;
  std::array<Record, kEngines> next_record{};
  bool clear_expected = false;
  uint64_t underrun_records = 0;
  uint64_t underrun_events = 0;
  uint64_t checked_records = 0;
  uint64_t checked_chips = 0;

  // Configuration seen by the design
  std::array<std::array<int, 5>, kChannels> cfg{};
  bool cfg_changed = true;
  uint64_t cfg_stable_since = 0;

  // Host port
  struct Access {
    bool write = false;
    uint32_t addr = 0;
    uint32_t wdata = 0;
    uint32_t strb = 0xF;
    bool done = false;
    bool error = false;
    uint32_t rdata = 0;
    uint64_t latency = 0;
  };
  Access *access = nullptr;
  bool access_sent = false;
  bool access_taken = false;
  uint64_t access_start = 0;
  uint64_t host_accesses = 0;
  uint64_t host_ram_max_latency = 0;

  // Start port
  bool start_busy = false;
  bool start_acked = false;
  uint64_t start_since = 0;
  uint64_t starts = 0;
  uint64_t last_start_latency = 0;
  uint64_t abandoned_acks = 0;

  // Chip ports
  ChipPort acq;
  ChipPort sec;
  std::vector<int> acq_entries;
  std::vector<int> sec_entries;
  std::vector<uint32_t> code_words;
  std::vector<uint32_t> sec_words;
  uint32_t scratch_word = 0;

  explicit Bench(uint64_t seed) : rng(seed) {
    acq.name = "acquisition";
    sec.name = "secondary";
    for (auto &c : cfg) c = {0, 0, 0, 0, 0};
  }

  // Reporting
  void fail(const char *format, ...) {
    ++errors;
    va_list args;
    va_start(args, format);
    std::printf("[code_mem_unit] ERROR at cycle %llu: ", static_cast<unsigned long long>(now));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  void note(const char *format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("[code_mem_unit] ");
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  void check(bool condition, const char *what) {
    ++checks;
    if (!condition) fail("%s", what);
  }

  // Scenario helpers, called from the task
  void tick(int cycles = 1) {
    for (int i = 0; i < cycles; ++i) task.yield();
  }

  Access host(bool write, uint32_t addr, uint32_t wdata = 0, uint32_t strb = 0xF) {
    Access a;
    a.write = write;
    a.addr = addr;
    a.wdata = wdata;
    a.strb = strb;
    access = &a;
    access_sent = false;
    access_taken = false;
    access_start = now;
    while (!a.done) {
      tick();
      if (now - access_start > kAccessTimeout) {
        fail("host access to 0x%05x got no response", addr);
        access = nullptr;
        return a;
      }
    }
    access = nullptr;
    check_access(a);
    return a;
  }

  void check_access(const Access &a) {
    const Window::Expect x = win.access(a.write, a.addr, a.wdata, a.strb);
    ++host_accesses;
    ++checks;
    if (a.error != x.error) {
      fail("%s 0x%05x data 0x%08x strobes %x: error %d, expected %d", a.write ? "write" : "read",
           a.addr, a.wdata, a.strb, a.error, x.error);
      return;
    }
    if (a.write || x.error) {
      if (a.rdata != 0) fail("access to 0x%05x returned data 0x%08x with a write or error",
                             a.addr, a.rdata);
      return;
    }
    if (x.status) {
      // Bit 0 follows the acquisition traffic and is checked in its own step
      if ((a.rdata & ~1u) != 0) fail("CODE_STATUS reads 0x%08x", a.rdata);
      return;
    }
    if (x.data_known && a.rdata != x.data) {
      fail("read 0x%05x gave 0x%08x, expected 0x%08x", a.addr, a.rdata, x.data);
    }
  }

  uint32_t read(uint32_t addr) { return host(false, addr).rdata; }
  void write(uint32_t addr, uint32_t data) { host(true, addr, data); }

  void set_reset(bool asserted) {
    in.rst_n = !asserted;
    cfg_changed = true;
  }

  // Channel model
  static uint32_t wrap_add(uint32_t t, uint32_t step, uint32_t ticks) { return (t + step) % ticks; }

  Positions positions(const Channel &c) const {
    Positions p{};
    const uint32_t delta_b1i = c.spacing_b1i << 27;
    const uint32_t delta_b1c = c.spacing_b1c << 28;
    auto early = [&](uint32_t delta) {
      const uint32_t f_early = c.f + delta;
      return wrap_add(c.t, f_early < c.f ? 1u : 0u, c.ticks);
    };
    auto late = [&](uint32_t delta) {
      return wrap_add(c.t, c.f < delta ? c.ticks - 1 : 0u, c.ticks);
    };
    p.b1i[0] = early(delta_b1i) % kTicksB1i;
    p.b1i[1] = c.t % kTicksB1i;
    p.b1i[2] = late(delta_b1i) % kTicksB1i;
    p.b1c[0] = early(delta_b1c) / 2;
    p.b1c[1] = c.t / 2;
    p.b1c[2] = late(delta_b1c) / 2;
    return p;
  }

  void advance(Channel &c) {
    const uint64_t sum = uint64_t(c.f) + c.word;
    c.f = uint32_t(sum);
    if (sum >> 32) {
      c.t += 1;
      if (c.t == c.ticks) {
        c.t = 0;
        ++c.wraps;
      }
    }
  }

  Record make_record(int channel) {
    Channel &c = chan[channel];
    Record r;
    r.valid = true;
    r.channel = channel;
    r.gen = c.gen;
    r.mode = c.mode;
    r.active = c.running;
    r.flags = int(rng.below(1u << kFlagBits));
    r.push_epoch = int(rng.below(18000));
    r.sample_i = int(rng.below(256));
    r.sample_q = int(rng.below(256));
    r.carriers = int(rng.below(32) | (rng.below(32) << 8));
    r.chips_in = int(rng.below(1u << 11));
    r.sample = sample;
    if (c.running) {
      r.pos = positions(c);
      if (c.first_sample) {
        r.flags |= 1;
        c.first_sample = false;
      }
      r.use_b1i = c.active_b1i;
      r.use_pilot = c.active_pilot;
      r.use_data = c.active_data;
      for (int k = 0; k < 3; ++k) {
        r.chips[kB1iE + k] = c.active_b1i ? win.chip(c.base_b1i, r.pos.b1i[k]) : 0;
        r.chips[kPilotE + k] = c.active_pilot ? win.chip(c.base_pilot, r.pos.b1c[k]) : 0;
        if (c.active_b1i && !win.chip_known(c.base_b1i, r.pos.b1i[k])) {
          fail("channel %d reads an unwritten B1I word", channel);
        }
        if (c.active_pilot && !win.chip_known(c.base_pilot, r.pos.b1c[k])) {
          fail("channel %d reads an unwritten pilot word", channel);
        }
      }
      r.chips[kDataP] = c.active_data ? win.chip(c.base_data, r.pos.b1c[1]) : 0;
      r.underrun_allowed = c.jump_sample >= 0 && sample >= c.jump_sample &&
                           sample < c.jump_sample + c.jump_window;
      // The late B1I replica entering the prompt's block asks for a refill
      const uint32_t prompt_block = r.pos.b1i[1] >> 4;
      const uint32_t late_block = r.pos.b1i[2] >> 4;
      if (c.watch_cross && c.active_b1i && late_block == prompt_block &&
          c.late_block != prompt_block) {
        c.cross_callback = now + uint64_t(channel % kSlots);
      }
      c.late_block = late_block;
      advance(c);
      ++c.records;
    } else {
      // A stopped slot still carries positions, which must not matter
      r.pos.b1i[0] = rng.below(kB1iChips);
      r.pos.b1i[1] = rng.below(kB1iChips);
      r.pos.b1i[2] = rng.below(kB1iChips);
      r.pos.b1c[0] = rng.below(kB1cChips);
      r.pos.b1c[1] = rng.below(kB1cChips);
      r.pos.b1c[2] = rng.below(kB1cChips);
    }
    return r;
  }

  // Slot stream: rounds of ten cycles, sometimes with a gap while no sample waits
  void stream_cycle() {
    for (int e = 0; e < kEngines; ++e) next_record[e] = Record();
    if (!stream_on || !in.rst_n) return;
    if (round_gap > 0) {
      --round_gap;
      return;
    }
    if (round_cycle == 0) {
      for (int e = 0; e < kEngines; ++e) {
        for (int s = 0; s < kSlots; ++s) round[e][s] = make_record(e * kSlots + s);
      }
      ++sample;
    }
    if (round_cycle < kSlots) {
      for (int e = 0; e < kEngines; ++e) {
        next_record[e] = round[e][round_cycle];
        expected[e].push_back(round[e][round_cycle]);
      }
    }
    if (++round_cycle == kRoundCycles) {
      round_cycle = 0;
      if (rng.chance(0.05)) round_gap = int(rng.below(4));
    }
  }

  void check_output(int engine, const Record &got, int chips_out) {
    if (expected[engine].empty()) {
      fail("engine %d put out a record that was never sent", engine);
      return;
    }
    Record want = expected[engine].front();
    expected[engine].pop_front();
    ++checked_records;
    if (got.channel != want.channel || got.gen != want.gen || got.mode != want.mode ||
        got.active != want.active || got.flags != want.flags ||
        got.push_epoch != want.push_epoch || got.sample_i != want.sample_i ||
        got.sample_q != want.sample_q || got.carriers != want.carriers ||
        got.pos.b1i[0] != want.pos.b1i[0] || got.pos.b1i[1] != want.pos.b1i[1] ||
        got.pos.b1i[2] != want.pos.b1i[2] || got.pos.b1c[0] != want.pos.b1c[0] ||
        got.pos.b1c[1] != want.pos.b1c[1] || got.pos.b1c[2] != want.pos.b1c[2]) {
      fail("engine %d: record of channel %d (sample %lld) changed on its way: channel %d/%d "
           "gen %d/%d mode %d/%d active %d/%d flags %x/%x epoch %d/%d i %d/%d q %d/%d "
           "carriers %x/%x prompt %u/%u %u/%u",
           engine, want.channel, static_cast<long long>(want.sample), got.channel, want.channel,
           got.gen, want.gen, got.mode, want.mode, got.active, want.active, got.flags, want.flags,
           got.push_epoch, want.push_epoch, got.sample_i, want.sample_i, got.sample_q,
           want.sample_q, got.carriers, want.carriers, got.pos.b1i[1], want.pos.b1i[1],
           got.pos.b1c[1], want.pos.b1c[1]);
      return;
    }
    const bool underrun = (chips_out >> kChipsUnderrun) & 1;
    const bool act_b1i = (chips_out >> kChipsB1iActive) & 1;
    const bool act_pilot = (chips_out >> kChipsPilotActive) & 1;
    const bool act_data = (chips_out >> kChipsDataActive) & 1;
    if (!want.active) {
      if (chips_out != 0) fail("channel %d is stopped but got chips 0x%03x", want.channel,
                               chips_out);
      return;
    }
    Channel &c = chan[want.channel];
    if (act_b1i != want.use_b1i || act_pilot != want.use_pilot || act_data != want.use_data) {
      fail("channel %d activity %d%d%d, expected %d%d%d", want.channel, act_b1i, act_pilot,
           act_data, want.use_b1i, want.use_pilot, want.use_data);
    }
    if (underrun) {
      ++underrun_records;
      if (!want.underrun_allowed) {
        fail("channel %d underran at sample %lld (B1I %u/%u/%u, B1C %u/%u/%u)", want.channel,
             static_cast<long long>(want.sample), want.pos.b1i[0], want.pos.b1i[1],
             want.pos.b1i[2], want.pos.b1c[0], want.pos.b1c[1], want.pos.b1c[2]);
      } else {
        ++c.jump_underruns;
      }
    }
    const bool used[7] = {want.use_b1i, want.use_b1i, want.use_b1i, want.use_pilot,
                          want.use_pilot, want.use_pilot, want.use_data};
    for (int k = 0; k < 7; ++k) {
      const int bit = (chips_out >> kReplicaBit[k]) & 1;
      ++checked_chips;
      if (!used[k]) {
        if (bit != 0) fail("channel %d: chip %d of an inactive code is set", want.channel, k);
        continue;
      }
      // After an underrun a missing chip repeats the last one this replica delivered
      const bool ok = bit == want.chips[k] || (underrun && bit == c.last[k]);
      if (!ok) {
        fail("channel %d sample %lld replica %d: chip %d, expected %d%s", want.channel,
             static_cast<long long>(want.sample), k, bit, want.chips[k],
             underrun ? " or the last one" : "");
      }
      c.last[k] = bit;
    }
  }

  // Chip ports
  void chip_port_cycle(ChipPort &port, bool ready, bool rsp_valid, uint32_t rsp, bool is_acq) {
    if (rsp_valid) {
      if (port.pending.empty() || port.pending.front().due != now) {
        fail("%s port answered with no request due", port.name);
      } else {
        const auto p = port.pending.front();
        port.pending.pop_front();
        ++port.responses;
        ++checks;
        if (p.known && rsp != p.word) {
          fail("%s port returned 0x%08x, expected 0x%08x", port.name, rsp, p.word);
        }
      }
    }
    if (!port.pending.empty() && port.pending.front().due < now) {
      fail("%s port response missing", port.name);
      port.pending.pop_front();
    }
    if (port.valid && ready) {
      ChipPort::Pending p{};
      p.due = now + 2;
      if (is_acq) {
        p.word = win.code_word(win.base[port.entry], uint32_t(port.chip) >> 5);
        p.known = win.code_known[(win.base[port.entry] + (uint32_t(port.chip) >> 5)) % kCodeWords];
      } else {
        p.word = win.sec[(win.sec_base[port.entry] + (uint32_t(port.chip) >> 5)) % kSecWords];
        p.known = win.sec_known[(win.sec_base[port.entry] + (uint32_t(port.chip) >> 5)) % kSecWords];
      }
      port.pending.push_back(p);
      ++port.requests;
      port.valid = false;
    } else if (port.valid) {
      ++port.waits;
    }
    const std::vector<int> &entries = is_acq ? acq_entries : sec_entries;
    if (!in.rst_n) {
      port.valid = false;
    } else if (!port.valid && !entries.empty() && int(rng.below(100)) < port.load) {
      const int entry = entries[rng.below(uint32_t(entries.size()))];
      const uint32_t length = is_acq ? win.len[entry] : win.sec_len[entry];
      if (length != 0) {
        port.valid = true;
        port.entry = entry;
        port.chip = int(rng.below(length));
      }
    }
  }

  // One clock edge: outputs of the last cycle in, inputs of the next out
  int cycle() {
    ++now;
    if (clear_expected) {
      for (auto &q : expected) q.clear();
      clear_expected = false;
    }
    const bool live = outputs_live;
    outputs_live = reset_seen && out.rst_n;
    if (!out.rst_n) reset_seen = true;
    if (!live) {
      out.rsp_valid = false;
      out.code_ack = false;
      out.acq_rsp_valid = false;
      out.sec_rsp_valid = false;
      out.underrun_inc = 0;
    }

    // Host port
    if (access && access_sent && !access_taken && out.req_ready) access_taken = true;
    if (out.rsp_valid) {
      if (access && access_taken && !access->done) {
        access->done = true;
        access->error = out.rsp_error;
        access->rdata = out.rsp_rdata;
        access->latency = now - access_start;
        const auto kind = Window::decode(access->addr).kind;
        if (kind == Window::Kind::kCodeRam || kind == Window::Kind::kSecRam) {
          host_ram_max_latency = std::max(host_ram_max_latency, access->latency);
        }
      } else {
        fail("register response with no access open");
      }
    }

    // Start port
    if (out.code_ack) {
      if (!start_busy || start_acked || !in.start_valid) {
        fail("code_ack with no start request open");
      } else {
        start_acked = true;
      }
    }

    // Length checks, once the table and configuration have settled
    if (live && in.rst_n && now > cfg_stable_since + 3) {
      for (int k = 0; k < 4; ++k) {
        uint32_t want = 0;
        for (int c = 0; c < kChannels; ++c) {
          bool ok = false;
          if (k == 0) ok = win.len[cfg[c][1]] == kB1iChips;
          if (k == 1) ok = win.len[cfg[c][2]] == kB1cChips;
          if (k == 2) ok = win.len[cfg[c][3]] == kB1cChips;
          if (k == 3) ok = win.sec_len[cfg[c][4]] == kSecChips;
          want |= uint32_t(ok) << c;
        }
        ++checks;
        if (out.ok[k] != want) {
          fail("length check vector %d reads 0x%06x, expected 0x%06x", k, out.ok[k], want);
        }
      }
    }

    underrun_events += uint64_t(out.underrun_inc);

    chip_port_cycle(acq, out.acq_ready, out.acq_rsp_valid, out.acq_rsp_chips, true);
    chip_port_cycle(sec, out.sec_ready, out.sec_rsp_valid, out.sec_rsp_chips, false);

    // Scenario
    task.resume();

    // Drive the host access
    in.req_valid = false;
    if (access && !access_taken && in.rst_n) {
      in.req_valid = true;
      in.req_write = access->write;
      in.req_addr = access->addr;
      in.req_wdata = access->wdata;
      in.req_wstrb = access->strb;
      access_sent = true;
    }
    if (access && access->write) {
      const auto kind = Window::decode(access->addr).kind;
      if (kind == Window::Kind::kCodeLen || kind == Window::Kind::kSecLen) cfg_stable_since = now;
    }

    in.acq_valid = acq.valid;
    in.acq_entry = acq.entry;
    in.acq_chip = acq.chip;
    in.sec_valid = sec.valid;
    in.sec_entry = sec.entry;
    in.sec_chip = sec.chip;

    stream_cycle();
    if (cfg_changed) cfg_stable_since = now;
    return task.done() ? 1 : 0;
  }

  // Starts, as the slot scheduler makes them
  // A quick start is requested at once, while a refill of the old run may be in
  // flight. An abandoned start drops its request after abort_after cycles,
  // unless the acknowledge came first.
  bool start(int channel, int mode, uint32_t start_tick, bool quick = false, int abort_after = -1) {
    Channel &c = chan[channel];
    c.running = false;
    if (!quick) tick(2 * kRoundCycles);
    c.gen = (c.gen + 1) & 0xFF;
    c.mode = mode;
    c.ticks = mode == kModeLegacy ? kTicksB1i : kTicksB1c;
    c.t = start_tick;
    c.base_b1i = win.base[c.entry_b1i];
    c.base_pilot = win.base[c.entry_pilot];
    c.base_data = win.base[c.entry_data];
    c.active_b1i = win.len[c.entry_b1i] == kB1iChips;
    c.active_pilot = mode_has_b1c(mode) && win.len[c.entry_pilot] == kB1cChips;
    c.active_data = mode_has_b1c(mode) && win.len[c.entry_data] == kB1cChips;
    c.last.fill(0);
    c.jump_sample = -1;
    c.watch_cross = false;
    c.late_block = ~0u;
    cfg[channel] = {mode, c.entry_b1i, c.entry_pilot, c.entry_data, c.entry_sec};
    cfg_changed = true;
    if (!quick) tick(2);

    start_busy = true;
    start_acked = false;
    in.start_valid = true;
    in.start_channel = channel;
    in.start_gen = c.gen;
    in.start_mode = mode;
    in.start_tick = int(start_tick);
    start_since = now;
    if (verbose) {
      note("start of channel %d: mode %d, tick %u, generation %d%s", channel, mode, start_tick,
           c.gen, abort_after >= 0 ? ", abandoned" : "");
    }
    while (!start_acked) {
      if (abort_after >= 0 && now - start_since >= uint64_t(abort_after)) {
        in.start_valid = false;
        start_busy = false;
        tick(40);
        return false;
      }
      tick();
      if (now - start_since > kStartTimeout) {
        fail("start of channel %d was never acknowledged", channel);
        in.start_valid = false;
        start_busy = false;
        return false;
      }
    }
    in.start_valid = false;
    start_busy = false;
    ++starts;
    last_start_latency = now - start_since;

    // The start sample follows at the next round
    while (round_cycle != 0 || round_gap != 0) tick();
    c.first_sample = true;
    c.running = true;
    return true;
  }

  void wait_rounds(int rounds) {
    const int64_t until = sample + rounds;
    while (sample < until) tick();
  }

  // Test steps
  void step_reset_and_first_access();
  void step_registers();
  void step_load();
  void step_configure_channels();
  void step_status();
  void step_traffic(int rounds, int accesses);
  void step_jump();
  void step_mass_jump();
  void step_back();
  void step_quick_restarts();
  void step_secondary_host();
  void step_restarts();
  void step_rates();
  void step_reset_in_traffic();
  void scenario();
  int finish();
};

void Bench::step_reset_and_first_access() {
  set_reset(true);
  tick(8);
  set_reset(false);
  // The first cycle out of reset already carries an access
  const Access a = host(false, LNT_CODE_ENTRY_BASE(0));
  check(!a.error && a.rdata == 0, "first access after reset");
  check(a.latency <= 3, "first access after reset answered late");
}

void Bench::step_registers() {
  note("register window");
  // Every entry, with legal and refused values
  for (int e = 0; e < kCodeEntries; ++e) {
    write(LNT_CODE_ENTRY_BASE(e), uint32_t(rng.next()));
    const uint32_t lens[3] = {0, kB1iChips, kB1cChips};
    write(LNT_CODE_ENTRY_LEN(e), lens[rng.below(3)] | (uint32_t(rng.below(4)) << 14));
    write(LNT_CODE_ENTRY_LEN(e), uint32_t(rng.below(16384)));
    host(true, LNT_CODE_ENTRY_BASE(e), uint32_t(rng.next()), uint32_t(rng.below(15)));
    read(LNT_CODE_ENTRY_BASE(e));
    read(LNT_CODE_ENTRY_LEN(e));
  }
  for (int e = 0; e < kSecEntries; ++e) {
    write(LNT_SEC_ENTRY_BASE(e), uint32_t(rng.next()));
    write(LNT_SEC_ENTRY_LEN(e), rng.chance(0.5) ? kSecChips : 0u);
    write(LNT_SEC_ENTRY_LEN(e), uint32_t(rng.below(2048)));
    read(LNT_SEC_ENTRY_BASE(e));
    read(LNT_SEC_ENTRY_LEN(e));
  }
  const uint32_t edge_lens[] = {2045, 2047, 10229, 10231, 1, 0x3FFF};
  for (uint32_t v : edge_lens) write(LNT_CODE_ENTRY_LEN(5), v);
  const uint32_t edge_sec[] = {1799, 1801, 1, 0x7FF};
  for (uint32_t v : edge_sec) write(LNT_SEC_ENTRY_LEN(7), v);
  read(LNT_CODE_ENTRY_LEN(5));
  read(LNT_SEC_ENTRY_LEN(7));

  // Refusals of the address and strobes
  const uint32_t unmapped[] = {LNT_CODE_STATUS + 4, LNT_CODE_BASE + 0x800, LNT_CODE_BASE + 0xFFC,
                               LNT_CODE_BASE + 0x600};
  for (uint32_t addr : unmapped) {
    read(addr);
    write(addr, 1);
  }
  read(LNT_CODE_ENTRY_BASE(3) + 1);
  write(LNT_CODE_ENTRY_BASE(3) + 2, 5);
  write(LNT_CODE_STATUS, 0);
  host(true, LNT_CODE_RAM(17), 0x12345678, 0x7);
  host(true, LNT_SEC_RAM(17), 0x12345678, 0xE);
  read(LNT_CODE_RAM(0) + 2);
  read(LNT_CODE_STATUS);
}

// Codes placed one after another from near the top of each SRAM, so that some
// run over its end and continue at word 0
void Bench::step_load() {
  note("code and secondary SRAM load");
  win.reset_tables();
  for (int e = 0; e < kCodeEntries; ++e) {
    write(LNT_CODE_ENTRY_LEN(e), 0);
    write(LNT_CODE_ENTRY_BASE(e), 0);
  }
  for (int e = 0; e < kSecEntries; ++e) {
    write(LNT_SEC_ENTRY_LEN(e), 0);
    write(LNT_SEC_ENTRY_BASE(e), 0);
  }

  // Entries 0 to 7 hold B1I codes, 8 to 19 B1C codes
  uint32_t next = kCodeWords - 700;
  for (int e = 0; e < 20; ++e) {
    const bool b1i = e < 8;
    const uint32_t words = b1i ? LNT_CODE_WORDS_B1I : LNT_CODE_WORDS_B1C;
    const uint32_t base = next % kCodeWords;
    next += words + rng.below(24);
    for (uint32_t w = 0; w < words; ++w) {
      write(LNT_CODE_RAM((base + w) % kCodeWords), uint32_t(rng.next()));
    }
    write(LNT_CODE_ENTRY_BASE(e), base);
    write(LNT_CODE_ENTRY_LEN(e), b1i ? kB1iChips : kB1cChips);
    acq_entries.push_back(e);
  }
  scratch_word = (next + 64) % kCodeWords;

  // Entry 20 places a B1C code but calls it a B1I code, entry 21 is unused
  write(LNT_CODE_ENTRY_BASE(20), win.base[9]);
  write(LNT_CODE_ENTRY_LEN(20), kB1iChips);
  write(LNT_CODE_ENTRY_BASE(21), win.base[10]);

  // Secondary codes
  uint32_t next_sec = kSecWords - 100;
  for (int e = 0; e < 6; ++e) {
    const uint32_t base = next_sec % kSecWords;
    next_sec += LNT_SEC_WORDS_PILOT + rng.below(8);
    for (uint32_t w = 0; w < LNT_SEC_WORDS_PILOT; ++w) {
      write(LNT_SEC_RAM((base + w) % kSecWords), uint32_t(rng.next()));
    }
    write(LNT_SEC_ENTRY_BASE(e), base);
    write(LNT_SEC_ENTRY_LEN(e), kSecChips);
    sec_entries.push_back(e);
  }

  // Read everything back, in a shuffled order
  std::vector<uint32_t> addrs;
  for (uint32_t w = 0; w < kCodeWords; ++w) {
    if (win.code_known[w]) {
      addrs.push_back(LNT_CODE_RAM(w));
      code_words.push_back(w);
    }
  }
  for (uint32_t w = 0; w < kSecWords; ++w) {
    if (win.sec_known[w]) {
      addrs.push_back(LNT_SEC_RAM(w));
      sec_words.push_back(w);
    }
  }
  for (size_t i = addrs.size(); i > 1; --i) std::swap(addrs[i - 1], addrs[rng.below(uint32_t(i))]);
  for (uint32_t addr : addrs) read(addr);
  for (int e = 0; e < 22; ++e) {
    read(LNT_CODE_ENTRY_BASE(e));
    read(LNT_CODE_ENTRY_LEN(e));
  }
  note("loaded %zu words", addrs.size());
}

// Modes, codes, rates and start ticks of the 24 channels. Starts land near the
// end of the code, on block edges and at random, so that the runs cross the
// wrap of the code and the refill rules see every kind of position.
void Bench::step_configure_channels() {
  note("channel starts");
  stream_on = true;
  for (int ch = 0; ch < kChannels; ++ch) {
    Channel &c = chan[ch];
    int mode = 1 + ch % 5;
    c.entry_b1i = int(rng.below(8));
    c.entry_pilot = 8 + int(rng.below(12));
    c.entry_data = 8 + int(rng.below(12));
    c.entry_sec = int(rng.below(6));
    if (ch == 7) c.entry_pilot = 20;
    if (ch == 13) c.entry_data = 21;
    if (ch == 17) c.entry_b1i = 21;
    c.spacing_b1i = (ch % 3 == 0) ? 24u : 1u + rng.below(24);
    c.spacing_b1c = (ch % 3 == 1) ? 8u : 1u + rng.below(8);
    c.word = uint32_t(double(kNominalWord) * (0.5 + 1.05 * rng.below(1000) / 1000.0));
    c.f = uint32_t(rng.next());
    const uint32_t ticks = mode == kModeLegacy ? kTicksB1i : kTicksB1c;
    uint32_t tick = 0;
    switch (ch % 4) {
      case 0: tick = ticks - 1 - rng.below(120); break;
      case 1: tick = ticks - 1 - rng.below(40); break;
      case 2: tick = (rng.below(ticks / 32) * 32 + (rng.chance(0.5) ? 0u : 31u)) % ticks; break;
      default: tick = rng.below(ticks); break;
    }
    c.wrap_wanted = ch % 4 < 2;
    if (c.wrap_wanted) {
      // Close enough to the end to wrap within 2,000 samples
      const uint32_t reach = uint32_t(double(c.word) / 4294967296.0 * 2000.0);
      tick = ticks - 1 - rng.below(std::min<uint32_t>(reach, ch % 4 == 0 ? 120u : 40u));
    }
    if (!start(ch, mode, tick)) return;
  }
}

void Bench::step_status() {
  note("status");
  const int load = acq.load;
  acq.load = 0;
  tick(8);
  uint32_t status = read(LNT_CODE_STATUS);
  check((status & LNT_CODE_STATUS_ACQ_READING) == 0, "ACQ_READING set with no acquisition read");
  acq.load = 100;
  tick(4);
  status = read(LNT_CODE_STATUS);
  check((status & LNT_CODE_STATUS_ACQ_READING) != 0, "ACQ_READING clear while acquisition reads");
  check((status & LNT_CODE_STATUS_HOST_WAITING) == 0, "HOST_WAITING set during a register read");
  acq.load = load;
}

// Rounds with acquisition and secondary reads and host SRAM traffic beside them
void Bench::step_traffic(int rounds, int accesses) {
  const int64_t until = sample + rounds;
  int done = 0;
  while (sample < until) {
    if (done < accesses) {
      // Scratch words above the codes, and the secondary SRAM below its codes
      const uint32_t word = scratch_word + rng.below(4000);
      const uint32_t sec_word = 600 + rng.below(400);
      switch (rng.below(5)) {
        case 0: write(LNT_CODE_RAM(word), uint32_t(rng.next())); break;
        case 1: if (win.code_known[word]) read(LNT_CODE_RAM(word)); break;
        case 2: write(LNT_SEC_RAM(sec_word), uint32_t(rng.next())); break;
        case 3: if (win.sec_known[sec_word]) read(LNT_SEC_RAM(sec_word)); break;
        default: read(LNT_CODE_ENTRY_BASE(rng.below(kCodeEntries))); break;
      }
      ++done;
    } else {
      tick();
    }
  }
}

// Two channels jump ahead, which the buffers cannot follow at once
void Bench::step_jump() {
  note("jump");
  const int targets[2] = {5, 18};
  for (int ch : targets) {
    Channel &c = chan[ch];
    while (round_cycle != 0 || round_gap != 0) tick();
    c.t = (c.t + 64 + rng.below(400)) % c.ticks;
    c.jump_sample = sample;
    c.jump_underruns = 0;
  }
  wait_rounds(kJumpWindow + 200);
  for (int ch : targets) {
    Channel &c = chan[ch];
    if (c.jump_underruns == 0) fail("channel %d jumped but no underrun was flagged", ch);
    note("channel %d: %d underrun samples after its jump", ch, c.jump_underruns);
    c.jump_sample = -1;
  }
}

// The prompt steps back to the first chip of its block, so that only the late
// replica leaves the buffer. The code phase never moves back in operation, but
// the underrun flag must still follow every replica.
void Bench::step_back() {
  note("step back");
  const int ch = 6;
  Channel &c = chan[ch];
  const uint64_t give_up = now + 40000;
  for (;;) {
    while (round_cycle != 0 || round_gap != 0) tick();
    const Positions p = positions(c);
    if (c.running && c.active_b1i && (p.b1i[1] & 15) >= 3 && (p.b1i[2] >> 4) == (p.b1i[1] >> 4)) {
      c.t = (c.t + c.ticks - (p.b1i[1] & 15)) % c.ticks;
      c.f = 0;
      c.jump_sample = sample;
      c.jump_underruns = 0;
      break;
    }
    tick();
    if (now > give_up) {
      fail("channel %d found no place to step back", ch);
      return;
    }
  }
  wait_rounds(kJumpWindow + 50);
  if (c.jump_underruns == 0) fail("channel %d stepped back but no underrun was flagged", ch);
  c.jump_sample = -1;
}

// Every channel jumps in the same round, so 144 halves wait for the port at once
void Bench::step_mass_jump() {
  note("jump of every channel");
  while (round_cycle != 0 || round_gap != 0) tick();
  for (auto &c : chan) {
    if (!c.running) continue;
    c.t = (c.t + 100 + rng.below(2000)) % c.ticks;
    c.jump_sample = sample;
    c.jump_window = kMassJumpWindow;
    c.jump_underruns = 0;
  }
  wait_rounds(kMassJumpWindow + 100);
  for (auto &c : chan) {
    c.jump_sample = -1;
    c.jump_window = kJumpWindow;
  }
}

// Restarts requested two cycles after a record that asked for a refill, so that
// the old run's read is still on its way when the start clears the buffers
void Bench::step_quick_restarts() {
  note("restarts with a refill in flight");
  const int order[] = {3, 14, 22};
  for (int ch : order) {
    Channel &c = chan[ch];
    if (!c.running || !c.active_b1i) continue;
    c.cross_callback = 0;
    c.watch_cross = true;
    const uint64_t give_up = now + 40000;
    while (c.cross_callback == 0 || now < c.cross_callback + 2) {
      tick();
      if (now > give_up) {
        fail("channel %d never crossed a block", ch);
        return;
      }
    }
    c.entry_b1i = (c.entry_b1i + 1 + int(rng.below(7))) % 8;
    start(ch, kModeLegacy, kTicksB1i - 1 - rng.below(30), true);
    c.wrap_wanted = true;
    step_traffic(100, 5);
  }
}

// Host accesses to the secondary SRAM while the dump port is saturated
void Bench::step_secondary_host() {
  note("host and dump reads on the secondary SRAM");
  const int load = sec.load;
  sec.load = 100;
  tick(4);
  for (int i = 0; i < 40; ++i) {
    const uint32_t word = 600 + rng.below(400);
    if (i % 2 == 0) {
      write(LNT_SEC_RAM(word), uint32_t(rng.next()));
    } else {
      read(LNT_SEC_RAM(sec_words[rng.below(uint32_t(sec_words.size()))]));
    }
  }
  sec.load = load;
}

// Restarts on other codes while the other slots run, and one abandoned start
void Bench::step_restarts() {
  note("restarts");
  const int order[] = {0, 9, 23, 12, 7, 17};
  for (int ch : order) {
    Channel &c = chan[ch];
    c.entry_b1i = int(rng.below(8));
    c.entry_pilot = 8 + int(rng.below(12));
    c.entry_data = 8 + int(rng.below(12));
    const int mode = 1 + int(rng.below(5));
    const uint32_t ticks = mode == kModeLegacy ? kTicksB1i : kTicksB1c;
    const uint32_t start_tick = ticks - 1 - rng.below(60);
    start(ch, mode, start_tick);
    if (ch == 12) {
      // The same start again, abandoned around the cycle its acknowledge comes
      const int latency = int(last_start_latency);
      for (int d = std::max(1, latency - 4); d <= latency + 1; ++d) {
        if (start(ch, mode, start_tick, false, d)) ++abandoned_acks;
      }
      start(ch, mode, start_tick);
    }
    if (ch == 9) {
      // A jump at the start sample, before any chip was delivered
      c.t = (c.t + 500) % c.ticks;
      c.jump_sample = sample;
      c.jump_underruns = 0;
      wait_rounds(kJumpWindow);
      if (c.jump_underruns == 0) fail("channel %d jumped at its start but did not underrun", ch);
      c.jump_sample = -1;
    }
    c.wrap_wanted = true;
    step_traffic(150, 10);
  }
}

// Top code rate, a slew of half the nominal rate on top, then far beyond it
void Bench::step_rates() {
  note("code rates");
  for (auto &c : chan) c.word = uint32_t(double(kNominalWord) * 1.55);
  step_traffic(1500, 40);
  for (auto &c : chan) c.word = uint32_t(double(kNominalWord) * 4.0);
  step_traffic(1500, 40);
  for (auto &c : chan) c.word = uint32_t(double(kNominalWord) * 0.5);
  step_traffic(300, 10);
}

void Bench::step_reset_in_traffic() {
  note("reset in traffic");
  acq.load = 60;
  sec.load = 30;
  tick(37);
  const uint64_t reset_at = now;
  set_reset(true);
  stream_on = false;
  for (auto &c : chan) {
    c.running = false;
    c.gen = 0;
  }
  for (auto *port : {&acq, &sec}) {
    while (!port->pending.empty() && port->pending.back().due > reset_at + 1) {
      port->pending.pop_back();
    }
    port->valid = false;
  }
  tick(1);
  clear_expected = true;
  tick(4);
  set_reset(false);
  acq.load = 0;
  sec.load = 0;
  win.reset_tables();
  // First cycle out of reset: the tables are back at zero
  const Access a = host(false, LNT_CODE_ENTRY_LEN(9));
  check(!a.error && a.rdata == 0, "code table cleared by reset");
  check(a.latency <= 3, "first access after reset answered late");
  // The SRAMs keep their words
  for (int i = 0; i < 64; ++i) {
    read(LNT_CODE_RAM(code_words[rng.below(uint32_t(code_words.size()))]));
  }
  for (int i = 0; i < 16; ++i) read(LNT_SEC_RAM(sec_words[rng.below(uint32_t(sec_words.size()))]));
}

void Bench::scenario() {
  in.rst_n = false;
  step_reset_and_first_access();
  step_registers();
  step_load();
  acq.load = 100;
  sec.load = 20;
  step_configure_channels();
  step_status();
  note("traffic with the acquisition port saturated");
  step_traffic(2500, 150);
  step_jump();
  step_mass_jump();
  step_back();
  step_restarts();
  step_quick_restarts();
  step_secondary_host();
  step_rates();

  // Reset in mid-traffic, then reload the tables and run again
  const Window kept = win;
  step_reset_in_traffic();
  for (int e = 0; e < 22; ++e) {
    write(LNT_CODE_ENTRY_BASE(e), kept.base[e]);
    write(LNT_CODE_ENTRY_LEN(e), kept.len[e]);
  }
  for (int e = 0; e < 6; ++e) {
    write(LNT_SEC_ENTRY_BASE(e), kept.sec_base[e]);
    write(LNT_SEC_ENTRY_LEN(e), kept.sec_len[e]);
  }
  sample = 0;
  round_cycle = 0;
  round_gap = 0;
  for (auto &c : chan) c.wraps = 0;
  acq.load = 100;
  step_configure_channels();
  step_traffic(2500, 60);
  acq.load = 0;
  sec.load = 0;
  tick(20);
}

int Bench::finish() {
  for (int e = 0; e < kEngines; ++e) {
    if (expected[e].size() > 3) fail("engine %d: %zu records never came back", e, expected[e].size());
  }
  if (underrun_events != underrun_records) {
    fail("CHIP_UNDERRUN counted %llu, records flagged %llu",
         static_cast<unsigned long long>(underrun_events),
         static_cast<unsigned long long>(underrun_records));
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    if (chan[ch].wrap_wanted && chan[ch].wraps == 0) {
      fail("channel %d never crossed the end of its code", ch);
    }
  }
  if (acq.waits == 0) fail("the acquisition port never waited for a refill");
  if (host_ram_max_latency > kHostRamLatencyMax) {
    fail("a host SRAM access took %llu cycles", static_cast<unsigned long long>(host_ram_max_latency));
  }
  if (acq.responses < 10000) fail("too few acquisition reads (%llu)",
                                  static_cast<unsigned long long>(acq.responses));
  if (sec.responses < 1000) fail("too few secondary reads (%llu)",
                                 static_cast<unsigned long long>(sec.responses));
  note("%llu records, %llu chips, %llu underrun records, %llu host accesses, %llu starts",
       static_cast<unsigned long long>(checked_records),
       static_cast<unsigned long long>(checked_chips),
       static_cast<unsigned long long>(underrun_records),
       static_cast<unsigned long long>(host_accesses), static_cast<unsigned long long>(starts));
  note("acquisition: %llu reads, %llu cycles waiting; secondary: %llu reads",
       static_cast<unsigned long long>(acq.responses), static_cast<unsigned long long>(acq.waits),
       static_cast<unsigned long long>(sec.responses));
  note("longest host SRAM access: %llu cycles; %llu of the abandoned starts were acknowledged first",
       static_cast<unsigned long long>(host_ram_max_latency),
       static_cast<unsigned long long>(abandoned_acks));
  if (errors == 0) {
    std::printf("PASS: test code_mem_unit, %llu checks\n", static_cast<unsigned long long>(checks));
  } else {
    std::printf("FAIL: test code_mem_unit, %llu errors in %llu checks\n",
                static_cast<unsigned long long>(errors), static_cast<unsigned long long>(checks));
  }
  return errors == 0 ? 0 : 1;
}

}  // namespace

extern "C" {

int cm_start(unsigned long long seed, svBit verbose) {
  std::printf("[code_mem_unit] seed %llu\n", seed);
  bench = new Bench(seed);
  bench->verbose = verbose != 0;
  bench->task.start([] { bench->scenario(); });
  return 2000000;
}

void cm_slot_out(unsigned engine, svBit valid, unsigned channel, unsigned slot, unsigned gen,
                 unsigned mode, svBit active, unsigned flags, unsigned push_epoch,
                 unsigned sample_i, unsigned sample_q, unsigned carriers, unsigned b1i_e,
                 unsigned b1i_p, unsigned b1i_l, unsigned b1c_e, unsigned b1c_p, unsigned b1c_l,
                 unsigned chips) {
  if (!valid || !bench->outputs_live) return;
  Record got;
  got.channel = int(channel);
  got.gen = int(gen);
  got.mode = int(mode);
  got.active = active != 0;
  got.flags = int(flags);
  got.push_epoch = int(push_epoch);
  got.sample_i = int(sample_i);
  got.sample_q = int(sample_q);
  got.carriers = int(carriers);
  got.pos.b1i[0] = b1i_e;
  got.pos.b1i[1] = b1i_p;
  got.pos.b1i[2] = b1i_l;
  got.pos.b1c[0] = b1c_e;
  got.pos.b1c[1] = b1c_p;
  got.pos.b1c[2] = b1c_l;
  if (slot != channel % kSlots) bench->fail("record of channel %u in slot %u", channel, slot);
  bench->check_output(int(engine), got, int(chips));
}

int cm_cycle(svBit rst_n, svBit req_ready, svBit rsp_valid, svBit rsp_error, unsigned rsp_rdata,
             svBit code_ack, unsigned b1i_ok, unsigned pilot_ok, unsigned data_ok, unsigned sec_ok,
             svBit acq_ready, svBit acq_rsp_valid, unsigned acq_rsp_chips, svBit sec_ready,
             svBit sec_rsp_valid, unsigned sec_rsp_chips, unsigned underrun_inc,
             svBit *next_rst_n, svBit *next_req_valid, svBit *next_req_write,
             unsigned *next_req_addr, unsigned *next_req_wdata, unsigned *next_req_wstrb,
             svBit *next_start_valid, unsigned *next_start_channel, unsigned *next_start_gen,
             unsigned *next_start_mode, unsigned *next_start_tick, svBit *next_acq_valid,
             unsigned *next_acq_entry, unsigned *next_acq_chip, svBit *next_sec_valid,
             unsigned *next_sec_entry, unsigned *next_sec_chip, svBit *cfg_changed) {
  Outputs &o = bench->out;
  o.rst_n = rst_n != 0;
  o.req_ready = req_ready != 0;
  o.rsp_valid = rsp_valid != 0;
  o.rsp_error = rsp_error != 0;
  o.rsp_rdata = rsp_rdata;
  o.code_ack = code_ack != 0;
  o.ok[0] = b1i_ok;
  o.ok[1] = pilot_ok;
  o.ok[2] = data_ok;
  o.ok[3] = sec_ok;
  o.acq_ready = acq_ready != 0;
  o.acq_rsp_valid = acq_rsp_valid != 0;
  o.acq_rsp_chips = acq_rsp_chips;
  o.sec_ready = sec_ready != 0;
  o.sec_rsp_valid = sec_rsp_valid != 0;
  o.sec_rsp_chips = sec_rsp_chips;
  o.underrun_inc = int(underrun_inc);

  const int finished = bench->cycle();

  const Inputs &i = bench->in;
  *next_rst_n = i.rst_n;
  *next_req_valid = i.req_valid;
  *next_req_write = i.req_write;
  *next_req_addr = i.req_addr;
  *next_req_wdata = i.req_wdata;
  *next_req_wstrb = i.req_wstrb;
  *next_start_valid = i.start_valid;
  *next_start_channel = unsigned(i.start_channel);
  *next_start_gen = unsigned(i.start_gen);
  *next_start_mode = unsigned(i.start_mode);
  *next_start_tick = unsigned(i.start_tick);
  *next_acq_valid = i.acq_valid;
  *next_acq_entry = unsigned(i.acq_entry);
  *next_acq_chip = unsigned(i.acq_chip);
  *next_sec_valid = i.sec_valid;
  *next_sec_entry = unsigned(i.sec_entry);
  *next_sec_chip = unsigned(i.sec_chip);
  *cfg_changed = bench->cfg_changed;
  bench->cfg_changed = false;
  return finished;
}

void cm_slot_in(unsigned engine, svBit *valid, unsigned *channel, unsigned *gen, unsigned *mode,
                svBit *active, unsigned *flags, unsigned *push_epoch, unsigned *sample_i,
                unsigned *sample_q, unsigned *carriers, unsigned *b1i_e, unsigned *b1i_p,
                unsigned *b1i_l, unsigned *b1c_e, unsigned *b1c_p, unsigned *b1c_l,
                unsigned *chips) {
  const Record &r = bench->next_record[engine];
  *valid = r.valid;
  *channel = unsigned(r.channel);
  *gen = unsigned(r.gen);
  *mode = unsigned(r.mode);
  *active = r.active;
  *flags = unsigned(r.flags);
  *push_epoch = unsigned(r.push_epoch);
  *sample_i = unsigned(r.sample_i);
  *sample_q = unsigned(r.sample_q);
  *carriers = unsigned(r.carriers);
  *b1i_e = r.pos.b1i[0];
  *b1i_p = r.pos.b1i[1];
  *b1i_l = r.pos.b1i[2];
  *b1c_e = r.pos.b1c[0];
  *b1c_p = r.pos.b1c[1];
  *b1c_l = r.pos.b1c[2];
  *chips = unsigned(r.chips_in);
}

void cm_cfg(unsigned channel, unsigned *mode, unsigned *code_b1i, unsigned *code_pilot,
            unsigned *code_data, unsigned *code_sec) {
  const auto &c = bench->cfg[channel];
  *mode = unsigned(c[0]);
  *code_b1i = unsigned(c[1]);
  *code_pilot = unsigned(c[2]);
  *code_data = unsigned(c[3]);
  *code_sec = unsigned(c[4]);
}

unsigned cm_errors() { return unsigned(bench->errors); }

unsigned cm_finish() { return unsigned(bench->finish()); }

}  // extern "C"
