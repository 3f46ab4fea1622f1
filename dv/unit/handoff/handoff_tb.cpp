// Unit bench of lnt_chan_seq_handoff, checked against the Handoff formulas in 128-bit integers
#include <cstdint>
#include <cstdio>
#include <deque>
#include <vector>

#include "svdpi.h"

namespace {

using u128 = unsigned __int128;
using i128 = __int128;

constexpr uint64_t kIndexMask = (uint64_t(1) << 48) - 1;
constexpr uint32_t kTicksB1i = 2046;
constexpr uint32_t kTicksB1c = 20460;
constexpr uint64_t kStartLead = 4096;

// round(2^32 / ratio) of the frequency plan, "Modes"
constexpr uint32_t kRecip110 = 39045157u;
constexpr uint32_t kRecip770 = 5577880u;
constexpr uint32_t kRecip763 = 5629053u;

// Nominal words at 40 Msps: the tick rate 2.046 MHz and a subcarrier offset
constexpr uint32_t kNominalTick = 219687577u;
constexpr uint32_t kNominalSc = 1537837556u;

// A handoff must be ready within this many cycles of its acceptance
constexpr uint64_t kLatencyMax = 256;
constexpr int kRandomCases = 4000;

enum Mode { kModeLegacy = 1, kModeBpskLike = 2, kModePilot = 3, kModeDataPilot = 4, kModeJoint = 5 };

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
  uint32_t word() { return uint32_t(next()); }

 private:
  uint64_t state_;
};

struct Request {
  uint32_t channel;
  uint32_t mode;
  uint32_t code_phase;
  uint32_t doppler;
  uint64_t first_index;
  uint64_t index;
  uint32_t f_sc;
  uint32_t f_tick;
};

struct Start {
  uint32_t channel;
  uint64_t start;
  uint32_t tick;
  uint32_t frac;
  uint32_t epoch;
  uint32_t b1c_freq;
  uint32_t b1i_freq;
  uint32_t code_freq;
};

// q(W) = (W * K + 2^31) >>> 32 with W signed, modulo 2^32
uint32_t quotient(uint32_t word, uint32_t recip) {
  i128 product = i128(int32_t(word)) * i128(recip) + (i128(1) << 31);
  return uint32_t(uint64_t(product >> 32));
}

// The start context as "Handoff" and the mode table define it
Start expected_start(const Request& r) {
  Start s{};
  bool legacy = r.mode == kModeLegacy;
  uint32_t ticks = legacy ? kTicksB1i : kTicksB1c;
  s.channel = r.channel;
  s.start = (r.index + kStartLead) & kIndexMask;
  if (legacy) {
    s.b1c_freq = 0;
    s.b1i_freq = r.doppler - r.f_sc;
    s.code_freq = r.f_tick + quotient(s.b1i_freq + r.f_sc, kRecip763);
  } else {
    s.b1c_freq = r.doppler;
    s.b1i_freq = 0;
    if (r.mode == kModeBpskLike || r.mode == kModeJoint) {
      s.b1i_freq = s.b1c_freq - quotient(s.b1c_freq, kRecip110) - r.f_sc;
    }
    s.code_freq = r.f_tick + quotient(s.b1c_freq, kRecip770);
  }
  uint64_t elapsed = (s.start - r.first_index - 2) & kIndexMask;
  u128 position = (u128(r.code_phase) << 31) + u128(elapsed) * u128(s.code_freq);
  position %= u128(ticks) << 32;
  s.tick = uint32_t(uint64_t(position >> 32));
  s.frac = uint32_t(uint64_t(position));
  s.epoch = legacy ? 0 : s.tick / kTicksB1i;
  return s;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) { build_cases(); }

  // One core edge. The DUT outputs are those before the edge, and the
  // returned inputs are driven after it.
  void cycle(bool start_ready, bool done_valid, const Start& seen, bool* start_valid,
             Request* request, bool* done_ready) {
    ++cycles_;
    if (!in_reset_done_) {
      if (cycles_ > 4) in_reset_done_ = true;
      *start_valid = false;
      *done_ready = false;
      *request = garbage();
      return;
    }

    // What happened at this edge
    if (start_ready && !accepted_.empty()) {
      error("start_ready while a request is in flight");
    }
    if (driving_valid_ && start_ready) {
      accepted_.push_back({cases_[next_case_], cycles_});
      ++next_case_;
      driving_valid_ = false;
      gap_ = pick_gap();
    }
    if (done_valid) {
      if (accepted_.empty()) {
        error("done_valid with no request accepted");
      } else if (!done_seen_) {
        done_seen_ = true;
        uint64_t latency = cycles_ - accepted_.front().second;
        if (latency > kLatencyMax) {
          error("handoff took %llu cycles, more than %llu", (unsigned long long)latency,
                (unsigned long long)kLatencyMax);
        }
      }
      if (done_seen_ && held_ && !same(seen, held_start_)) {
        error("start changed while done_valid waited for done_ready");
      }
      held_start_ = seen;
      held_ = true;
    }
    if (done_valid && driving_ready_) {
      if (!accepted_.empty()) {
        compare(accepted_.front().first, seen);
        accepted_.pop_front();
      }
      done_seen_ = false;
      held_ = false;
    }
    if (!accepted_.empty() && !done_valid &&
        cycles_ - accepted_.front().second > kLatencyMax + 2) {
      error("no done_valid within %llu cycles", (unsigned long long)kLatencyMax);
      accepted_.pop_front();
    }

    // Next inputs. A new request waits at the port while the last one runs,
    // with other values on the inputs before it is offered.
    if (!driving_valid_ && next_case_ < cases_.size()) {
      if (gap_ > 0) {
        --gap_;
      } else {
        driving_valid_ = true;
      }
    }
    *start_valid = driving_valid_;
    *request = driving_valid_ ? cases_[next_case_] : garbage();
    driving_ready_ = rng_.below(4) != 0;
    *done_ready = driving_ready_;
  }

  bool finished() const { return next_case_ == cases_.size() && accepted_.empty(); }

  // The start checks are counted on the SystemVerilog side
  int finish(unsigned start_errors, unsigned start_checks) {
    if (errors_ == 0 && checks_ == cases_.size() && start_errors == 0 && start_checks > 0) {
      std::printf("PASS: test handoff_unit, %llu handoffs and %u start checks\n",
                  (unsigned long long)checks_, start_checks);
      return 0;
    }
    std::printf("FAIL: test handoff_unit, %llu errors, %llu of %zu handoffs checked, "
                "%u start errors in %u start checks\n",
                (unsigned long long)errors_, (unsigned long long)checks_, cases_.size(),
                start_errors, start_checks);
    return 1;
  }

  uint64_t errors() const { return errors_; }
  bool out_of_reset() const { return cycles_ > 2; }
  uint64_t watchdog() const { return uint64_t(cases_.size()) * (kLatencyMax + 40) + 1000; }

 private:
  void build_cases() {
    const uint32_t dopplers[] = {0u, 1u, 0xFFFFFFFFu, 0x7FFFFFFFu, 0x80000000u, 53687u,
                                 uint32_t(-53687), 5368709u, uint32_t(-5368709)};
    const uint32_t ticks[] = {kNominalTick, 0xFFFFFFFFu, 0u, kNominalTick + 12345u};
    // Corners: each mode with extreme words and phases, the index wrap and the
    // largest elapsed count
    for (uint32_t mode = kModeLegacy; mode <= kModeJoint; ++mode) {
      uint32_t ticks_of_mode = mode == kModeLegacy ? kTicksB1i : kTicksB1c;
      const uint32_t phases[] = {0u, 1u, 2 * ticks_of_mode - 1, 2 * ticks_of_mode, 0xFFFFu};
      for (uint32_t doppler : dopplers) {
        for (uint32_t f_tick : ticks) {
          Request r = realistic(mode);
          r.doppler = doppler;
          r.f_tick = f_tick;
          cases_.push_back(r);
        }
      }
      for (uint32_t phase : phases) {
        Request r = realistic(mode);
        r.code_phase = phase;
        cases_.push_back(r);
      }
      Request wrap = realistic(mode);
      wrap.first_index = kIndexMask - 1000;
      wrap.index = (wrap.first_index + 200000) & kIndexMask;
      cases_.push_back(wrap);
      Request lead_wrap = realistic(mode);
      lead_wrap.index = kIndexMask - 10;
      lead_wrap.first_index = lead_wrap.index - 170000;
      cases_.push_back(lead_wrap);
      Request longest = realistic(mode);
      longest.first_index = (longest.index + kStartLead - 1) & kIndexMask;
      longest.f_tick = 0xFFFFFFFFu;
      longest.doppler = 0x7FFFFFFFu;
      longest.code_phase = 0xFFFFu;
      cases_.push_back(longest);
      Request zero = realistic(mode);
      zero.first_index = (zero.index + kStartLead - 2) & kIndexMask;
      cases_.push_back(zero);
    }
    for (int k = 0; k < kRandomCases; ++k) {
      Request r = realistic(kModeLegacy + rng_.below(5));
      switch (rng_.below(4)) {
        case 0:
          r.doppler = rng_.word();
          r.f_sc = rng_.word();
          r.f_tick = rng_.word();
          r.code_phase = rng_.below(1u << 16);
          break;
        case 1:
          r.first_index = rng_.next() & kIndexMask;
          r.index = rng_.next() & kIndexMask;
          break;
        default:
          break;
      }
      cases_.push_back(r);
    }
  }

  // A confirmed result a little before the handoff, with a Doppler of up to
  // about 10 kHz
  Request realistic(uint32_t mode) {
    Request r{};
    uint32_t ticks = mode == kModeLegacy ? kTicksB1i : kTicksB1c;
    r.channel = rng_.below(24);
    r.mode = mode;
    r.code_phase = rng_.below(2 * ticks);
    r.doppler = uint32_t(int32_t(rng_.below(2147484u)) - 1073742);
    r.first_index = rng_.next() & (kIndexMask >> 2);
    r.index = r.first_index + 163840 + rng_.below(1u << 22);
    r.f_sc = kNominalSc + rng_.below(1000);
    r.f_tick = kNominalTick + rng_.below(2000) - 1000;
    return r;
  }

  Request garbage() {
    Request r{};
    r.channel = rng_.below(32);
    r.mode = rng_.below(8);
    r.code_phase = rng_.below(1u << 16);
    r.doppler = rng_.word();
    r.first_index = rng_.next() & kIndexMask;
    r.index = rng_.next() & kIndexMask;
    r.f_sc = rng_.word();
    r.f_tick = rng_.word();
    return r;
  }

  uint32_t pick_gap() { return rng_.below(3) == 0 ? rng_.below(20) : 0; }

  static bool same(const Start& a, const Start& b) {
    return a.channel == b.channel && a.start == b.start && a.tick == b.tick && a.frac == b.frac &&
           a.epoch == b.epoch && a.b1c_freq == b.b1c_freq && a.b1i_freq == b.b1i_freq &&
           a.code_freq == b.code_freq;
  }

  void compare(const Request& r, const Start& seen) {
    Start want = expected_start(r);
    ++checks_;
    if (same(want, seen)) return;
    error("mode %u h %u W_b 0x%08x S0 0x%012llx I 0x%012llx F_SC 0x%08x F_TICK 0x%08x", r.mode,
          r.code_phase, r.doppler, (unsigned long long)r.first_index, (unsigned long long)r.index,
          r.f_sc, r.f_tick);
    std::printf("  field      expected            seen\n");
    std::printf("  channel    %-19u %u\n", want.channel, seen.channel);
    std::printf("  start      0x%012llx      0x%012llx\n", (unsigned long long)want.start,
                (unsigned long long)seen.start);
    std::printf("  tick       %-19u %u\n", want.tick, seen.tick);
    std::printf("  frac       0x%08x          0x%08x\n", want.frac, seen.frac);
    std::printf("  epoch      %-19u %u\n", want.epoch, seen.epoch);
    std::printf("  b1c_freq   0x%08x          0x%08x\n", want.b1c_freq, seen.b1c_freq);
    std::printf("  b1i_freq   0x%08x          0x%08x\n", want.b1i_freq, seen.b1i_freq);
    std::printf("  code_freq  0x%08x          0x%08x\n", want.code_freq, seen.code_freq);
  }

  template <typename... Args>
  void error(const char* format, Args... args) {
    ++errors_;
    if (errors_ <= 20) {
      std::printf("ERROR cycle %llu: ", (unsigned long long)cycles_);
      std::printf(format, args...);
      std::printf("\n");
    }
  }

  Rng rng_;
  std::vector<Request> cases_;
  size_t next_case_ = 0;
  std::deque<std::pair<Request, uint64_t>> accepted_;
  bool driving_valid_ = false;
  bool driving_ready_ = false;
  bool done_seen_ = false;
  bool held_ = false;
  Start held_start_{};
  uint32_t gap_ = 0;
  bool in_reset_done_ = false;
  uint64_t cycles_ = 0;
  uint64_t checks_ = 0;
  uint64_t errors_ = 0;
};

Bench* bench = nullptr;

}  // namespace

extern "C" {

long long ho_start(unsigned long long seed) {
  delete bench;
  bench = new Bench(seed);
  return (long long)bench->watchdog();
}

int ho_cycle(svBit start_ready, svBit done_valid, unsigned channel, unsigned long long start,
             unsigned tick, unsigned frac, unsigned epoch, unsigned b1c_freq, unsigned b1i_freq,
             unsigned code_freq, svBit* rst_n, svBit* start_valid, unsigned* req_channel,
             unsigned* req_mode, unsigned* req_code_phase, unsigned* req_doppler,
             unsigned long long* req_first_index, unsigned long long* req_index,
             unsigned* req_f_sc, unsigned* req_f_tick, svBit* done_ready) {
  Start seen{channel, start, tick, frac, epoch, b1c_freq, b1i_freq, code_freq};
  bool valid = false;
  bool ready = false;
  Request request{};
  bench->cycle(start_ready != 0, done_valid != 0, seen, &valid, &request, &ready);
  *rst_n = bench->out_of_reset();
  *start_valid = valid;
  *req_channel = request.channel;
  *req_mode = request.mode;
  *req_code_phase = request.code_phase;
  *req_doppler = request.doppler;
  *req_first_index = request.first_index;
  *req_index = request.index;
  *req_f_sc = request.f_sc;
  *req_f_tick = request.f_tick;
  *done_ready = ready;
  return bench->finished() ? 1 : 0;
}

unsigned ho_errors() { return unsigned(bench->errors()); }

int ho_finish(unsigned start_errors, unsigned start_checks) {
  return bench->finish(start_errors, start_checks);
}

}  // extern "C"
