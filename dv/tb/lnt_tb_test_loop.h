// Closed-loop and DMA tests: host steps, ring reader and the replay of records through the model
#ifndef LNT_TB_TEST_LOOP_H
#define LNT_TB_TEST_LOOP_H

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "lnt_records.h"
#include "lnt_tb_steps.h"
#include "lnt_tb_test_corr.h"
#include "lnt_track.h"

namespace lnt_tb {

constexpr uint64_t kEpochSampleCount = 40000;
constexpr unsigned kLoopChannels = lnt::kChannels;

// Loop bandwidths of one profile in Hz, turned into coefficients by the
// firmware formulas of the specification
struct LoopProfile {
  double pll_hz = 0.0;
  double fll_hz = 0.0;
  double dll_hz = 0.0;
  double sc_hz = 0.0;
  unsigned pullin_log2 = 4;
  // Pull-in designs: a second-order PLL (PLL_K3 = 0, w = B/0.53, K1 = 1.414 w,
  // K2 = w^2 T0) and a first-order FLL (FLL_K2 = 0)
  bool pll_second_order = false;
  bool fll_second_order = true;
  // PROF_PULLIN_AVG: code corrections in PULL_IN (1 to 3) and the one-epoch
  // FLL discriminator in place of e_f
  unsigned rounds = 1;
  bool fll_long = false;
};

// Register value of coefficient K with unit factor U: the largest shift that
// keeps the mantissa within 24 signed bits
uint32_t coefficient_register(double k, double unit);

struct ProfileRegisters {
  std::array<uint32_t, 9> coefficients{};  // PLL K1 K2 K3, FLL K1 K2, DLL K1 K2, SC K1 K2
  uint32_t pullin_avg = 4;
};
// dll_gain is g of the DLL formula, the code error in ticks per unit of D
ProfileRegisters profile_registers(const LoopProfile &profile, double dll_gain);

// Sequencer and discriminator settings of a closed-loop run
struct SequencerPlan {
  uint32_t dwell_pullin = 120;
  uint32_t dwell_pll = 50;
  uint32_t loss_count = 20;
  uint32_t pll_lock_thr = 0x4CCD;
  uint32_t code_lock_thr = 0x1A00;
  uint32_t lock_filter = 4;
  uint32_t sc_lock_thr = 0x4CCD;
  uint32_t dwell_sc = 50;
  uint32_t ambig_epochs = 50;
  uint32_t fallback_dwell = 1000;
  uint32_t retry_limit = 0x303;
};

struct RingPlan {
  bool enable = false;
  uint64_t base = 0;
  uint32_t size = 16;
  uint32_t thresh = 0;
};

struct DmaPlan {
  std::array<RingPlan, 2> rings{};
  unsigned cache = 3;
  unsigned prot = 0;
  unsigned max_len = 15;
};

struct LoopChannel {
  unsigned mode = lnt::kModeB1cPilot;
  unsigned epochs = 1;
  bool dump_rec = true;
  bool sym = false;
  unsigned spacing_b1i = 8;
  unsigned spacing_b1c = 4;
  unsigned satellite = 0;
  unsigned tag = 0;
  unsigned profile_pullin = 0;
  unsigned profile_lock = 1;
  unsigned profile_coherent = 1;
  unsigned profile_freq = 0;
};

// One received record with where it was found
struct RingRecord {
  unsigned ring = 0;
  uint32_t offset = 0;
  Cycle cycle = 0;
  std::vector<uint64_t> words;
};

// The correlator-path model driven by the delivered samples, with the NCO
// words, slews and steps taken from the dump records. Each dump record's sums
// and each measurement record's latched fields are checked against it.
class Replay {
 public:
  Replay();
  lnt::Track &model() { return model_; }

  void add_sample(const lnt::SmpOut &sample);
  // A host action that takes effect before the sample of this index
  void at(uint64_t index, std::function<void(lnt::Track &)> action);
  void track(unsigned channel);
  // A channel that runs on its staged words (manual operation): its dump
  // records are matched by epoch, so a dropped record only goes missing
  void track_open_loop(unsigned channel);
  // A stop. The integration it cuts has no record, so the words the last dump
  // applied are unknown, unless the host read them from the stopped channel
  // and passes them here. Symbols that run past a dump with unknown words are
  // matched on their header, kind and tag only.
  void close(unsigned channel);
  void close(unsigned channel, const lnt::ShadowValues &words);
  // Generation of the run the channel is tracked for (NCO_STATUS.GEN after its
  // GO). Records and model outputs of any other generation are left out, so a
  // restart can overtake the old run's records and work in flight.
  void set_generation(unsigned channel, unsigned gen);
  uint64_t other_generation(unsigned channel) const { return channels_[channel].other_generation; }

  void dump_record(const lnt::DumpRecord &record);
  void meas_record(const lnt::MeasRecord &record);
  void symbol_record(const lnt::SymbolRecord &record);
  // Latches are compared only for epoch samples in [from, until]
  void set_meas_window(uint64_t from, uint64_t until);

  // Steps the model as far as the records allow
  void advance();
  // At the end: nothing may be left unmatched that the model reached
  void final_checks();

  uint64_t replayed() const { return next_index_; }
  uint64_t matched_dumps(unsigned channel) const { return channels_[channel].matched_dumps; }
  uint64_t matched_meas(unsigned channel) const { return channels_[channel].matched_meas; }
  uint64_t matched_symbols() const { return matched_symbols_; }
  // Symbols matched without their sums, past a dump whose words were unknown
  uint64_t unchecked_symbols() const { return unchecked_symbols_; }
  // Integrations of an open-loop channel the model closed without a record
  uint64_t missing_dumps(unsigned channel) const { return channels_[channel].open_intg.size(); }
  const std::vector<lnt::DumpRecord> &dumps(unsigned channel) const {
    return channels_[channel].records;
  }
  unsigned errors() const { return errors_; }

  // Sees the model's outputs after each sample, before the replay takes them
  std::function<void(lnt::Track &)> on_outputs;

 private:
  struct Action {
    uint64_t index;
    std::function<void(lnt::Track &)> apply;
  };
  struct Channel {
    bool tracked = false;
    bool open_loop = false;
    bool closed = false;
    std::deque<lnt::Integration> open_intg;
    uint64_t last_dump_sample = 0;
    uint64_t optional_from = ~uint64_t(0);
    // Dump sample after which the model ran on words no record or read gave
    uint64_t unknown_words_from = ~uint64_t(0);
    bool stop_words_valid = false;
    lnt::ShadowValues stop_words;
    std::vector<lnt::DumpRecord> records;
    size_t emitted = 0;
    size_t committed = 0;
    std::deque<lnt::MeasRecord> meas;
    std::deque<lnt::Latch> latches;
    std::deque<lnt::SymbolRecord> symbols;
    std::deque<lnt::Symbol> model_symbols;
    uint64_t matched_dumps = 0;
    uint64_t matched_meas = 0;
    int gen = -1;
    uint64_t other_generation = 0;
  };
  bool other_run(Channel &channel, unsigned gen);
  bool blocked();
  void commit_next(unsigned channel);
  void collect();
  void match_meas(unsigned channel, bool final_pass);
  void match_symbols(unsigned channel, bool final_pass);
  void match_open_loop(unsigned channel);
  void fail(const char *format, ...) __attribute__((format(printf, 2, 3)));

  lnt::Track model_;
  std::deque<lnt::SmpOut> samples_;
  uint64_t next_index_ = 0;
  bool have_samples_ = false;
  std::deque<Action> actions_;
  std::array<Channel, kLoopChannels> channels_;
  uint64_t meas_from_ = ~uint64_t(0);
  uint64_t meas_until_ = 0;
  uint64_t matched_symbols_ = 0;
  uint64_t unchecked_symbols_ = 0;
  unsigned errors_ = 0;
};

// Host side of a closed-loop or DMA test
class LoopHarness {
 public:
  explicit LoopHarness(Bench &tb);
  ~LoopHarness();
  LoopHarness(const LoopHarness &) = delete;
  LoopHarness &operator=(const LoopHarness &) = delete;

  // Registers. CTRL and the channel configuration go through the bench's
  // register model, the rest is checked for an OKAY response here.
  void write(uint32_t addr, uint32_t value);
  uint8_t write_expect(uint32_t addr, uint32_t value, uint8_t resp);
  uint32_t read(uint32_t addr);
  uint32_t counter(unsigned n);

  // Stimulus
  void start_signal(const std::vector<lnt::SatelliteParams> &satellites, unsigned epoch_min,
                    unsigned epoch_max);
  lnt::Staging truth(unsigned satellite, unsigned mode, uint64_t s0) const;
  // Staging as a handoff would give it, off the truth by these errors. In
  // mode 1 the Doppler error applies to the B1I word.
  lnt::Staging handoff(unsigned satellite, unsigned mode, uint64_t s0, double doppler_error_hz,
                       double code_error_ticks) const;
  // Continues the signal from the next sample with satellite k's parameters
  // changed by edit (a power or a component switched, say) on the same time
  // base, so code, carrier and data run on unbroken. The truth keeps the old
  // parameters for the samples before the change. No Doppler acceleration.
  void change_satellite(unsigned k, const std::function<void(lnt::SatelliteParams &)> &edit);
  double truth_doppler(unsigned satellite, uint64_t index) const;
  double truth_ticks(unsigned satellite, uint64_t index) const;
  uint64_t last_index() const { return last_index_; }
  void load_satellite(unsigned satellite);
  void write_profile(unsigned profile, const LoopProfile &loop, double dll_gain);
  void write_sequencer(const SequencerPlan &plan);
  void configure(unsigned channel, const LoopChannel &setup);
  // The ten staging registers of a channel, in register order
  void write_staging(unsigned channel, const lnt::Staging &staging);
  // before_go runs after the staging writes, right before the GO write
  void start(unsigned channel, const lnt::Staging &staging,
             const std::function<void()> &before_go = nullptr);
  // With read_words, the carrier and code words are read from the stopped
  // channel and handed to the replay as those of the integration the stop cut,
  // once the records of the dumps before the stop have arrived. Only for a
  // channel whose last dump applied no slew and no step.
  void stop(unsigned channel, bool read_words = false);
  void set_sec_phase(unsigned channel, bool valid, unsigned offset);
  void set_nh_phase(unsigned channel, bool valid, unsigned offset);
  uint32_t seq_state(unsigned channel);

  // The sequencer writes the phase registers itself (bit sync). A watched
  // channel's registers are read at each service, and a change is handed to
  // the replay, which applies it at the channel's next dump as for a host
  // write. The poll must come before that dump, so integrations must be
  // longer than a service interval.
  void watch_phases(unsigned channel);
  struct PhaseWrite {
    unsigned channel = 0;
    bool nh = false;
    uint32_t value = 0;
    uint64_t index = 0;
  };
  std::vector<PhaseWrite> phase_writes;

  // DMA and measurements
  void setup_dma(const DmaPlan &plan);
  void enable_measurements(bool enable);
  void set_ring_enable(unsigned ring, bool enable);

  // Waits while the rings are drained and the model replays
  void wait_cycles(unsigned cycles);
  void wait_samples(uint64_t samples);
  void wait_until(const std::function<bool()> &condition, uint64_t max_samples, const char *what);
  void service();
  std::array<bool, 2> drain{true, true};

  // Channels in manual operation keep their staged words
  bool manual = false;
  // Clears IRQ status bits of events the bench's register model does not see
  void clear_irq(uint32_t bits);
  // A core reset ends every run and restarts the sample index. at_release
  // runs in the first cycle after the release, before the harness catches up.
  void after_core_reset(const std::function<void()> &at_release = nullptr);
  // Measurement records may carry GAP, and the test checks the flag itself
  bool gap_allowed = false;

  // Dump and symbol records go to on_record only, for a test that matches
  // them itself
  bool own_dump_records = false;

  // Records as they left the rings
  std::vector<RingRecord> received;
  std::array<std::vector<lnt::MeasRecord>, kLoopChannels> meas;
  std::function<void(const RingRecord &)> on_record;
  uint32_t wptr(unsigned ring);
  lnt::RingReader &reader(unsigned ring) { return readers_[ring]; }

  // The end of a test: stops every channel, checks the loss counters and
  // clears what the bench's register model does not follow
  void finish(const std::vector<unsigned> &counters_allowed);

  Bench &tb;
  Replay replay;
  SignalPlan signal;
  std::array<LoopChannel, kLoopChannels> channels{};
  std::array<bool, kLoopChannels> started{};
  std::array<lnt::Staging, kLoopChannels> staged{};
  DmaPlan dma;
  uint64_t epoch_flags = 0;
  uint64_t first_epoch_flag = ~uint64_t(0);

 private:
  void on_sample(const Delivered &delivered);
  void find_offset();
  void poll_phases();
  void dispatch(const RingRecord &record);

  std::vector<lnt::Satellite> satellites_;
  // Signal before each change_satellite, valid for indices below until
  struct Segment {
    int64_t offset = 0;
    uint64_t until = 0;
    std::vector<lnt::Satellite> satellites;
  };
  std::vector<Segment> past_;
  const lnt::Satellite &truth_at(unsigned satellite, uint64_t index, uint64_t &n) const;
  std::deque<std::pair<uint8_t, uint8_t>> recent_;
  uint64_t last_index_ = 0;
  size_t signal_log_start_ = 0;
  bool offset_known_ = false;
  std::array<lnt::RingReader, 2> readers_;
  Cycle last_service_ = 0;
  std::array<bool, kLoopChannels> watched_{};
  std::array<uint32_t, kLoopChannels> nh_register_{};
  std::array<uint32_t, kLoopChannels> sec_register_{};
};

// Steps shared by the mode and corner tests

// Ring 0 starts 56 bytes below a 4 KB boundary of the 40-bit space, and ring
// 1 has a size no record length divides, so records split at its end
DmaPlan split_rings(unsigned max_len);

// A satellite with a random Doppler of up to 3 kHz and a rate of up to
// 20 Hz/s, starting at start_epoch of the frame (or a random one for -1)
lnt::SatelliteParams random_satellite(lnt::Rng &rng, double cn0, double start_epoch);

// Profiles from the firmware formulas. Pull-in closes a 40 Hz second-order
// PLL next to a 15 Hz first-order FLL with a 5 Hz DLL. Lock and coherent run
// a 30 Hz third-order PLL, a 2 Hz DLL and a 10 Hz subcarrier loop. The DLL
// gain follows the mode's DLL code.
constexpr unsigned kPullinProfile = 0;
constexpr unsigned kLockProfile = 1;
constexpr unsigned kCoherentProfile = 2;
void write_mode_profiles(LoopHarness &h, unsigned mode, unsigned spacing_b1i,
                         unsigned spacing_b1c, unsigned pullin_log2);

// Replica minus signal, from a measurement record and the truth
struct TruthError {
  double freq_hz = 0.0;  // controlled carrier word against the signal's Doppler
  double code_ticks = 0.0;
};
TruthError truth_error(LoopHarness &h, const lnt::MeasRecord &record, unsigned satellite);

// First sample from index on at which the signal's code crosses an epoch
// boundary, which is where a channel on the truth's words dumps
uint64_t next_epoch_edge(LoopHarness &h, unsigned satellite, uint64_t index);

// Combined delay of the specification from the latched fields of a record,
// in 2^-32 T_s, and the frame of 515,592,000 T_s
constexpr uint64_t kFrameTs = 515592000ull;
unsigned __int128 spec_combined_delay(const lnt::MeasRecord &record);
unsigned __int128 spec_code_delay(const lnt::MeasRecord &record);

}  // namespace lnt_tb

#endif
