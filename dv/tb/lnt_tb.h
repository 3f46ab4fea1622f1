// Host side of the top-level testbench
#ifndef LNT_TB_H
#define LNT_TB_H

#include <ucontext.h>

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "lnt_model.h"
#include "lnt_regs.h"
#include "lnt_tb_axi.h"

namespace lnt_tb {

using Cycle = uint64_t;

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;
constexpr uint32_t kCorePeriodPs = 2500;
constexpr uint32_t kSmpPeriodPs = 25000;

// Messages and the error count
void error(const char *format, ...) __attribute__((format(printf, 1, 2)));
void note(const char *format, ...) __attribute__((format(printf, 1, 2)));
unsigned error_count();
// A fault that fails a check on every cycle would otherwise run on to the
// watchdog, flooding the log, so the test ends at its 30th error
bool error_limit_reached();
void fail_now(const char *format, ...) __attribute__((format(printf, 1, 2)));

// The test body runs as a coroutine on its own stack, resumed once a core cycle
class HostTask {
 public:
  void start(std::function<void()> body);
  void resume();
  void yield();
  void abandon();
  bool finished() const { return finished_; }

 private:
  static void trampoline();
  ucontext_t sim_context_{};
  ucontext_t host_context_{};
  std::vector<char> stack_;
  std::function<void()> body_;
  bool finished_ = true;
};

// Pins of lnt_top in the core domain, as seen at a rising edge
struct CoreInputs {
  uint64_t now = 0;
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
  bool irq = false;
  bool stream_valid = false;
  bool stream_ready = false;
  int8_t stream_i = 0;
  int8_t stream_q = 0;
  uint64_t stream_index = 0;
  bool stream_epoch = false;
  bool stream_blank = false;
  bool stream_gap = false;
  bool dma_awvalid = false;
  bool dma_wvalid = false;
};

struct CoreOutputs {
  bool rst_n = false;
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool rready = false;
};

// AXI4-Lite master at pin level, with independent write and read channels
struct AxilOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  unsigned aw_delay = 0;
  unsigned w_delay = 0;
  unsigned ar_delay = 0;
  bool hold_response = false;  // keep bready or rready low until released
  bool aw_done = false;
  bool w_done = false;
  bool ar_done = false;
  bool done = false;
  bool lost = false;  // in flight when the core was reset
  bool tracked = false;  // a sample-path register write the stream checker follows
  uint8_t resp = 0;
  uint32_t rdata = 0;
  Cycle t_queued = 0;
  Cycle t_accept = 0;  // AW and W both taken, or AR taken
  Cycle t_resp = 0;
};
using OpPtr = std::shared_ptr<AxilOp>;

class AxilMaster {
 public:
  explicit AxilMaster(lnt::Rng &rng) : rng_(rng) {}
  OpPtr write(uint32_t addr, uint32_t data, uint8_t strb, unsigned aw_delay, unsigned w_delay);
  OpPtr read(uint32_t addr, unsigned ar_delay);
  void edge(const CoreInputs &in, bool in_reset, bool check_ready, Cycle cycle);
  void drive(CoreOutputs &out);
  void core_reset();
  bool idle() const { return writes_.empty() && reads_.empty(); }

  std::function<void(const OpPtr &, Cycle)> on_write_accept;
  std::function<void(const OpPtr &, Cycle)> on_write_done;

  unsigned bready_percent = 100;
  unsigned rready_percent = 100;
  // Requests a channel presents before the oldest one is answered
  size_t max_outstanding = 1;

 private:
  OpPtr presenting(std::deque<OpPtr> &ops, bool AxilOp::*done) const;
  lnt::Rng &rng_;
  std::deque<OpPtr> writes_;
  std::deque<OpPtr> reads_;
  CoreOutputs driven_;
  OpPtr aw_op_;
  OpPtr w_op_;
  OpPtr ar_op_;
  bool bvalid_seen_ = false;
  uint8_t bresp_seen_ = 0;
  bool rvalid_seen_ = false;
  uint8_t rresp_seen_ = 0;
  uint32_t rdata_seen_ = 0;
};

// Expected register behaviour outside the sample stream
enum class ReadKind { kValue, kVolatile, kError };

class RegModel {
 public:
  RegModel();
  void reset();
  // Expected response of a write and its effect; true for OKAY
  bool write(uint32_t addr, uint32_t data, uint8_t strb);
  // Whether a write would be taken, without its effect
  bool write_allowed(uint32_t addr, uint32_t data, uint8_t strb) const;
  ReadKind read(uint32_t addr, uint32_t &value);
  void count_refused();
  static bool smp_config_register(uint32_t addr);

  // IRQ status as far as the model knows it. An event that the model sees
  // only roughly in time leaves its bit unsettled for a while, and a clear
  // that meets such an event leaves it unknown until the next clean event.
  uint32_t irq_status() const { return irq_status_; }
  uint32_t irq_enable() const { return irq_enable_; }
  // Bits the model cannot vouch for at a read made from cycle from on
  uint32_t irq_unsure_mask(Cycle from) const;
  void irq_event(unsigned bit, Cycle now);
  void irq_clear(uint32_t bits, Cycle now);
  void irq_pending(unsigned bit) { pending_mask_ |= 1u << bit; }
  bool settled(unsigned bit, Cycle now) const;
  static constexpr Cycle kSettleCycles = 64;

  uint32_t reg_refused = 0;
  uint32_t sample_gaps = 0;
  uint32_t tmark_lo = 0;
  uint32_t tmark_hi = 0;
  lnt::SmpIn smp;

 private:
  struct Channel {
    uint32_t mode;
    uint32_t spacing;
    uint32_t codes;
    uint32_t profile;
    uint32_t tag;
  };
  uint32_t ctrl_ = 0;
  uint32_t scratch_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t pending_mask_ = 0;
  uint32_t unknown_mask_ = 0;
  std::array<Cycle, 32> event_cycle_{};
  std::array<Cycle, 32> clear_cycle_{};
  std::array<Channel, LNT_NUM_CHANNELS> channels_{};
};

// Captured samples of the sample domain
struct Capture {
  uint32_t segment;  // counts sample resets
  uint64_t count;    // captured samples since the sample reset ended
  uint8_t raw_i;
  uint8_t raw_q;
  bool epoch;
  bool epoch_known;
  uint64_t time_ps;
};

struct SourceConfig {
  bool quantized = false;
  lnt::QuantizerConfig quantizer;
  std::vector<lnt::SatelliteParams> satellites;
  double noise_sigma = 1.0;
  unsigned epoch_spacing_min = 0;  // 0 turns the measurement epoch off
  unsigned epoch_spacing_max = 0;
};

class SampleSide {
 public:
  explicit SampleSide(uint64_t seed);
  void set_drift(unsigned amplitude_ps, unsigned step_ps);
  // The next edges come this far apart instead, after any forced before
  void force_period(uint32_t period_ps, unsigned edges) { forced_.emplace_back(period_ps, edges); }
  bool period_forced() const { return !forced_.empty(); }
  uint32_t start_phase();
  uint32_t next_period();
  void set_source(const SourceConfig &config, uint64_t seed);
  void edge(uint64_t now, bool time_mark_seen, uint8_t &next_i, uint8_t &next_q, bool &next_rst_n,
            bool &epoch_value, uint32_t &epoch_delay);
  void request_reset(unsigned edges) { reset_request_ = edges; }
  bool in_reset() const { return !rst_seen_; }
  bool reset_pending() const { return reset_request_ != 0 || reset_left_ != 0; }
  uint64_t edges() const { return edge_count_; }
  uint64_t captured() const { return capture_count_; }
  uint32_t segment() const { return segment_; }
  const std::vector<Capture> &log() const { return log_; }

  // Time mark the host has armed
  void expect_mark(uint64_t target);
  bool mark_armed() const { return mark_armed_; }
  unsigned marks_fired() const { return marks_fired_; }

  std::function<void(uint64_t)> on_reset_start;
  std::function<void()> on_mark;

 private:
  lnt::Rng rng_;
  lnt::Rng source_rng_;
  SourceConfig source_;
  std::unique_ptr<lnt::Synthesizer> synth_;
  std::unique_ptr<lnt::Quantizer> quantizer_;
  int64_t phase_ps_ = 0;
  unsigned drift_amplitude_ = 0;
  unsigned drift_step_ = 0;
  int drift_direction_ = 1;
  std::deque<std::pair<uint32_t, unsigned>> forced_;
  uint64_t edge_count_ = 0;
  bool rst_seen_ = false;
  bool rst_driven_ = false;
  unsigned reset_request_ = 0;
  unsigned reset_left_ = 0;
  unsigned initial_reset_ = 4;
  uint32_t segment_ = 0;
  uint64_t capture_count_ = 0;
  uint8_t driven_i_ = 0;
  uint8_t driven_q_ = 0;
  std::vector<Capture> log_;
  // meas_epoch level as sampled at the next edge, and the synchronizer view
  bool epoch_level_ = false;
  bool epoch_sampled_prev_ = false;
  unsigned epoch_high_left_ = 0;
  uint64_t epoch_next_rise_ = 0;
  std::deque<uint64_t> epoch_flag_edges_;
  uint64_t epoch_quiet_until_ = 0;
  uint64_t epoch_unknown_until_ = 0;
  // time mark
  bool mark_armed_ = false;
  uint64_t mark_target_ = 0;
  uint32_t mark_segment_ = 0;
  unsigned marks_fired_ = 0;
  bool last_capture_valid_ = false;
  Capture last_capture_{};
};

// Delivered samples against the model, through resets and register writes
struct Delivered {
  int8_t i;
  int8_t q;
  uint64_t index;
  bool epoch;
  bool blank;
  bool gap;
  Cycle cycle;
};

class StreamChecker {
 public:
  StreamChecker(const std::vector<Capture> &log, const lnt::SmpResetValues &reset_values);
  void deliver(const Delivered &sample);
  void core_reset(uint64_t time_ps, Cycle cycle);
  void sample_reset(uint32_t segment, bool gap_expected);
  // While on, every sample with the gap flag may follow lost captures, and
  // the checker aligns again from it (a FIFO overflow)
  void allow_overflow(bool on) { overflow_ok_ = on; }
  void add_write(uint32_t addr, uint32_t value, Cycle accept);
  void write_done(Cycle done);
  bool locked() const { return state_ == State::kLocked && !resync_armed_; }
  bool writes_settled(Cycle now) const;
  uint64_t delivered() const { return delivered_; }
  uint64_t syncs() const { return syncs_; }

  // Model events on the delivered samples, for the IRQ and counter checks
  struct Events {
    uint64_t hist_ready = 0;
    uint64_t blanked = 0;
    uint64_t gaps = 0;
  };
  Events events;

  struct History {
    Cycle cycle;
    uint32_t dc_est;
    uint64_t index;
    uint64_t blanked;
    uint32_t hist_seq;
  };

  // The model after the last delivered sample. The checks of register reads
  // below also drop the model states that the read rules out.
  const lnt::SmpIn &model() const { return candidates_.front().model; }
  bool banks_match(uint32_t seq, const std::array<uint32_t, 16> &bank);
  bool dc_est_seen(uint32_t value, Cycle from, Cycle to);
  bool index_seen(uint64_t value, Cycle from, Cycle to);
  bool blanked_seen(uint64_t value, Cycle from, Cycle to);
  bool hist_seq_seen(uint32_t value, Cycle from, Cycle to);
  size_t backlog() const { return log_.size() - next_capture_; }

  static constexpr unsigned kSyncLength = 8;
  static constexpr unsigned kMaxSkipped = 64;
  static constexpr Cycle kWriteLatency = 24;
  static constexpr Cycle kNever = ~Cycle(0);
  static constexpr size_t kSearchWindow = 256;
  static constexpr size_t kHistoryLength = 64;
  static constexpr size_t kMaxCandidates = 16;

 private:
  enum class State { kSync, kLocked };
  struct Candidate {
    lnt::SmpIn model;
    size_t applied = 0;
    std::deque<std::pair<uint32_t, std::array<uint32_t, 16>>> banks;
    std::deque<History> history;
  };
  struct Write {
    uint32_t addr;
    uint32_t value;
    Cycle accept;
    Cycle done;
  };
  Candidate fresh_candidate(Cycle cycle) const;
  static void step(Candidate &candidate, const Capture &capture, bool gap, Cycle cycle,
                   lnt::SmpOut &out);
  bool prune(const std::function<bool(const Candidate &)> &keep);
  bool seen(Cycle from, Cycle to, const std::function<bool(const History &)> &field);
  static bool same(const lnt::SmpOut &expected, const Delivered &seen, bool epoch_known);
  static bool same_state(const Candidate &a, const Candidate &b);
  void check_next(const Delivered &sample);
  void try_sync();
  void start_lenient_sync(const Delivered &sample);
  void account(const Candidate &before, const Candidate &after);

  const std::vector<Capture> &log_;
  lnt::SmpResetValues reset_values_;
  std::vector<Candidate> candidates_;
  std::vector<Write> writes_;
  State state_ = State::kSync;
  bool resync_armed_ = false;
  bool lenient_ = false;
  bool overflow_ok_ = false;
  bool sync_gap_ = false;
  uint64_t sync_after_ps_ = 0;
  uint32_t sync_segment_ = 0;
  size_t sync_from_ = 0;
  size_t next_capture_ = 0;
  uint32_t locked_segment_ = 0;
  std::vector<Delivered> sync_buffer_;
  uint64_t delivered_ = 0;
  uint64_t syncs_ = 0;
};

// Everything the test bodies reach
class Bench {
 public:
  Bench(const std::string &test, uint64_t seed);

  // Simulator side
  void smp_edge(uint64_t now, bool time_mark_seen, uint8_t &next_i, uint8_t &next_q,
                bool &next_rst_n, bool &epoch_value, uint32_t &epoch_delay);
  bool core_edge(const CoreInputs &in, CoreOutputs &out);

  // Host side: plain waits
  void wait_cycles(unsigned cycles);
  void wait_op(const OpPtr &op, unsigned timeout = 2000);
  void wait_until(const std::function<bool()> &condition, unsigned timeout, const char *what);
  void wait_samples(uint64_t samples);
  void wait_locked();

  // Host side: register access at pin level, no checks
  OpPtr start_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  OpPtr start_read(uint32_t addr);
  uint8_t raw_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  uint8_t raw_read(uint32_t addr, uint32_t &data);

  // Host side: register access checked against the register model
  void write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  uint32_t read(uint32_t addr);
  void expect_read(uint32_t addr, uint32_t expected, uint32_t mask, const char *what);
  void check_counters();
  void check_irq_status();
  void check_irq_pin();

  // Host side: resets
  void request_core_reset(unsigned cycles) { core_reset_left_ = cycles; }
  // True at the last edge of a core reset, so what the host drives now meets rst_core_n high
  bool core_reset_ending() const {
    return core_in_reset && core_reset_left_ == 0 && initial_core_reset_ == 0;
  }

  // Host side: the end of a test
  void finish_checks();

  lnt::Rng rng;
  lnt::Rng delay_rng;
  SampleSide smp;
  AxilMaster axil;
  RegModel regs;
  StreamChecker stream;
  HostTask task;
  AxiMemory axi;

  // Every delivered sample, for tests that replay the stream through a model
  std::function<void(const Delivered &)> on_deliver;

  std::string test_name;
  uint64_t seed;
  Cycle cycle = 0;
  bool irq = false;
  bool core_in_reset = true;
  unsigned max_delay = 3;  // random valid delays on AW, W and AR
  bool verbose = false;  // print every register access and stream event
  // Freeze the handshakes of lnt_dump's integration and symbol outputs, as a
  // stalled consumer would (see lnt_tb.sv)
  bool hold_integrations = false;
  bool hold_symbols = false;
  uint64_t blanked_base = 0;  // model count when BLANKED was last cleared
  Cycle last_read_accept = 0;
  Cycle last_read_resp = 0;

  // Core cycles by which a register read may lag or lead the stream
  static constexpr Cycle kReadSlack = 40;

 private:
  void core_reset_seen(uint64_t now);
  bool core_rst_driven_ = false;
  bool core_rst_seen_prev_ = true;
  unsigned core_reset_left_ = 0;
  unsigned initial_core_reset_ = 80;
  bool dma_reported_ = false;
};

extern Bench *bench;

// Test registry
struct TestInfo {
  std::function<void(Bench &)> body;
  uint64_t watchdog;
};
std::map<std::string, TestInfo> &tests();

struct TestRegistration {
  TestRegistration(const char *name, uint64_t watchdog, std::function<void(Bench &)> body) {
    tests()[name] = TestInfo{std::move(body), watchdog};
  }
};

}  // namespace lnt_tb

#endif
