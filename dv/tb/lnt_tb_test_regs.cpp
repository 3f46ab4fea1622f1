// Register bus: reset values, access rules, refusals, counters, interrupts and ordering
#include <vector>

#include "lnt_tb_steps.h"

namespace lnt_tb {

namespace {

// Registers with a defined reset value or access rule
std::vector<uint32_t> mapped_registers() {
  std::vector<uint32_t> addrs = {LNT_ID,         LNT_VERSION,    LNT_CAPS,        LNT_CTRL,
                                 LNT_STATUS,     LNT_SCRATCH,    LNT_IRQ_STATUS,  LNT_IRQ_ENABLE,
                                 LNT_IRQ_PENDING};
  for (unsigned n = 0; n < LNT_NUM_COUNTERS; ++n) addrs.push_back(LNT_COUNTER(n));
  const uint32_t smp[] = {LNT_SMP_CFG,      LNT_SMP_BLANK,    LNT_SMP_HIST_CFG,
                          LNT_SMP_HIST_SEQ, LNT_SMP_DC_EST,   LNT_SMP_STATUS,
                          LNT_SMP_INDEX_LO, LNT_SMP_INDEX_HI, LNT_SMP_TMARK_LO,
                          LNT_SMP_TMARK_HI, LNT_SMP_TMARK_CTRL};
  addrs.insert(addrs.end(), std::begin(smp), std::end(smp));
  for (unsigned bin = 0; bin < LNT_HIST_BINS; ++bin) addrs.push_back(LNT_SMP_HIST_BIN(bin));
  for (unsigned c = 0; c < LNT_NUM_CHANNELS; ++c) {
    addrs.push_back(LNT_CH_MODE(c));
    addrs.push_back(LNT_CH_SPACING(c));
    addrs.push_back(LNT_CH_CODES(c));
    addrs.push_back(LNT_CH_PROFILE(c));
    addrs.push_back(LNT_CH_TAG(c));
  }
  return addrs;
}

// Addresses in no register, and windows of no unit
std::vector<uint32_t> unmapped_registers(lnt::Rng &rng) {
  std::vector<uint32_t> addrs = {0x0000Cu, 0x0001Cu, 0x0002Cu, 0x000FCu, 0x00140u, 0x00FFCu,
                                 0x0102Cu, 0x0103Cu, 0x01080u, 0x01FFCu, 0x02014u, 0x02018u,
                                 0x0201Cu, 0x022F4u, 0x02300u, 0x02FFCu};
  const uint32_t unbuilt[] = {0x0B000u, 0x0F000u, 0x11800u, 0x20000u, 0x84000u, 0xFF000u};
  // unmapped offsets in the discriminator, loop, sequencer, measurement, acquisition and DMA
  // windows
  for (uint32_t addr : {0x05008u, 0x05FFCu, 0x06028u, 0x0603Cu, 0x06228u, 0x06200u, 0x063FCu,
                        0x06408u, 0x06FFCu, 0x0702Cu, 0x0703Cu, 0x07044u, 0x070FCu, 0x07280u,
                        0x07FFCu, 0x0800Cu, 0x08FFCu, 0x09024u, 0x0903Cu, 0x09060u, 0x09FFCu, 0x0A020u, 0x0A03Cu, 0x0A080u, 0x0A0FCu,
                        0x0A108u, 0x0AFFCu}) {
    addrs.push_back(addr);
  }
  // unmapped offsets inside the NCO blocks
  for (uint32_t offset : {0x30u, 0x3Cu, 0x58u, 0x60u, 0x7Cu, 0xA8u, 0xFCu}) {
    addrs.push_back(LNT_NCO_BASE + LNT_NCO_STRIDE * uint32_t(rng.below(LNT_NUM_CHANNELS)) + offset);
  }
  for (uint32_t base : unbuilt) {
    addrs.push_back(base);
    addrs.push_back(base + 4 * uint32_t(rng.below(0x400)));
  }
  for (int k = 0; k < 8; ++k) {
    const uint32_t c = LNT_NUM_CHANNELS + uint32_t(rng.below(128 - LNT_NUM_CHANNELS));
    addrs.push_back(LNT_CHCFG_BASE + LNT_CH_STRIDE * c + 4 * uint32_t(rng.below(8)));
    addrs.push_back(LNT_CHCFG_BASE + LNT_CH_STRIDE * uint32_t(rng.below(LNT_NUM_CHANNELS)) +
                    0x14u + 4 * uint32_t(rng.below(3)));
  }
  return addrs;
}

uint32_t mode_value(uint32_t mode, uint32_t epochs, uint32_t flags) {
  return (mode << LNT_CH_MODE_MODE_SHIFT) | (epochs << LNT_CH_MODE_EPOCHS_SHIFT) | flags;
}

uint32_t spacing_value(uint32_t b1i, uint32_t b1c) {
  return (b1i << LNT_CH_SPACING_B1I_SHIFT) | (b1c << LNT_CH_SPACING_B1C_SHIFT);
}

// A value for a channel register, legal about two times in three
uint32_t channel_value(lnt::Rng &rng, unsigned reg) {
  const uint32_t noise = rng.next_u32();
  switch (reg) {
    case 0: {
      const uint32_t mode = uint32_t(rng.below(8));
      const uint32_t epochs = rng.below(3) == 0 ? uint32_t(rng.below(32))
                                                : uint32_t(1 + rng.below(20));
      return (noise & 0xFFFC0000u) | mode_value(mode, epochs, noise & 0x30000u) |
             (noise & 0xF8u & ~0x7u);
    }
    case 1: {
      const uint32_t b1i = rng.below(4) == 0 ? uint32_t(rng.below(32)) : uint32_t(1 + rng.below(24));
      const uint32_t b1c = rng.below(4) == 0 ? uint32_t(rng.below(32)) : uint32_t(1 + rng.below(8));
      return (noise & 0xFFFFE0E0u) | spacing_value(b1i, b1c);
    }
    default:
      return noise;
  }
}

void channel_registers(Bench &tb) {
  // Refused values, one of each kind, on channels spread over the block
  struct Case {
    uint32_t reg;
    uint32_t value;
  };
  const Case cases[] = {
      {0x00, mode_value(6, 1, 0)},
      {0x00, mode_value(7, 4, 0)},
      {0x00, mode_value(LNT_MODE_B1C_PILOT, 0, 0)},
      {0x00, mode_value(LNT_MODE_B1C_PILOT, 21, 0)},
      {0x00, mode_value(LNT_MODE_B1C_PILOT, 31, 0)},
      {0x00, mode_value(LNT_MODE_B1I_LEGACY, 8, 0)},
      {0x00, mode_value(LNT_MODE_B1I_BPSK_LIKE, 8, 0)},
      {0x00, mode_value(LNT_MODE_JOINT, 8, 0)},
      {0x00, mode_value(LNT_MODE_JOINT, 3, 0)},
      {0x00, mode_value(LNT_MODE_B1I_LEGACY, 7, 0)},
      {0x00, mode_value(LNT_MODE_B1C_PILOT, 8, LNT_CH_MODE_SYM_EN)},
      {0x00, mode_value(LNT_MODE_B1C_DATA_PILOT, 8, LNT_CH_MODE_DUMP_REC_EN)},
      {0x00, mode_value(LNT_MODE_JOINT, 20, LNT_CH_MODE_SYM_EN | LNT_CH_MODE_DUMP_REC_EN)},
      {0x00, mode_value(LNT_MODE_B1I_LEGACY, 5, 0)},
      {0x00, mode_value(LNT_MODE_OFF, 13, 0)},
      {0x04, spacing_value(0, 4)},
      {0x04, spacing_value(25, 4)},
      {0x04, spacing_value(31, 4)},
      {0x04, spacing_value(8, 0)},
      {0x04, spacing_value(8, 9)},
      {0x04, spacing_value(8, 31)},
      {0x04, spacing_value(24, 8)},
      {0x04, spacing_value(1, 1)},
  };
  for (const Case &c : cases) {
    const uint32_t channel = uint32_t(tb.rng.below(LNT_NUM_CHANNELS));
    const uint32_t addr = LNT_CHCFG_BASE + LNT_CH_STRIDE * channel + c.reg;
    tb.write(addr, c.value);
    tb.read(addr);
  }

  // Every register of every channel, reset value first
  for (unsigned channel = 0; channel < LNT_NUM_CHANNELS; ++channel) {
    for (unsigned reg = 0; reg < 5; ++reg) {
      const uint32_t addr = LNT_CHCFG_BASE + LNT_CH_STRIDE * channel + 4 * reg;
      tb.read(addr);
      for (int k = 0; k < 3; ++k) {
        tb.write(addr, channel_value(tb.rng, reg));
        tb.read(addr);
      }
    }
  }
}

// Write and read of SCRATCH waiting together, where the ordering rule decides
void ordering(Bench &tb) {
  tb.axil.max_outstanding = 2;
  const unsigned max_delay = tb.max_delay;
  tb.max_delay = 0;

  struct Case {
    const char *name;
    bool hold_first;  // a first write holds the slave until its response is taken
    int read_lead;    // cycles the read request leads the second write by
    bool read_new;
  };
  const Case cases[] = {
      {"write and read valid together", false, 0, true},
      {"write and read valid together behind a held write", true, 0, true},
      {"read older than the write", true, 3, false},
      {"write older than the read", true, -3, true},
  };
  for (const Case &c : cases) {
    const uint32_t first_value = tb.rng.next_u32();
    const uint32_t second_value = tb.rng.next_u32();
    OpPtr first;
    if (c.hold_first) {
      first = tb.start_write(LNT_SCRATCH, first_value);
      first->hold_response = true;
      tb.wait_until([&] { return first->t_accept != 0; }, 50, "the first write to be taken");
      tb.wait_cycles(4);
    } else {
      tb.write(LNT_SCRATCH, first_value);
    }

    OpPtr read;
    OpPtr second;
    if (c.read_lead > 0) {
      read = tb.start_read(LNT_SCRATCH);
      tb.wait_cycles(unsigned(c.read_lead));
      second = tb.start_write(LNT_SCRATCH, second_value);
    } else if (c.read_lead < 0) {
      second = tb.start_write(LNT_SCRATCH, second_value);
      tb.wait_cycles(unsigned(-c.read_lead));
      read = tb.start_read(LNT_SCRATCH);
    } else {
      second = tb.start_write(LNT_SCRATCH, second_value);
      read = tb.start_read(LNT_SCRATCH);
    }
    tb.wait_cycles(6);
    if (first) {
      first->hold_response = false;
      tb.wait_op(first);
      tb.regs.write(LNT_SCRATCH, first_value, 0xF);
    }
    tb.wait_op(second);
    tb.wait_op(read);
    tb.regs.write(LNT_SCRATCH, second_value, 0xF);

    const uint32_t expected = c.read_new ? second_value : first_value;
    if (second->resp != kRespOkay || read->resp != kRespOkay || read->rdata != expected) {
      error("%s: read 0x%08x (RRESP %u, BRESP %u), expected 0x%08x", c.name, read->rdata,
            read->resp, second->resp, expected);
    }
    tb.read(LNT_SCRATCH);
  }

  tb.axil.max_outstanding = 1;
  tb.max_delay = max_delay;
}

// Registers of the discriminator, loop, sequencer, measurement and DMA windows
// are checked here directly, outside the register model of the other windows.
void expect_register(Bench &tb, uint32_t addr, uint32_t expected, const char *what) {
  OpPtr op = tb.start_read(addr);
  tb.wait_op(op);
  if (op->resp != kRespOkay || op->rdata != expected) {
    error("%s: read 0x%05x gave 0x%08x (RRESP %u), expected 0x%08x", what, addr, op->rdata,
          op->resp, expected);
  }
}

void write_register(Bench &tb, uint32_t addr, uint32_t value, const char *what) {
  OpPtr op = tb.start_write(addr, value);
  tb.wait_op(op);
  if (op->resp != kRespOkay) {
    error("%s: write 0x%08x to 0x%05x gave BRESP %u, expected OKAY", what, value, addr, op->resp);
  }
}

void check_loop_windows(Bench &tb) {
  // Reset values
  expect_register(tb, LNT_DISC_CN0_SCALE, 0, "DISC_CN0_SCALE");
  expect_register(tb, LNT_DISC_LOCK_FILTER, LNT_DISC_LOCK_FILTER_RESET, "DISC_LOCK_FILTER");
  for (unsigned p = 0; p < LNT_NUM_PROFILES; ++p) {
    expect_register(tb, LNT_PROF_PLL_K1(p), 0, "PROF_PLL_K1");
    expect_register(tb, LNT_PROF_DLL_K2(p), 0, "PROF_DLL_K2");
    expect_register(tb, LNT_PROF_PULLIN_AVG(p), LNT_PROF_PULLIN_AVG_RESET, "PROF_PULLIN_AVG");
  }
  expect_register(tb, LNT_LOOP_F_SC, LNT_LOOP_F_SC_RESET, "LOOP_F_SC");
  expect_register(tb, LNT_LOOP_F_TICK, LNT_LOOP_F_TICK_RESET, "LOOP_F_TICK");
  expect_register(tb, LNT_SEQ_PLL_LOCK_THR, LNT_SEQ_PLL_LOCK_THR_RESET, "SEQ_PLL_LOCK_THR");
  expect_register(tb, LNT_SEQ_CODE_LOCK_THR, LNT_SEQ_CODE_LOCK_THR_RESET, "SEQ_CODE_LOCK_THR");
  expect_register(tb, LNT_SEQ_SC_LOCK_THR, LNT_SEQ_SC_LOCK_THR_RESET, "SEQ_SC_LOCK_THR");
  expect_register(tb, LNT_SEQ_DWELL_PULLIN, LNT_SEQ_DWELL_PULLIN_RESET, "SEQ_DWELL_PULLIN");
  expect_register(tb, LNT_SEQ_DWELL_PLL, LNT_SEQ_DWELL_PLL_RESET, "SEQ_DWELL_PLL");
  expect_register(tb, LNT_SEQ_DWELL_SC, LNT_SEQ_DWELL_SC_RESET, "SEQ_DWELL_SC");
  expect_register(tb, LNT_SEQ_AMBIG_EPOCHS, LNT_SEQ_AMBIG_EPOCHS_RESET, "SEQ_AMBIG_EPOCHS");
  expect_register(tb, LNT_SEQ_FALLBACK_DWELL, LNT_SEQ_FALLBACK_DWELL_RESET, "SEQ_FALLBACK_DWELL");
  expect_register(tb, LNT_SEQ_RETRY_LIMIT, LNT_SEQ_RETRY_LIMIT_RESET, "SEQ_RETRY_LIMIT");
  expect_register(tb, LNT_SEQ_LOSS_COUNT, LNT_SEQ_LOSS_COUNT_RESET, "SEQ_LOSS_COUNT");
  expect_register(tb, LNT_SEQ_EVENT_SUMMARY, 0, "SEQ_EVENT_SUMMARY");
  for (unsigned c : {0u, 9u, LNT_NUM_CHANNELS - 1}) {
    expect_register(tb, LNT_SEQ_CH_STATE(c), 0, "SEQ_CH_STATE");
    expect_register(tb, LNT_SEQ_CH_EVENT_EN(c), 0, "SEQ_CH_EVENT_EN");
  }
  expect_register(tb, LNT_MEAS_CFG, 0, "MEAS_CFG");
  for (unsigned r = 0; r < 2; ++r) {
    expect_register(tb, LNT_DMA_BASE_LO(r), 0, "DMA_BASE_LO");
    expect_register(tb, LNT_DMA_BASE_HI(r), 0, "DMA_BASE_HI");
    expect_register(tb, LNT_DMA_SIZE(r), LNT_DMA_SIZE_RESET, "DMA_SIZE");
    expect_register(tb, LNT_DMA_WPTR(r), 0, "DMA_WPTR");
    expect_register(tb, LNT_DMA_RPTR(r), 0, "DMA_RPTR");
    expect_register(tb, LNT_DMA_RING_CTRL(r), 0, "DMA_RING_CTRL");
    expect_register(tb, LNT_DMA_RING_STATUS(r), 0, "DMA_RING_STATUS");
    expect_register(tb, LNT_DMA_RING_THRESH(r), 0, "DMA_RING_THRESH");
  }
  expect_register(tb, LNT_DMA_AXI_CFG, LNT_DMA_AXI_CFG_RESET, "DMA_AXI_CFG");

  // Read-write fields hold what is written
  for (int k = 0; k < 4; ++k) {
    const uint32_t scale = tb.rng.next_u32() & 0xFFFFu;
    write_register(tb, LNT_DISC_CN0_SCALE, scale, "DISC_CN0_SCALE");
    expect_register(tb, LNT_DISC_CN0_SCALE, scale, "DISC_CN0_SCALE");
    const unsigned p = unsigned(tb.rng.below(LNT_NUM_PROFILES));
    const uint32_t coefficient = tb.rng.next_u32() & 0xFFFFFF3Fu;
    write_register(tb, LNT_PROF_FLL_K1(p), coefficient, "PROF_FLL_K1");
    expect_register(tb, LNT_PROF_FLL_K1(p), coefficient, "PROF_FLL_K1");
    const uint32_t dwell = 1 + uint32_t(tb.rng.below(0xFFFF));
    write_register(tb, LNT_SEQ_DWELL_PULLIN, dwell, "SEQ_DWELL_PULLIN");
    expect_register(tb, LNT_SEQ_DWELL_PULLIN, dwell, "SEQ_DWELL_PULLIN");
    const unsigned r = unsigned(tb.rng.below(2));
    const uint32_t base = (tb.rng.next_u32() | 0x80000000u) & ~7u;
    write_register(tb, LNT_DMA_BASE_LO(r), base, "DMA_BASE_LO");
    expect_register(tb, LNT_DMA_BASE_LO(r), base, "DMA_BASE_LO");
    const uint32_t size = 16 + uint32_t(tb.rng.below(0xFFFFF0));
    write_register(tb, LNT_DMA_SIZE(r), size, "DMA_SIZE");
    expect_register(tb, LNT_DMA_SIZE(r), size, "DMA_SIZE");
  }
  write_register(tb, LNT_MEAS_CFG, 1, "MEAS_CFG");
  expect_register(tb, LNT_MEAS_CFG, 1, "MEAS_CFG");
  write_register(tb, LNT_MEAS_CFG, 0, "MEAS_CFG");
  expect_register(tb, LNT_MEAS_CFG, 0, "MEAS_CFG");
}

}  // namespace

LNT_TEST(axil, 1500000) {
  start_traffic(tb, uniform_source(0, 0));

  // Reset values
  for (uint32_t addr : mapped_registers()) tb.read(addr);
  tb.check_irq_status();
  tb.expect_read(LNT_STATUS, LNT_STATUS_SMP_READY, LNT_STATUS_SMP_READY | LNT_STATUS_SMP_FLUSHING,
                 "STATUS");
  tb.expect_read(LNT_SMP_HIST_SEQ, 0, 0xFFFFFFFFu, "SMP_HIST_SEQ after reset");
  tb.expect_read(LNT_SMP_DC_EST, 0, 0xFFFFFFFFu, "SMP_DC_EST after reset");
  tb.expect_read(LNT_SMP_TMARK_CTRL, 0, LNT_SMP_TMARK_BUSY | LNT_SMP_TMARK_ARMED, "TMARK_CTRL");
  for (unsigned bin = 0; bin < LNT_HIST_BINS; ++bin) {
    tb.expect_read(LNT_SMP_HIST_BIN(bin), 0, 0xFFFFFFFFu, "histogram bin after reset");
  }
  tb.check_irq_pin();
  check_loop_windows(tb);

  // Read-write registers
  for (int k = 0; k < 8; ++k) {
    tb.write(LNT_SCRATCH, tb.rng.next_u32());
    tb.read(LNT_SCRATCH);
    tb.write(LNT_CTRL, tb.rng.next_u32());
    tb.read(LNT_CTRL);
    tb.write(LNT_SMP_TMARK_LO, tb.rng.next_u32());
    tb.read(LNT_SMP_TMARK_LO);
    tb.write(LNT_SMP_TMARK_HI, tb.rng.next_u32());
    tb.read(LNT_SMP_TMARK_HI);
  }

  // Read-only registers refuse writes and keep their value
  const uint32_t read_only[] = {LNT_ID,           LNT_VERSION,      LNT_CAPS,
                                LNT_STATUS,       LNT_IRQ_PENDING,  LNT_SMP_HIST_SEQ,
                                LNT_SMP_DC_EST,   LNT_SMP_STATUS,   LNT_SMP_INDEX_LO,
                                LNT_SMP_INDEX_HI, LNT_SMP_HIST_BIN(0), LNT_SMP_HIST_BIN(15)};
  for (uint32_t addr : read_only) {
    tb.write(addr, tb.rng.next_u32());
    tb.read(addr);
  }

  // Unmapped and unbuilt windows, unaligned addresses, partial strobes
  for (uint32_t addr : unmapped_registers(tb.rng)) {
    tb.write(addr, tb.rng.next_u32());
    tb.read(addr);
  }
  const uint32_t aligned[] = {LNT_SCRATCH, LNT_ID, LNT_CH_TAG(3), LNT_SMP_BLANK, LNT_COUNTER(2)};
  for (uint32_t addr : aligned) {
    for (uint32_t low = 1; low < 4; ++low) {
      tb.write(addr + low, tb.rng.next_u32());
      tb.read(addr + low);
    }
    tb.read(addr);
  }
  const uint8_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE, 0x5};
  for (uint8_t strb : strobes) {
    tb.write(LNT_SCRATCH, tb.rng.next_u32(), strb);
    tb.write(LNT_COUNTER(LNT_CNT_REG_REFUSED), 0, strb);
    tb.write(LNT_CH_CODES(7), tb.rng.next_u32(), strb);
    tb.read(LNT_SCRATCH);
    tb.read(LNT_CH_CODES(7));
  }
  tb.check_counters();

  // Channel configuration
  channel_registers(tb);

  // Sample window values, refused ones included
  const uint32_t smp_cfgs[] = {
      smp_cfg_value(0, false, false, false, 8), smp_cfg_value(1, false, false, false, 8),
      smp_cfg_value(9, false, false, false, 8), smp_cfg_value(15, true, false, false, 8),
      smp_cfg_value(4, false, false, false, 3), smp_cfg_value(4, false, false, false, 21),
      smp_cfg_value(4, false, false, false, 0), smp_cfg_value(7, true, true, true, 4),
      smp_cfg_value(2, false, false, false, 20) | 0xFFFF0080u,
      smp_cfg_value(8, false, false, false, 12)};
  for (uint32_t value : smp_cfgs) {
    tb.write(LNT_SMP_CFG, value);
    tb.read(LNT_SMP_CFG);
  }
  const uint32_t hist_cfgs[] = {0,  3 | LNT_SMP_HIST_EN, 25, 31 | LNT_SMP_HIST_EN, 24,
                                4 | 0xFFFFFE00u, 16};
  for (uint32_t value : hist_cfgs) {
    tb.write(LNT_SMP_HIST_CFG, value);
    tb.read(LNT_SMP_HIST_CFG);
  }
  tb.write(LNT_SMP_BLANK, tb.rng.next_u32());
  tb.read(LNT_SMP_BLANK);
  tb.write(LNT_SMP_BLANK, 0xFFu);

  // Counters: REG_REFUSED has counted every refusal, and any write clears
  tb.check_counters();
  tb.write(LNT_COUNTER(LNT_CNT_REG_REFUSED), tb.rng.next_u32());
  tb.read(LNT_COUNTER(LNT_CNT_REG_REFUSED));
  for (unsigned n = 0; n < LNT_NUM_COUNTERS; ++n) tb.write(LNT_COUNTER(n), tb.rng.next_u32());
  tb.check_counters();

  // Interrupt status, enable and the pin
  tb.check_irq_status();
  tb.check_irq_pin();
  tb.write(LNT_IRQ_ENABLE, 0xFFFFFFFFu);
  tb.read(LNT_IRQ_ENABLE);
  tb.check_irq_pin();
  tb.write(LNT_IRQ_STATUS, 0);
  tb.check_irq_status();
  tb.write(LNT_IRQ_STATUS, ~LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED));
  tb.check_irq_status();
  tb.check_irq_pin();
  tb.write(LNT_IRQ_STATUS, LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED));
  tb.check_irq_status();
  tb.check_irq_pin();
  tb.read(0x0000Cu);
  tb.check_irq_pin();
  if (!tb.irq) error("irq low with REG_REFUSED set and enabled");
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_COUNTER(LNT_CNT_FIFO_OVERFLOW));
  tb.check_irq_pin();
  if (tb.irq) error("irq high with REG_REFUSED set but not enabled");
  tb.write(LNT_IRQ_ENABLE, LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED));
  tb.check_irq_pin();
  tb.write(LNT_IRQ_STATUS, LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED));
  tb.check_irq_pin();
  tb.check_irq_status();

  // A write and a read in the same cycle, and the older of two waiting first
  ordering(tb);

  // Random traffic under backpressure on B and R
  tb.axil.bready_percent = 35;
  tb.axil.rready_percent = 35;
  tb.max_delay = 6;
  const std::vector<uint32_t> targets = mapped_registers();
  const std::vector<uint32_t> holes = unmapped_registers(tb.rng);
  for (int k = 0; k < 400; ++k) {
    const uint64_t pick = tb.rng.below(10);
    uint32_t addr = targets[tb.rng.below(targets.size())];
    if (pick == 0) addr = holes[tb.rng.below(holes.size())];
    if (pick == 1) addr += 1 + uint32_t(tb.rng.below(3));
    if (addr == LNT_SMP_TMARK_CTRL || addr == LNT_IRQ_STATUS) continue;
    if (tb.rng.below(2) == 0 && addr != LNT_SMP_CFG && addr != LNT_SMP_HIST_CFG) {
      const uint8_t strb = tb.rng.below(8) == 0 ? uint8_t(tb.rng.below(15)) : uint8_t(0xF);
      const bool channel = addr >= LNT_CHCFG_BASE && addr < LNT_CHCFG_BASE + 0x1000u;
      tb.write(addr, channel ? channel_value(tb.rng, (addr & 0x1Fu) / 4) : tb.rng.next_u32(),
               strb);
    }
    tb.read(addr);
  }
  tb.axil.bready_percent = 100;
  tb.axil.rready_percent = 100;
  tb.max_delay = 3;
  tb.check_counters();
  tb.check_irq_status();
}

}  // namespace lnt_tb
