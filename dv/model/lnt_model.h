// Lenticular-GNSS transaction-level reference model
#ifndef LNT_MODEL_H
#define LNT_MODEL_H

#include <array>
#include <complex>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace lnt {

// Frequency plan and frame
constexpr double kF0 = 1.023e6;
constexpr double kFB1 = 1540.0 * kF0;
constexpr double kFSc = 14.0 * kF0;
constexpr double kTickRate = 2.0 * kF0;
constexpr double kSampleRate = 40.0e6;
constexpr unsigned kTicksPerEpoch = 2046;
constexpr unsigned kB1iChips = 2046;
constexpr unsigned kB1cChips = 10230;
constexpr unsigned kSecondaryChips = 1800;
constexpr unsigned kNhChips = 20;
constexpr unsigned kEpochsPerFrame = 18000;
constexpr unsigned kEpochsPerB1iBit = 20;
constexpr unsigned kEpochsPerB1cSymbol = 10;
constexpr unsigned kB1iBitsPerFrame = kEpochsPerFrame / kEpochsPerB1iBit;
constexpr unsigned kB1cSymbolsPerFrame = kEpochsPerFrame / kEpochsPerB1cSymbol;
constexpr double kTicksPerFrame = double(kTicksPerEpoch) * kEpochsPerFrame;

// Reset value of LOOP_F_TICK, the nominal tick rate
constexpr uint32_t kLoopFTickReset = 0x0D182A99u;

// B1C power split as fractions of the B1C power
constexpr double kB1cDataShare = 1.0 / 4.0;
constexpr double kB1cPilotBoc11Share = 29.0 / 44.0;
constexpr double kB1cPilotBoc61Share = 1.0 / 11.0;

// Seeded generator, xoshiro256** seeded through splitmix64
class Rng {
 public:
  explicit Rng(uint64_t seed = 0);
  void seed(uint64_t seed);
  uint64_t next();
  uint32_t next_u32() { return uint32_t(next() >> 32); }
  // Uniform in [0, 1) with 53 bits
  double uniform();
  // Uniform integer in [0, bound)
  uint64_t below(uint64_t bound);
  // Standard normal by Box-Muller, pairs cached
  double gaussian();

 private:
  uint64_t state_[4];
  bool has_spare_ = false;
  double spare_ = 0.0;
};

// Phase helpers that do not depend on the C library, so every machine gets
// the same bits. Angles are in cycles. On hosts with fused multiply-add the
// model must be built with -ffp-contract=off to keep that promise, and
// never with -ffast-math.
double cos_cycles(double cycles);
double sin_cycles(double cycles);
std::complex<double> phasor(double cycles);
double log_portable(double x);
double exp_portable(double x);
double db_to_ratio(double db);

// Codes: one entry per chip, logic 0 means +1 and logic 1 means -1
using Chips = std::vector<uint8_t>;

extern const uint8_t kNhCode[kNhChips];

Chips random_chips(Rng &rng, size_t length);
inline int chip_sign(uint8_t chip) { return chip ? -1 : 1; }

// Code memory packing: chip a in word a >> 5, bit a & 31
std::vector<uint32_t> pack_chips(const Chips &chips);
Chips unpack_chips(const std::vector<uint32_t> &words, size_t length);

// Codes and data of one satellite, all made from one seed
struct CodeSet {
  Chips b1i;          // 2046 chips
  Chips b1c_pilot;    // 10230 chips
  Chips b1c_data;     // 10230 chips
  Chips secondary;    // 1800 chips, pilot secondary code
  Chips b1i_bits;     // 900 data bits per 18,000-epoch frame
  Chips b1c_symbols;  // 1800 data symbols per frame
};
CodeSet make_codes(uint64_t seed);

// Every component of one satellite at one sample, complex baseband
struct Components {
  std::complex<double> b1i;
  std::complex<double> b1c_data;
  std::complex<double> pilot_boc11;
  std::complex<double> pilot_boc61;
  std::complex<double> sum() const { return b1i + b1c_data + pilot_boc11 + pilot_boc61; }
};

// One satellite. The C/N0 refers to the whole B1C signal (data and pilot)
// against a noise of noise_sigma per component at 40 Msps complex, and B1I
// gets cn0_dbhz + b1i_to_b1c_db.
struct SatelliteParams {
  double cn0_dbhz = 45.0;
  double b1i_to_b1c_db = 0.0;
  double doppler_hz = 0.0;       // fD at sample 0
  double doppler_rate_hz_s = 0.0;
  double doppler_accel_hz_s2 = 0.0;
  double start_tick = 0.0;       // transmit time at sample 0 in ticks of 1/(2 f0), in [0, 18000 x 2046)
  double carrier_phase_cycles = 0.0;      // B1C carrier phase at sample 0
  double b1i_phase_offset_cycles = 0.0;   // extra B1I phase, 0 in the reference paper
  bool b1i_enable = true;
  bool b1c_data_enable = true;
  bool pilot_boc11_enable = true;
  bool pilot_boc61_enable = true;
  bool b1i_data_enable = true;   // false sends B1I bits of 0 (NH stays)
  bool nh_enable = true;
  bool b1c_data_symbols_enable = true;
  bool secondary_enable = true;
};

class Satellite {
 public:
  Satellite(const SatelliteParams &params, const CodeSet &codes, double noise_sigma = 1.0);

  Components components(uint64_t n) const;
  std::complex<double> sample(uint64_t n) const { return components(n).sum(); }

  // Truth at sample n
  double time(uint64_t n) const { return double(n) / kSampleRate; }
  double doppler(uint64_t n) const;
  double carrier_cycles_b1c(uint64_t n) const;   // B1C carrier phase, cycles, unwrapped
  double carrier_cycles_b1i(uint64_t n) const;   // B1I phase including -f_sc, cycles, unwrapped
  double tick_position(uint64_t n) const;        // transmit time in ticks, modulo the frame

  // Complex amplitudes of the components
  double amplitude_b1i() const { return amp_b1i_; }
  double amplitude_b1c() const { return amp_b1c_; }
  const SatelliteParams &params() const { return params_; }
  const CodeSet &codes() const { return codes_; }

 private:
  double doppler_cycles(double t) const;
  SatelliteParams params_;
  CodeSet codes_;
  double amp_b1i_;
  double amp_b1c_;
};

// Sum of satellites plus complex white Gaussian noise, sample by sample
class Synthesizer {
 public:
  explicit Synthesizer(uint64_t noise_seed = 1, double noise_sigma = 1.0);
  void add(const SatelliteParams &params, const CodeSet &codes);
  void set_noise_enable(bool enable) { noise_enable_ = enable; }
  double noise_sigma() const { return noise_sigma_; }
  std::complex<double> next();
  uint64_t index() const { return index_; }  // index of the next sample
  const std::vector<Satellite> &satellites() const { return satellites_; }

 private:
  Rng rng_;
  double noise_sigma_;
  bool noise_enable_ = true;
  uint64_t index_ = 0;
  std::vector<Satellite> satellites_;
};

// Front-end quantizer: the raw 8-bit port values for a b-bit converter
struct PulseBurst {
  uint64_t start = 0;       // first sample of the first burst
  uint32_t length = 0;      // samples per burst
  uint64_t period = 0;      // 0 for a single burst
  uint32_t count = 1;       // number of bursts, 0 for endless
  double amplitude = 0.0;   // in 8-bit levels
  double phase_cycles = 0.0;
};

enum class UpperBits { kZero, kSignExtend, kRandom };

struct QuantizerConfig {
  unsigned bits = 8;        // 2..8
  bool sign_mag = false;
  double gain = 1.0;        // input unit to 8-bit levels
  double dc_i = 0.0;        // in 8-bit levels
  double dc_q = 0.0;
  UpperBits upper = UpperBits::kZero;
  uint64_t upper_seed = 7;
  std::vector<PulseBurst> bursts;
};

struct RawSample {
  uint8_t i;
  uint8_t q;
};

class Quantizer {
 public:
  explicit Quantizer(const QuantizerConfig &config);
  // n is the sample number, used to place the bursts
  RawSample quantize(std::complex<double> x, uint64_t n);
  // One component: the code whose converted value is nearest x (in 8-bit levels)
  static uint8_t code_of(double x, unsigned bits, bool sign_mag);
  bool in_burst(uint64_t n) const;
  const QuantizerConfig &config() const { return config_; }

 private:
  uint8_t finish(uint8_t code);
  QuantizerConfig config_;
  Rng rng_;
};

// lnt_smp_in on the core side: conversion, histogram, DC removal, blanking
// and the sample index, one delivered sample per step()
struct SmpOut {
  int8_t i;
  int8_t q;
  uint64_t index;
  bool epoch;
  bool blank;
  bool gap;
};

// Register reset values, which the testbench can override
struct SmpResetValues {
  uint32_t cfg = 8u | (12u << 8);   // BITS 8, two's complement, DC_SHIFT 12
  uint32_t blank = 0xFFu;           // THRESH 255, HOLD 0
  uint32_t hist_cfg = 16u;          // WINDOW 16, histogram off
};

class SmpIn {
 public:
  explicit SmpIn(const SmpResetValues &reset_values = SmpResetValues());

  // Core-domain reset: registers, state and the index
  void reset();

  // Register window of lnt_smp_in. Addresses come from the register header
  // and only their low 12 bits are decoded. write() returns false for a
  // refused value or a register it cannot write (no effect), and read()
  // returns false for an offset it does not hold. The model holds CFG, BLANK,
  // HIST_CFG, HIST_SEQ, DC_EST, INDEX_LO, INDEX_HI and the histogram bins,
  // and leaves STATUS and the time-mark registers to the testbench.
  bool write(uint32_t address, uint32_t value);
  bool read(uint32_t address, uint32_t &value);

  // One delivered sample: raw port values plus the epoch and FIFO gap flags
  SmpOut step(uint8_t raw_i, uint8_t raw_q, bool epoch = false, bool gap = false);

  // Conversion and histogram bin
  static int convert(uint8_t raw, unsigned bits, bool sign_mag);
  static unsigned hist_bin(int v);

  // State readbacks
  uint32_t cfg() const { return cfg_; }
  uint32_t blank_cfg() const { return blank_; }
  uint32_t hist_cfg() const { return hist_cfg_; }
  uint32_t dc_est() const;                 // {e_Q, e_I} from the present accumulators
  int32_t accumulator_i() const { return acc_i_; }
  int32_t accumulator_q() const { return acc_q_; }
  int32_t dc_estimate_i() const;
  int32_t dc_estimate_q() const;
  const std::array<uint32_t, 16> &hist_bank() const { return hist_bank_; }
  const std::array<uint32_t, 16> &hist_counts() const { return hist_counts_; }
  uint32_t hist_seq() const { return hist_seq_; }
  uint64_t index() const { return index_; }  // index of the next delivered sample
  unsigned hold_count() const { return hold_; }
  uint64_t blanked_count() const { return blanked_count_; }
  uint64_t gap_count() const { return gap_count_; }
  // Events of the last step() (IRQ HIST_READY, counter BLANKED)
  bool hist_ready_event() const { return hist_ready_event_; }
  bool blanked_event() const { return blanked_event_; }

  // Field accessors
  unsigned bits() const;
  bool sign_mag() const;
  bool dc_enable() const;
  bool blank_enable() const;
  unsigned dc_shift() const;
  unsigned thresh() const;
  unsigned hold() const;
  unsigned hist_window() const;
  bool hist_enable() const;

 private:
  int32_t estimate(int32_t acc) const;
  SmpResetValues reset_values_;
  uint32_t cfg_ = 0;
  uint32_t blank_ = 0;
  uint32_t hist_cfg_ = 0;
  int32_t acc_i_ = 0;
  int32_t acc_q_ = 0;
  unsigned hold_ = 0;
  std::array<uint32_t, 16> hist_counts_{};
  std::array<uint32_t, 16> hist_bank_{};
  uint32_t hist_samples_ = 0;
  uint32_t hist_seq_ = 0;
  uint64_t index_ = 0;
  uint32_t index_hi_latch_ = 0;
  uint64_t blanked_count_ = 0;
  uint64_t gap_count_ = 0;
  bool hist_ready_event_ = false;
  bool blanked_event_ = false;
};

}  // namespace lnt

#endif
