// Self-test of the channel sequencer reference
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>

#include "lnt_loop_model.h"

namespace {

int passed = 0;
int failed = 0;
bool verbose = false;

constexpr unsigned kGen = 7;
constexpr int32_t kLocked = 0x6000;
constexpr unsigned kStrong = 0x3000;
constexpr int32_t kQuarter = int32_t(1) << 30;

void check(bool condition, const std::string &name, const std::string &detail = "") {
  if (condition) {
    ++passed;
    if (verbose) std::printf("ok   %s %s\n", name.c_str(), detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string fmt(const char *format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

lnt::DiscRecord locked_record(unsigned channel, unsigned mode) {
  lnt::DiscRecord d;
  d.channel = channel;
  d.gen = kGen;
  d.epochs = 1;
  d.mode = mode;
  d.cn0 = kStrong;
  d.pll_metric = kLocked;
  d.sc_metric = kLocked;
  d.e_sc_coherent = 111;
  d.e_sc_noncoherent = -222;
  return d;
}

lnt::SeqStep feed(lnt::SeqReference &seq, const lnt::DiscRecord &d, const lnt::SeqSettings &s,
                  unsigned count) {
  lnt::SeqStep step;
  for (unsigned k = 0; k < count; ++k) step = seq.on_disc(d, kGen, s);
  return step;
}

lnt::SeqSettings short_settings() {
  lnt::SeqSettings s;
  s.dwell_fll = 3;
  s.dwell_pullin = 8;
  s.dwell_pll = 4;
  s.loss_count = 5;
  s.dwell_sc = 6;
  s.ambig_epochs = 10;
  s.fallback_dwell = 7;
  s.retry_sc = 2;
  s.retry_acq = 3;
  return s;
}

void start(lnt::SeqReference &seq, unsigned channel) {
  seq.on_run(channel, 1, false);
  seq.on_run(channel, 2, false);
}

// PULL_IN with its frequency-pull phase, then PLL_LOCK
void test_pull_in() {
  lnt::SeqReference seq;
  const lnt::SeqSettings s = short_settings();
  seq.reset();
  seq.on_run(3, 1, false);
  check(seq.state(3) == lnt::kStateHandoff, "a start enters HANDOFF");
  seq.on_run(3, 2, false);
  check(seq.state(3) == lnt::kStatePullIn, "the start sample enters PULL_IN");
  lnt::DiscRecord d = locked_record(3, lnt::kModeB1cPilot);
  d.e_fll_long = 1234;
  unsigned pulls = 0;
  for (unsigned k = 0; k < s.dwell_pullin; ++k) {
    const lnt::SeqStep step = seq.on_disc(d, kGen, s);
    if (step.request.freq_pull) ++pulls;
    check(step.request.freq_pull == (k < s.dwell_fll), "freq_pull for the first SEQ_DWELL_FLL epochs",
          fmt("integration %u", k));
    check(step.request.e_fll_long == 1234 && !step.request.sc_closed, "request fields in PULL_IN");
  }
  check(pulls == s.dwell_fll, "frequency-pull integrations", fmt("%u", pulls));
  check(seq.state(3) == lnt::kStatePllLock, "PULL_IN ends after SEQ_DWELL_PULLIN epochs in total");

  // SEQ_DWELL_FLL of 0 makes no phase
  lnt::SeqSettings none = s;
  none.dwell_fll = 0;
  start(seq, 4);
  const lnt::SeqStep first = seq.on_disc(locked_record(4, lnt::kModeB1cPilot), kGen, none);
  check(!first.request.freq_pull, "no frequency-pull phase with SEQ_DWELL_FLL 0");

  // Two-epoch integrations count two epochs each
  lnt::SeqSettings odd = s;
  odd.dwell_pullin = 5;
  start(seq, 5);
  lnt::DiscRecord two = locked_record(5, lnt::kModeB1cPilot);
  two.epochs = 2;
  feed(seq, two, odd, 2);
  check(seq.state(5) == lnt::kStatePullIn, "4 epochs stay in PULL_IN of 5");
  feed(seq, two, odd, 1);
  check(seq.state(5) == lnt::kStatePllLock, "6 epochs end a PULL_IN of 5");

  // Without code lock PULL_IN ends in REACQ with CODE_LOSS
  start(seq, 6);
  lnt::DiscRecord weak = locked_record(6, lnt::kModeB1cPilot);
  weak.cn0 = s.code_thr - 1;
  weak.force.next_b1c_freq = 0x00123456u;
  const lnt::SeqStep lost = feed(seq, weak, s, s.dwell_pullin);
  check(seq.state(6) == lnt::kStateReacq && lost.stop && !lost.request.commit &&
            (lost.events & lnt::kEventCodeLoss),
        "PULL_IN without code lock: REACQ with CODE_LOSS");
}

// Mode 5 from PLL lock to COHERENT, SC loss to FALLBACK and the retries
void test_joint() {
  lnt::SeqReference seq;
  const lnt::SeqSettings s = short_settings();
  seq.reset();
  start(seq, 0);
  lnt::DiscRecord d = locked_record(0, lnt::kModeJoint);
  feed(seq, d, s, s.dwell_pullin);
  check(seq.state(0) == lnt::kStatePllLock, "mode 5 enters PLL_LOCK");
  lnt::SeqStep step = feed(seq, d, s, s.dwell_pll - 1);
  check(seq.state(0) == lnt::kStatePllLock && !step.request.sc_closed, "PLL_LOCK before the declaration");
  step = seq.on_disc(d, kGen, s);
  check(step.declared && seq.state(0) == lnt::kStateScEnable && (step.events & lnt::kEventState),
        "mode 5 enters SC_ENABLE when PLL lock is declared");
  check(!step.request.sc_closed, "the declaring integration ran with the branch open");

  // SC_LOCKED must hold SEQ_DWELL_SC epochs, restarting when it drops
  step = feed(seq, d, s, 2);
  check(step.request.sc_closed && step.request.e_sc == -222,
        "SC_ENABLE closes the branch on the non-coherent discriminator");
  lnt::DiscRecord unlocked = d;
  unlocked.sc_metric = s.sc_thr - 1;
  seq.on_disc(unlocked, kGen, s);
  step = feed(seq, d, s, s.dwell_sc - 1);
  check(seq.state(0) == lnt::kStateScEnable, "an SC_LOCKED drop restarts the dwell");
  step = seq.on_disc(d, kGen, s);
  check(seq.state(0) == lnt::kStateAmbiguity, "AMBIGUITY after SEQ_DWELL_SC epochs of SC lock");

  // A window with a mean residual just above T_s/4 fails, one at T_s/4 passes
  lnt::DiscRecord off = d;
  off.force.delay_resid = kQuarter + 1;
  step = feed(seq, off, s, s.ambig_epochs);
  check(step.window_closed && !step.window_passed && seq.state(0) == lnt::kStateAmbiguity,
        "a window of mean T_s/4 + 2^-32 fails");
  check(step.request.sc_closed && step.request.e_sc == -222, "AMBIGUITY stays non-coherent");
  off.force.delay_resid = -kQuarter;
  off.epochs = 3;
  step = feed(seq, off, s, 3);
  check(!step.window_closed, "a window needs SEQ_AMBIG_EPOCHS epochs");
  off.epochs = 1;
  off.force.delay_resid = -kQuarter - 1;
  step = seq.on_disc(off, kGen, s);
  check(step.window_closed && !step.window_passed, "nine epochs at -T_s/4 and one beyond fail");
  // Half a subcarrier chip rounds up, r = -T_s/2
  off.force.delay_resid = INT32_MIN;
  step = feed(seq, off, s, s.ambig_epochs);
  check(step.window_closed && !step.window_passed, "c - s of an integer plus one half fails");
  off.force.delay_resid = kQuarter;
  off.epochs = 4;
  step = feed(seq, off, s, 2);
  check(!step.window_closed && seq.state(0) == lnt::kStateAmbiguity, "window still open at 8 epochs");
  step = seq.on_disc(off, kGen, s);
  check(step.window_closed && step.window_passed && seq.state(0) == lnt::kStateCoherent,
        "a window of 12 epochs at exactly T_s/4 passes to COHERENT");

  // COHERENT: coherent discriminator, SC loss goes to FALLBACK with SC_LOSS
  step = feed(seq, d, s, 3);
  check(step.request.sc_closed && step.request.e_sc == 111 &&
            step.request.state == lnt::kStateCoherent,
        "COHERENT uses the coherent discriminator");
  step = feed(seq, unlocked, s, s.loss_count - 1);
  check(seq.state(0) == lnt::kStateCoherent, "COHERENT holds before SEQ_LOSS_COUNT epochs");
  step = seq.on_disc(unlocked, kGen, s);
  check(seq.state(0) == lnt::kStateFallback && (step.events & lnt::kEventScLoss) && !step.stop &&
            step.request.commit,
        "SC loss in COHERENT: FALLBACK with SC_LOSS");
  step = seq.on_disc(d, kGen, s);
  check(!step.request.sc_closed, "FALLBACK opens the branch");

  // Retries: SC_ENABLE after SEQ_FALLBACK_DWELL, RETRY_LIMIT.SC times
  for (unsigned retry = 1; retry <= s.retry_sc; ++retry) {
    feed(seq, unlocked, s, s.fallback_dwell - (retry == 1 ? 2 : 1));
    check(seq.state(0) == lnt::kStateFallback, "FALLBACK before its dwell", fmt("retry %u", retry));
    step = seq.on_disc(unlocked, kGen, s);
    check(seq.state(0) == lnt::kStateScEnable && seq.sc_retries(0) == retry &&
              !(step.events & lnt::kEventScLoss),
          "retry from FALLBACK", fmt("retry %u", retry));
    check(((seq.state_word(0) >> 12) & 0xFu) == retry, "SC_RETRIES field");
    // SC lock never comes back: FALLBACK after SEQ_DWELL_SC + SEQ_LOSS_COUNT
    feed(seq, unlocked, s, s.dwell_sc + s.loss_count - 1);
    check(seq.state(0) == lnt::kStateScEnable, "SC_ENABLE holds within its bound");
    step = seq.on_disc(unlocked, kGen, s);
    check(seq.state(0) == lnt::kStateFallback && !(step.events & lnt::kEventScLoss),
          "SC_ENABLE times out to FALLBACK without SC_LOSS");
  }
  feed(seq, unlocked, s, 4 * s.fallback_dwell);
  check(seq.state(0) == lnt::kStateFallback, "no retry beyond RETRY_LIMIT.SC");

  // The PLL and code checks still run in FALLBACK
  lnt::DiscRecord carrier = unlocked;
  carrier.pll_metric = 0;
  carrier.force.next_b1c_freq = 0xFFFF0000u;
  step = feed(seq, carrier, s, s.loss_count);
  check(seq.state(0) == lnt::kStateReacq && (step.events & lnt::kEventCarrierLoss) && step.stop,
        "carrier loss in FALLBACK: REACQ with CARRIER_LOSS");

  // A new start clears the retries
  start(seq, 0);
  check(seq.sc_retries(0) == 0, "a start clears SC_RETRIES");

  // Other modes stay in PLL_LOCK
  start(seq, 1);
  lnt::DiscRecord pilot = locked_record(1, lnt::kModeB1cPilot);
  feed(seq, pilot, s, s.dwell_pullin + s.dwell_pll + 40);
  check(seq.state(1) == lnt::kStatePllLock && seq.declared(1), "mode 3 stays in PLL_LOCK");
  start(seq, 2);
  lnt::DiscRecord bpsk = locked_record(2, lnt::kModeB1iBpskLike);
  const lnt::SeqStep s2 = feed(seq, bpsk, s, s.dwell_pullin + s.dwell_pll + 40);
  check(seq.state(2) == lnt::kStatePllLock && !s2.request.sc_closed, "mode 2 stays in PLL_LOCK, branch open");
}

// Requests after a loss, retries of the search and ACQUIRE
void test_requests() {
  lnt::SeqReference seq;
  const lnt::SeqSettings s = short_settings();
  seq.reset();
  lnt::SeqAcquire acquire;
  acquire.dopp_step = 10000;
  acquire.bins = 8;
  seq.set_acquire(2, acquire);
  start(seq, 2);
  lnt::DiscRecord d = locked_record(2, lnt::kModeB1cPilot);
  feed(seq, d, s, s.dwell_pullin + s.dwell_pll);
  check(seq.declared(2), "lock declared before the loss");
  d.cn0 = 0;
  d.force.next_b1c_freq = 0x00400000u;
  const lnt::SeqStep step = feed(seq, d, s, s.loss_count);
  const lnt::SeqSearch &search = seq.search(2);
  check(seq.state(2) == lnt::kStateReacq && step.stop && (step.events & lnt::kEventCodeLoss),
        "code loss in PLL_LOCK: REACQ with CODE_LOSS");
  check(search.pending && search.from_loss && search.boc && search.center == 0 &&
            search.d_last == 0x00400000u && search.dopp_start == 0x00400000u - 3u * 10000u,
        "loss request centred on the B1C word, DOPP_START = D_last - floor((B-1)/2) DOPP_STEP",
        fmt("d_last 0x%08x start 0x%08x", search.d_last, search.dopp_start));
  check(seq.state_word(2) & lnt::kStateReqPending, "REQ_PENDING while the request waits");
  seq.take(2);
  check(!(seq.state_word(2) & lnt::kStateReqPending), "REQ_PENDING clears when the queue takes it");
  check(!seq.on_result(2, false, s) && seq.search(2).pending && seq.search(2).tries == 1,
        "a failed attempt requeues the request");
  seq.take(2);
  check(!seq.on_result(2, false, s) && seq.search(2).tries == 2, "second failed attempt");
  seq.take(2);
  const unsigned before = seq.events(2);
  check(!seq.on_result(2, false, s) && seq.state(2) == lnt::kStateIdle &&
            (seq.events(2) & ~before & lnt::kEventAcqFail),
        "RETRY_LIMIT.ACQ failed attempts: IDLE with ACQ_FAIL");
  check(seq.search(2).tries == 3 && !seq.search(2).pending, "ACQ_TRIES kept in IDLE after ACQ_FAIL");
  seq.on_run(2, 1, false);
  check(seq.search(2).tries == 0, "a start clears ACQ_TRIES");

  // Mode 1 searches on B1I around W_I + F_SC
  seq.set_acquire(9, acquire);
  start(seq, 9);
  lnt::DiscRecord legacy = locked_record(9, lnt::kModeB1iLegacy);
  legacy.cn0 = 0;
  legacy.force.next_b1i_freq = 0xA4600000u;
  feed(seq, legacy, s, s.dwell_pullin);
  const lnt::SeqSearch &b1i = seq.search(9);
  check(seq.state(9) == lnt::kStateReacq && !b1i.boc && b1i.center == 0u - lnt::kLoopFScReset &&
            b1i.d_last == 0xA4600000u + lnt::kLoopFScReset,
        "mode 1 loss request: D_last = W_I + F_SC, centre -F_SC");

  // MANUAL withdraws the search and the request waits; a detection hands off
  seq.take(9);
  check(!seq.on_result(9, false, s) && seq.search(9).tries == 1, "one failed attempt");
  seq.take(9);
  seq.command(9, lnt::kCmdManual, lnt::kModeB1iLegacy);
  check(seq.search(9).pending, "MANUAL puts a running search back to pending");
  seq.command(9, lnt::kCmdAuto, lnt::kModeB1iLegacy);
  seq.take(9);
  check(seq.on_result(9, true, s) && seq.state(9) == lnt::kStateHandoff && seq.search(9).tries == 0,
        "a detection hands off");

  // ACQUIRE and its refusals
  lnt::SeqAcquire a;
  a.mode = lnt::kModeOff;
  check(!seq.command(4, lnt::kCmdAcquire, a), "ACQUIRE refused with MODE 0");
  a.mode = lnt::kModeB1cPilot;
  a.coh = 1;
  a.dopp_step = 26844;
  check(!seq.command(4, lnt::kCmdAcquire, a), "ACQUIRE refused with DOPP_STEP above the 2 ms limit");
  a.dopp_step = 26843;
  a.entry_length = 2046;
  check(!seq.command(4, lnt::kCmdAcquire, a), "ACQUIRE refused with a B1I-length entry in mode 3");
  check(seq.state(4) == lnt::kStateIdle, "a refused ACQUIRE leaves the state");
  a.entry_length = 10230;
  a.dopp_start = 0xFFF00000u;
  check(seq.command(4, lnt::kCmdAcquire, a), "ACQUIRE accepted at the 2 ms limit");
  check(seq.state(4) == lnt::kStateReacq && seq.search(4).pending && !seq.search(4).from_loss &&
            seq.search(4).dopp_start == 0xFFF00000u && seq.search(4).tries == 0,
        "ACQUIRE: REACQ with a request from the registers");
  lnt::SeqAcquire b1i_acq;
  b1i_acq.mode = lnt::kModeB1iLegacy;
  b1i_acq.coh = 3;
  b1i_acq.dopp_step = 13421;
  b1i_acq.entry_length = 10230;
  check(!seq.command(5, lnt::kCmdAcquire, b1i_acq), "ACQUIRE refused with a BOC-length entry in mode 1");
  b1i_acq.entry_length = 2046;
  check(seq.command(5, lnt::kCmdAcquire, b1i_acq) && !seq.search(5).boc, "mode 1 ACQUIRE at the 4 ms limit");
  b1i_acq.dopp_step = 13422;
  check(!seq.command(6, lnt::kCmdAcquire, b1i_acq), "ACQUIRE refused above the 4 ms limit");
}

// Brings channel c of mode 5 to AMBIGUITY
void to_ambiguity(lnt::SeqReference &seq, unsigned c, const lnt::SeqSettings &s) {
  start(seq, c);
  const lnt::DiscRecord d = locked_record(c, lnt::kModeJoint);
  feed(seq, d, s, s.dwell_pullin + s.dwell_pll + s.dwell_sc);
}

// Precedence, running loss counts and the window rules
void test_rules() {
  lnt::SeqReference seq;
  lnt::SeqSettings s = short_settings();
  s.ambig_epochs = 4;
  seq.reset();

  // The example of the specification: 3 epochs at 0.25 T_s and 1 at 0.5 T_s
  to_ambiguity(seq, 0, s);
  check(seq.state(0) == lnt::kStateAmbiguity, "mode 5 reaches AMBIGUITY");
  lnt::DiscRecord d = locked_record(0, lnt::kModeJoint);
  d.epochs = 3;
  d.force.delay_resid = -kQuarter;
  seq.on_disc(d, kGen, s);
  d.epochs = 1;
  d.force.delay_resid = INT32_MIN;
  lnt::SeqStep step = seq.on_disc(d, kGen, s);
  check(step.window_closed && !step.window_passed, "a weighted sum of 1.25 T_s over 4 epochs fails");

  // An integration that does not act restarts the window
  d.force.delay_resid = 0;
  feed(seq, d, s, 3);
  seq.command(0, lnt::kCmdManual, lnt::kModeJoint);
  seq.on_disc(d, kGen, s);
  seq.command(0, lnt::kCmdAuto, lnt::kModeJoint);
  step = seq.on_disc(d, kGen, s);
  check(!step.window_closed && seq.state(0) == lnt::kStateAmbiguity, "manual operation restarts the window");
  step = feed(seq, d, s, 3);
  check(step.window_passed && seq.state(0) == lnt::kStateCoherent, "the restarted window passes");

  // Loss over fallback: carrier and subcarrier lost together
  lnt::DiscRecord both = d;
  both.pll_metric = 0;
  both.sc_metric = 0;
  step = feed(seq, both, s, s.loss_count);
  check(seq.state(0) == lnt::kStateReacq && (step.events & lnt::kEventCarrierLoss) &&
            !(step.events & lnt::kEventScLoss),
        "a loss takes precedence over a fallback");

  // The PLL loss count runs on from COHERENT into FALLBACK
  to_ambiguity(seq, 1, s);
  lnt::DiscRecord e = locked_record(1, lnt::kModeJoint);
  feed(seq, e, s, s.ambig_epochs);
  check(seq.state(1) == lnt::kStateCoherent, "channel 1 in COHERENT");
  lnt::DiscRecord sc_only = e;
  sc_only.sc_metric = 0;
  feed(seq, sc_only, s, s.loss_count - 2);
  lnt::DiscRecord pll_too = sc_only;
  pll_too.pll_metric = 0;
  feed(seq, pll_too, s, 2);
  check(seq.state(1) == lnt::kStateFallback, "subcarrier loss: FALLBACK, with 2 epochs of PLL loss counted");
  step = feed(seq, pll_too, s, s.loss_count - 3);
  check(seq.state(1) == lnt::kStateFallback, "FALLBACK holds one epoch short of the PLL loss");
  step = seq.on_disc(pll_too, kGen, s);
  check(seq.state(1) == lnt::kStateReacq && (step.events & lnt::kEventCarrierLoss),
        "the PLL loss count ran on across the state change");

  // Fallback over a step forward in SC_ENABLE
  to_ambiguity(seq, 2, s);
  feed(seq, locked_record(2, lnt::kModeJoint), s, s.ambig_epochs);
  lnt::DiscRecord f = locked_record(2, lnt::kModeJoint);
  f.sc_metric = 0;
  feed(seq, f, s, s.loss_count + s.fallback_dwell);
  check(seq.state(2) == lnt::kStateScEnable, "SC_ENABLE again after the fallback dwell");
  feed(seq, f, s, s.loss_count);
  f.sc_metric = kLocked;
  feed(seq, f, s, s.dwell_sc - 1);
  check(seq.state(2) == lnt::kStateScEnable, "SC_ENABLE one epoch short of both its bounds");
  seq.on_disc(f, kGen, s);
  check(seq.state(2) == lnt::kStateFallback, "a fallback takes precedence over a step forward");
}

// Handoff words against the formula of the specification, evaluated in long double
void test_handoff() {
  // Half-ticks straight to tick and fraction: h = 12277 is 6138.5 ticks in epoch 3
  lnt::SeqHandoff h = lnt::handoff_words(lnt::kModeB1cPilot, 12277, 0, 1000, 1000 + 2 - 4096,
                                         lnt::kLoopFScReset, lnt::kLoopFTickReset);
  check(h.tick == 6138 && h.frac == 0x80000000u && h.epoch == 3 && h.start == 1000 + 2 &&
            h.b1c_freq == 0 && h.b1i_freq == 0 && h.code_freq == lnt::kLoopFTickReset,
        "handoff of h = 12277 at S1 = S0 + 2", fmt("tick %u frac 0x%08x epoch %u", h.tick, h.frac, h.epoch));

  lnt::Rng rng(29);
  unsigned worst = 0;
  for (unsigned n = 0; n < 4000; ++n) {
    const unsigned mode = 1 + unsigned(rng.below(5));
    const bool legacy = mode == lnt::kModeB1iLegacy;
    const unsigned length = legacy ? 2046 : 20460;
    const uint32_t phase = uint32_t(rng.below(2 * length));
    const int32_t doppler = int32_t(rng.below(2000000)) - 1000000;
    const uint64_t s0 = 1000000 + rng.below(1u << 30);
    const uint64_t index = s0 + rng.below(400000);
    h = lnt::handoff_words(mode, phase, uint32_t(doppler), s0, index, lnt::kLoopFScReset,
                           lnt::kLoopFTickReset);
    // W_K with the constant multiplies of the mode table
    const int64_t recip = legacy ? 5629053 : 5577880;
    const int64_t quotient = (int64_t(doppler) * recip + (int64_t(1) << 31)) >> 32;
    const long double w_k = (long double)lnt::kLoopFTickReset + (long double)quotient;
    const long double samples = (long double)(index + 4096) - (long double)s0 - 2.0L;
    long double ticks = std::fmod((long double)phase / 2.0L + samples * w_k / 4294967296.0L, (long double)length);
    if (ticks < 0) ticks += length;
    const long double got = (long double)h.tick + (long double)h.frac / 4294967296.0L;
    long double diff = std::fabs(got - ticks);
    if (diff > length / 2.0L) diff = length - diff;
    const unsigned epoch = legacy ? 0u : unsigned(ticks / 2046.0L);
    bool ok = diff < 1e-6L && h.start == index + 4096 && h.code_freq == uint32_t(int64_t(w_k));
    if (!legacy && (std::fmod(ticks, 2046.0L) > 1e-5L && std::fmod(ticks, 2046.0L) < 2046.0L - 1e-5L)) {
      ok = ok && h.epoch == epoch;
    }
    if (legacy) {
      ok = ok && h.b1i_freq == uint32_t(doppler) - lnt::kLoopFScReset && h.b1c_freq == 0 && h.epoch == 0;
    } else {
      ok = ok && h.b1c_freq == uint32_t(doppler);
      const bool b1i = mode == lnt::kModeB1iBpskLike || mode == lnt::kModeJoint;
      const int64_t q110 = (int64_t(doppler) * 39045157 + (int64_t(1) << 31)) >> 32;
      const uint32_t expect_b1i = uint32_t(int64_t(doppler) - q110) - lnt::kLoopFScReset;
      ok = ok && (b1i ? h.b1i_freq == expect_b1i : h.b1i_freq == 0);
    }
    if (!ok) {
      ++worst;
      if (worst < 4) {
        check(false, "handoff words", fmt("mode %u h %u doppler %d: tick %u frac 0x%08x epoch %u", mode, phase, doppler,
                                          h.tick, h.frac, h.epoch));
      }
    }
  }
  check(worst == 0, "4000 random handoffs agree with the formula", fmt("%u differ", worst));
}

// Manual operation, stale generations and AUTO
void test_manual() {
  lnt::SeqReference seq;
  const lnt::SeqSettings s = short_settings();
  seq.reset();
  check(seq.command(7, lnt::kCmdManual, lnt::kModeB1cPilot) && seq.manual(7), "MANUAL");
  seq.on_run(7, 1, false);
  check(seq.state(7) == lnt::kStateIdle, "a start in manual operation leaves the state");
  seq.on_run(7, 2, false);
  const lnt::SeqStep step = seq.on_disc(locked_record(7, lnt::kModeB1cPilot), kGen, s);
  check(!step.request.commit && seq.state(7) == lnt::kStateIdle, "no commit in manual operation");
  seq.on_run(7, 0, false);
  check(seq.command(7, lnt::kCmdAuto, lnt::kModeB1cPilot) && !seq.manual(7), "AUTO");
  check(!seq.command(7, 0, lnt::kModeB1cPilot) && !seq.command(7, 5, lnt::kModeB1cPilot), "other commands refused");

  start(seq, 8);
  lnt::DiscRecord d = locked_record(8, lnt::kModeB1cPilot);
  const lnt::SeqStep stale = seq.on_disc(d, kGen + 1, s);
  check(!stale.request.commit, "a record of another generation is not committed");
  feed(seq, d, s, s.dwell_pullin - 1);
  seq.command(8, lnt::kCmdManual, lnt::kModeB1cPilot);
  feed(seq, d, s, 3);
  seq.command(8, lnt::kCmdAuto, lnt::kModeB1cPilot);
  check(seq.state(8) == lnt::kStatePullIn, "PULL_IN waits out manual operation");
  feed(seq, d, s, s.dwell_pullin - 1);
  check(seq.state(8) == lnt::kStatePullIn, "AUTO restarts the dwell");
  feed(seq, d, s, 1);
  check(seq.state(8) == lnt::kStatePllLock, "the restarted dwell ends");

  seq.on_run(8, 0, false);
  check(seq.state(8) == lnt::kStateIdle && (seq.events(8) & lnt::kEventState), "a stop enters IDLE");
  seq.clear_events(8, 0xFF);
  seq.on_run(8, 1, false);
  seq.on_run(8, 0, true);
  check(seq.state(8) == lnt::kStateIdle && (seq.events(8) & lnt::kEventStartLate), "a late start sets START_LATE");
}

}  // namespace

int main(int argc, char **argv) {
  verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_pull_in();
  test_joint();
  test_requests();
  test_handoff();
  test_manual();
  test_rules();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
