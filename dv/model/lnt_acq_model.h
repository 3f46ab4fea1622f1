// Acquisition engine reference model: capture, search grid, peak list, queue
#ifndef LNT_ACQ_MODEL_H
#define LNT_ACQ_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "lnt_model.h"

namespace lnt {

constexpr unsigned kAcqGroup = 5;
constexpr unsigned kAcqGroups = 32768;
constexpr unsigned kAcqCaptureSamples = kAcqGroup * kAcqGroups;
constexpr unsigned kAcqPassHypotheses = 512;
constexpr unsigned kAcqPeaks = 4;
constexpr unsigned kAcqQueueDepth = 4;
constexpr unsigned kAcqResultDepth = 4;
constexpr unsigned kAcqHostLimit = 4;
constexpr unsigned kAcqGroupsPerMs = 8000;
constexpr unsigned kAcqConfirmBins = 5;

// Register reset values and the nominal loop constants
constexpr uint32_t kAcqGridReset = 1;
constexpr uint32_t kAcqRatioReset = 0x180;
constexpr uint32_t kLoopFScReset = 0x5BA92A30u;

// One delivered sample as the engine sees it
struct AcqSample {
  int8_t i = 0;
  int8_t q = 0;
  bool gap = false;
};

// The 4-bit snapshot of one capture
struct AcqSnapshot {
  uint64_t start = 0;  // S0, index of the first captured sample
  std::vector<int8_t> re;
  std::vector<int8_t> im;
};

// A request as it runs
struct AcqRequest {
  uint32_t center = 0;
  unsigned entry = 0;
  bool boc = false;
  uint32_t dopp_start = 0;
  uint32_t dopp_step = 0;
  unsigned bins = 1;
  unsigned coh = 0;
  uint32_t ratio = kAcqRatioReset;
  unsigned tag = 0;
  bool host = true;
  unsigned channel = 0;
};

// One search: either the whole grid, or one pass of 512 hypotheses around a
// centre code phase (the confirmation)
struct AcqGrid {
  uint32_t dopp_start = 0;
  uint32_t dopp_step = 0;
  unsigned bins = 1;
  unsigned coh = 0;
  bool boc = false;
  bool narrow = false;       // one pass of (centre - 256 + k) mod 2 L_a
  uint32_t centre = 0;
  uint32_t f_tick = kLoopFTickReset;
};

struct AcqPeak {
  uint32_t value = 0;
  uint32_t hypothesis = 0;
  unsigned bin = 0;
  uint64_t order = 0;  // position in search order
};

// Four separate peaks, each at least four hypotheses from the others
class AcqPeakList {
 public:
  explicit AcqPeakList(uint32_t hypotheses) : hypotheses_(hypotheses) {}
  void offer(uint32_t value, uint32_t hypothesis, unsigned bin);
  const std::vector<AcqPeak> &entries() const { return entries_; }
  // Largest entry, the earliest on a tie; a zero entry when the list is empty
  AcqPeak peak() const;
  uint32_t second() const;
  bool detected(uint32_t ratio) const;

 private:
  bool near(uint32_t a, uint32_t b) const;
  uint32_t hypotheses_;
  uint64_t offered_ = 0;
  std::vector<AcqPeak> entries_;
};

struct AcqResult {
  bool detected = false;
  uint32_t peak = 0;
  uint32_t second = 0;
  uint32_t code_phase = 0;
  unsigned bin = 0;
  uint32_t doppler = 0;
  uint64_t index = 0;
  std::vector<AcqPeak> entries;
};

// Carrier table of the wipe-off
int acq_cos(unsigned k);
int acq_sin(unsigned k);

// Largest DOPP_STEP of a coherent block of COH + 1 ms
uint32_t acq_step_limit(unsigned coh);
inline bool acq_step_ok(uint32_t step, unsigned coh) { return step <= acq_step_limit(coh); }

// Code length in ticks L_a
inline uint32_t acq_code_ticks(bool boc) { return boc ? kB1cChips * 2 : kB1iChips; }

// Replica sign at half-tick position m, as 0 for +1 and 1 for -1
uint8_t acq_replica_bit(const Chips &code, bool boc, uint32_t m);

// Capture from a stream of delivered samples. feed() returns true once the
// snapshot is complete; a gap sample restarts it from the next sample.
class AcqCapture {
 public:
  void begin(uint32_t center);
  bool feed(const AcqSample &sample, uint64_t index);
  bool done() const { return count_ == kAcqCaptureSamples; }
  const AcqSnapshot &snapshot() const { return snapshot_; }
  uint32_t restarts() const { return restarts_; }

 private:
  uint32_t center_ = 0;
  uint32_t count_ = 0;
  bool started_ = false;
  int32_t sum_re_ = 0;
  int32_t sum_im_ = 0;
  uint32_t restarts_ = 0;
  AcqSnapshot snapshot_;
};

// Requantize one group sum
int8_t acq_requantize(int32_t sum);

// Snapshot of the samples from S0 on, from a recorded stream. stream[k] is
// the sample of index first + k. A gap restarts the capture.
AcqSnapshot acq_capture(const std::vector<AcqSample> &stream, uint64_t first, uint64_t s0, uint32_t center);

// Non-coherent sums V_h of one bin, in the order the grid offers them
struct AcqBinSums {
  std::vector<uint32_t> hypotheses;
  std::vector<uint32_t> values;
};
AcqBinSums acq_bin(const AcqSnapshot &snapshot, const Chips &code, const AcqGrid &grid, unsigned bin);

// Whole search with the peak list and the ratio test
AcqResult acq_search(const AcqSnapshot &snapshot, const Chips &code, const AcqGrid &grid, uint32_t ratio);

// Grid of the confirmation search after a detection at (h, W_b) in the
// snapshot from s0; the pass is centred on h carried to the fresh snapshot
AcqGrid acq_confirm_grid(const AcqGrid &first, uint32_t code_phase, uint32_t doppler, uint64_t s0,
                         uint64_t s0_confirm);

// DOPP_START of a sequencer request
uint32_t acq_sequencer_start(bool from_loss, uint32_t d_last, uint32_t reg_start, uint32_t step, unsigned bins);

// Signal side: an 8-bit delivered sample from the synthesizer's output
AcqSample acq_sample_of(std::complex<double> x, double gain);

// Truth of a satellite for a snapshot starting at S0: the code phase in
// hypotheses (half-ticks, fractional, modulo 2 L_a) that best matches the
// whole snapshot, and the carrier word relative to the search center
double acq_true_hypothesis(const Satellite &satellite, uint64_t s0, bool boc);
double acq_true_doppler(const Satellite &satellite, bool b1i);
// Ticks the code drifts against the nominal rate over one snapshot
double acq_code_drift(const Satellite &satellite);

// Requests from the host and the sequencers, the queue, the host limit and
// the result FIFO, at transaction level
class AcqQueue {
 public:
  enum class Refusal { kNone, kQueueFull, kHostLimit, kStep, kLength };

  // code_length is the entry's length in chips (0, 2046 or 10230)
  Refusal push(const AcqRequest &request, uint32_t code_length);
  bool take(const AcqRequest &request);
  bool full() const { return queue_.size() >= kAcqQueueDepth; }
  bool empty() const { return queue_.empty(); }
  const AcqRequest &head() const { return queue_.front(); }
  AcqRequest start();
  void finish(const AcqRequest &request, const AcqResult &result);
  void abandon(const AcqRequest &request);
  bool cancel(unsigned channel);
  bool pop();

  unsigned queued() const { return unsigned(queue_.size()); }
  bool busy() const { return running_; }
  unsigned results() const { return unsigned(results_.size()); }
  unsigned host() const { return host_; }
  const std::deque<AcqResult> &result_fifo() const { return results_; }
  const std::deque<AcqRequest> &result_requests() const { return result_requests_; }

 private:
  std::deque<AcqRequest> queue_;
  std::deque<AcqResult> results_;
  std::deque<AcqRequest> result_requests_;
  bool running_ = false;
  unsigned host_ = 0;
};

}  // namespace lnt

#endif
