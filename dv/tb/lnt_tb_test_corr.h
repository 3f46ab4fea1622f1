// Correlator path against the reference model: the checker beside lnt_top and the host steps
#ifndef LNT_TB_TEST_CORR_H
#define LNT_TB_TEST_CORR_H

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "lnt_tb_steps.h"
#include "lnt_track.h"

namespace lnt_tb {

constexpr unsigned kCorrChannels = lnt::kChannels;
constexpr uint32_t kAllChannels = (1u << kCorrChannels) - 1;
constexpr uint32_t kCodeWordFast = 1u << 31;  // half a tick a sample, about ten times nominal

// What the monitor hands over from lnt_top
struct SeenIntegration {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned epochs = 0;
  bool first = false;
  bool underrun = false;
  bool lost = false;
  lnt::CorrelatorSums re{};
  lnt::CorrelatorSums im{};
  int64_t fll_cross = 0;
  int64_t fll_dot = 0;
  Cycle cycle = 0;
};

struct SeenSymbol {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned kind = 0;
  unsigned tag = 0;
  int32_t re = 0;
  int32_t im = 0;
  Cycle cycle = 0;
};

struct SeenLatch {
  bool active = false;
  unsigned gen = 0;
  uint32_t b1c_phase = 0;
  uint32_t b1c_cycles = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_phase = 0;
  uint32_t b1i_cycles = 0;
  uint32_t b1i_freq = 0;
  uint32_t frac = 0;
  uint32_t tick = 0;
  uint32_t code_freq = 0;
  uint32_t epoch = 0;
};

struct SeenLatchSet {
  uint64_t index = 0;
  std::array<SeenLatch, kCorrChannels> entries{};
  Cycle cycle = 0;
};

// A host access to state the model holds. Its sample window [first, last]
// holds every sample before which it may have taken effect.
enum class AccessKind { kModelWrite, kModelRead, kRegsWrite };

struct HostAccess {
  uint64_t id = 0;
  AccessKind kind = AccessKind::kModelWrite;
  OpPtr op;
  uint32_t addr = 0;
  uint32_t value = 0;
  uint32_t mask = 0;
  bool stops = false;
  Cycle cycle = 0;
  unsigned channel = 0;
  bool resolved = false;
  uint64_t first = 0;
  uint64_t last = 0;
};
using AccessPtr = std::shared_ptr<HostAccess>;

// Where a resolved access landed in the alternative that matched the design
struct Placement {
  uint64_t id = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t position = 0;
};

struct DumpAt {
  unsigned channel = 0;
  uint64_t sample = 0;
};

// Model and design side by side. Register accesses whose timing the
// specification leaves open fork the model into alternatives, one per
// distinct outcome, and the design's outputs prune them.
class CorrPath {
 public:
  explicit CorrPath(Bench &tb);
  ~CorrPath();
  CorrPath(const CorrPath &) = delete;
  CorrPath &operator=(const CorrPath &) = delete;

  // Host side: accesses to the correlator-path windows, CTRL and the
  // channel configuration, checked against the model
  OpPtr issue(uint32_t addr, uint32_t value);
  uint8_t complete(const OpPtr &op);
  uint8_t write(uint32_t addr, uint32_t value);
  uint32_t read(uint32_t addr);
  // Every channel in manual operation, then CTRL.TRACK_EN, so that no loop
  // update and no sequencer state change reaches the correlator path
  void enable_tracking();
  void expect_counter(unsigned n, uint32_t expected, const char *what);
  // Waits until the design has had time for every output, then compares the rest
  void settle();
  void detach();

  // Host side: steering
  uint64_t last_index() const;
  Cycle last_delivery() const;
  Cycle estimate_delivery(uint64_t index) const;
  void wait_for_index(uint64_t index);
  std::vector<DumpAt> upcoming_dumps(uint64_t samples) const;
  const lnt::Track &model() const;
  uint64_t stale_drops() const { return model().stale_drops(); }
  std::vector<Placement> placements() const;
  uint64_t matched_integrations(unsigned channel) const;
  uint64_t matched_symbols() const;
  uint64_t matched_latch_sets() const;
  uint64_t latched_entries() const;
  size_t alternatives() const { return variants_.size(); }
  bool resolved() const { return unresolved_.empty(); }
  uint64_t last_access_id() const { return next_id_ - 1; }
  const std::vector<uint64_t> &epoch_flags() const { return epoch_flags_; }

  // Called after every model step of the first alternative, with its partial sums
  std::function<void(lnt::Track &, const lnt::SmpOut &)> on_step;

  // Monitor side
  void sample(const lnt::SmpOut &sample, Cycle cycle);
  void integration(const SeenIntegration &seen);
  void symbol(const SeenSymbol &seen);
  void latch_set(const SeenLatchSet &seen);
  void monitor_error(const std::string &message);

  static constexpr Cycle kRoundCycles = 10;
  // A start or stop may drop work of the old run that left the slot this
  // many cycles before the write was accepted
  static constexpr Cycle kStopReach = 1000;
  // Longest time the design may take to hand on an output
  static constexpr Cycle kOutputLatency = 4000;
  static constexpr size_t kMaxAlternatives = 32;
  static constexpr size_t kDeliveryHistory = 1u << 16;

 private:
  struct Delivered {
    lnt::SmpOut sample;
    Cycle cycle;
  };
  struct Planned {
    AccessPtr access;
    uint64_t position;
  };
  template <typename T>
  struct Expected {
    T value;
    Cycle cycle;
  };
  struct ExpectedLatchSet {
    uint64_t index = 0;
    Cycle cycle = 0;
    uint32_t running = 0;
    std::array<lnt::Latch, kCorrChannels> latch{};
  };
  struct Variant {
    lnt::Track model;
    std::deque<Planned> planned;
    uint64_t last_position = 0;
    std::array<std::deque<Expected<lnt::Integration>>, kCorrChannels> expect_intg;
    std::array<std::deque<SeenIntegration>, kCorrChannels> seen_intg;
    std::array<std::deque<Expected<lnt::Symbol>>, kCorrChannels> expect_sym;
    std::array<std::deque<SeenSymbol>, kCorrChannels> seen_sym;
    std::deque<ExpectedLatchSet> expect_latch;
    std::deque<SeenLatchSet> seen_latch;
    std::vector<Placement> placements;
    std::array<uint64_t, kCorrChannels> matched_intg{};
    uint64_t matched_sym = 0;
    uint64_t matched_latch_sets = 0;
    uint64_t latched_entries = 0;
    std::string failure;
  };

  const Delivered *find(uint64_t index) const;
  bool accepted(const HostAccess &access, Cycle &at) const;
  uint64_t first_after(Cycle cycle) const;
  bool try_resolve(HostAccess &access);
  void plan(const AccessPtr &access);
  void check_read(Variant &variant, const HostAccess &access);
  void apply(Variant &variant, const HostAccess &access);
  void catch_up(lnt::Track &model, std::deque<Planned> &planned, uint64_t from, uint64_t to) const;
  void step(Variant &variant, const Delivered &delivered, bool first);
  void match(Variant &variant, bool final_pass);
  void fail(Variant &variant, const std::string &message);
  void prune();
  void advance();
  uint64_t horizon() const;
  AccessPtr track(AccessKind kind, const OpPtr &op, uint32_t addr, uint32_t value);

  Bench &tb_;
  std::deque<Delivered> samples_;
  uint64_t model_index_ = 0;
  bool started_ = false;
  std::vector<std::unique_ptr<Variant>> variants_;
  std::deque<AccessPtr> unresolved_;
  uint64_t next_id_ = 1;
  bool in_advance_ = false;
  bool draining_ = false;
  std::vector<uint64_t> epoch_flags_;
  std::deque<Cycle> delivery_cycles_;
  uint64_t delivery_base_ = 0;
};

// The checker the monitor reports to, if a test has one
extern CorrPath *corr_path;

// Channel setup shared by the tests
struct ChannelPlan {
  unsigned mode = lnt::kModeB1cPilot;
  unsigned epochs = 1;
  unsigned spacing_b1i = 8;
  unsigned spacing_b1c = 4;
  unsigned code_b1i = 0;
  unsigned code_pilot = 0;
  unsigned code_data = 0;
  unsigned code_sec = 0;
  unsigned tag = 0;
  bool nh_valid = false;
  unsigned nh_offset = 0;
  bool sec_valid = false;
  unsigned sec_offset = 0;
  lnt::Staging staging;
};

uint32_t ch_mode_value(const ChannelPlan &plan);
uint32_t nco_reg(unsigned channel, uint32_t offset);
void configure_channel(CorrPath &corr, unsigned channel, const ChannelPlan &plan);
void stage_channel(CorrPath &corr, unsigned channel, const lnt::Staging &staging);
uint8_t go(CorrPath &corr, unsigned channel);
void commit(CorrPath &corr, unsigned channel, unsigned fields, unsigned gen,
            const lnt::ShadowValues &values);
void write_shadows(CorrPath &corr, unsigned channel, unsigned fields,
                   const lnt::ShadowValues &values);
unsigned generation(CorrPath &corr, unsigned channel);

// Codes through the register window. Entry e takes the B1I code, e + 1 the
// pilot and e + 2 the data code, and secondary entry s the pilot secondary code.
struct CodeEntries {
  unsigned b1i = 0;
  unsigned pilot = 0;
  unsigned data = 0;
  unsigned sec = 0;
};
CodeEntries load_codes(CorrPath &corr, const lnt::CodeSet &codes, unsigned entry,
                       unsigned word_base, unsigned sec_entry, unsigned sec_word_base);
ChannelPlan plan_for(const CodeEntries &codes, unsigned mode, unsigned epochs);
void start_channel(CorrPath &corr, unsigned channel, const ChannelPlan &plan);

// Satellites of a synthesized source, with the codes the sample side gives them
struct SignalPlan {
  SourceConfig source;
  uint64_t seed = 0;
  std::vector<lnt::CodeSet> codes;
  // design sample index of synthesizer sample 0, known to a few samples
  int64_t offset = 0;
};
SignalPlan signal_plan(Bench &tb, const std::vector<lnt::SatelliteParams> &satellites,
                       unsigned epoch_min, unsigned epoch_max);
void start_signal(Bench &tb, CorrPath &corr, SignalPlan &plan);

// Staging that follows a satellite from design sample s0 on, in the given mode
lnt::Staging follow(const SignalPlan &plan, unsigned satellite, unsigned mode, uint64_t s0);
uint32_t carrier_word(double hz);
uint32_t b1i_word_for(uint32_t b1c_word);

// Test ends: loss counters, the stale count and a summary
void finish_corr(CorrPath &corr, uint64_t stale_expected_min, uint64_t stale_expected_max);

}  // namespace lnt_tb

#endif
