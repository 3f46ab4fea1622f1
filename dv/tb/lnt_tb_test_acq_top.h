// Acquisition at the top level: host requests, sequencer searches and handoffs
#ifndef LNT_TB_TEST_ACQ_TOP_H
#define LNT_TB_TEST_ACQ_TOP_H

#include <array>
#include <deque>
#include <string>
#include <vector>

#include "lnt_tb_test_acq_top_model.h"
#include "lnt_tb_test_loop.h"

namespace lnt_tb {

constexpr unsigned kAcqStatePullIn = 2;
constexpr unsigned kAcqStatePllLock = 3;
constexpr unsigned kAcqStateIdle = 0;
constexpr unsigned kAcqStateHandoff = 1;
constexpr unsigned kAcqStateReacq = 8;

// Carrier word of about 250 Hz, within the 500 Hz limit of a 1 ms block
constexpr uint32_t kAcqStep250Hz = 26844;

// A request as written to the acquisition registers
struct HostRequest {
  uint32_t center = 0;
  unsigned entry = 0;
  bool boc = false;
  uint32_t dopp_start = 0;
  uint32_t dopp_step = kAcqStep250Hz;
  unsigned bins = 1;
  unsigned coh = 0;
  uint32_t ratio = kAcqRatioReset;
  unsigned tag = 0;
};

// Head of the result FIFO as the registers show it
struct ResultRegs {
  bool valid = false;
  bool detected = false;
  unsigned tag = 0;
  unsigned bin = 0;
  uint32_t peak = 0;
  uint32_t second = 0;
  uint32_t code_phase = 0;
  uint32_t doppler = 0;
  uint64_t index = 0;
};

// Cycles of one host search: BUSY seen, last captured sample delivered, result seen
struct SearchTiming {
  Cycle busy = 0;
  Cycle capture_end = 0;
  Cycle done = 0;
};

// Settings shared by the sequencer requests
struct SeqSearch {
  uint32_t dopp_start = 0;
  uint32_t dopp_step = kAcqStep250Hz;
  unsigned bins = 1;
  unsigned coh = 0;
  uint32_t ratio = kAcqRatioReset;
};

// A handoff solved from the first measurement record of the new run
struct Handoff {
  bool solved = false;
  unsigned gen = 0;
  uint32_t code_phase = 0;  // h of the confirmation
  uint32_t doppler = 0;     // W_b
  uint64_t confirm_index = 0;  // S0'
  uint64_t start = 0;       // S1
};

class AcqTop {
 public:
  explicit AcqTop(Bench &bench_ref);
  ~AcqTop();
  AcqTop(const AcqTop &) = delete;
  AcqTop &operator=(const AcqTop &) = delete;

  // Signal. The codes stay those loaded, so the signal can be switched off
  // and on again with new parameters.
  void begin_signal(const std::vector<lnt::SatelliteParams> &params);
  void switch_signal(const std::vector<lnt::SatelliteParams> &params);
  const lnt::Satellite &satellite(unsigned k) const { return satellites_.at(k); }
  const lnt::Chips &code(unsigned entry) const;
  uint64_t index() const { return h.last_index(); }

  // Waits that keep the replay, the sample store and ring 0 drained
  void idle(uint64_t cycles);
  void idle_samples(uint64_t samples);
  void drain();

  // Measurement records to ring 0, epochs every 0.3 to 0.6 ms
  void enable_records(bool dump_ring);
  const std::deque<lnt::MeasRecord> &records(unsigned channel) const { return meas_[channel]; }

  // Host requests
  uint8_t push(const HostRequest &request, uint8_t expected_resp, const char *what);
  ResultRegs read_result();
  uint32_t status() { return h.read(LNT_ACQ_STATUS); }
  // Waits for RESULTS to reach count, noting the timing of the search that ends
  SearchTiming wait_result(unsigned count, uint64_t max_cycles);
  // Compares a result with the model run on the stored samples from its S0 on
  // and, for a satellite k >= 0, with the truth
  bool check_result(const HostRequest &request, const ResultRegs &seen, int satellite,
                    const char *what);
  void check_status(unsigned queued, bool busy, unsigned results, unsigned host,
                    const char *what);
  Cycle delivery_cycle(uint64_t index) const;

  // Channels
  void host_start(unsigned channel, const lnt::Staging &staging);
  uint32_t state(unsigned channel) { return h.read(LNT_SEQ_CH_STATE(channel)); }
  uint32_t run_status(unsigned channel) { return h.read(LNT_NCO_REG(channel, LNT_NCO_STATUS)); }
  // Doppler word the channel had, from its live context (W_C, or W_I + F_SC in mode 1)
  uint32_t live_doppler(unsigned channel, unsigned mode);
  // Checks a handoff against the specification, the model and the truth once
  // the first measurement record of the new run has come
  Handoff check_handoff(unsigned channel, unsigned mode, unsigned satellite, const SeqSearch &search,
                        uint32_t dopp_start, const char *what);
  void write_search(const SeqSearch &search);

  // The end: loss counters, and the IRQ bits the bench's register model does not follow
  void finish(uint32_t acq_refused);

  Bench &tb;
  LoopHarness h;

 private:
  struct Stored {
    AcqModelSample sample;
    Cycle cycle;
  };
  void store(const Delivered &delivered);
  std::vector<AcqModelSample> stream(uint64_t from, size_t count) const;

  lnt::Rng signal_rng_{0};
  std::vector<lnt::Satellite> satellites_;
  std::deque<Stored> samples_;
  uint64_t first_ = 0;
  bool records_on_ = false;
  std::array<std::deque<lnt::MeasRecord>, kLoopChannels> meas_;
};

lnt::SatelliteParams acq_satellite(lnt::Rng &rng, double cn0, double doppler_hz);

// Loop profiles for mode 1 channels (2 and 3) and B1C channels (0 and 1)
constexpr unsigned kB1cPullinProfile = 0;
constexpr unsigned kB1cLockProfile = 1;
constexpr unsigned kB1iPullinProfile = 2;
constexpr unsigned kB1iLockProfile = 3;
void write_acq_profiles(LoopHarness &h);
LoopChannel acq_channel(unsigned mode, unsigned satellite, unsigned tag);

}  // namespace lnt_tb

#endif
