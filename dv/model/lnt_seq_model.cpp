// Channel sequencer reference
#include "lnt_loop_model.h"

namespace lnt {

namespace {

constexpr uint32_t kStepLimits[] = {53687, 26843, 17895, 13421};
constexpr unsigned kHandoffLead = 4096;
constexpr unsigned kBocEntryLength = 10230;

bool tracking(unsigned state) { return state >= kStatePullIn && state <= kStateFallback; }

bool sc_closed(unsigned mode, unsigned state) {
  return mode == kModeJoint &&
         (state == kStateScEnable || state == kStateAmbiguity || state == kStateCoherent);
}

uint32_t code_word(unsigned mode, uint32_t b1c_freq, uint32_t b1i_freq, uint32_t f_sc,
                   uint32_t f_tick) {
  if (mode == kModeB1iLegacy) return f_tick + uint32_t(q763(b1i_freq + f_sc));
  return f_tick + uint32_t(q770(b1c_freq));
}

}  // namespace

uint32_t dopp_step_limit(unsigned coh) { return coh < 4 ? kStepLimits[coh] : 0; }

SeqHandoff handoff_words(unsigned mode, uint32_t code_phase, uint32_t doppler, uint64_t s0,
                         uint64_t index, uint32_t f_sc, uint32_t f_tick) {
  SeqHandoff h;
  h.start = index + kHandoffLead;
  if (mode == kModeB1iLegacy) {
    h.b1c_freq = 0;
    h.b1i_freq = doppler - f_sc;
  } else {
    h.b1c_freq = doppler;
    const bool b1i = mode == kModeB1iBpskLike || mode == kModeJoint;
    h.b1i_freq = b1i ? doppler - uint32_t(q110(doppler)) - f_sc : 0u;
  }
  h.code_freq = code_word(mode, h.b1c_freq, h.b1i_freq, f_sc, f_tick);

  // P = (h 2^31 + (S1 - S0 - 2) W_K) mod (L 2^32)
  const unsigned length = mode == kModeB1iLegacy ? kB1iChips : kB1cTicks;
  const unsigned __int128 span = (unsigned __int128)length << 32;
  const __int128 samples = __int128(h.start) - __int128(s0) - 2;
  __int128 p = (__int128(code_phase) << 31) + samples * __int128(h.code_freq);
  p %= __int128(span);
  if (p < 0) p += __int128(span);
  const unsigned __int128 position = (unsigned __int128)p;
  h.tick = uint32_t(position >> 32);
  h.frac = uint32_t(position);
  h.epoch = mode == kModeB1iLegacy ? 0u : h.tick / kTicksPerEpoch;
  return h;
}

void SeqReference::reset() { channels_.fill(Channel{}); }

uint32_t SeqReference::state_word(unsigned channel) const {
  const Channel &ch = channels_[channel];
  return ch.state | (ch.search.pending ? kStateReqPending : 0u) | (ch.manual ? kStateManual : 0u) |
         ((ch.sc_retries & 0xFu) << 12) | ((ch.search.tries & 0xFu) << 16);
}

void SeqReference::enter(Channel &ch, unsigned state) {
  if (state != ch.state) ch.fired |= kEventState;
  ch.state = state;
  ch.in_state = 0;
  ch.pll_held = 0;
  ch.sc_held = 0;
  ch.window_resid = 0;
  ch.window_epochs = 0;
  // The loss counts run on between the states from PLL_LOCK on
  if (!tracking(state) || state == kStatePullIn) {
    ch.pll_lost = 0;
    ch.code_lost = 0;
    ch.sc_lost = 0;
  }
  if (state == kStateHandoff || state == kStateIdle || state == kStateReacq) ch.declared = false;
  if (state != kStateReacq) ch.search.pending = false;
}

// Loss of lock: REACQ with a request centred on the Doppler the channel had
void SeqReference::lose(Channel &ch, unsigned event, const DiscRecord &d) {
  ch.fired |= event;
  enter(ch, kStateReacq);
  SeqSearch &s = ch.search;
  s = SeqSearch{};
  s.pending = true;
  s.from_loss = true;
  s.boc = d.mode != kModeB1iLegacy;
  s.center = s.boc ? 0u : 0u - ch.acquire.f_sc;
  s.d_last = s.boc ? d.force.next_b1c_freq : d.force.next_b1i_freq + ch.acquire.f_sc;
  const unsigned bins = ch.acquire.bins == 0 ? 1u : ch.acquire.bins;
  s.dopp_start = s.d_last - ((bins - 1) / 2) * ch.acquire.dopp_step;
}

void SeqReference::on_run(unsigned channel, unsigned run, bool start_late) {
  Channel &ch = channels_[channel];
  const unsigned before = ch.run;
  ch.run = run;
  if (before == run) return;
  if (run == 1) {
    ch.sc_retries = 0;
    ch.search = SeqSearch{};
  }
  if (ch.manual) return;
  if (run == 1) {
    enter(ch, kStateHandoff);
  } else if (run == 2 && before == 1) {
    enter(ch, kStatePullIn);
  } else if (run == 0 && ch.state != kStateReacq) {
    if (start_late && before == 1) ch.fired |= kEventStartLate;
    enter(ch, kStateIdle);
  }
  ch.events |= ch.fired;
  ch.fired = 0;
}

SeqStep SeqReference::on_disc(const DiscRecord &d, unsigned present_gen, const SeqSettings &settings) {
  Channel &ch = channels_[d.channel % kChannels];
  SeqStep step;
  LoopRequest &r = step.request;
  r.channel = d.channel;
  r.gen = d.gen;
  r.epoch = d.epoch;
  r.epochs = d.epochs;
  r.mode = d.mode;
  r.state = ch.state;
  r.first = d.first;
  r.e_pll = d.e_pll;
  r.e_fll = d.e_fll;
  r.e_fll_long = d.e_fll_long;
  r.dll = d.dll;
  r.force = d.force;
  r.sc_closed = sc_closed(d.mode, ch.state);
  r.e_sc = ch.state == kStateCoherent ? d.e_sc_coherent : d.e_sc_noncoherent;
  r.freq_pull = ch.state == kStatePullIn && ch.in_state < settings.dwell_fll;
  step.pll_locked = int16_t(d.pll_metric) >= int16_t(settings.pll_thr);
  step.code_locked = d.cn0 >= settings.code_thr;
  step.sc_locked = int16_t(d.sc_metric) >= int16_t(settings.sc_thr);
  ch.mode = d.mode;
  r.commit = tracking(ch.state) && !ch.manual && (d.gen & 0xFFu) == (present_gen & 0xFFu);
  if (!r.commit) {
    ch.window_resid = 0;
    ch.window_epochs = 0;
    step.state = ch.state;
    return step;
  }

  const unsigned n = d.epochs;
  ch.fired = 0;
  ch.in_state += n;
  if (ch.state == kStatePullIn) {
    if (ch.in_state >= settings.dwell_pullin) {
      if (step.code_locked) {
        enter(ch, kStatePllLock);
      } else {
        lose(ch, kEventCodeLoss, d);
      }
    }
  } else {
    ch.pll_held = step.pll_locked ? ch.pll_held + n : 0;
    ch.pll_lost = step.pll_locked ? 0 : ch.pll_lost + n;
    ch.code_lost = step.code_locked ? 0 : ch.code_lost + n;
    ch.sc_held = step.sc_locked ? ch.sc_held + n : 0;
    ch.sc_lost = step.sc_locked ? 0 : ch.sc_lost + n;
    if (!ch.declared && ch.state == kStatePllLock && ch.pll_held >= settings.dwell_pll) {
      ch.declared = true;
      step.declared = true;
    }
    const bool sc_check = ch.state == kStateAmbiguity || ch.state == kStateCoherent;
    if (ch.code_lost >= settings.loss_count) {
      lose(ch, kEventCodeLoss, d);
    } else if (ch.declared && ch.pll_lost >= settings.loss_count) {
      lose(ch, kEventCarrierLoss, d);
    } else if (sc_check && ch.sc_lost >= settings.loss_count) {
      if (ch.state == kStateCoherent) ch.fired |= kEventScLoss;
      enter(ch, kStateFallback);
    } else {
      switch (ch.state) {
        case kStatePllLock:
          if (ch.declared && d.mode == kModeJoint) {
            enter(ch, kStateScEnable);
          } else if (!ch.declared && ch.in_state >= settings.dwell_pll + settings.loss_count) {
            lose(ch, kEventCarrierLoss, d);
          }
          break;
        case kStateScEnable:
          // A fallback takes precedence over a step forward
          if (ch.in_state >= settings.dwell_sc + settings.loss_count) {
            enter(ch, kStateFallback);
          } else if (ch.sc_held >= settings.dwell_sc) {
            enter(ch, kStateAmbiguity);
          }
          break;
        case kStateAmbiguity: {
          // Mean residual within a quarter of T_s: |sum r N| <= sum N 2^30
          ch.window_resid += int64_t(d.force.delay_resid) * int64_t(n);
          ch.window_epochs += n;
          if (ch.window_epochs >= settings.ambig_epochs) {
            const int64_t magnitude = ch.window_resid < 0 ? -ch.window_resid : ch.window_resid;
            step.window_closed = true;
            step.window_passed = magnitude <= (int64_t(ch.window_epochs) << 30);
            if (step.window_passed) {
              enter(ch, kStateCoherent);
            } else {
              ch.window_resid = 0;
              ch.window_epochs = 0;
            }
          }
          break;
        }
        case kStateFallback:
          if (ch.in_state >= settings.fallback_dwell && ch.sc_retries < settings.retry_sc) {
            ++ch.sc_retries;
            enter(ch, kStateScEnable);
          }
          break;
        default:
          break;
      }
    }
  }
  if (ch.state == kStateReacq) {
    r.commit = false;
    step.stop = true;
  }
  step.events = ch.fired;
  ch.events |= ch.fired;
  ch.fired = 0;
  step.state = ch.state;
  return step;
}

bool SeqReference::command(unsigned channel, unsigned command, unsigned mode) {
  SeqAcquire acquire = channels_[channel].acquire;
  acquire.mode = mode;
  acquire.entry_length = mode == kModeB1iLegacy ? kB1iChips : kBocEntryLength;
  if (acquire.dopp_step > dopp_step_limit(acquire.coh)) acquire.dopp_step = 0;
  return SeqReference::command(channel, command, acquire);
}

bool SeqReference::command(unsigned channel, unsigned command, const SeqAcquire &acquire) {
  Channel &ch = channels_[channel];
  switch (command) {
    case kCmdAcquire: {
      const bool boc = acquire.mode != kModeB1iLegacy;
      const unsigned length = boc ? kBocEntryLength : kB1iChips;
      if (acquire.mode == kModeOff || acquire.mode > kModeJoint ||
          acquire.dopp_step > dopp_step_limit(acquire.coh) || acquire.entry_length != length) {
        return false;
      }
      ch.acquire = acquire;
      enter(ch, kStateReacq);
      ch.events |= ch.fired;
      ch.fired = 0;
      ch.search = SeqSearch{};
      ch.search.pending = true;
      ch.search.boc = boc;
      ch.search.center = boc ? 0u : 0u - acquire.f_sc;
      ch.search.dopp_start = acquire.dopp_start;
      return true;
    }
    case kCmdStop:
      enter(ch, kStateIdle);
      ch.events |= ch.fired;
      ch.fired = 0;
      return true;
    case kCmdManual:
      ch.manual = true;
      if (ch.state == kStateReacq) ch.search.pending = true;
      return true;
    case kCmdAuto:
      ch.manual = false;
      ch.in_state = 0;
      ch.pll_held = 0;
      ch.pll_lost = 0;
      ch.code_lost = 0;
      ch.sc_held = 0;
      ch.sc_lost = 0;
      ch.window_resid = 0;
      ch.window_epochs = 0;
      return true;
    default:
      return false;
  }
}

void SeqReference::take(unsigned channel) { channels_[channel].search.pending = false; }

bool SeqReference::on_result(unsigned channel, bool detected, const SeqSettings &settings) {
  Channel &ch = channels_[channel];
  if (ch.state != kStateReacq) return false;
  const bool handoff = detected;
  if (detected) {
    enter(ch, kStateHandoff);
    ch.search = SeqSearch{};
  } else if (++ch.search.tries >= settings.retry_acq) {
    ch.fired |= kEventAcqFail;
    enter(ch, kStateIdle);
  } else {
    ch.search.pending = true;
  }
  ch.events |= ch.fired;
  ch.fired = 0;
  return handoff;
}

}  // namespace lnt
