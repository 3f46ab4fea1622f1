// Loop path of the reference model: correlator outputs, integration-level NCO,
// discriminators, loop filters, coefficient design and the channel sequencer
#ifndef LNT_LOOP_MODEL_H
#define LNT_LOOP_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "lnt_model.h"
#include "lnt_track.h"

namespace lnt {

// Loop constants and units
constexpr uint32_t kLoopFScReset = 0x5BA92A30u;
constexpr uint32_t kRecip110 = 39045157u;
constexpr uint32_t kRecip770 = 5577880u;
constexpr uint32_t kRecip763 = 5629053u;
constexpr double kAngleScale = 4294967296.0;  // 2^32 per cycle
constexpr double kRatioScale = 2147483648.0;  // 2^31 for one
constexpr double kHzToWord = 107.3741824;
constexpr double kDllUnit = 214.7483648;
constexpr unsigned kProfiles = 8;
constexpr unsigned kSamplesPerHalfEpoch = 20000;

enum SeqState : unsigned {
  kStateIdle = 0,
  kStateHandoff = 1,
  kStatePullIn = 2,
  kStatePllLock = 3,
  kStateScEnable = 4,
  kStateAmbiguity = 5,
  kStateCoherent = 6,
  kStateFallback = 7,
  kStateReacq = 8
};

enum SeqEvent : unsigned {
  kEventState = 1u << 0,
  kEventCodeLoss = 1u << 1,
  kEventCarrierLoss = 1u << 2,
  kEventScLoss = 1u << 3,
  kEventBitSync = 1u << 4,
  kEventPilot = 1u << 5,
  kEventAcqFail = 1u << 6,
  kEventStartLate = 1u << 7
};

enum SeqCommand : unsigned { kCmdAcquire = 1, kCmdStop = 2, kCmdManual = 3, kCmdAuto = 4 };

// SEQ_CH_STATE flag bits
constexpr uint32_t kStatePllLocked = 1u << 4;
constexpr uint32_t kStateCodeLocked = 1u << 5;
constexpr uint32_t kStateScLocked = 1u << 6;
constexpr uint32_t kStateNhValid = 1u << 7;
constexpr uint32_t kStateSecValid = 1u << 8;
constexpr uint32_t kStatePilotConfirmed = 1u << 9;
constexpr uint32_t kStateReqPending = 1u << 10;
constexpr uint32_t kStateManual = 1u << 11;

const char *state_name(unsigned state);

// Records of the loop path, field for field as force_t, intg_t, disc_t and loop_req_t
struct ForceWords {
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_freq = 0;
  int32_t slew_rate = 0;
  uint32_t slew_count = 0;
  bool step_b1c = false;
  bool step_b1i = false;
  uint32_t next_b1c_freq = 0;
  uint32_t next_b1i_freq = 0;
  unsigned next_epochs = 1;
  // (c - s) - round(c - s) after the closing dump sample, 2^32 per T_s
  int32_t delay_resid = 0;
};

struct IntgRecord {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned epochs = 1;
  unsigned mode = 0;
  bool first = false;
  bool underrun = false;
  bool lost = false;
  Wipe wipe;
  ForceWords force;
  CorrelatorSums re{};
  CorrelatorSums im{};
  int64_t fll_cross = 0;
  int64_t fll_dot = 0;
};

struct DiscRecord {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned epochs = 1;
  unsigned mode = 0;
  bool first = false;
  bool underrun = false;
  bool lost = false;
  Wipe wipe;
  ForceWords force;
  bool pref_pilot = false;
  bool four_quadrant = false;
  int32_t e_pll = 0;
  int32_t e_fll = 0;
  int32_t e_fll_long = 0;
  int32_t dll = 0;
  int32_t e_sc_coherent = 0;
  int32_t e_sc_noncoherent = 0;
  unsigned cn0 = 0;
  int32_t pll_metric = 0;
  int32_t sc_metric = 0;
  int32_t prompt_i_re = 0;
  int32_t prompt_i_im = 0;
  int32_t prompt_c_re = 0;
  int32_t prompt_c_im = 0;
};

struct LoopRequest {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
  unsigned epochs = 1;
  unsigned mode = 0;
  unsigned state = kStateIdle;
  bool freq_pull = false;
  bool first = false;
  bool commit = false;
  bool sc_closed = false;
  bool step_b1c = false;
  int32_t e_pll = 0;
  int32_t e_fll = 0;
  int32_t e_fll_long = 0;
  int32_t dll = 0;
  int32_t e_sc = 0;
  ForceWords force;
};

// One committed loop update, as the shadow writes and SHADOW_COMMIT carry it
struct LoopCommit {
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned fields = 0;  // kField* of lnt_track.h
  unsigned tag = 0;     // epoch of the integration it was computed from
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_freq = 0;
  int32_t slew_rate = 0;
  uint32_t slew_count = 0;
  uint32_t step = 0;
};

// Coefficient register: mantissa in [31:8], shift in [5:0]
struct Coef {
  int32_t mantissa = 0;
  unsigned shift = 0;
  uint32_t reg() const;
  static Coef from_reg(uint32_t value);
  // C(K, x), sign-extended to 64 bits
  int64_t apply(int32_t x) const;
  double value() const;
};

struct LoopProfile {
  Coef pll_k1, pll_k2, pll_k3;
  Coef fll_k1, fll_k2;
  Coef dll_k1, dll_k2;
  Coef sc_k1, sc_k2;
  // PROF_PULLIN_AVG fields
  unsigned pullin_log2 = 4;
  bool fll_long = false;
  unsigned rounds = 1;
  uint32_t pullin_reg() const;
};

struct LoopConstants {
  uint32_t f_sc = kLoopFScReset;
  uint32_t f_tick = kLoopFTickReset;
};

// Firmware design of a profile from loop bandwidths in Hz
struct LoopBandwidths {
  double pll_hz = 0.0;
  double fll_hz = 0.0;
  double dll_hz = 0.0;
  double sc_hz = 0.0;
  unsigned pullin_log2 = 4;
  bool fll_long = false;
  unsigned rounds = 1;
  // A first-order FLL leaves the frequency-rate state alone
  bool fll_second_order = true;
  // A second-order PLL (w = B/0.53, K1 = 1.414 w, K2 = w^2 T0, K3 = 0) instead of the third-order one
  bool pll_second_order = false;
};

// M = round(value 2^S) with S as large as keeps M within 24 signed bits
Coef design_coef(double value);
LoopProfile design_profile(const LoopBandwidths &bandwidths, double dll_gain);
// Ticks of code error per unit of D in the linear region
double dll_gain_b1i(unsigned spacing);
double dll_gain_pilot(unsigned spacing);
// Gc of the pull-in correction
int32_t pullin_gain_b1i(unsigned spacing);
int32_t pullin_gain_pilot(unsigned spacing);

// Constant multiplies of the frequency plan
int32_t q110(uint32_t word);
int32_t q770(uint32_t word);
int32_t q763(uint32_t word);

// Angles in cycles, 0 for a zero vector
double angle_four_quadrant(double re, double im);
double angle_two_quadrant(double re, double im);
double wrap_quarter(double cycles);

// Combined pilot prompt of the specification, exact
void pilot_prompt(int64_t pilot_re, int64_t pilot_im, int64_t boc6_re, int64_t boc6_im,
                  int64_t &re, int64_t &im);

// Discriminator reference in double precision, with the exact integer smoothing
struct DiscSettings {
  int32_t cn0_scale = 0;  // 1/256 dB, signed
  unsigned shift = 4;
};

struct DiscExpect {
  bool pref_pilot = false;
  bool four_quadrant = false;
  double e_pll = 0.0;  // cycles
  double e_fll = 0.0;
  double e_fll_long = 0.0;
  double dll = 0.0;  // ratio
  double e_sc_coherent = 0.0;
  double e_sc_noncoherent = 0.0;
  double cn0_db = 0.0;  // before the clamp, -inf for Pbar not above Nbar
  double pll_metric = 0.0;
  double sc_metric = 0.0;
  int64_t prompt_i_re = 0;
  int64_t prompt_i_im = 0;
  int64_t prompt_c_re = 0;
  int64_t prompt_c_im = 0;
};

class DiscReference {
 public:
  DiscReference();
  void reset();
  DiscExpect compute(const IntgRecord &intg, bool single_epoch, bool pilot_confirmed,
                     const DiscSettings &settings);
  // Empty when the design's record agrees within the specified tolerances
  static std::string compare(const DiscExpect &expect, const DiscRecord &got, const IntgRecord &intg);
  // The record a compliant unit could give, rounded to the port formats
  static DiscRecord quantize(const DiscExpect &expect, const IntgRecord &intg);
  static unsigned cn0_code(double cn0_db);
  static int32_t metric_code(double ratio);

 private:
  struct Smooth {
    __int128 p = 0;
    __int128 n = 0;
    __int128 i = 0;
    __int128 j = 0;
  };
  // E, P and L of the FLL code of the previous integration
  struct Previous {
    bool valid = false;
    bool pilot = false;
    unsigned gen = 0;
    unsigned epoch = 0;
    unsigned epochs = 0;
    std::array<int64_t, 3> re{};
    std::array<int64_t, 3> im{};
  };
  std::array<Smooth, kChannels> smooth_{};
  std::array<Previous, kChannels> previous_{};
};

// FLL sums of the spec's "FLL half-sums": E, P and L of the FLL prompt's code,
// before secondary wipe-off, from one correlator set
void fll_triple(const CorrelatorSums &re, const CorrelatorSums &im, bool pilot, std::array<int64_t, 3> &out_re,
                std::array<int64_t, 3> &out_im);

// Integer loop filters of the specification, bit for bit
class LoopReference {
 public:
  enum class Outcome { kCommit, kHeld, kStale };

  LoopReference();
  // Start handshake: state from the staged words and the configuration read then
  void start(unsigned channel, unsigned gen, unsigned mode, uint32_t b1c_freq, uint32_t b1i_freq,
             uint32_t code_freq, const ChannelConfig &config);
  Outcome update(const LoopRequest &request, const std::array<LoopProfile, kProfiles> &profiles,
                 const LoopConstants &constants, LoopCommit &commit);
  unsigned gen(unsigned channel) const { return channels_[channel].gen; }
  int64_t carrier_state(unsigned channel) const { return channels_[channel].v; }
  unsigned stale_drops() const { return stale_drops_; }

 private:
  struct Channel {
    unsigned gen = 0;
    unsigned mode = 0;
    unsigned spacing_b1i = 8;
    unsigned spacing_b1c = 4;
    unsigned profile_pullin = 0;
    unsigned profile_lock = 0;
    unsigned profile_coherent = 0;
    unsigned profile_freq = 0;
    int64_t v = 0;
    int64_t a = 0;
    int64_t u = 0;
    int64_t z = 0;
    unsigned pullin_count = 0;
    unsigned pullin_rounds = 0;
    int64_t pullin_sum = 0;
  };
  std::array<Channel, kChannels> channels_{};
  unsigned stale_drops_ = 0;
};

// Profile of an update: FREQ, PULLIN, COHERENT or LOCK by the request's state
unsigned profile_index(uint32_t profile_word, const LoopRequest &request);

// The same loops in double precision with the same update timing
class FloatLoop {
 public:
  void start(unsigned mode, uint32_t b1c_freq, uint32_t b1i_freq, uint32_t code_freq,
             const ChannelConfig &config);
  // Errors in cycles and D as a ratio (e_sc of the branch the state selects);
  // returns the fields to commit (0 for none)
  unsigned update(const LoopRequest &request, const DiscExpect &errors,
                  const std::array<LoopBandwidths, kProfiles> &profiles, const LoopConstants &constants,
                  LoopCommit &commit);

 private:
  unsigned mode_ = 0;
  uint32_t profile_word_ = 0;
  double gain_ = 1.0;
  double v_ = 0.0;  // word
  double a_ = 0.0;  // word per integration
  double u_ = 0.0;  // code word
  double z_ = 0.0;  // subcarrier word
  unsigned pullin_count_ = 0;
  unsigned pullin_rounds_ = 0;
  double pullin_sum_ = 0.0;
};

// Integration-level NCO of one channel with the specification's dump rules.
// It advances one half-epoch at a time in exact integer arithmetic and keeps
// the replica state the correlator generator needs.
struct HalfEpoch {
  uint64_t first_sample = 0;
  uint32_t samples = 0;
  unsigned epoch = 0;  // epoch tag of its samples
  bool half = false;
  bool last = false;
  // Replica state before its first sample
  uint64_t code_position = 0;  // 2^-32 ticks since the start, unwrapped
  uint32_t code_word = 0;
  int32_t slew_rate = 0;
  uint32_t slew_count = 0;
  uint64_t b1c_phase = 0;
  uint64_t b1i_phase = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  Wipe wipe;
};

struct NcoStart {
  unsigned mode = kModeB1cPilot;
  uint32_t b1c_phase = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_phase = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_tick = 0;
  uint32_t code_frac = 0;
  uint32_t code_freq = 0;
  unsigned epoch = 0;
  uint64_t start_sample = 0;
};

class ModelNco {
 public:
  void start(const NcoStart &start, unsigned gen);
  void stop() { running_ = false; }
  bool running() const { return running_; }
  unsigned gen() const { return gen_; }
  unsigned mode() const { return mode_; }

  // Phase registers and sequencer levels as the dump would see them
  void set_phase_registers(const Wipe &registers) { registers_ = registers; }
  void set_levels(bool single_epoch, bool pilot_confirmed) {
    single_epoch_ = single_epoch;
    pilot_confirmed_ = pilot_confirmed;
  }
  void set_epochs(unsigned epochs) { epochs_ = epochs; }

  // A loop or host commit; returns false for a stale generation. tag is the
  // epoch tag of the integration it came from, or -1 for a host commit.
  bool commit(const LoopCommit &commit, int tag);
  unsigned late_updates() const { return late_updates_; }
  // A signed carrier phase step of each NCO in 2^-32 cycle, taken at the
  // next dump like a committed update
  void commit_phase_step(int32_t b1c, int32_t b1i);

  // Next half-epoch of the channel
  HalfEpoch advance();
  // Code delay c and subcarrier delay s of the spec's "Combined delay", in T_s,
  // of the context for the next sample; r = (c - s) - round(c - s)
  double code_delay() const;
  int32_t delay_resid() const;
  // Force words of the integration that the last advance() closed
  const ForceWords &closed_force() const { return closed_force_; }
  unsigned closed_epochs() const { return closed_epochs_; }
  bool closed_first() const { return closed_first_; }
  unsigned epoch() const { return epoch_; }
  unsigned integration_length() const { return n_cur_; }
  uint64_t next_sample() const { return next_sample_; }
  uint32_t code_word() const { return w_k_; }
  uint32_t b1c_word() const { return w_c_; }
  uint32_t b1i_word() const { return w_i_; }
  uint64_t b1c_phase() const { return phi_c_; }
  uint64_t b1i_phase() const { return phi_i_; }
  // Replica code position in ticks relative to the start, and tick count
  double code_ticks() const { return double(position_) / kAngleScale; }
  uint32_t tick() const { return tick_; }
  uint32_t frac() const { return frac_; }

 private:
  void dump();
  unsigned effective_length() const;
  bool grid_closes(unsigned new_epoch) const;

  bool running_ = false;
  unsigned gen_ = 0;
  unsigned mode_ = 0;
  unsigned length_ = kB1cTicks;
  uint64_t phi_c_ = 0;
  uint64_t phi_i_ = 0;
  uint32_t w_c_ = 0;
  uint32_t w_i_ = 0;
  uint32_t w_k_ = 0;
  uint32_t tick_ = 0;
  uint32_t frac_ = 0;
  uint64_t position_ = 0;
  int32_t slew_rate_ = 0;
  uint32_t slew_count_ = 0;
  unsigned epoch_ = 0;
  uint64_t next_sample_ = 0;

  Wipe registers_;
  Wipe wipe_;
  bool single_epoch_ = true;
  bool pilot_confirmed_ = false;
  unsigned epochs_ = 1;
  unsigned n_cur_ = 1;
  unsigned done_ = 0;
  bool boundary_seen_ = false;
  bool first_integration_ = true;

  ShadowValues pending_;
  unsigned pending_fields_ = 0;
  int64_t pending_phase_c_ = 0;
  int64_t pending_phase_i_ = 0;
  int pending_tag_ = -1;
  unsigned late_updates_ = 0;
  unsigned integration_end_epoch_ = 0;
  int integration_tag_ = -1;

  ForceWords force_;
  ForceWords closed_force_;
  unsigned closed_epochs_ = 0;
  bool closed_first_ = false;
};

// True signal of one satellite as seen by one channel, and the correlator
// sums that its replica gives, with correlated Gaussian noise at the integer
// scale of the correlators.
struct SignalTruth {
  double cn0_dbhz = 40.0;
  double b1i_to_b1c_db = 0.0;
  double doppler_hz = 0.0;  // B1C Doppler at the start sample
  double doppler_rate_hz_s = 0.0;
  double carrier_phase_cycles = 0.0;  // B1C phase at the start sample
  double b1i_phase_cycles = 0.0;      // B1I phase at the start sample
  double code_offset_ticks = 0.0;     // true code position minus the replica's at the start
  int epoch_offset = 0;               // true epoch number minus the replica's epoch count
  bool data_bits = true;
  bool b1c_symbols = true;
  uint64_t seed = 1;
};

class CorrelatorGenerator {
 public:
  CorrelatorGenerator(const SignalTruth &truth, double noise_sigma = 16.0);

  // Spacings of the channel and the replica it starts from
  void start(const ModelNco &nco, unsigned spacing_b1i, unsigned spacing_b1c);
  // One integration of the channel: advances the NCO to its next dump. The
  // FLL prompt follows the mode and single_epoch as the dump unit chooses it.
  IntgRecord integrate(ModelNco &nco, unsigned channel, bool single_epoch);

  // Truth controls for tests
  void add_carrier_cycles(double cycles) { carrier_jump_ += cycles; }
  void set_doppler(double hz) { truth_.doppler_hz = hz; }
  // A change of the signal level from the next integration on, the noise unchanged
  void set_cn0(double dbhz);
  // A change of the B1I level against B1C from the next integration on
  void set_b1i_to_b1c(double db);
  const SignalTruth &truth() const { return truth_; }
  const std::vector<uint8_t> &secondary() const { return secondary_; }
  uint32_t nh_code() const;

  // Truth minus replica at the NCO's next sample
  double code_error_ticks(const ModelNco &nco) const;
  // Combined delay minus the true code delay, in T_s, at the NCO's next sample
  double combined_error(const ModelNco &nco) const;
  double carrier_error_cycles(const ModelNco &nco) const;
  // Truth at a number of samples after the start sample
  double elapsed(uint64_t sample) const;
  double true_b1c_cycles(double elapsed) const;
  double true_code_ticks(double elapsed) const;
  int true_epoch(double code_ticks) const;

  static double correlation(int received, int replica, double offset_ticks);
  // B1I phase at the start that the subcarrier ties to the B1C phase and the
  // code, for a channel started from this context
  static double tied_b1i_phase(const SignalTruth &truth, const NcoStart &start);
  enum Pulse { kPulseBpsk = 0, kPulseBoc11 = 1, kPulseBoc61 = 2 };
  double table_gain() const { return table_gain_; }
  double noise_per_sample() const { return noise_per_sample_; }

 private:
  void half_sums(const HalfEpoch &half, std::array<double, kCorrelators> &re,
                 std::array<double, kCorrelators> &im);
  double true_b1i_cycles(double elapsed) const;

  SignalTruth truth_;
  double noise_sigma_;
  Rng rng_;
  std::vector<uint8_t> secondary_;
  std::vector<uint8_t> b1i_bits_;
  std::vector<uint8_t> b1c_symbols_;
  uint64_t start_sample_ = 0;
  double start_code_ = 0.0;  // replica code position in ticks at the start, absolute in the frame
  double carrier_jump_ = 0.0;
  unsigned spacing_b1i_ = 8;
  unsigned spacing_b1c_ = 4;
  double table_gain_ = 0.0;
  double noise_per_sample_ = 0.0;
  double amp_b1c_ = 0.0;
  double amp_b1i_ = 0.0;
};

// Sequencer reference: every state of the channel sequencer, commands,
// events, acquisition requests, the handoff words and the loop request it forms
struct SeqSettings {
  int32_t pll_thr = 0x4CCD;
  uint32_t code_thr = 0x1A00;
  int32_t sc_thr = 0x4CCD;
  unsigned dwell_pullin = 120;
  unsigned dwell_pll = 50;
  unsigned loss_count = 20;
  unsigned dwell_fll = 0;
  unsigned dwell_sc = 50;
  unsigned ambig_epochs = 50;
  unsigned fallback_dwell = 1000;
  unsigned retry_sc = 3;
  unsigned retry_acq = 3;
};

struct SeqStep {
  LoopRequest request;
  bool stop = false;
  unsigned events = 0;  // every event of this record, set before or not
  unsigned state = kStateIdle;
  bool pll_locked = false;
  bool code_locked = false;
  bool sc_locked = false;
  bool declared = false;  // PLL lock declared with this record
  bool window_closed = false;  // an AMBIGUITY window ended with this record
  bool window_passed = false;
};

// Acquisition registers and constants an ACQUIRE command or a request reads
struct SeqAcquire {
  unsigned mode = kModeB1cPilot;
  uint32_t dopp_start = 0;
  uint32_t dopp_step = 0;
  unsigned bins = 1;
  unsigned coh = 0;  // coherent block of COH + 1 ms
  unsigned entry_length = kB1cTicks / 2;  // chips of the channel's search entry
  uint32_t f_sc = kLoopFScReset;
};

// Request as the channel holds it while in REACQ
struct SeqSearch {
  bool pending = false;
  bool from_loss = false;
  bool boc = false;
  uint32_t center = 0;
  uint32_t dopp_start = 0;
  uint32_t d_last = 0;
  unsigned tries = 0;
};

// Handoff words from a confirmation result
struct SeqHandoff {
  uint64_t start = 0;
  uint32_t tick = 0;
  uint32_t frac = 0;
  unsigned epoch = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_freq = 0;
};

// Largest DOPP_STEP of a coherent block of COH + 1 ms
uint32_t dopp_step_limit(unsigned coh);
SeqHandoff handoff_words(unsigned mode, uint32_t code_phase, uint32_t doppler, uint64_t s0,
                         uint64_t index, uint32_t f_sc, uint32_t f_tick);

class SeqReference {
 public:
  void reset();
  // Run status of the channel as the NCO shows it
  void on_run(unsigned channel, unsigned run, bool start_late);
  SeqStep on_disc(const DiscRecord &disc, unsigned present_gen, const SeqSettings &settings);
  bool command(unsigned channel, unsigned command, unsigned mode);
  // ACQUIRE with the checks of the acquisition registers
  bool command(unsigned channel, unsigned command, const SeqAcquire &acquire);
  // Acquisition registers a request after a loss of lock reads
  void set_acquire(unsigned channel, const SeqAcquire &acquire) { channels_[channel].acquire = acquire; }
  // The request entered the acquisition queue
  void take(unsigned channel);
  // Outcome of a search attempt; true when the channel hands off
  bool on_result(unsigned channel, bool detected, const SeqSettings &settings);
  unsigned state(unsigned channel) const { return channels_[channel].state; }
  bool manual(unsigned channel) const { return channels_[channel].manual; }
  bool declared(unsigned channel) const { return channels_[channel].declared; }
  unsigned sc_retries(unsigned channel) const { return channels_[channel].sc_retries; }
  const SeqSearch &search(unsigned channel) const { return channels_[channel].search; }
  unsigned events(unsigned channel) const { return channels_[channel].events; }
  void clear_events(unsigned channel, unsigned bits) { channels_[channel].events &= ~bits; }
  // SEQ_CH_STATE fields the sequencer owns: STATE, REQ_PENDING, MANUAL,
  // SC_RETRIES and ACQ_TRIES
  uint32_t state_word(unsigned channel) const;

 private:
  struct Channel {
    unsigned state = kStateIdle;
    unsigned run = 0;
    bool manual = false;
    bool declared = false;
    unsigned mode = 0;
    unsigned in_state = 0;
    unsigned pll_held = 0;
    unsigned pll_lost = 0;
    unsigned code_lost = 0;
    unsigned sc_held = 0;
    unsigned sc_lost = 0;
    unsigned sc_retries = 0;
    int64_t window_resid = 0;
    unsigned window_epochs = 0;
    unsigned events = 0;
    unsigned fired = 0;  // events of the step being handled
    SeqAcquire acquire;
    SeqSearch search;
  };
  void enter(Channel &channel, unsigned state);
  void lose(Channel &channel, unsigned event, const DiscRecord &disc);
  std::array<Channel, kChannels> channels_{};
};

// One channel closed in C++: generator, model NCO, discriminator reference,
// sequencer reference and either the integer or the floating-point loop
struct ChannelSetup {
  unsigned channel = 0;
  ChannelConfig config;
  NcoStart start;
  SignalTruth truth;
  double noise_sigma = 16.0;
  std::array<LoopProfile, kProfiles> profiles{};
  std::array<LoopBandwidths, kProfiles> bandwidths{};
  LoopConstants constants;
  DiscSettings disc;
  SeqSettings seq;
  // Secondary and NH phases written before the start
  Wipe phases;
  bool float_loop = false;
};

class ReferenceChannel {
 public:
  explicit ReferenceChannel(const ChannelSetup &setup);
  // One integration through the loop; false once the channel has stopped
  bool step();
  unsigned epochs() const { return epochs_; }
  int lock_epoch() const { return lock_epoch_; }
  unsigned state() const { return seq_.state(setup_.channel); }
  unsigned events() const { return seq_.events(setup_.channel); }
  const IntgRecord &last_intg() const { return last_intg_; }
  const DiscRecord &last_disc() const { return last_disc_; }
  CorrelatorGenerator &generator() { return generator_; }
  ModelNco &nco() { return nco_; }

 private:
  ChannelSetup setup_;
  CorrelatorGenerator generator_;
  ModelNco nco_;
  DiscReference disc_;
  SeqReference seq_;
  LoopReference loop_;
  FloatLoop float_loop_;
  IntgRecord last_intg_;
  DiscRecord last_disc_;
  unsigned epochs_ = 0;
  int lock_epoch_ = -1;
  bool running_ = true;
};

}  // namespace lnt

#endif
