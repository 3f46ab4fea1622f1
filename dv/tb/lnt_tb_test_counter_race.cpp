// A counter cleared while it counts, and a status bit set in the cycle of its write-one-to-clear
#include <algorithm>
#include <cinttypes>
#include <map>
#include <vector>

#include "lnt_tb_steps.h"

namespace lnt_tb {

namespace {

constexpr unsigned kRound = 10;
constexpr unsigned kRepeats = 4;
constexpr unsigned kPinWatch = 48;
constexpr unsigned kReadAfter = 90;

// With THRESH 0 and HOLD 0 every sample with a nonzero component is blanked,
// so BLANKED counts once a round and its status bit is set once a round.
class BlankStream {
 public:
  explicit BlankStream(Bench &tb) : tb_(tb) {
    tb_.on_deliver = [this](const Delivered &sample) {
      deliveries_.push_back(sample.cycle);
      blanked_.push_back(sample.blank);
    };
  }
  ~BlankStream() { tb_.on_deliver = nullptr; }

  // Waits for the next delivered sample and gives its cycle
  Cycle next_delivery() {
    const size_t count = deliveries_.size();
    tb_.wait_until([&] { return deliveries_.size() > count; }, 200, "a delivered sample");
    return deliveries_.back();
  }

  // Last delivery at or before cycle, and whether every delivery in
  // [from, to] came one round after the one before and was blanked
  Cycle last_at(Cycle cycle) const {
    Cycle found = 0;
    for (size_t k = deliveries_.size(); k-- > 0;) {
      if (deliveries_[k] <= cycle) {
        found = deliveries_[k];
        break;
      }
    }
    return found;
  }
  bool regular(Cycle from, Cycle to) const {
    Cycle previous = 0;
    for (size_t k = 0; k < deliveries_.size(); ++k) {
      const Cycle d = deliveries_[k];
      if (d + kRound < from || d > to + kRound) continue;
      if (!blanked_[k]) return false;
      if (previous != 0 && d - previous != kRound) return false;
      previous = d;
    }
    return previous != 0;
  }
  uint64_t blanked_between(Cycle from, Cycle to) const {
    uint64_t count = 0;
    for (size_t k = 0; k < deliveries_.size(); ++k) {
      if (deliveries_[k] >= from && deliveries_[k] < to && blanked_[k]) ++count;
    }
    return count;
  }

 private:
  Bench &tb_;
  std::vector<Cycle> deliveries_;
  std::vector<bool> blanked_;
};

struct PinTrial {
  unsigned phase = 0;
  bool pulse = false;
  unsigned low = 0;
};

struct CountTrial {
  unsigned phase = 0;
  unsigned read_offset = 0;
  uint32_t value = 0;
  uint64_t blanked = 0;
};

// Issues a write so that it is taken a chosen number of cycles after a
// delivery, and gives the delivery and the op
OpPtr write_at_phase(Bench &tb, BlankStream &stream, unsigned delay, uint32_t addr,
                     uint32_t data, Cycle &reference) {
  reference = stream.next_delivery();
  tb.wait_cycles(delay);
  return tb.start_write(addr, data);
}

}  // namespace

LNT_TEST(counter_race, 1500000) {
  start_traffic(tb, uniform_source(2000, 4000));
  BlankStream stream(tb);
  tb.max_delay = 0;

  tb.write(LNT_SMP_BLANK, 0u);
  tb.write(LNT_SMP_CFG, LNT_SMP_CFG_RESET | LNT_SMP_CFG_BLANK_EN);
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_COUNTER(LNT_CNT_BLANKED));
  tb.wait_samples(20);
  if (!tb.irq) error("irq low with BLANKED counting and enabled");

  // Status bit: a write of one in each phase of the round. A clear that lands
  // between two increments drops the pin until the next increment sets the
  // bit again. A clear in the cycle of an increment leaves the bit set, so
  // exactly one phase shows no pulse, and no pulse lasts a whole round.
  std::vector<PinTrial> pin_trials;
  for (unsigned repeat = 0; repeat < kRepeats; ++repeat) {
    for (unsigned delay = 0; delay < kRound; ++delay) {
      Cycle reference = 0;
      OpPtr op = write_at_phase(tb, stream, delay, LNT_IRQ_STATUS,
                                LNT_IRQ_COUNTER(LNT_CNT_BLANKED), reference);
      // The pin is recorded from the cycle the write is issued
      const Cycle start = tb.cycle;
      std::vector<bool> pin;
      while (!op->done || tb.cycle < op->t_accept + kPinWatch) {
        pin.push_back(tb.irq);
        if (tb.cycle > start + 2000) fail_now("the write one to clear of IRQ_STATUS never ended");
        tb.wait_cycles(1);
      }
      const Cycle accepted = op->t_accept;
      if (op->resp != kRespOkay) error("write one to clear of IRQ_STATUS refused");
      PinTrial trial;
      trial.phase = unsigned(accepted - stream.last_at(accepted));
      size_t first_low = pin.size();
      for (size_t k = 0; k < pin.size(); ++k) {
        if (start + k > accepted && !pin[k]) {
          first_low = k;
          break;
        }
      }
      if (first_low < pin.size()) {
        trial.pulse = true;
        size_t k = first_low;
        while (k < pin.size() && !pin[k]) ++k;
        if (k == pin.size()) error("irq stayed low after a clear while BLANKED counts");
        trial.low = unsigned(k - first_low);
      }
      if (!stream.regular(accepted - 2 * kRound, accepted + kPinWatch)) {
        note("pin trial at phase %u skipped: the rounds around it were not regular", trial.phase);
        continue;
      }
      pin_trials.push_back(trial);
    }
  }

  // Phases group into classes, each with one outcome
  std::vector<int> low_of_phase(kRound, -2);
  for (const PinTrial &trial : pin_trials) {
    const int low = trial.pulse ? int(trial.low) : 0;
    if (trial.phase >= kRound) {
      error("write taken %u cycles after the last delivery", trial.phase);
      continue;
    }
    if (low_of_phase[trial.phase] == -2) {
      low_of_phase[trial.phase] = low;
    } else if (low_of_phase[trial.phase] != low) {
      error("clears taken at phase %u of the round gave irq low for %d and for %d cycles",
            trial.phase, low_of_phase[trial.phase], low);
    }
    if (trial.pulse && trial.low >= kRound) {
      error("a clear at phase %u dropped irq for %u cycles, a whole round: the clear won over "
            "the increment of its cycle",
            trial.phase, trial.low);
    }
  }
  int coincident = -1;
  for (unsigned phase = 0; phase < kRound; ++phase) {
    note("status clear at phase %u: irq low for %d cycles", phase, low_of_phase[phase]);
    if (low_of_phase[phase] == -2) {
      error("stimulus: no clear of the status bit was taken at phase %u of the round", phase);
    } else if (low_of_phase[phase] == 0) {
      if (coincident >= 0) error("clears at phases %d and %u both left irq high", coincident, phase);
      coincident = int(phase);
    }
  }
  if (coincident < 0) {
    error("no clear of the status bit met an increment: each phase dropped irq");
  } else {
    // Each cycle later in the round leaves one cycle less to the next increment
    for (unsigned step = 1; step < kRound; ++step) {
      const unsigned phase = (unsigned(coincident) + step) % kRound;
      const int expected = int(kRound - step);
      if (low_of_phase[phase] != expected) {
        error("a clear %u cycles after the coincident phase dropped irq for %d cycles, expected %d",
              step, low_of_phase[phase], expected);
      }
    }
  }

  // Counter: cleared in each phase of the round and read a fixed time after
  // the same delivery. A clear that meets an increment keeps it, so the count
  // drops by one only for clears after the coincident phase. A clear that won
  // would move the drop to the coincident phase itself. The clear is taken to
  // land as many cycles after its handshake as the clear of IRQ_STATUS, a
  // register of the same window.
  std::vector<CountTrial> count_trials;
  for (unsigned repeat = 0; repeat < kRepeats; ++repeat) {
    for (unsigned delay = 0; delay < kRound; ++delay) {
      Cycle reference = 0;
      OpPtr clear = write_at_phase(tb, stream, delay, LNT_COUNTER(LNT_CNT_BLANKED), 0u, reference);
      while (tb.cycle < reference + kReadAfter) tb.wait_cycles(1);
      OpPtr read = tb.start_read(LNT_COUNTER(LNT_CNT_BLANKED));
      tb.wait_op(clear);
      tb.wait_op(read);
      if (clear->resp != kRespOkay || read->resp != kRespOkay) {
        error("BLANKED clear or read refused (BRESP %u RRESP %u)", clear->resp, read->resp);
      }
      const Cycle accepted = clear->t_accept;
      const unsigned read_offset = unsigned(read->t_accept - reference);
      CountTrial trial;
      trial.phase = unsigned(accepted - reference);
      trial.value = read->rdata;
      trial.blanked = stream.blanked_between(accepted, read->t_accept);
      trial.read_offset = read_offset;
      if (!stream.regular(reference - kRound, read->t_accept)) {
        note("count trial at phase %u skipped: the rounds around it were not regular",
             trial.phase);
        continue;
      }
      count_trials.push_back(trial);
    }
  }

  // Reads taken at the usual distance from the delivery, so that the read
  // itself meets the increments at one phase
  std::vector<unsigned> offsets;
  for (const CountTrial &trial : count_trials) offsets.push_back(trial.read_offset);
  std::sort(offsets.begin(), offsets.end());
  const unsigned usual_offset = offsets.empty() ? 0 : offsets[offsets.size() / 2];
  // Trials grouped by the cycles from the reference delivery to the clear
  std::map<unsigned, int64_t> count_at;
  for (const CountTrial &trial : count_trials) {
    // The count is the increments between clear and read, within the pipeline
    // delays of both
    if (trial.value + 3 < trial.blanked || trial.value > trial.blanked + 3) {
      error("BLANKED reads %u after a clear, with %" PRIu64 " blanked samples delivered between "
            "the clear and the read",
            trial.value, trial.blanked);
    }
    if (trial.read_offset != usual_offset) continue;
    auto found = count_at.find(trial.phase);
    if (found == count_at.end()) {
      count_at[trial.phase] = trial.value;
    } else if (found->second != int64_t(trial.value)) {
      error("clears %u cycles after a delivery gave counts %" PRId64 " and %u", trial.phase,
            found->second, trial.value);
    }
  }
  for (unsigned delay = 0; delay < kRound; ++delay) {
    bool seen = false;
    for (const auto &entry : count_at) seen |= entry.first == delay + 1;
    if (!seen) error("stimulus: no judged clear of BLANKED at offset %u of the round", delay + 1);
  }
  if (coincident >= 0 && !count_at.empty()) {
    // The count drops by one for each coincident offset the clear has passed
    const unsigned first = count_at.begin()->first;
    const int64_t base = count_at.begin()->second;
    for (const auto &entry : count_at) {
      int64_t expected = base;
      for (unsigned offset = first; offset < entry.first; ++offset) {
        if (offset % kRound == unsigned(coincident)) --expected;
      }
      note("counter clear %u cycles after a delivery (phase %u): BLANKED reads %" PRId64
           ", expected %" PRId64,
           entry.first, entry.first % kRound, entry.second, expected);
      if (entry.second != expected) {
        error("a BLANKED clear %u cycles after a delivery reads %" PRId64 ", expected %" PRId64
              "%s",
              entry.first, entry.second, expected,
              entry.first % kRound == unsigned(coincident)
                  ? ": the clear won over the increment of its cycle"
                  : "");
      }
    }
  }

  // Quiet again, with the bench's view of the counter and the status brought up to date
  tb.write(LNT_SMP_CFG, LNT_SMP_CFG_RESET);
  tb.write(LNT_SMP_BLANK, LNT_SMP_BLANK_RESET);
  tb.wait_samples(20);
  tb.write(LNT_COUNTER(LNT_CNT_BLANKED), 0u);
  tb.regs.irq_event(LNT_CNT_BLANKED, tb.cycle);
  tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
  tb.write(LNT_IRQ_STATUS, LNT_IRQ_COUNTER(LNT_CNT_BLANKED));
  tb.check_irq_pin();
  if (tb.irq) error("irq high after BLANKED stopped and its bit was cleared");
  tb.write(LNT_IRQ_ENABLE, 0u);
  note("%zu status-clear trials and %zu counter-clear trials judged", pin_trials.size(),
       count_trials.size());
}

}  // namespace lnt_tb
