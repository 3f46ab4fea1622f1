// Reference values for the sequencer unit bench: the handoff start context and
// the ambiguity window, both written from the block specification
#include <cstdint>

#include "svdpi.h"

namespace {

constexpr uint64_t kIndexMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kStartLead = 4096;
constexpr uint64_t kTicksB1i = 2046;
constexpr uint64_t kTicksB1c = 20460;
constexpr int kModeLegacy = 1;
constexpr int kModeBpskLike = 2;
constexpr int kModeJoint = 5;

// (W * K + 2^31) >>> 32 with W a signed word and K an unsigned fraction
uint32_t scale(uint32_t word, uint32_t constant) {
  const int64_t product = int64_t(int32_t(word)) * int64_t(constant);
  return uint32_t(uint64_t((product + (int64_t{1} << 31)) >> 32));
}

uint32_t q110(uint32_t word) { return scale(word, 39045157u); }
uint32_t q770(uint32_t word) { return scale(word, 5577880u); }
uint32_t q763(uint32_t word) { return scale(word, 5629053u); }

}  // namespace

extern "C" {

// Start of a handoff from the confirmation result (h, W_b, S0) and the sample
// index I at which the handoff is computed
void seq_handoff_ref(int mode, unsigned int code_phase, unsigned int doppler,
                     unsigned long long first_index, unsigned long long index, unsigned int f_sc,
                     unsigned int f_tick, unsigned long long *start, unsigned int *tick,
                     unsigned int *frac, unsigned int *epoch, unsigned int *b1c_freq,
                     unsigned int *b1i_freq, unsigned int *code_freq) {
  const uint64_t s1 = (index + kStartLead) & kIndexMask;
  uint32_t w_c = 0;
  uint32_t w_i = 0;
  uint32_t w_k = 0;
  uint64_t ticks = kTicksB1c;
  if (mode == kModeLegacy) {
    w_i = doppler - f_sc;
    w_k = f_tick + q763(w_i + f_sc);
    ticks = kTicksB1i;
  } else {
    w_c = doppler;
    if (mode == kModeBpskLike || mode == kModeJoint) w_i = w_c - q110(w_c) - f_sc;
    w_k = f_tick + q770(w_c);
  }
  const uint64_t elapsed = (s1 - first_index - 2) & kIndexMask;
  const unsigned __int128 modulus = (unsigned __int128)ticks << 32;
  const unsigned __int128 position =
      ((unsigned __int128)code_phase << 31) + (unsigned __int128)elapsed * w_k;
  const unsigned __int128 p = position % modulus;
  const uint64_t t = uint64_t(p >> 32);
  *start = s1;
  *tick = unsigned(t);
  *frac = unsigned(uint64_t(p) & 0xFFFFFFFFu);
  *epoch = mode == kModeLegacy ? 0u : unsigned(t / kTicksB1i);
  *b1c_freq = w_c;
  *b1i_freq = w_i;
  *code_freq = w_k;
}

// One integration of the ambiguity window: 0 while the window stays open,
// 1 when it closes and passes, 2 when it closes and fails
int seq_ambiguity_ref(int resid, int epochs, int window, long long *sum, int *covered) {
  *sum += (long long)resid * epochs;
  *covered += epochs;
  if (*covered < window) return 0;
  const long long limit = (long long)*covered << 30;
  const int verdict = (*sum <= limit && *sum >= -limit) ? 1 : 2;
  *sum = 0;
  *covered = 0;
  return verdict;
}
}
