// Acquisition engine: bit-exact capture, search, peak list and request queue
#include "lnt_acq_model.h"

#include <algorithm>
#include <cmath>

namespace lnt {

namespace {

constexpr int kCos[32] = {3,  3,  3,  2,  2,  1,  1,  0,  0,  -1, -1, -2, -2, -3, -3, -3,
                          -3, -3, -3, -2, -2, -1, -1, 0,  0,  1,  1,  2,  2,  3,  3,  3};
constexpr int kSin[32] = {0,  1,  1,  2,  2,  3,  3,  3,  3,  3,  3,  2,  2,  1,  1,  0,
                          0,  -1, -1, -2, -2, -3, -3, -3, -3, -3, -3, -2, -2, -1, -1, 0};

constexpr uint64_t kSaturated = 0xFFFFFFFFull;

// Half-ticks elapsed at group g
uint32_t elapsed(uint32_t g, uint32_t f_tick) {
  return uint32_t((uint64_t(g) * kAcqGroup * f_tick) >> 31);
}

}  // namespace

int acq_cos(unsigned k) { return kCos[k & 31]; }
int acq_sin(unsigned k) { return kSin[k & 31]; }

uint32_t acq_step_limit(unsigned coh) {
  // Bin spacing of at most 1/(2T) at 40 Msps, in carrier words
  const uint64_t t_ms = (coh & 3) + 1;
  return uint32_t((uint64_t(1) << 32) / (80000 * t_ms));
}

uint8_t acq_replica_bit(const Chips &code, bool boc, uint32_t m) {
  const uint32_t tick = m >> 1;
  if (!boc) return code[tick] & 1;
  return uint8_t((code[tick >> 1] & 1) ^ (tick & 1));
}

int8_t acq_requantize(int32_t sum) {
  // >>> rounds toward minus infinity, as the shift of a negative int does here
  const int32_t v = (sum + 32) >> 6;
  return int8_t(std::clamp(v, -8, 7));
}

void AcqCapture::begin(uint32_t center) {
  center_ = center;
  count_ = 0;
  started_ = false;
  sum_re_ = 0;
  sum_im_ = 0;
  restarts_ = 0;
  snapshot_.re.assign(kAcqGroups, 0);
  snapshot_.im.assign(kAcqGroups, 0);
}

bool AcqCapture::feed(const AcqSample &sample, uint64_t index) {
  if (done()) return true;
  if (sample.gap) {
    if (started_) ++restarts_;
    count_ = 0;
    started_ = false;
    sum_re_ = 0;
    sum_im_ = 0;
    return false;
  }
  if (!started_) {
    snapshot_.start = index;
    started_ = true;
  }
  const uint32_t n = count_;
  const unsigned k = uint32_t(n * center_) >> 27;
  sum_re_ += sample.i * kCos[k] + sample.q * kSin[k];
  sum_im_ += sample.q * kCos[k] - sample.i * kSin[k];
  ++count_;
  if (count_ % kAcqGroup == 0) {
    const uint32_t g = count_ / kAcqGroup - 1;
    snapshot_.re[g] = acq_requantize(sum_re_);
    snapshot_.im[g] = acq_requantize(sum_im_);
    sum_re_ = 0;
    sum_im_ = 0;
  }
  return done();
}

AcqSnapshot acq_capture(const std::vector<AcqSample> &stream, uint64_t first, uint64_t s0, uint32_t center) {
  AcqCapture capture;
  capture.begin(center);
  for (uint64_t index = s0; index - first < stream.size(); ++index) {
    if (capture.feed(stream[index - first], index)) break;
  }
  AcqSnapshot snapshot = capture.snapshot();
  if (!capture.done()) snapshot.re.clear();
  return snapshot;
}

void AcqPeakList::offer(uint32_t value, uint32_t hypothesis, unsigned bin) {
  const uint64_t order = offered_++;
  bool any_near = false;
  bool larger = true;
  for (const auto &e : entries_) {
    if (near(e.hypothesis, hypothesis)) {
      any_near = true;
      if (value <= e.value) larger = false;
    }
  }
  const AcqPeak entry{value, hypothesis, bin, order};
  if (any_near) {
    if (!larger) return;
    entries_.erase(std::remove_if(entries_.begin(), entries_.end(),
                                  [&](const AcqPeak &e) { return near(e.hypothesis, hypothesis); }),
                   entries_.end());
    entries_.push_back(entry);
    return;
  }
  if (entries_.size() < kAcqPeaks) {
    entries_.push_back(entry);
    return;
  }
  // The smallest entry, the earliest offered on a tie
  auto smallest = entries_.begin();
  for (auto it = entries_.begin(); it != entries_.end(); ++it) {
    if (it->value < smallest->value || (it->value == smallest->value && it->order < smallest->order)) smallest = it;
  }
  if (value > smallest->value) *smallest = entry;
}

bool AcqPeakList::near(uint32_t a, uint32_t b) const {
  const uint32_t d = (a + hypotheses_ - b) % hypotheses_;
  return d <= 3 || d >= hypotheses_ - 3;
}

AcqPeak AcqPeakList::peak() const {
  AcqPeak best{};
  bool found = false;
  for (const auto &e : entries_) {
    if (!found || e.value > best.value || (e.value == best.value && e.order < best.order)) {
      best = e;
      found = true;
    }
  }
  return best;
}

uint32_t AcqPeakList::second() const {
  if (entries_.size() < 2) return 0;
  const AcqPeak best = peak();
  uint32_t second = 0;
  for (const auto &e : entries_) {
    if (e.order != best.order) second = std::max(second, e.value);
  }
  return second;
}

bool AcqPeakList::detected(uint32_t ratio) const {
  const uint64_t p = peak().value;
  return p != 0 && p * 256 >= uint64_t(second()) * (ratio & 0xFFFF);
}

AcqBinSums acq_bin(const AcqSnapshot &snapshot, const Chips &code, const AcqGrid &grid, unsigned bin) {
  const uint32_t n_h = 2 * acq_code_ticks(grid.boc);
  const unsigned t_ms = (grid.coh & 3) + 1;
  const unsigned blocks = 4 / t_ms;
  const uint32_t block_groups = kAcqGroupsPerMs * t_ms;
  const uint32_t w_b = grid.dopp_start + uint32_t(bin) * grid.dopp_step;

  // Hypotheses in search order
  AcqBinSums sums;
  if (grid.narrow) {
    for (uint32_t k = 0; k < kAcqPassHypotheses; ++k) {
      sums.hypotheses.push_back((grid.centre + n_h - kAcqPassHypotheses / 2 + k) % n_h);
    }
  } else {
    for (uint32_t h = 0; h < n_h; ++h) sums.hypotheses.push_back(h);
  }
  std::vector<uint64_t> total(sums.hypotheses.size(), 0);

  // Replica as +1 or -1, twice over so that a window never wraps
  std::vector<int32_t> replica(2 * n_h);
  for (uint32_t m = 0; m < 2 * n_h; ++m) replica[m] = acq_replica_bit(code, grid.boc, m % n_h) ? -1 : 1;

  std::vector<int32_t> w_re;
  std::vector<int32_t> w_im;
  for (unsigned i = 0; i < blocks; ++i) {
    const uint32_t g0 = block_groups * i;
    const uint32_t g1 = g0 + block_groups;
    const uint32_t u0 = elapsed(g0, grid.f_tick);
    const uint32_t u1 = elapsed(g1 - 1, grid.f_tick);
    const uint32_t span = u1 - u0 + 1;

    // Wiped groups gathered by replica position. A span longer than the
    // code folds onto it, since the replica repeats.
    const bool folded = span >= n_h;
    const uint32_t width = folded ? n_h : span;
    w_re.assign(width, 0);
    w_im.assign(width, 0);
    for (uint32_t g = g0; g < g1; ++g) {
      const unsigned k = uint32_t(g * kAcqGroup * w_b) >> 27;
      const int32_t q_re = snapshot.re[g];
      const int32_t q_im = snapshot.im[g];
      const int32_t z_re = q_re * kCos[k] + q_im * kSin[k];
      const int32_t z_im = q_im * kCos[k] - q_re * kSin[k];
      const uint32_t u = elapsed(g, grid.f_tick);
      const uint32_t slot = folded ? u % n_h : u - u0;
      w_re[slot] += z_re;
      w_im[slot] += z_im;
    }

    for (size_t j = 0; j < sums.hypotheses.size(); ++j) {
      const uint32_t h = sums.hypotheses[j];
      const int32_t *r = replica.data() + (folded ? h : (h + u0) % n_h);
      int64_t a_re = 0;
      int64_t a_im = 0;
      for (uint32_t d = 0; d < width; ++d) {
        a_re += w_re[d] * r[d];
        a_im += w_im[d] * r[d];
      }
      const uint64_t power = uint64_t(a_re * a_re) + uint64_t(a_im * a_im);
      const uint64_t magnitude = std::min<uint64_t>(power >> 10, kSaturated);
      total[j] = std::min<uint64_t>(total[j] + magnitude, kSaturated);
    }
  }
  sums.values.assign(total.begin(), total.end());
  return sums;
}

AcqResult acq_search(const AcqSnapshot &snapshot, const Chips &code, const AcqGrid &grid, uint32_t ratio) {
  const uint32_t n_h = 2 * acq_code_ticks(grid.boc);
  AcqPeakList list(n_h);
  for (unsigned b = 0; b < grid.bins; ++b) {
    const AcqBinSums sums = acq_bin(snapshot, code, grid, b);
    for (size_t j = 0; j < sums.values.size(); ++j) list.offer(sums.values[j], sums.hypotheses[j], b);
  }
  AcqResult result;
  const AcqPeak peak = list.peak();
  result.detected = list.detected(ratio);
  result.peak = peak.value;
  result.second = list.second();
  result.code_phase = peak.hypothesis;
  result.bin = peak.bin;
  result.doppler = grid.dopp_start + uint32_t(peak.bin) * grid.dopp_step;
  result.index = snapshot.start;
  result.entries = list.entries();
  return result;
}

AcqGrid acq_confirm_grid(const AcqGrid &first, uint32_t code_phase, uint32_t doppler, uint64_t s0,
                         uint64_t s0_confirm) {
  AcqGrid grid = first;
  grid.dopp_step = first.dopp_step >> 1;
  grid.bins = kAcqConfirmBins;
  grid.dopp_start = doppler - (kAcqConfirmBins / 2) * grid.dopp_step;
  grid.narrow = true;

  // Half-ticks the nominal code moves from S0 to S0', rounded
  const uint32_t n_h = 2 * acq_code_ticks(first.boc);
  const unsigned __int128 period = (unsigned __int128)n_h << 31;
  const uint64_t samples = (s0_confirm - s0) & ((uint64_t(1) << 48) - 1);
  const unsigned __int128 moved = ((unsigned __int128)samples * first.f_tick) % period;
  const uint64_t half_ticks = uint64_t((moved + (uint64_t(1) << 30)) >> 31);
  grid.centre = uint32_t((code_phase + half_ticks) % n_h);
  return grid;
}

uint32_t acq_sequencer_start(bool from_loss, uint32_t d_last, uint32_t reg_start, uint32_t step, unsigned bins) {
  if (!from_loss) return reg_start;
  return d_last - uint32_t((bins - 1) / 2) * step;
}

AcqSample acq_sample_of(std::complex<double> x, double gain) {
  AcqSample s;
  s.i = int8_t(std::clamp(std::floor(x.real() * gain + 0.5), -127.0, 127.0));
  s.q = int8_t(std::clamp(std::floor(x.imag() * gain + 0.5), -127.0, 127.0));
  return s;
}

double acq_code_drift(const Satellite &satellite) {
  const double seconds = double(kAcqCaptureSamples) / kSampleRate;
  return satellite.params().doppler_hz / kFB1 * kTickRate * seconds;
}

// The replica holds the position of a group's first sample, and the group
// sum is centred two samples later. Over the snapshot the code drifts with
// its Doppler, so the best match is the position at mid-drift.
double acq_true_hypothesis(const Satellite &satellite, uint64_t s0, bool boc) {
  const double ticks = acq_code_ticks(boc);
  const double p = satellite.tick_position(s0 + 2) + acq_code_drift(satellite) / 2.0;
  const double h = 2.0 * (p - std::floor(p / ticks) * ticks);
  return h >= 2.0 * ticks ? h - 2.0 * ticks : h;
}

// B1I runs at f_D (1 - f_sc / f_B1) from its center, since its subcarrier
// offset scales with the code Doppler
double acq_true_doppler(const Satellite &satellite, bool b1i) {
  const double hz = satellite.params().doppler_hz * (b1i ? 1.0 - kFSc / kFB1 : 1.0);
  return hz * 4294967296.0 / kSampleRate;
}

AcqQueue::Refusal AcqQueue::push(const AcqRequest &request, uint32_t code_length) {
  if (full()) return Refusal::kQueueFull;
  if (host_ >= kAcqHostLimit) return Refusal::kHostLimit;
  if (!acq_step_ok(request.dopp_step, request.coh)) return Refusal::kStep;
  if (code_length != (request.boc ? kB1cChips : kB1iChips)) return Refusal::kLength;
  queue_.push_back(request);
  ++host_;
  return Refusal::kNone;
}

bool AcqQueue::take(const AcqRequest &request) {
  if (full()) return false;
  queue_.push_back(request);
  return true;
}

AcqRequest AcqQueue::start() {
  AcqRequest request = queue_.front();
  queue_.pop_front();
  running_ = true;
  return request;
}

void AcqQueue::finish(const AcqRequest &request, const AcqResult &result) {
  running_ = false;
  if (request.host) {
    results_.push_back(result);
    result_requests_.push_back(request);
  }
}

void AcqQueue::abandon(const AcqRequest &request) {
  running_ = false;
  if (request.host && host_ > 0) --host_;
}

bool AcqQueue::cancel(unsigned channel) {
  const auto before = queue_.size();
  queue_.erase(std::remove_if(queue_.begin(), queue_.end(),
                              [&](const AcqRequest &r) { return !r.host && r.channel == channel; }),
               queue_.end());
  return queue_.size() != before;
}

bool AcqQueue::pop() {
  if (results_.empty()) return false;
  results_.pop_front();
  result_requests_.pop_front();
  if (host_ > 0) --host_;
  return true;
}

}  // namespace lnt
