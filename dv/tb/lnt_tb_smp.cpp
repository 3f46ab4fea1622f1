// Sample domain driver and the check of the delivered sample stream
#include <algorithm>

#include "lnt_tb.h"

namespace lnt_tb {

// Sample domain

SampleSide::SampleSide(uint64_t seed) : rng_(seed), source_rng_(seed ^ 0x5A5A5A5AULL) {}

void SampleSide::set_drift(unsigned amplitude_ps, unsigned step_ps) {
  drift_amplitude_ = amplitude_ps;
  drift_step_ = step_ps;
}

uint32_t SampleSide::start_phase() { return 1 + uint32_t(rng_.below(kCorePeriodPs)); }

// The phase moves one way at a random rate and turns at the limits, so the
// sample edge sweeps across the core cycle while the mean period stays exact.
uint32_t SampleSide::next_period() {
  if (!forced_.empty()) {
    const uint32_t period = forced_.front().first;
    if (--forced_.front().second == 0) forced_.pop_front();
    return period;
  }
  int64_t step = 0;
  if (drift_step_ != 0) {
    step = drift_direction_ * int64_t(rng_.below(drift_step_ + 1));
    if (phase_ps_ + step > int64_t(drift_amplitude_) ||
        phase_ps_ + step < -int64_t(drift_amplitude_)) {
      drift_direction_ = -drift_direction_;
      step = -step;
    }
    if (rng_.below(4096) == 0) drift_direction_ = -drift_direction_;
  }
  phase_ps_ += step;
  return uint32_t(int64_t(kSmpPeriodPs) + step);
}

void SampleSide::set_source(const SourceConfig &config, uint64_t seed) {
  source_ = config;
  source_rng_.seed(seed);
  synth_.reset();
  quantizer_.reset();
  if (config.quantized) {
    synth_ = std::make_unique<lnt::Synthesizer>(seed * 3 + 1, config.noise_sigma);
    for (size_t k = 0; k < config.satellites.size(); ++k) {
      synth_->add(config.satellites[k], lnt::make_codes(seed * 101 + k));
    }
    quantizer_ = std::make_unique<lnt::Quantizer>(config.quantizer);
  }
}

void SampleSide::expect_mark(uint64_t target) {
  mark_armed_ = true;
  mark_target_ = target;
  mark_segment_ = segment_;
}

void SampleSide::edge(uint64_t now, bool time_mark_seen, uint8_t &next_i, uint8_t &next_q,
                      bool &next_rst_n, bool &epoch_value, uint32_t &epoch_delay) {
  ++edge_count_;
  const bool rst_now = rst_driven_;

  // Reset edges
  if (rst_seen_ && !rst_now) {
    ++segment_;
    capture_count_ = 0;
    mark_armed_ = false;
    epoch_flag_edges_.clear();
    if (on_reset_start) on_reset_start(now);
  }
  if (!rst_seen_ && rst_now) {
    epoch_unknown_until_ = edge_count_ + 4;
    epoch_quiet_until_ = edge_count_ + 8;
  }
  rst_seen_ = rst_now;

  // time_mark as set at the previous edge
  const bool mark_due = last_capture_valid_ && mark_armed_ &&
                        last_capture_.segment == mark_segment_ &&
                        last_capture_.count == mark_target_;
  if (mark_due) {
    if (!time_mark_seen) {
      error("time_mark missing after the edge that captured sample %llu",
            static_cast<unsigned long long>(mark_target_));
    }
    mark_armed_ = false;
    ++marks_fired_;
    if (on_mark) on_mark();
  } else if (time_mark_seen && edge_count_ > 1) {
    error("time_mark high after the edge that captured sample %llu (armed %d, target %llu)",
          static_cast<unsigned long long>(last_capture_.count), mark_armed_,
          static_cast<unsigned long long>(mark_target_));
  }

  // Capture and the measurement epoch through its synchronizer
  last_capture_valid_ = false;
  if (rst_now) {
    if (epoch_level_ && !epoch_sampled_prev_) epoch_flag_edges_.push_back(edge_count_ + 2);
    epoch_sampled_prev_ = epoch_level_;
    while (!epoch_flag_edges_.empty() && epoch_flag_edges_.front() < edge_count_) {
      epoch_flag_edges_.pop_front();
    }
    Capture capture{};
    capture.segment = segment_;
    capture.count = capture_count_++;
    capture.raw_i = driven_i_;
    capture.raw_q = driven_q_;
    capture.epoch = !epoch_flag_edges_.empty() && epoch_flag_edges_.front() == edge_count_;
    if (capture.epoch) epoch_flag_edges_.pop_front();
    capture.epoch_known = edge_count_ > epoch_unknown_until_;
    capture.time_ps = now;
    log_.push_back(capture);
    last_capture_ = capture;
    last_capture_valid_ = true;
  } else {
    epoch_sampled_prev_ = false;
  }

  // Reset for the next edge
  bool drive_rst_n = true;
  if (initial_reset_ > 0) {
    --initial_reset_;
    drive_rst_n = false;
  } else if (reset_left_ > 0) {
    --reset_left_;
    drive_rst_n = false;
  } else if (reset_request_ > 0) {
    reset_left_ = reset_request_ - 1;
    reset_request_ = 0;
    drive_rst_n = false;
  }
  rst_driven_ = drive_rst_n;
  next_rst_n = drive_rst_n;

  // Next sample on the pins, drawn in reset as well so the data stay the same
  if (source_.quantized) {
    const uint64_t n = synth_->index();
    const lnt::RawSample raw = quantizer_->quantize(synth_->next(), n);
    driven_i_ = raw.i;
    driven_q_ = raw.q;
  } else {
    const uint32_t word = source_rng_.next_u32();
    driven_i_ = uint8_t(word);
    driven_q_ = uint8_t(word >> 8);
  }
  next_i = driven_i_;
  next_q = driven_q_;

  // meas_epoch changes somewhere inside the coming period
  epoch_delay = 0;
  epoch_value = epoch_level_;
  const bool quiet = !drive_rst_n || reset_request_ != 0 || edge_count_ < epoch_quiet_until_ ||
                     source_.epoch_spacing_min == 0;
  bool level = epoch_level_;
  if (epoch_high_left_ > 0) {
    --epoch_high_left_;
    if (epoch_high_left_ == 0) level = false;
  } else if (!quiet && edge_count_ >= epoch_next_rise_) {
    level = true;
    epoch_high_left_ = 2 + unsigned(rng_.below(3));
    const unsigned spread = source_.epoch_spacing_max - source_.epoch_spacing_min + 1;
    epoch_next_rise_ = edge_count_ + epoch_high_left_ + source_.epoch_spacing_min +
                       rng_.below(spread);
  }
  if (!drive_rst_n) {
    level = false;
    epoch_high_left_ = 0;
  }
  if (level != epoch_level_) {
    epoch_level_ = level;
    epoch_value = level;
    epoch_delay = 200 + uint32_t(rng_.below(kSmpPeriodPs - 1000));
  }
}

// Stream checker

StreamChecker::StreamChecker(const std::vector<Capture> &log,
                             const lnt::SmpResetValues &reset_values)
    : log_(log), reset_values_(reset_values) {
  candidates_.push_back(fresh_candidate(0));
}

StreamChecker::Candidate StreamChecker::fresh_candidate(Cycle cycle) const {
  Candidate candidate{lnt::SmpIn(reset_values_), 0, {}, {}};
  candidate.history.push_back(History{cycle, 0, 0, 0, 0});
  return candidate;
}

void StreamChecker::step(Candidate &candidate, const Capture &capture, bool gap, Cycle cycle,
                         lnt::SmpOut &out) {
  lnt::SmpIn &model = candidate.model;
  out = model.step(capture.raw_i, capture.raw_q, capture.epoch, gap);
  if (model.hist_ready_event()) {
    candidate.banks.emplace_back(model.hist_seq(), model.hist_bank());
    if (candidate.banks.size() > 16) candidate.banks.pop_front();
  }
  candidate.history.push_back(
      History{cycle, model.dc_est(), model.index(), model.blanked_count(), model.hist_seq()});
  if (candidate.history.size() > kHistoryLength) candidate.history.pop_front();
}

bool StreamChecker::same(const lnt::SmpOut &expected, const Delivered &seen, bool epoch_known) {
  return expected.i == seen.i && expected.q == seen.q && expected.index == seen.index &&
         (!epoch_known || expected.epoch == seen.epoch) && expected.blank == seen.blank &&
         expected.gap == seen.gap;
}

bool StreamChecker::same_state(const Candidate &a, const Candidate &b) {
  const lnt::SmpIn &x = a.model;
  const lnt::SmpIn &y = b.model;
  return a.applied == b.applied && x.cfg() == y.cfg() && x.blank_cfg() == y.blank_cfg() &&
         x.hist_cfg() == y.hist_cfg() && x.accumulator_i() == y.accumulator_i() &&
         x.accumulator_q() == y.accumulator_q() && x.hold_count() == y.hold_count() &&
         x.hist_counts() == y.hist_counts() && x.hist_bank() == y.hist_bank() &&
         x.hist_seq() == y.hist_seq() && x.index() == y.index() &&
         x.blanked_count() == y.blanked_count();
}

void StreamChecker::deliver(const Delivered &sample) {
  ++delivered_;
  if (overflow_ok_ && sample.gap && !lenient_) {
    // Samples between two gaps are aligned on their own, however few
    if (state_ == State::kSync && !sync_buffer_.empty()) try_sync();
    state_ = State::kSync;
    resync_armed_ = false;
    sync_gap_ = true;
    sync_segment_ = locked_segment_;
    sync_from_ = next_capture_;
    sync_buffer_.assign(1, sample);
    return;
  }
  if (state_ == State::kSync) {
    sync_buffer_.push_back(sample);
    if (sync_buffer_.size() >= kSyncLength) try_sync();
    return;
  }
  if (resync_armed_ && sample.gap) {
    resync_armed_ = false;
    state_ = State::kSync;
    sync_buffer_.assign(1, sample);
    return;
  }
  check_next(sample);
}

void StreamChecker::check_next(const Delivered &sample) {
  if (next_capture_ >= log_.size() || log_[next_capture_].segment != locked_segment_) {
    error("sample %llu delivered with no captured sample left in its sample-reset period%s",
          static_cast<unsigned long long>(sample.index),
          resync_armed_ ? " (the first sample after a sample reset needs the gap flag)" : "");
    start_lenient_sync(sample);
    return;
  }
  const Capture &capture = log_[next_capture_];

  // Register writes that may or must have reached this sample
  size_t must = 0;
  size_t may = 0;
  for (const Write &write : writes_) {
    if (write.done != kNever && write.done + kWriteLatency < sample.cycle) ++must;
    if (write.accept < sample.cycle) ++may;
  }

  std::vector<Candidate> next;
  lnt::SmpOut expected{};
  bool have_expected = false;
  for (const Candidate &candidate : candidates_) {
    const size_t low = std::max(candidate.applied, must);
    const size_t high = std::max(candidate.applied, may);
    for (size_t applied = low; applied <= high; ++applied) {
      Candidate trial = candidate;
      for (size_t k = trial.applied; k < applied; ++k) {
        trial.model.write(writes_[k].addr, writes_[k].value);
      }
      trial.applied = applied;
      lnt::SmpOut out{};
      step(trial, capture, false, sample.cycle, out);
      if (!have_expected || applied == high) {
        expected = out;
        have_expected = true;
      }
      if (!same(out, sample, capture.epoch_known)) continue;
      bool duplicate = false;
      for (const Candidate &kept : next) duplicate = duplicate || same_state(kept, trial);
      if (!duplicate) next.push_back(trial);
    }
  }

  if (next.empty()) {
    error(
        "sample index %llu: seen i %d q %d index %llu epoch %d blank %d gap %d, "
        "model i %d q %d index %llu epoch %d blank %d gap %d (raw %02x %02x, capture %llu)",
        static_cast<unsigned long long>(expected.index), sample.i, sample.q,
        static_cast<unsigned long long>(sample.index), sample.epoch, sample.blank, sample.gap,
        expected.i, expected.q, static_cast<unsigned long long>(expected.index), expected.epoch,
        expected.blank, expected.gap, capture.raw_i, capture.raw_q,
        static_cast<unsigned long long>(capture.count));
    // Go on from the model's state so that one fault gives one message
    Candidate fallback = candidates_.front();
    for (size_t k = fallback.applied; k < may; ++k) {
      fallback.model.write(writes_[k].addr, writes_[k].value);
    }
    fallback.applied = std::max(fallback.applied, may);
    lnt::SmpOut out{};
    step(fallback, capture, false, sample.cycle, out);
    next.push_back(fallback);
  }
  if (next.size() > kMaxCandidates) {
    error("testbench: %zu model states fit the stream; register writes come too close together",
          next.size());
    next.resize(kMaxCandidates);
  }
  account(candidates_.front(), next.front());
  candidates_ = std::move(next);
  ++next_capture_;

  // Retire writes that every candidate has taken
  bool all_applied = true;
  for (const Candidate &candidate : candidates_) {
    all_applied = all_applied && candidate.applied == writes_.size();
  }
  if (all_applied && writes_settled(sample.cycle)) {
    writes_.clear();
    for (Candidate &candidate : candidates_) candidate.applied = 0;
  }
}

void StreamChecker::account(const Candidate &before, const Candidate &after) {
  if (after.model.hist_seq() != before.model.hist_seq()) ++events.hist_ready;
  if (after.model.blanked_count() != before.model.blanked_count()) ++events.blanked;
  if (after.model.gap_count() != before.model.gap_count()) ++events.gaps;
}

void StreamChecker::start_lenient_sync(const Delivered &sample) {
  state_ = State::kSync;
  lenient_ = true;
  resync_armed_ = false;
  sync_from_ = next_capture_;
  sync_buffer_.assign(1, sample);
}

void StreamChecker::try_sync() {
  const size_t length = sync_buffer_.size();
  size_t first = sync_from_;
  if (lenient_ && log_.size() > first + kSearchWindow) first = log_.size() - kSearchWindow;
  while (first < log_.size() &&
         (log_[first].segment < sync_segment_ || log_[first].time_ps <= sync_after_ps_)) {
    ++first;
  }
  const size_t last = std::min(log_.size(), first + kSearchWindow + length);

  struct Match {
    size_t start;
    Candidate candidate;
  };
  std::vector<Match> matches;
  for (size_t start = first; start + length <= last; ++start) {
    if (log_[start + length - 1].segment != log_[start].segment) continue;
    for (const Candidate &candidate : candidates_) {
      Candidate trial = candidate;
      bool good = true;
      for (size_t k = 0; k < length && good; ++k) {
        lnt::SmpOut out{};
        const bool gap = k == 0 && sync_gap_;
        step(trial, log_[start + k], gap, sync_buffer_[k].cycle, out);
        Delivered seen = sync_buffer_[k];
        if (lenient_) seen.gap = out.gap;
        good = same(out, seen, log_[start + k].epoch_known);
      }
      if (good) {
        matches.push_back(Match{start, trial});
        break;
      }
    }
  }

  if (matches.empty()) {
    const Delivered &seen = sync_buffer_.front();
    error(
        "no captured sample sequence gives the %zu samples delivered from index %llu "
        "(first seen i %d q %d epoch %d blank %d gap %d; %zu captures searched)",
        length, static_cast<unsigned long long>(seen.index), seen.i, seen.q, seen.epoch,
        seen.blank, seen.gap, last > first ? last - first : size_t(0));
    lenient_ = true;
    sync_buffer_.clear();
    return;
  }
  if (matches.size() > 1) {
    error("the samples after a flush fit %zu places in the captured data", matches.size());
  }

  const Match &match = matches.front();
  const size_t skipped = match.start - first;
  if (!lenient_ && skipped > kMaxSkipped) {
    error("%zu captured samples were lost across a flush, more than %u", skipped, kMaxSkipped);
  }
  note("sample stream aligned at capture %llu of sample-reset period %u, %zu dropped by the flush",
       static_cast<unsigned long long>(log_[match.start].count), log_[match.start].segment,
       skipped);
  account(candidates_.front(), match.candidate);
  candidates_.assign(1, match.candidate);
  locked_segment_ = log_[match.start].segment;
  next_capture_ = match.start + length;
  state_ = State::kLocked;
  lenient_ = false;
  ++syncs_;
  sync_buffer_.clear();
}

void StreamChecker::core_reset(uint64_t time_ps, Cycle cycle) {
  candidates_.assign(1, fresh_candidate(cycle));
  writes_.clear();
  state_ = State::kSync;
  resync_armed_ = false;
  lenient_ = false;
  sync_gap_ = false;
  sync_after_ps_ = time_ps;
  sync_from_ = next_capture_;
  sync_buffer_.clear();
}

void StreamChecker::sample_reset(uint32_t segment, bool gap_expected) {
  sync_segment_ = segment;
  sync_gap_ = gap_expected;
  sync_from_ = next_capture_;
  if (state_ == State::kSync) {
    sync_buffer_.clear();
  } else {
    resync_armed_ = true;
  }
}

void StreamChecker::add_write(uint32_t addr, uint32_t value, Cycle accept) {
  if (state_ != State::kLocked || resync_armed_) {
    error("testbench: a sample-path register was written before the stream was aligned");
  }
  writes_.push_back(Write{addr, value, accept, kNever});
}

void StreamChecker::write_done(Cycle done) {
  for (Write &write : writes_) {
    if (write.done == kNever) {
      write.done = done;
      return;
    }
  }
}

bool StreamChecker::writes_settled(Cycle now) const {
  for (const Write &write : writes_) {
    if (write.done == kNever || now <= write.done + kWriteLatency) return false;
  }
  return true;
}

bool StreamChecker::prune(const std::function<bool(const Candidate &)> &keep) {
  std::vector<Candidate> kept;
  for (const Candidate &candidate : candidates_) {
    if (keep(candidate)) kept.push_back(candidate);
  }
  if (kept.empty()) return false;
  candidates_ = std::move(kept);
  return true;
}

bool StreamChecker::banks_match(uint32_t seq, const std::array<uint32_t, 16> &bank) {
  return prune([&](const Candidate &candidate) {
    for (const auto &entry : candidate.banks) {
      if (entry.first == seq && entry.second == bank) return true;
    }
    const std::array<uint32_t, 16> zero{};
    return seq == 0 && bank == zero;
  });
}

// A register read sees the state after one of the samples delivered while it
// was in flight, or the state just before them.
bool StreamChecker::seen(Cycle from, Cycle to, const std::function<bool(const History &)> &field) {
  return prune([&](const Candidate &candidate) {
    for (auto entry = candidate.history.rbegin(); entry != candidate.history.rend(); ++entry) {
      if (entry->cycle > to) continue;
      if (field(*entry)) return true;
      if (entry->cycle < from) return false;
    }
    return false;
  });
}

bool StreamChecker::dc_est_seen(uint32_t value, Cycle from, Cycle to) {
  return seen(from, to, [&](const History &h) { return h.dc_est == value; });
}

bool StreamChecker::index_seen(uint64_t value, Cycle from, Cycle to) {
  return seen(from, to, [&](const History &h) { return h.index == value; });
}

bool StreamChecker::hist_seq_seen(uint32_t value, Cycle from, Cycle to) {
  return seen(from, to, [&](const History &h) { return h.hist_seq == value; });
}

bool StreamChecker::blanked_seen(uint64_t value, Cycle from, Cycle to) {
  return seen(from, to, [&](const History &h) { return h.blanked == value; });
}

}  // namespace lnt_tb
