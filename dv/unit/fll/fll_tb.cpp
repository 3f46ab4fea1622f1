// Reference side of the FLL unit bench: the FLL half-sum products of lnt_dump
// and the one-epoch FLL discriminator of lnt_disc, both written from the
// block specification ("FLL half-sums", "Discriminator sources",
// "Discriminators").
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>

#include "svdpi.h"

namespace {

constexpr int kCorrelators = 9;
constexpr int kB1iE = 0;
constexpr int kB1iP = 1;
constexpr int kB1iL = 2;
constexpr int kPilotP = 3;
constexpr int kPilotE = 4;
constexpr int kPilotL = 5;
constexpr int kBoc6P = 6;

constexpr int kEpochsPerFrame = 18000;

// Angles may differ from the formula by 2^-16 cycle, in 2^-32 cycle units
constexpr int64_t kAngleTolerance = int64_t(1) << 16;

// The two-quadrant angle repeats every half cycle, so half of it every quarter
constexpr int64_t kHalfAnglePeriod = int64_t(1) << 30;

constexpr int kMaxReports = 20;

struct Complex {
  int64_t re = 0;
  int64_t im = 0;
};

// Arithmetic shift right, rounding toward minus infinity
int64_t shift_down(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (int64_t(1) << bits) - 1) >> bits);
}

// Combined pilot prompt P_C = P_pilot + j (3/8) P_boc6, each part rounded down
Complex combined_pilot(const int *sums) {
  Complex pilot;
  pilot.re = sums[kPilotP] - shift_down(3 * int64_t(sums[kCorrelators + kBoc6P]), 3);
  pilot.im = sums[kCorrelators + kPilotP] + shift_down(3 * int64_t(sums[kBoc6P]), 3);
  return pilot;
}

Complex correlator(const int *sums, int k) {
  return Complex{sums[k], sums[kCorrelators + k]};
}

// The three correlators of the FLL in the order early, prompt, late
struct Terms {
  Complex x[3];
};

Terms fll_terms(const int *sums, bool pilot) {
  Terms t;
  if (pilot) {
    t.x[0] = correlator(sums, kPilotE);
    t.x[1] = combined_pilot(sums);
    t.x[2] = correlator(sums, kPilotL);
  } else {
    t.x[0] = correlator(sums, kB1iE);
    t.x[1] = correlator(sums, kB1iP);
    t.x[2] = correlator(sums, kB1iL);
  }
  return t;
}

// FLL and PLL prompt by mode and the single-epoch level of the sequencer
bool prompt_is_pilot(int mode, bool single_epoch) {
  switch (mode) {
    case 3:
    case 4:
      return true;
    case 2:
    case 5:
      return !single_epoch;
    default:
      return false;
  }
}

int errors = 0;
int reports = 0;
uint64_t checked_integrations = 0;
uint64_t checked_records = 0;
uint64_t nonzero_records = 0;
int64_t largest_angle_error = 0;

void report(const char *format, ...) __attribute__((format(printf, 1, 2)));

void report(const char *format, ...) {
  ++errors;
  if (reports++ >= kMaxReports) {
    return;
  }
  va_list args;
  va_start(args, format);
  std::printf("fll_unit: ERROR ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

// FLL half-sums of lnt_dump, per channel
struct DumpChannel {
  bool have_h1 = false;
  bool choice = false;
  Terms h1;
  uint64_t cross = 0;
  uint64_t dot = 0;
  std::deque<std::pair<uint64_t, uint64_t>> expected;
};

std::map<int, DumpChannel> dump_channels;

// One-epoch FLL of lnt_disc, per channel
struct DiscPrevious {
  bool known = false;
  int gen = 0;
  int epoch = 0;
  bool one_epoch = false;
  bool pilot = false;
  Terms x;
};

struct DiscExpected {
  int channel = 0;
  bool pilot = false;
  bool defined = false;
  int64_t e_fll_long = 0;
  Complex s;
};

std::map<int, DiscPrevious> disc_previous;
std::deque<DiscExpected> disc_expected;

}  // namespace

extern "C" {

void fll_dump_init(int channel) {
  DumpChannel &ch = dump_channels[channel];
  if (!ch.expected.empty()) {
    report("channel %d started with %zu integrations not seen", channel, ch.expected.size());
  }
  ch = DumpChannel();
}

// One partial sum as the dump took it
void fll_dump_psum(int channel, int mode, int single_epoch, int half, int last, int lost,
                   const int *sums) {
  DumpChannel &ch = dump_channels[channel];
  if (half == 0) {
    ch.choice = prompt_is_pilot(mode, single_epoch != 0);
    ch.h1 = fll_terms(sums, ch.choice);
    ch.have_h1 = true;
  } else {
    // A lost-flagged second half, or one cut by the start, pairs with zero
    if (ch.have_h1 && lost == 0) {
      const Terms h2 = fll_terms(sums, ch.choice);
      for (int t = 0; t < 3; ++t) {
        const Complex &a = ch.h1.x[t];
        const Complex &b = h2.x[t];
        ch.cross += uint64_t(b.im * a.re - b.re * a.im);
        ch.dot += uint64_t(b.re * a.re + b.im * a.im);
      }
    }
    ch.have_h1 = false;
  }
  if (last != 0) {
    ch.expected.emplace_back(ch.cross, ch.dot);
    ch.cross = 0;
    ch.dot = 0;
  }
}

void fll_dump_intg(int channel, int64_t cross, int64_t dot) {
  DumpChannel &ch = dump_channels[channel];
  if (ch.expected.empty()) {
    report("channel %d: integration with no partial sum marked last", channel);
    return;
  }
  const auto want = ch.expected.front();
  ch.expected.pop_front();
  ++checked_integrations;
  if (uint64_t(cross) != want.first || uint64_t(dot) != want.second) {
    report("channel %d: fll_cross %lld dot %lld, expected %lld and %lld", channel,
           static_cast<long long>(cross), static_cast<long long>(dot),
           static_cast<long long>(want.first), static_cast<long long>(want.second));
  }
}

// One integration as the discriminator unit took it
void fll_disc_in(int channel, int gen, int epoch, int epochs, int first, int mode,
                 int single_epoch, const int *sums) {
  DiscPrevious &prev = disc_previous[channel];
  DiscExpected want;
  want.channel = channel;
  want.pilot = prompt_is_pilot(mode, single_epoch != 0);
  const Terms now = fll_terms(sums, want.pilot);
  const bool one_epoch = epochs == 1;

  want.defined = first == 0 && prev.known && prev.gen == gen &&
                 (prev.epoch + 1) % kEpochsPerFrame == epoch && one_epoch && prev.one_epoch &&
                 prev.pilot == want.pilot;
  if (want.defined) {
    for (int t = 0; t < 3; ++t) {
      const Complex &a = prev.x.x[t];
      const Complex &b = now.x[t];
      want.s.re += b.re * a.re + b.im * a.im;
      want.s.im += b.im * a.re - b.re * a.im;
    }
  }

  // Two-quadrant angle in cycles, then halved
  double angle = 0.0;
  if (want.s.re == 0) {
    angle = want.s.im > 0 ? 0.25 : (want.s.im < 0 ? -0.25 : 0.0);
  } else {
    angle = std::atan(double(want.s.im) / double(want.s.re)) / (2.0 * M_PI);
  }
  want.e_fll_long = int64_t(std::floor(angle * 4294967296.0 / 2.0));
  disc_expected.push_back(want);

  prev.known = true;
  prev.gen = gen;
  prev.epoch = epoch;
  prev.one_epoch = one_epoch;
  prev.pilot = want.pilot;
  prev.x = now;
}

void fll_disc_out(int channel, int e_fll_long, int pref_pilot) {
  if (disc_expected.empty()) {
    report("channel %d: discriminator record with no integration", channel);
    return;
  }
  const DiscExpected want = disc_expected.front();
  disc_expected.pop_front();
  ++checked_records;
  if (channel != want.channel) {
    report("record of channel %d where channel %d was expected", channel, want.channel);
    return;
  }
  if ((pref_pilot != 0) != want.pilot) {
    report("channel %d: pref_pilot %d", channel, pref_pilot);
  }
  if (!want.defined || (want.s.re == 0 && want.s.im == 0)) {
    if (e_fll_long != 0) {
      report("channel %d: e_fll_long %d where it must be 0", channel, e_fll_long);
    }
    return;
  }
  ++nonzero_records;
  int64_t diff = (int64_t(e_fll_long) - want.e_fll_long) % kHalfAnglePeriod;
  if (diff > kHalfAnglePeriod / 2) diff -= kHalfAnglePeriod;
  if (diff < -kHalfAnglePeriod / 2) diff += kHalfAnglePeriod;
  largest_angle_error = std::max<int64_t>(largest_angle_error, std::llabs(diff));
  if (std::llabs(diff) > kAngleTolerance || e_fll_long > (1 << 29) || e_fll_long < -(1 << 29)) {
    report("channel %d: e_fll_long %d, expected %lld (S = %lld + j %lld)", channel, e_fll_long,
           static_cast<long long>(want.e_fll_long), static_cast<long long>(want.s.re),
           static_cast<long long>(want.s.im));
  }
}

int fll_errors() { return errors; }

// Final checks; returns nonzero on failure
int fll_finish() {
  for (const auto &entry : dump_channels) {
    if (!entry.second.expected.empty()) {
      report("channel %d: %zu integrations never came out", entry.first,
             entry.second.expected.size());
    }
  }
  if (!disc_expected.empty()) {
    report("%zu discriminator records never came out", disc_expected.size());
  }
  if (checked_integrations == 0 || checked_records == 0 || nonzero_records == 0) {
    report("too little checked: %llu integrations, %llu records, %llu with a defined angle",
           static_cast<unsigned long long>(checked_integrations),
           static_cast<unsigned long long>(checked_records),
           static_cast<unsigned long long>(nonzero_records));
  }
  std::printf("fll_unit: %llu integrations, %llu discriminator records (%llu with S not 0), "
              "largest e_fll_long error %.2e cycle, %d errors\n",
              static_cast<unsigned long long>(checked_integrations),
              static_cast<unsigned long long>(checked_records),
              static_cast<unsigned long long>(nonzero_records),
              double(largest_angle_error) / 4294967296.0, errors);
  if (errors == 0) {
    std::printf("PASS: test fll_unit, %llu integrations and %llu records checked\n",
                static_cast<unsigned long long>(checked_integrations),
                static_cast<unsigned long long>(checked_records));
  }
  return errors != 0;
}

}  // extern "C"
