// A reset of one clock domain alone, in the middle of traffic
#include "lnt_tb_steps.h"

namespace lnt_tb {

// Sample-domain reset: one gap, flagged on the first sample after the flush
LNT_TEST(reset_smp, 2000000) {
  start_traffic(tb, signal_source(tb.rng, 8, false, 12.0, -7.0));
  tb.write(LNT_SMP_CFG, smp_cfg_value(8, false, true, false, 6));
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_COUNTER(LNT_CNT_SAMPLE_GAP));
  tb.wait_samples(300);

  const unsigned lengths[] = {1, 2 + unsigned(tb.rng.below(20)), 60};
  unsigned resets = 0;
  for (unsigned length : lengths) {
    // A mark far ahead, which the reset must disarm
    arm_time_mark(tb, tb.smp.captured() + 100000);
    tb.wait_samples(50 + tb.rng.below(50));

    tb.smp.request_reset(length);
    tb.wait_until([&] { return tb.smp.in_reset(); }, 400, "the sample reset to start");
    if (length >= 20) {
      tb.wait_cycles(80);
      tb.expect_read(LNT_STATUS, 0, LNT_STATUS_SMP_READY, "STATUS during a sample reset");
    }
    tb.wait_until([&] { return !tb.smp.in_reset() && !tb.smp.reset_pending(); },
                  length * 12 + 400, "the sample reset to end");
    ++resets;

    // A register access to the sample window right after the reset ends
    const unsigned max_delay = tb.max_delay;
    tb.max_delay = 0;
    tb.read(LNT_SMP_CFG);
    tb.max_delay = max_delay;

    tb.wait_locked();
    wait_smp_ready(tb);
    tb.wait_cycles(100);
    if (tb.regs.sample_gaps != resets) {
      error("%u sample resets gave %u gap flags in the stream", resets, tb.regs.sample_gaps);
    }
    tb.check_counters();
    tb.check_irq_status();
    tb.check_irq_pin();
    tb.expect_read(LNT_SMP_TMARK_CTRL, 0, LNT_SMP_TMARK_ARMED | LNT_SMP_TMARK_BUSY,
                   "TMARK_CTRL after a sample reset");
    check_index(tb);

    // The sample count restarts at zero with the first edge out of reset
    const unsigned fired = tb.smp.marks_fired();
    arm_time_mark(tb, tb.smp.captured() + 200 + tb.rng.below(100));
    tb.wait_until([&] { return tb.smp.marks_fired() > fired; }, 8000, "the time mark");

    tb.write(LNT_IRQ_STATUS, LNT_IRQ_COUNTER(LNT_CNT_SAMPLE_GAP) | LNT_IRQ_TIME_MARK);
    tb.check_irq_pin();
  }
}

// Core-domain reset: registers back to reset values, index from zero, no gap
LNT_TEST(reset_core, 2000000) {
  start_traffic(tb, signal_source(tb.rng, 6, false, 9.0, 4.0));

  const unsigned lengths[] = {1, 2 + unsigned(tb.rng.below(40)), 200};
  for (unsigned length : lengths) {
    // Registers away from their reset values
    tb.write(LNT_SCRATCH, tb.rng.next_u32());
    tb.write(LNT_CTRL, LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN);
    tb.write(LNT_IRQ_ENABLE, LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED) | LNT_IRQ_HIST_READY);
    tb.write(LNT_CH_MODE(5), LNT_MODE_B1C_PILOT | (7u << LNT_CH_MODE_EPOCHS_SHIFT));
    tb.write(LNT_CH_SPACING(5), 3u | (2u << LNT_CH_SPACING_B1C_SHIFT));
    tb.write(LNT_SMP_CFG, smp_cfg_value(6, false, true, true, 5));
    tb.write(LNT_SMP_BLANK, 90 | (2u << LNT_SMP_BLANK_HOLD_SHIFT));
    tb.write(LNT_SMP_HIST_CFG, 6 | LNT_SMP_HIST_EN);
    tb.write(LNT_SMP_TMARK_LO, 0x12345678u);
    tb.read(LNT_CH_MODE(LNT_NUM_CHANNELS));
    tb.check_irq_pin();
    if (!tb.irq) error("irq low with REG_REFUSED pending and enabled");
    tb.wait_samples(200 + tb.rng.below(100));

    // A write and a read wait through the reset and go in the first cycle after it
    tb.request_core_reset(length);
    tb.wait_until([&] { return tb.core_in_reset; }, 10, "the core reset to start");
    const unsigned max_delay = tb.max_delay;
    tb.max_delay = 0;
    const uint32_t scratch = tb.rng.next_u32();
    OpPtr write = tb.start_write(LNT_SCRATCH, scratch);
    OpPtr read = tb.start_read(LNT_ID);
    tb.max_delay = max_delay;
    tb.wait_until([&] { return !tb.core_in_reset; }, length + 10, "the core reset to end");
    if (tb.irq) error("irq high in the first cycle after a core reset");
    tb.wait_op(write);
    tb.wait_op(read);
    tb.regs.write(LNT_SCRATCH, scratch, 0xF);
    if (write->resp != kRespOkay) error("write in the first cycle after a core reset refused");
    if (read->resp != kRespOkay || read->rdata != LNT_ID_VALUE) {
      error("read of ID in the first cycle after a core reset: RRESP %u data 0x%08x", read->resp,
            read->rdata);
    }

    // Reset values
    tb.read(LNT_SCRATCH);
    tb.read(LNT_CTRL);
    tb.read(LNT_IRQ_ENABLE);
    tb.read(LNT_CH_MODE(5));
    tb.read(LNT_CH_SPACING(5));
    tb.read(LNT_SMP_CFG);
    tb.read(LNT_SMP_BLANK);
    tb.read(LNT_SMP_HIST_CFG);
    tb.read(LNT_SMP_TMARK_LO);
    tb.read(LNT_SMP_TMARK_HI);

    // The stream restarts at index 0 without a gap flag
    tb.wait_locked();
    wait_smp_ready(tb);
    tb.wait_cycles(100);
    tb.check_counters();
    tb.check_irq_status();
    tb.check_irq_pin();
    check_index(tb);
  }
}

}  // namespace lnt_tb
