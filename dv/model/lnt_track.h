// Correlator path of the reference model: NCOs, correlators and integrate-and-dump
#ifndef LNT_TRACK_H
#define LNT_TRACK_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "lnt_model.h"

namespace lnt {

constexpr unsigned kChannels = 24;
constexpr unsigned kCorrelators = 9;
constexpr unsigned kCodeEntries = 64;
constexpr unsigned kSecEntries = 64;
constexpr unsigned kCodeRamWords = 65536;
constexpr unsigned kSecRamWords = 4096;
constexpr unsigned kHalfEpochTicks = 1023;
constexpr unsigned kB1cTicks = 20460;
constexpr uint32_t kNhCodeReset = 0x00072B20u;
constexpr unsigned kCarrierEntries = 32;
constexpr unsigned kDitherShift = 12;
constexpr uint16_t kDitherSeed = 0xACE1u;
constexpr uint16_t kDitherMask = 0xB400u;
constexpr uint16_t kPrbsSeed = 0x7FFFu;
constexpr uint16_t kPrbsMask = 0x6000u;

enum Correlator : unsigned {
  kB1iE = 0,
  kB1iP = 1,
  kB1iL = 2,
  kPilotP = 3,
  kPilotE = 4,
  kPilotL = 5,
  kBoc6P = 6,
  kDataP = 7,
  kNoise = 8
};

enum Mode : unsigned {
  kModeOff = 0,
  kModeB1iLegacy = 1,
  kModeB1iBpskLike = 2,
  kModeB1cPilot = 3,
  kModeB1cDataPilot = 4,
  kModeJoint = 5
};

// Shadow fields, in the bit order of NCO_COMMIT.FIELDS and NCO_STATUS.PENDING
enum ShadowField : unsigned {
  kFieldB1cFreq = 1u << 0,
  kFieldB1iFreq = 1u << 1,
  kFieldCodeFreq = 1u << 2,
  kFieldSlew = 1u << 3,
  kFieldStep = 1u << 4
};

enum RunState : unsigned { kStopped = 0, kStarting = 1, kRunning = 2 };

bool mode_has_b1i_data(unsigned mode);
bool mode_has_b1c(unsigned mode);

// Context of one channel, in the form written back for the next sample
struct NcoContext {
  uint64_t b1c_phase = 0;  // cycle count in 63:32
  uint32_t b1c_freq = 0;
  uint64_t b1i_phase = 0;
  uint32_t b1i_freq = 0;
  uint32_t tick = 0;
  uint32_t frac = 0;
  uint32_t code_freq = 0;
  int32_t slew_rate = 0;
  uint32_t slew_count = 0;
  uint32_t epoch = 0;
  uint16_t dither = 0;
  uint16_t prbs = 0;
};

// NCO staging registers, the context of the next start
struct Staging {
  uint32_t b1c_phase = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_phase = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_frac = 0;
  uint32_t code_tick = 0;
  uint32_t code_freq = 0;
  uint32_t epoch = 0;
  uint64_t start = 0;
};

// Values of the five shadow fields
struct ShadowValues {
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_freq = 0;
  int32_t slew_rate = 0;
  uint32_t slew_count = 0;
  uint32_t step = 0;  // bit 0 B1C half cycle, bit 1 B1I half cycle
};

// Channel configuration registers, decoded
struct ChannelConfig {
  unsigned mode = kModeOff;
  unsigned epochs = 1;
  bool dump_rec_en = false;
  bool sym_en = false;
  unsigned spacing_b1i = 8;
  unsigned spacing_b1c = 4;
  unsigned code_b1i = 0;
  unsigned code_pilot = 0;
  unsigned code_data = 0;
  unsigned code_sec = 0;
  uint32_t profile = 0;
  unsigned tag = 0;
};

// Carrier wipe-off table and dither scale: entry k is COS[k] + j SIN[k], and
// D * 2^dither_shift is added to the phase before the entry index is taken,
// with a phase correction looked up by phase bits 29:24 in units of 2^19
constexpr unsigned kCorrectionCells = 64;
constexpr unsigned kCorrectionLsb = 19;
struct CarrierWipe {
  std::array<int, kCarrierEntries> cos_values{};
  std::array<int, kCarrierEntries> sin_values{};
  unsigned dither_shift = kDitherShift;
  std::array<int, kCorrectionCells> correction{};
  unsigned index(uint32_t phase, uint16_t dither) const {
    const uint32_t offset = uint32_t(int32_t(correction[(phase >> 24) % kCorrectionCells]) * (int32_t(1) << kCorrectionLsb));
    return (phase + (uint32_t(dither) << dither_shift) + offset) >> 27;
  }
};

// Secondary-code phases in force for a partial sum
struct Wipe {
  bool nh_valid = false;
  unsigned nh_offset = 0;
  bool sec_valid = false;
  unsigned sec_offset = 0;
};

using CorrelatorSums = std::array<int32_t, kCorrelators>;

// Half-epoch sums of one channel as the correlators hand them on (26-bit
// values, sign-extended). first marks the partial sum that holds the start
// sample, which is shorter than a half-epoch unless the start fell on its
// boundary. sample is the index of its last sample.
struct PartialSum {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  bool half = false;
  bool last = false;
  bool first = false;
  Wipe wipe;
  CorrelatorSums re{};
  CorrelatorSums im{};
  uint64_t sample = 0;
};

// One integration with the fields of intg_t and of the dump record. epoch is
// the epoch count after its last epoch and sample the index of its dump sample.
struct Integration {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned epochs = 0;
  unsigned mode = 0;
  bool first = false;
  bool step_b1c = false;
  bool step_b1i = false;
  uint32_t slew_count = 0;
  int32_t slew_rate = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_freq = 0;
  CorrelatorSums re{};
  CorrelatorSums im{};
  int64_t fll_cross = 0;
  int64_t fll_dot = 0;
  bool dump_rec_en = false;
  uint64_t sample = 0;
};

// A complete symbol. kind is 0 for B1I and 1 for B1C data, and epoch the
// epoch count after its last epoch. sym_en is CH_MODE.SYM_EN when it formed.
struct Symbol {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned kind = 0;
  unsigned tag = 0;
  int32_t re = 0;
  int32_t im = 0;
  bool sym_en = false;
  uint64_t sample = 0;
};

// Context of a running channel after the update of a measurement epoch sample
struct Latch {
  unsigned channel = 0;
  unsigned gen = 0;
  uint64_t sample = 0;
  NcoContext context;
};

// Outcome of a register access. kVolatile is an OKAY read whose value the
// model cannot pin to a cycle (live snapshot), and kNotHeld an address that
// belongs to another unit.
enum class Access { kOkay, kVolatile, kRefused, kNotHeld };

// Outcome of a GO
enum class StartResult { kRefused, kLate, kScheduled, kUncertain };

// The correlator path of all 24 channels. A host operation made between two
// calls of step() holds from the sample of the second call, so a commit, a
// phase write or an EPOCHS write made there applies at a dump on that sample
// or later, and a GO or STOP ends the old run before it. The testbench picks
// that sample for each register write from the write's response time.
class Track {
 public:
  Track();

  // Core reset: registers, channels and outputs. The SRAMs keep their words.
  void reset();

  // Register windows of the correlator path: CTRL.TRACK_EN, the channel
  // configuration, code memory, integrate-and-dump and NCO windows and the
  // two code SRAMs. LOOP_F_TICK is kept for the slew check and answers kNotHeld.
  Access write(uint32_t address, uint32_t value);
  Access read(uint32_t address, uint32_t &value);

  // The loop's shadow port: same rules as a host commit, without a response
  void loop_commit(unsigned channel, unsigned gen, unsigned fields, const ShadowValues &values);

  // Shortcuts for tests and harnesses, each equal to the register writes
  void load_code(unsigned entry, unsigned base_word, const Chips &chips);
  void load_secondary(unsigned entry, unsigned base_word, const Chips &chips);
  bool set_config(unsigned channel, const ChannelConfig &config);
  void stage(unsigned channel, const Staging &staging);
  StartResult go(unsigned channel);
  void stop(unsigned channel);
  bool commit(unsigned channel, unsigned fields, unsigned gen, const ShadowValues &values);
  void set_nh_phase(unsigned channel, bool valid, unsigned offset);
  void set_sec_phase(unsigned channel, bool valid, unsigned offset);
  void set_track_enable(bool enable);

  // Sequencer limits on N (lnt_seqctl_if): single_epoch in HANDOFF and
  // PULL_IN, pilot_confirmed once the pilot polarity is confirmed. The
  // single_epoch value in force from a dump also selects the B1I prompt for
  // the FLL in modes 2 and 5.
  void set_sequencer(unsigned channel, bool single_epoch, bool pilot_confirmed);

  // A start whose S0 lay less than 4,096 samples ahead of the GO may miss
  // its sample. The testbench resolves that case from NCO_STATUS.START_LATE.
  void resolve_start_late(unsigned channel);

  // One delivered sample, in index order
  void step(const SmpOut &sample);

  // Outputs, oldest first. The caller drains them.
  std::deque<PartialSum> &partial_sums() { return partial_sums_; }
  std::deque<Integration> &integrations() { return integrations_; }
  std::deque<Symbol> &symbols() { return symbols_; }
  std::deque<Latch> &latches() { return latches_; }
  void set_record_partial_sums(bool enable) { record_partial_sums_ = enable; }

  // State readbacks
  const NcoContext &context(unsigned channel) const { return channels_[channel].context; }
  RunState run_state(unsigned channel) const { return channels_[channel].run; }
  unsigned generation(unsigned channel) const { return channels_[channel].gen; }
  unsigned pending_fields(unsigned channel) const { return channels_[channel].pending_fields; }
  unsigned integration_length(unsigned channel) const { return channels_[channel].n_cur; }
  uint32_t nco_status(unsigned channel) const;
  const ChannelConfig &config(unsigned channel) const { return channels_[channel].config; }
  uint64_t next_index() const { return next_index_; }
  uint64_t stale_drops() const { return stale_drops_; }
  bool start_guaranteed(unsigned channel) const { return channels_[channel].start_guaranteed; }

  // The specified carrier table and dither. A study harness may install
  // another wipe-off on its own instance; the default is always the specified one.
  static const CarrierWipe &specified_wipe();
  void set_carrier_wipe(const CarrierWipe &wipe) { carrier_wipe_ = wipe; }
  const CarrierWipe &carrier_wipe() const { return carrier_wipe_; }

  // Specified carrier table entries and one step of the dither LFSR and noise PRBS
  static int table_cos(unsigned k);
  static int table_sin(unsigned k);
  static uint16_t dither_step(uint16_t d);
  static uint16_t prbs_step(uint16_t z);

 private:
  struct CodeRef {
    uint32_t base = 0;
    uint32_t length = 0;
  };

  struct SymbolSum {
    bool active = false;
    unsigned offset = 0;
    uint32_t re = 0;
    uint32_t im = 0;
  };

  struct Channel {
    // Registers
    ChannelConfig config;
    Staging staging;
    ShadowValues host_shadow;
    uint32_t nh_phase_reg = 0;
    uint32_t sec_phase_reg = 0;
    bool single_epoch = false;
    bool pilot_confirmed = false;

    // Run control
    RunState run = kStopped;
    bool start_late = false;
    bool start_guaranteed = false;
    unsigned gen = 0;
    Staging start_copy;
    ChannelConfig run_config;
    CodeRef b1i;
    CodeRef pilot;
    CodeRef data;
    CodeRef sec;
    unsigned length = kB1iChips;
    bool b1i_active = false;
    bool pilot_active = false;
    bool data_active = false;

    // Pending shadow
    ShadowValues pending;
    unsigned pending_fields = 0;

    // NCO and correlators
    NcoContext context;
    bool load = true;
    bool first_psum = true;
    CorrelatorSums acc_re{};
    CorrelatorSums acc_im{};

    // Integration control, in force from the last dump
    unsigned n_cur = 1;
    unsigned epochs_done = 0;
    Wipe wipe;
    bool pull_in = false;
    bool applied_step_b1c = false;
    bool applied_step_b1i = false;
    uint32_t applied_slew_count = 0;
    int32_t applied_slew_rate = 0;
    bool first_integration = true;

    // Integrate-and-dump
    std::array<uint32_t, kCorrelators> sum_re{};
    std::array<uint32_t, kCorrelators> sum_im{};
    int64_t fll_cross = 0;
    int64_t fll_dot = 0;
    bool have_h1 = false;
    // FLL prompt of the epoch, chosen with its first half
    bool h1_b1i = false;
    // first-half sums of the FLL's early, prompt and late
    std::array<int64_t, 3> h1_re{};
    std::array<int64_t, 3> h1_im{};
    unsigned intg_epochs = 0;
    SymbolSum b1i_symbol;
    SymbolSum b1c_symbol;

    // Live snapshot for the register window
    NcoContext snapshot;
  };

  Access write_chcfg(unsigned channel, unsigned offset, uint32_t value);
  Access read_chcfg(unsigned channel, unsigned offset, uint32_t &value) const;
  Access write_code(uint32_t address, uint32_t value);
  Access read_code(uint32_t address, uint32_t &value) const;
  Access write_dump(uint32_t address, uint32_t value);
  Access read_dump(uint32_t address, uint32_t &value) const;
  Access write_nco(unsigned channel, unsigned offset, uint32_t value);
  Access read_nco(unsigned channel, unsigned offset, uint32_t &value);

  StartResult start_request(unsigned channel);
  void stop_channel(Channel &ch);
  bool shadow_commit(unsigned channel, unsigned fields, unsigned gen, const ShadowValues &values);
  void begin_run(unsigned channel);
  void process(unsigned channel, const SmpOut &sample);
  void close_half(unsigned channel, bool epoch_end, unsigned epoch_before, uint64_t sample);
  void dump(Channel &ch);
  void integrate(unsigned channel, const PartialSum &psum);
  void add_symbols(unsigned channel, const PartialSum &psum, const CorrelatorSums &wiped_re,
                   const CorrelatorSums &wiped_im);
  unsigned effective_length(const Channel &ch) const;
  int code_chip(const CodeRef &code, uint32_t chip) const;
  int sec_chip(const CodeRef &code, uint32_t chip) const;
  Wipe wipe_from_registers(const Channel &ch) const;

  std::array<Channel, kChannels> channels_;
  CarrierWipe carrier_wipe_ = specified_wipe();
  std::vector<uint32_t> code_ram_;
  std::vector<uint32_t> sec_ram_;
  std::array<CodeRef, kCodeEntries> code_entries_{};
  std::array<CodeRef, kSecEntries> sec_entries_{};
  uint32_t nh_code_ = kNhCodeReset;
  uint32_t ctrl_ = 0;
  uint32_t loop_f_tick_ = kLoopFTickReset;
  uint64_t next_index_ = 0;
  uint64_t stale_drops_ = 0;
  bool record_partial_sums_ = true;

  std::deque<PartialSum> partial_sums_;
  std::deque<Integration> integrations_;
  std::deque<Symbol> symbols_;
  std::deque<Latch> latches_;
};

}  // namespace lnt

#endif
