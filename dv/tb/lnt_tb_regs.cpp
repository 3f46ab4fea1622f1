// Expected register behaviour of the global, channel configuration and sample windows
#include "lnt_tb.h"

namespace lnt_tb {

namespace {

constexpr uint32_t kWindowMask = 0xFFFu;
constexpr uint32_t kCtrlMask = LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN;
constexpr uint32_t kIrqMask = 0x7FFFu | (0x7Fu << 16);
constexpr uint32_t kCapsValue = (LNT_NUM_CHANNELS << LNT_CAPS_CHANNELS_SHIFT) |
                                (LNT_NUM_ENGINES << LNT_CAPS_ENGINES_SHIFT) |
                                (LNT_NUM_SLOTS << LNT_CAPS_SLOTS_SHIFT);
constexpr uint32_t kTmarkHiMask = 0xFFFFu;

constexpr uint32_t kModeMask = (LNT_CH_MODE_MODE_MASK << LNT_CH_MODE_MODE_SHIFT) |
                               (LNT_CH_MODE_EPOCHS_MASK << LNT_CH_MODE_EPOCHS_SHIFT) |
                               LNT_CH_MODE_DUMP_REC_EN | LNT_CH_MODE_SYM_EN;
constexpr uint32_t kSpacingMask = (LNT_CH_SPACING_B1I_MASK << LNT_CH_SPACING_B1I_SHIFT) |
                                  (LNT_CH_SPACING_B1C_MASK << LNT_CH_SPACING_B1C_SHIFT);
constexpr uint32_t kCodesMask = (LNT_CH_CODES_ENTRY_MASK << LNT_CH_CODES_B1I_SHIFT) |
                                (LNT_CH_CODES_ENTRY_MASK << LNT_CH_CODES_PILOT_SHIFT) |
                                (LNT_CH_CODES_ENTRY_MASK << LNT_CH_CODES_DATA_SHIFT) |
                                (LNT_CH_CODES_ENTRY_MASK << LNT_CH_CODES_SEC_SHIFT);
constexpr uint32_t kProfileMask = (LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_PULLIN_SHIFT) |
                                  (LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_LOCK_SHIFT) |
                                  (LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_COH_SHIFT) |
                                  (LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_FREQ_SHIFT);

bool mode_legal(uint32_t value) {
  const uint32_t mode = (value >> LNT_CH_MODE_MODE_SHIFT) & LNT_CH_MODE_MODE_MASK;
  const uint32_t epochs = (value >> LNT_CH_MODE_EPOCHS_SHIFT) & LNT_CH_MODE_EPOCHS_MASK;
  if (mode > LNT_MODE_JOINT) return false;
  if (epochs < 1 || epochs > 20) return false;
  const bool b1i_data = mode == LNT_MODE_B1I_LEGACY || mode == LNT_MODE_B1I_BPSK_LIKE ||
                        mode == LNT_MODE_JOINT;
  if (b1i_data && 20 % epochs != 0) return false;
  return true;
}

bool spacing_legal(uint32_t value) {
  const uint32_t b1i = (value >> LNT_CH_SPACING_B1I_SHIFT) & LNT_CH_SPACING_B1I_MASK;
  const uint32_t b1c = (value >> LNT_CH_SPACING_B1C_SHIFT) & LNT_CH_SPACING_B1C_MASK;
  return b1i >= 1 && b1i <= 24 && b1c >= 1 && b1c <= 8;
}

bool counter_offset(uint32_t offset, unsigned &n) {
  const uint32_t first = LNT_COUNTER(0) & kWindowMask;
  if (offset < first || offset >= first + 4 * LNT_NUM_COUNTERS) return false;
  n = (offset - first) / 4;
  return true;
}

bool hist_bin_offset(uint32_t offset) {
  const uint32_t first = LNT_SMP_HIST_BIN(0) & kWindowMask;
  return offset >= first && offset < first + 4 * LNT_HIST_BINS;
}

}  // namespace

RegModel::RegModel() { reset(); }

void RegModel::reset() {
  ctrl_ = 0;
  scratch_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  pending_mask_ = 0;
  unknown_mask_ = 0;
  event_cycle_.fill(0);
  clear_cycle_.fill(0);
  reg_refused = 0;
  sample_gaps = 0;
  tmark_lo = 0;
  tmark_hi = 0;
  for (auto &channel : channels_) {
    channel.mode = 1u << LNT_CH_MODE_EPOCHS_SHIFT;
    channel.spacing = (8u << LNT_CH_SPACING_B1I_SHIFT) | (4u << LNT_CH_SPACING_B1C_SHIFT);
    channel.codes = 0;
    channel.profile = 0;
    channel.tag = 0;
  }
  smp.reset();
}

bool RegModel::smp_config_register(uint32_t addr) {
  return addr == LNT_SMP_CFG || addr == LNT_SMP_BLANK || addr == LNT_SMP_HIST_CFG;
}

void RegModel::count_refused() {
  if (reg_refused != 0xFFFFFFFFu) ++reg_refused;
  irq_status_ |= LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED);
  unknown_mask_ &= ~LNT_IRQ_COUNTER(LNT_CNT_REG_REFUSED);
}

void RegModel::irq_event(unsigned bit, Cycle now) {
  irq_status_ |= 1u << bit;
  pending_mask_ &= ~(1u << bit);
  event_cycle_[bit] = now;
  if (clear_cycle_[bit] != 0 && now <= clear_cycle_[bit] + kSettleCycles) {
    unknown_mask_ |= 1u << bit;
  } else {
    unknown_mask_ &= ~(1u << bit);
  }
}

void RegModel::irq_clear(uint32_t bits, Cycle now) {
  irq_status_ &= ~bits;
  for (unsigned bit = 0; bit < 32; ++bit) {
    if (!(bits & (1u << bit))) continue;
    clear_cycle_[bit] = now;
    if (event_cycle_[bit] != 0 && now <= event_cycle_[bit] + kSettleCycles) {
      unknown_mask_ |= 1u << bit;
    } else {
      unknown_mask_ &= ~(1u << bit);
    }
  }
}

bool RegModel::settled(unsigned bit, Cycle now) const {
  if ((pending_mask_ | unknown_mask_) & (1u << bit)) return false;
  return event_cycle_[bit] == 0 || now > event_cycle_[bit] + kSettleCycles;
}

uint32_t RegModel::irq_unsure_mask(Cycle from) const {
  uint32_t mask = pending_mask_ | unknown_mask_;
  for (unsigned bit = 0; bit < 32; ++bit) {
    if (event_cycle_[bit] != 0 && event_cycle_[bit] + kSettleCycles >= from) mask |= 1u << bit;
  }
  return mask;
}

bool RegModel::write_allowed(uint32_t addr, uint32_t data, uint8_t strb) const {
  RegModel copy = *this;
  return copy.write(addr, data, strb);
}

bool RegModel::write(uint32_t addr, uint32_t data, uint8_t strb) {
  bool taken = false;
  const uint32_t offset = addr & kWindowMask;
  if ((addr & 3u) != 0 || strb != 0xF) {
    taken = false;
  } else if (addr < LNT_GLOBAL_BASE + 0x1000u) {
    unsigned n = 0;
    if (offset == (LNT_CTRL & kWindowMask)) {
      ctrl_ = data & kCtrlMask;
      taken = true;
    } else if (offset == (LNT_SCRATCH & kWindowMask)) {
      scratch_ = data;
      taken = true;
    } else if (offset == (LNT_IRQ_STATUS & kWindowMask)) {
      irq_clear(data, bench ? bench->cycle : 0);
      taken = true;
    } else if (offset == (LNT_IRQ_ENABLE & kWindowMask)) {
      irq_enable_ = data & kIrqMask;
      taken = true;
    } else if (counter_offset(offset, n)) {
      if (n == LNT_CNT_REG_REFUSED) reg_refused = 0;
      if (n == LNT_CNT_SAMPLE_GAP) sample_gaps = 0;
      taken = true;
    }
  } else if (addr >= LNT_SMP_BASE && addr < LNT_SMP_BASE + 0x1000u) {
    if (smp_config_register(addr)) {
      taken = smp.write(addr, data);
    } else if (addr == LNT_SMP_TMARK_LO) {
      tmark_lo = data;
      taken = true;
    } else if (addr == LNT_SMP_TMARK_HI) {
      tmark_hi = data & kTmarkHiMask;
      taken = true;
    } else if (addr == LNT_SMP_TMARK_CTRL) {
      // Refused only while BUSY, which the time mark steps of a test track
      taken = true;
    }
  } else if (addr >= LNT_CHCFG_BASE && addr < LNT_CHCFG_BASE + 0x1000u) {
    const uint32_t channel = offset / LNT_CH_STRIDE;
    const uint32_t reg = offset % LNT_CH_STRIDE;
    if (channel < LNT_NUM_CHANNELS) {
      Channel &c = channels_[channel];
      switch (reg) {
        case 0x00:
          taken = mode_legal(data);
          if (taken) c.mode = data & kModeMask;
          break;
        case 0x04:
          taken = spacing_legal(data);
          if (taken) c.spacing = data & kSpacingMask;
          break;
        case 0x08:
          c.codes = data & kCodesMask;
          taken = true;
          break;
        case 0x0C:
          c.profile = data & kProfileMask;
          taken = true;
          break;
        case 0x10:
          c.tag = data & LNT_CH_TAG_MASK;
          taken = true;
          break;
        default:
          break;
      }
    }
  }
  if (!taken) count_refused();
  return taken;
}

ReadKind RegModel::read(uint32_t addr, uint32_t &value) {
  value = 0;
  const uint32_t offset = addr & kWindowMask;
  const Cycle now = bench ? bench->cycle : 0;
  ReadKind kind = ReadKind::kError;
  if ((addr & 3u) != 0) {
    kind = ReadKind::kError;
  } else if (addr < LNT_GLOBAL_BASE + 0x1000u) {
    unsigned n = 0;
    kind = ReadKind::kValue;
    if (addr == LNT_ID) {
      value = LNT_ID_VALUE;
    } else if (addr == LNT_VERSION) {
      value = LNT_VERSION_VALUE;
    } else if (addr == LNT_CAPS) {
      value = kCapsValue;
    } else if (addr == LNT_CTRL) {
      value = ctrl_;
    } else if (addr == LNT_SCRATCH) {
      value = scratch_;
    } else if (addr == LNT_IRQ_ENABLE) {
      value = irq_enable_;
    } else if (addr == LNT_STATUS || addr == LNT_IRQ_STATUS || addr == LNT_IRQ_PENDING) {
      kind = ReadKind::kVolatile;
    } else if (counter_offset(offset, n)) {
      if (n == LNT_CNT_REG_REFUSED) {
        value = reg_refused;
      } else if (n == LNT_CNT_SAMPLE_GAP) {
        value = sample_gaps;
        if (!settled(LNT_CNT_SAMPLE_GAP, now)) kind = ReadKind::kVolatile;
      } else if (n == LNT_CNT_BLANKED) {
        kind = ReadKind::kVolatile;
      } else {
        value = 0;
      }
    } else {
      kind = ReadKind::kError;
    }
  } else if (addr >= LNT_SMP_BASE && addr < LNT_SMP_BASE + 0x1000u) {
    kind = ReadKind::kVolatile;
    if (smp_config_register(addr)) {
      smp.read(addr, value);
      kind = ReadKind::kValue;
    } else if (addr == LNT_SMP_TMARK_LO) {
      value = tmark_lo;
      kind = ReadKind::kValue;
    } else if (addr == LNT_SMP_TMARK_HI) {
      value = tmark_hi;
      kind = ReadKind::kValue;
    } else if (addr == LNT_SMP_HIST_SEQ || addr == LNT_SMP_DC_EST || addr == LNT_SMP_STATUS ||
               addr == LNT_SMP_INDEX_LO || addr == LNT_SMP_INDEX_HI ||
               addr == LNT_SMP_TMARK_CTRL || hist_bin_offset(offset)) {
      kind = ReadKind::kVolatile;
    } else {
      kind = ReadKind::kError;
    }
  } else if (addr >= LNT_CHCFG_BASE && addr < LNT_CHCFG_BASE + 0x1000u) {
    const uint32_t channel = offset / LNT_CH_STRIDE;
    const uint32_t reg = offset % LNT_CH_STRIDE;
    kind = ReadKind::kValue;
    if (channel >= LNT_NUM_CHANNELS || reg > 0x10) {
      kind = ReadKind::kError;
    } else {
      const Channel &c = channels_[channel];
      const uint32_t values[] = {c.mode, c.spacing, c.codes, c.profile, c.tag};
      value = values[reg / 4];
    }
  }
  if (kind == ReadKind::kError) count_refused();
  return kind;
}

}  // namespace lnt_tb
