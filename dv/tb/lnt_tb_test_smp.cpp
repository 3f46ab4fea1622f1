// Sample path tests: formats, DC removal, blanking, histogram, clock drift, time mark
#include <set>

#include "lnt_tb_steps.h"

namespace lnt_tb {

namespace {

// Count the raw codes of the captures from a point on, masked to the width
size_t codes_seen(const Bench &tb, size_t from, unsigned bits) {
  std::set<unsigned> codes_i;
  std::set<unsigned> codes_q;
  const unsigned mask = (1u << bits) - 1;
  const auto &log = tb.smp.log();
  for (size_t k = from; k < log.size(); ++k) {
    codes_i.insert(log[k].raw_i & mask);
    codes_q.insert(log[k].raw_q & mask);
  }
  return std::min(codes_i.size(), codes_q.size());
}

size_t epochs_logged(const Bench &tb) {
  size_t count = 0;
  for (const Capture &capture : tb.smp.log()) count += capture.epoch ? 1 : 0;
  return count;
}

}  // namespace

// Every width and both formats, with DC removal and blanking off
LNT_TEST(smp_format, 600000) {
  start_traffic(tb, uniform_source());
  tb.check_irq_status();

  for (int sign_mag = 0; sign_mag < 2; ++sign_mag) {
    for (unsigned bits = 2; bits <= 8; ++bits) {
      tb.smp.set_source(uniform_source(20, 120), tb.rng.next());
      tb.write(LNT_SMP_CFG, smp_cfg_value(bits, sign_mag != 0, false, false,
                                          4 + unsigned(tb.rng.below(17))));
      tb.read(LNT_SMP_CFG);

      // Uniform codes until every code of the width has gone through
      const size_t from = tb.smp.log().size();
      for (int k = 0; codes_seen(tb, from, bits) < (1u << bits); ++k) {
        if (k == 100) {
          error("stimulus: not every %u-bit code was driven", bits);
          break;
        }
        tb.wait_samples(50);
      }

      // Then a quantized signal with noise in the unused upper bits
      tb.smp.set_source(signal_source(tb.rng, bits, sign_mag != 0, 0.0, 0.0), tb.rng.next());
      tb.wait_samples(200);
      check_index(tb);
    }
  }

  if (epochs_logged(tb) < 20) error("stimulus: only %zu measurement epochs", epochs_logged(tb));
}

// DC removal at several shifts, blanking with threshold and hold, histogram windows
LNT_TEST(smp_dc_blank_hist, 2000000) {
  start_traffic(tb, uniform_source());

  // DC removal
  const unsigned shifts[] = {4, 7, 10, 20};
  for (unsigned shift : shifts) {
    const double dc_i = 10.0 + 10.0 * tb.rng.uniform();
    const double dc_q = -6.0 - 10.0 * tb.rng.uniform();
    tb.smp.set_source(signal_source(tb.rng, 6, false, dc_i, dc_q), tb.rng.next());
    tb.write(LNT_SMP_CFG, smp_cfg_value(6, false, true, false, shift));
    for (int k = 0; k < 6; ++k) {
      tb.wait_samples(250);
      check_dc_est(tb);
    }
    // At 2^7 samples the estimate's noise is about 2 levels, so 6 is a safe bound
    if (shift == 7) {
      const double error_i = tb.stream.model().dc_estimate_i() - dc_i;
      const double error_q = tb.stream.model().dc_estimate_q() - dc_q;
      if (error_i * error_i + error_q * error_q > 36.0) {
        error("stimulus: the model's DC estimate (%d, %d) is far from the offset (%.1f, %.1f)",
              tb.stream.model().dc_estimate_i(), tb.stream.model().dc_estimate_q(), dc_i, dc_q);
      }
    }
  }
  tb.smp.set_source(signal_source(tb.rng, 3, true, 20.0, 9.0), tb.rng.next());
  tb.write(LNT_SMP_CFG, smp_cfg_value(3, true, true, false, 5));
  tb.wait_samples(500);
  check_dc_est(tb);

  // DC removal off holds the accumulators at zero
  tb.write(LNT_SMP_CFG, smp_cfg_value(6, false, false, false, 9));
  tb.wait_samples(50);
  tb.expect_read(LNT_SMP_DC_EST, 0, 0xFFFFFFFFu, "SMP_DC_EST with DC removal off");

  // Blanking on pulse bursts, after a quiet clear of its counter
  tb.write(LNT_SMP_CFG, smp_cfg_value(8, false, true, false, 8));
  tb.wait_samples(20);
  tb.write(LNT_COUNTER(LNT_CNT_BLANKED), 0);
  tb.expect_read(LNT_COUNTER(LNT_CNT_BLANKED), 0, 0xFFFFFFFFu, "BLANKED after a clear");
  const uint64_t blanked_before = tb.stream.events.blanked;
  const unsigned holds[] = {0, 5, 37, 600};
  for (unsigned hold : holds) {
    SourceConfig source = signal_source(tb.rng, 8, false, 3.0, -2.0);
    for (int k = 0; k < 2; ++k) {
      lnt::PulseBurst burst;
      burst.start = 30 + tb.rng.below(100);
      burst.length = 1 + uint32_t(tb.rng.below(12));
      burst.period = 300 + tb.rng.below(500) + hold;
      burst.count = 0;
      burst.amplitude = 90.0 + 30.0 * tb.rng.uniform();
      burst.phase_cycles = tb.rng.uniform();
      source.quantizer.bursts.push_back(burst);
    }
    const unsigned thresh = 50 + unsigned(tb.rng.below(40));
    tb.smp.set_source(source, tb.rng.next());
    tb.write(LNT_SMP_BLANK, thresh | (hold << LNT_SMP_BLANK_HOLD_SHIFT));
    tb.write(LNT_SMP_CFG, smp_cfg_value(8, false, true, true, 8));
    tb.wait_samples(1500 + 3 * hold);
    check_blanked(tb);
    check_dc_est(tb);
  }
  if (tb.stream.events.blanked - blanked_before < 50) {
    error("stimulus: only %llu samples were blanked",
          static_cast<unsigned long long>(tb.stream.events.blanked - blanked_before));
  }

  // Blanking off clears the hold
  tb.write(LNT_SMP_CFG, smp_cfg_value(8, false, true, false, 8));
  tb.wait_samples(200);
  check_blanked(tb);
  tb.check_irq_status();

  // Histogram windows
  tb.smp.set_source(signal_source(tb.rng, 5, false, 4.0, 0.0), tb.rng.next());
  tb.write(LNT_SMP_CFG, smp_cfg_value(5, false, false, false, 8));
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_HIST_READY);
  const unsigned windows[] = {6, 8, 7};
  for (unsigned window : windows) {
    tb.write(LNT_SMP_HIST_CFG, window | LNT_SMP_HIST_EN);
    const uint64_t events_before = tb.stream.events.hist_ready;
    // The bank after the write may still come from the old window by a sample or two
    const uint32_t first_seq = tb.stream.model().hist_seq() + 2;
    std::set<uint32_t> compared;
    for (int k = 0; k < 40 && compared.size() < 4; ++k) {
      tb.wait_samples(1u << (window - 1));
      uint32_t seq = 0;
      if (check_hist_bank(tb, window, first_seq, seq) && seq >= first_seq) {
        compared.insert(seq);
      }
      tb.check_irq_status();
      tb.write(LNT_IRQ_STATUS, LNT_IRQ_HIST_READY);
      tb.check_irq_pin();
    }
    if (compared.size() < 4) {
      error("only %zu histogram banks of window 2^%u could be read whole", compared.size(),
            window);
    }
    if (tb.stream.events.hist_ready - events_before < 4) {
      error("stimulus: fewer than four histogram windows ended at window 2^%u", window);
    }
  }

  // Shortest window, at full rate, checked by its sequence number
  tb.write(LNT_SMP_HIST_CFG, 4 | LNT_SMP_HIST_EN);
  for (int k = 0; k < 8; ++k) {
    tb.wait_samples(37);
    const uint32_t seq = tb.read(LNT_SMP_HIST_SEQ);
    const Cycle from = tb.last_read_accept - Bench::kReadSlack;
    const Cycle to = tb.last_read_resp + Bench::kReadSlack;
    tb.wait_cycles(unsigned(Bench::kReadSlack) + 2);
    if (!tb.stream.hist_seq_seen(seq, from, to)) {
      error("SMP_HIST_SEQ reads %u at window 2^4, the model has %u", seq,
            tb.stream.model().hist_seq());
    }
  }

  // Histogram off holds the bank and the sequence number
  tb.write(LNT_SMP_HIST_CFG, 6);
  tb.wait_samples(100);
  const uint32_t seq = tb.read(LNT_SMP_HIST_SEQ);
  tb.wait_samples(300);
  tb.expect_read(LNT_SMP_HIST_SEQ, seq, 0xFFFFFFFFu, "SMP_HIST_SEQ with the histogram off");
  uint32_t held = 0;
  if (!check_hist_bank(tb, 0, 0, held)) {
    error("the histogram bank changed with the histogram off");
  }
  tb.write(LNT_IRQ_STATUS, LNT_IRQ_HIST_READY);
  tb.check_irq_pin();
}

// A long run with the sample edge drifting across the core cycle
LNT_TEST(smp_drift, 2000000) {
  tb.smp.set_drift(2600, 7);
  start_traffic(tb, signal_source(tb.rng, 4, false, 5.0, -3.0));
  tb.write(LNT_SMP_CFG, smp_cfg_value(4, false, true, true, 9));
  tb.write(LNT_SMP_BLANK, 100 | (4u << LNT_SMP_BLANK_HOLD_SHIFT));

  const uint64_t start = tb.stream.delivered();
  while (tb.stream.delivered() - start < 20000) {
    tb.wait_samples(1000);
    if (tb.stream.backlog() > 24) {
      error("%zu captured samples wait for delivery, more than the FIFO and pipeline hold",
            tb.stream.backlog());
    }
    check_index(tb);
    tb.expect_read(LNT_COUNTER(LNT_CNT_FIFO_OVERFLOW), 0, 0xFFFFFFFFu, "FIFO_OVERFLOW");
    tb.expect_read(LNT_COUNTER(LNT_CNT_SAMPLE_GAP), 0, 0xFFFFFFFFu, "SAMPLE_GAP");
    tb.expect_read(LNT_STATUS, LNT_STATUS_SMP_READY,
                   LNT_STATUS_SMP_READY | LNT_STATUS_SMP_FLUSHING, "STATUS");
  }
  if (tb.stream.syncs() != 1) {
    error("the stream was aligned %llu times, expected once at the start",
          static_cast<unsigned long long>(tb.stream.syncs()));
  }
  tb.check_irq_status();
}

// Time marks at programmed sample counts
LNT_TEST(tmark, 800000) {
  start_traffic(tb, uniform_source());
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_TIME_MARK);
  if (tmark_ctrl(tb) & (LNT_SMP_TMARK_BUSY | LNT_SMP_TMARK_ARMED)) {
    error("TMARK_CTRL shows BUSY or ARMED after reset");
  }

  for (unsigned mark = 0; mark < 5; ++mark) {
    const uint64_t target = tb.smp.captured() + 250 + tb.rng.below(700);
    tb.write(LNT_SMP_TMARK_LO, uint32_t(target));
    tb.write(LNT_SMP_TMARK_HI, uint32_t(target >> 32));
    tb.read(LNT_SMP_TMARK_LO);
    tb.read(LNT_SMP_TMARK_HI);

    // ARM, then ARM again while the compare value crosses over
    if (tb.raw_write(LNT_SMP_TMARK_CTRL, LNT_SMP_TMARK_ARM) != kRespOkay) {
      error("ARM of an idle time mark refused");
    }
    tb.smp.expect_mark(target);
    const uint32_t busy = tmark_ctrl(tb);
    if (!(busy & LNT_SMP_TMARK_BUSY)) {
      error("TMARK_CTRL 0x%x right after ARM does not show BUSY", busy);
    } else {
      const uint8_t resp = tb.raw_write(LNT_SMP_TMARK_CTRL, LNT_SMP_TMARK_ARM);
      tb.regs.count_refused();
      if (resp != kRespSlverr) error("ARM while BUSY was taken");
    }
    tb.wait_until(
        [&] {
          return (tmark_ctrl(tb) & (LNT_SMP_TMARK_BUSY | LNT_SMP_TMARK_ARMED)) ==
                 LNT_SMP_TMARK_ARMED;
        },
        4000, "TMARK_CTRL to show ARMED without BUSY");
    if (tb.smp.captured() >= target) fail_now("stimulus: the mark was armed too late");

    // The mark itself is checked on the pin at the capturing edge
    const unsigned fired = tb.smp.marks_fired();
    tb.wait_until([&] { return tb.smp.marks_fired() > fired; }, 12000, "the time mark");
    tb.wait_cycles(100);
    tb.expect_read(LNT_SMP_TMARK_CTRL, 0, LNT_SMP_TMARK_BUSY | LNT_SMP_TMARK_ARMED,
                   "TMARK_CTRL after the mark");
    tb.check_irq_status();
    tb.check_irq_pin();
    if (!tb.irq) error("irq low after a time mark with TIME_MARK enabled");
    tb.write(LNT_IRQ_STATUS, LNT_IRQ_TIME_MARK);
    tb.check_irq_pin();
  }
  tb.check_counters();
}

// A short run from the random initial state that the build sets up
LNT_TEST(random_init, 200000) {
  start_traffic(tb, signal_source(tb.rng, 5, true, 6.0, -4.0));
  tb.write(LNT_SMP_CFG, smp_cfg_value(5, true, true, true, 6));
  tb.write(LNT_SMP_BLANK, 70 | (3u << LNT_SMP_BLANK_HOLD_SHIFT));
  tb.write(LNT_SMP_HIST_CFG, 6 | LNT_SMP_HIST_EN);
  tb.wait_samples(800);
  check_dc_est(tb);
  uint32_t seq = 0;
  check_hist_bank(tb, 6, 2, seq);
  check_index(tb);
  tb.check_counters();
  tb.check_irq_status();
}

}  // namespace lnt_tb
