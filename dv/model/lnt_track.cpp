// Correlator path: channel context, NCO update, correlators, integrate-and-dump
#include "lnt_track.h"

#include <cmath>

#include "lnt_regs.h"

namespace lnt {

namespace {

constexpr uint32_t kPhaseValid = 1u << 31;
constexpr uint32_t kNhOffsetMask = 0x1Fu;
constexpr uint32_t kSecOffsetMask = 0x7FFu;
constexpr uint32_t kNhCodeMask = 0xFFFFFu;
constexpr uint32_t kTickMask = 0x7FFFu;
constexpr uint32_t kEpochMask = 0x7FFFu;
constexpr uint32_t kStartHiMask = 0xFFFFu;
constexpr uint32_t kSlewCountMask = 0xFFFFu;
constexpr uint32_t kStepMask = 0x3u;
constexpr uint32_t kFieldsMask = 0x1Fu;
constexpr uint32_t kGenMask = 0xFFu;
constexpr uint64_t kHalfCycle = uint64_t(1) << 31;
constexpr unsigned kLongDelay = 4096;

// Window limits
constexpr uint32_t kChcfgEnd = LNT_CHCFG_BASE + 0x1000u;
constexpr uint32_t kCodeEnd = LNT_CODE_BASE + 0x1000u;
constexpr uint32_t kDumpEnd = LNT_DUMP_BASE + 0x1000u;
constexpr uint32_t kNcoEnd = LNT_NCO_BASE + LNT_NCO_STRIDE * kChannels;
constexpr uint32_t kCodeRamEnd = LNT_CODE_RAM_BASE + 4u * kCodeRamWords;
constexpr uint32_t kSecRamBase = LNT_SEC_RAM_BASE;
constexpr uint32_t kSecRamEnd = kSecRamBase + 4u * kSecRamWords;

int32_t wrap26(int64_t value) {
  const uint32_t bits = uint32_t(uint64_t(value)) & 0x3FFFFFFu;
  return (bits & 0x2000000u) ? int32_t(int64_t(bits) - 0x4000000) : int32_t(bits);
}

// Arithmetic shift right, rounding toward minus infinity on every host
int64_t shift_down(int64_t value, unsigned shift) {
  const int64_t step = int64_t(1) << shift;
  return value >= 0 ? value / step : -((-value + step - 1) / step);
}

bool divides(unsigned n, unsigned m) { return m % n == 0; }

int sign_of(int chip) { return chip ? -1 : 1; }

// Specified carrier table. The entries are chosen for the means of
// neighbouring pairs, which a parked carrier reads under the two-step dither.
constexpr std::array<int, kCarrierEntries> kCarrierCos = {3,  2,  3,  3,  3,  1,  1,  0,  0,  -1, -1,
                                                         -3, -3, -3, -2, -3, -3, -2, -3, -3, -3, -1,
                                                         -1, 0,  0,  1,  1,  3,  3,  3,  2,  3};
constexpr std::array<int, kCarrierEntries> kCarrierSin = {0,  1,  1,  3,  3,  3,  2,  3,  3,  2,  3,
                                                         3,  3,  1,  1,  0,  0,  -1, -1, -3, -3, -3,
                                                         -2, -3, -3, -2, -3, -3, -3, -1, -1, 0};

// Specified phase correction, in units of 2^19 by phase bits 29:24. It puts the
// dithered mean of a parked carrier on the phase at every 1/256 cycle.
constexpr std::array<int, kCorrectionCells> kCarrierCorrection = {
    -1, 0,  1,  3,  6,  8,  12, 13, 8,  1,  -5, -9,  -11, -11, -8, -2, -1, -5, -7, -9, -10, -9,
    -6, -3, 2,  6,  9,  10, 9,  8,  5,  1,  2,  8,   11,  11,  9,  5,  0,  -8, -13, -12, -8, -6,
    -3, -1, 0,  1,  -1, -5, -7, -9, -10, -9, -6, -3, 2,   6,   9,  10, 9,  8,  5,   1};

CarrierWipe make_specified_wipe() {
  CarrierWipe wipe;
  wipe.cos_values = kCarrierCos;
  wipe.sin_values = kCarrierSin;
  wipe.dither_shift = kDitherShift;
  wipe.correction = kCarrierCorrection;
  return wipe;
}

}  // namespace

bool mode_has_b1i_data(unsigned mode) {
  return mode == kModeB1iLegacy || mode == kModeB1iBpskLike || mode == kModeJoint;
}

bool mode_has_b1c(unsigned mode) { return mode >= kModeB1iBpskLike && mode <= kModeJoint; }

const CarrierWipe &Track::specified_wipe() {
  static const CarrierWipe wipe = make_specified_wipe();
  return wipe;
}

int Track::table_cos(unsigned k) { return specified_wipe().cos_values[k % kCarrierEntries]; }
int Track::table_sin(unsigned k) { return specified_wipe().sin_values[k % kCarrierEntries]; }

uint16_t Track::dither_step(uint16_t d) { return uint16_t((d >> 1) ^ ((d & 1) ? kDitherMask : 0)); }

uint16_t Track::prbs_step(uint16_t z) { return uint16_t((z >> 1) ^ ((z & 1) ? kPrbsMask : 0)); }

Track::Track() : code_ram_(kCodeRamWords, 0), sec_ram_(kSecRamWords, 0) { reset(); }

void Track::reset() {
  for (auto &ch : channels_) ch = Channel();
  code_entries_.fill(CodeRef());
  sec_entries_.fill(CodeRef());
  nh_code_ = kNhCodeReset;
  ctrl_ = 0;
  loop_f_tick_ = kLoopFTickReset;
  next_index_ = 0;
  stale_drops_ = 0;
  partial_sums_.clear();
  integrations_.clear();
  symbols_.clear();
  latches_.clear();
}

// Register access

Access Track::write(uint32_t address, uint32_t value) {
  if (address == LNT_CTRL) {
    set_track_enable(value & LNT_CTRL_TRACK_EN);
    ctrl_ = value & (LNT_CTRL_TRACK_EN | LNT_CTRL_ACQ_EN | LNT_CTRL_DMA_EN);
    return Access::kNotHeld;
  }
  if (address == LNT_LOOP_F_TICK) {
    loop_f_tick_ = value;
    return Access::kNotHeld;
  }

  const bool aligned = (address & 3u) == 0;
  if (address >= LNT_CHCFG_BASE && address < kChcfgEnd) {
    const unsigned channel = (address - LNT_CHCFG_BASE) / LNT_CH_STRIDE;
    if (!aligned || channel >= kChannels) return Access::kRefused;
    return write_chcfg(channel, address % LNT_CH_STRIDE, value);
  }
  if (address >= LNT_CODE_BASE && address < kCodeEnd) {
    return aligned ? write_code(address, value) : Access::kRefused;
  }
  if (address >= LNT_DUMP_BASE && address < kDumpEnd) {
    return aligned ? write_dump(address, value) : Access::kRefused;
  }
  if (address >= LNT_NCO_BASE && address < kNcoEnd) {
    if (!aligned) return Access::kRefused;
    return write_nco((address - LNT_NCO_BASE) / LNT_NCO_STRIDE, address % LNT_NCO_STRIDE, value);
  }
  if (address >= LNT_CODE_RAM_BASE && address < kCodeRamEnd) {
    if (!aligned) return Access::kRefused;
    code_ram_[(address - LNT_CODE_RAM_BASE) >> 2] = value;
    return Access::kOkay;
  }
  if (address >= kSecRamBase && address < kSecRamEnd) {
    if (!aligned) return Access::kRefused;
    sec_ram_[(address - kSecRamBase) >> 2] = value;
    return Access::kOkay;
  }
  return Access::kNotHeld;
}

Access Track::read(uint32_t address, uint32_t &value) {
  value = 0;
  const bool aligned = (address & 3u) == 0;
  if (address >= LNT_CHCFG_BASE && address < kChcfgEnd) {
    const unsigned channel = (address - LNT_CHCFG_BASE) / LNT_CH_STRIDE;
    if (!aligned || channel >= kChannels) return Access::kRefused;
    return read_chcfg(channel, address % LNT_CH_STRIDE, value);
  }
  if (address >= LNT_CODE_BASE && address < kCodeEnd) {
    return aligned ? read_code(address, value) : Access::kRefused;
  }
  if (address >= LNT_DUMP_BASE && address < kDumpEnd) {
    return aligned ? read_dump(address, value) : Access::kRefused;
  }
  if (address >= LNT_NCO_BASE && address < kNcoEnd) {
    if (!aligned) return Access::kRefused;
    return read_nco((address - LNT_NCO_BASE) / LNT_NCO_STRIDE, address % LNT_NCO_STRIDE, value);
  }
  if (address >= LNT_CODE_RAM_BASE && address < kCodeRamEnd) {
    if (!aligned) return Access::kRefused;
    value = code_ram_[(address - LNT_CODE_RAM_BASE) >> 2];
    return Access::kOkay;
  }
  if (address >= kSecRamBase && address < kSecRamEnd) {
    if (!aligned) return Access::kRefused;
    value = sec_ram_[(address - kSecRamBase) >> 2];
    return Access::kOkay;
  }
  return Access::kNotHeld;
}

Access Track::write_chcfg(unsigned channel, unsigned offset, uint32_t value) {
  ChannelConfig &config = channels_[channel].config;
  switch (offset) {
    case 0x00: {
      const unsigned mode = (value >> LNT_CH_MODE_MODE_SHIFT) & LNT_CH_MODE_MODE_MASK;
      const unsigned epochs = (value >> LNT_CH_MODE_EPOCHS_SHIFT) & LNT_CH_MODE_EPOCHS_MASK;
      if (mode > kModeJoint || epochs < 1 || epochs > kEpochsPerB1iBit) return Access::kRefused;
      if (mode_has_b1i_data(mode) && !divides(epochs, kEpochsPerB1iBit)) return Access::kRefused;
      config.mode = mode;
      config.epochs = epochs;
      config.dump_rec_en = value & LNT_CH_MODE_DUMP_REC_EN;
      config.sym_en = value & LNT_CH_MODE_SYM_EN;
      return Access::kOkay;
    }
    case 0x04: {
      const unsigned b1i = (value >> LNT_CH_SPACING_B1I_SHIFT) & LNT_CH_SPACING_B1I_MASK;
      const unsigned b1c = (value >> LNT_CH_SPACING_B1C_SHIFT) & LNT_CH_SPACING_B1C_MASK;
      if (b1i < 1 || b1i > 24 || b1c < 1 || b1c > 8) return Access::kRefused;
      config.spacing_b1i = b1i;
      config.spacing_b1c = b1c;
      return Access::kOkay;
    }
    case 0x08:
      config.code_b1i = (value >> LNT_CH_CODES_B1I_SHIFT) & LNT_CH_CODES_ENTRY_MASK;
      config.code_pilot = (value >> LNT_CH_CODES_PILOT_SHIFT) & LNT_CH_CODES_ENTRY_MASK;
      config.code_data = (value >> LNT_CH_CODES_DATA_SHIFT) & LNT_CH_CODES_ENTRY_MASK;
      config.code_sec = (value >> LNT_CH_CODES_SEC_SHIFT) & LNT_CH_CODES_ENTRY_MASK;
      return Access::kOkay;
    case 0x0C:
      config.profile = value & ((LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_PULLIN_SHIFT) |
                                (LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_LOCK_SHIFT) |
                                (LNT_CH_PROFILE_MASK << LNT_CH_PROFILE_COH_SHIFT));
      return Access::kOkay;
    case 0x10:
      config.tag = value & LNT_CH_TAG_MASK;
      return Access::kOkay;
    default:
      return Access::kRefused;
  }
}

Access Track::read_chcfg(unsigned channel, unsigned offset, uint32_t &value) const {
  const ChannelConfig &config = channels_[channel].config;
  switch (offset) {
    case 0x00:
      value = (config.mode << LNT_CH_MODE_MODE_SHIFT) | (config.epochs << LNT_CH_MODE_EPOCHS_SHIFT) |
              (config.dump_rec_en ? LNT_CH_MODE_DUMP_REC_EN : 0) | (config.sym_en ? LNT_CH_MODE_SYM_EN : 0);
      return Access::kOkay;
    case 0x04:
      value = (config.spacing_b1i << LNT_CH_SPACING_B1I_SHIFT) | (config.spacing_b1c << LNT_CH_SPACING_B1C_SHIFT);
      return Access::kOkay;
    case 0x08:
      value = (config.code_b1i << LNT_CH_CODES_B1I_SHIFT) | (config.code_pilot << LNT_CH_CODES_PILOT_SHIFT) |
              (config.code_data << LNT_CH_CODES_DATA_SHIFT) | (config.code_sec << LNT_CH_CODES_SEC_SHIFT);
      return Access::kOkay;
    case 0x0C:
      value = config.profile;
      return Access::kOkay;
    case 0x10:
      value = config.tag;
      return Access::kOkay;
    default:
      return Access::kRefused;
  }
}

Access Track::write_code(uint32_t address, uint32_t value) {
  const uint32_t offset = address - LNT_CODE_BASE;
  if (offset < 8u * kCodeEntries) {
    CodeRef &entry = code_entries_[offset >> 3];
    if (offset & 4u) {
      const uint32_t length = value & 0x3FFFu;
      if (length != 0 && length != kB1iChips && length != kB1cChips) return Access::kRefused;
      entry.length = length;
    } else {
      entry.base = value & 0xFFFFu;
    }
    return Access::kOkay;
  }
  if (offset >= 0x200u && offset < 0x200u + 8u * kSecEntries) {
    CodeRef &entry = sec_entries_[(offset - 0x200u) >> 3];
    if (offset & 4u) {
      const uint32_t length = value & 0x7FFu;
      if (length != 0 && length != kSecondaryChips) return Access::kRefused;
      entry.length = length;
    } else {
      entry.base = value & 0xFFFu;
    }
    return Access::kOkay;
  }
  return Access::kRefused;
}

Access Track::read_code(uint32_t address, uint32_t &value) const {
  const uint32_t offset = address - LNT_CODE_BASE;
  if (offset < 8u * kCodeEntries) {
    const CodeRef &entry = code_entries_[offset >> 3];
    value = (offset & 4u) ? entry.length : entry.base;
    return Access::kOkay;
  }
  if (offset >= 0x200u && offset < 0x200u + 8u * kSecEntries) {
    const CodeRef &entry = sec_entries_[(offset - 0x200u) >> 3];
    value = (offset & 4u) ? entry.length : entry.base;
    return Access::kOkay;
  }
  // CODE_STATUS follows the acquisition engine and the host port
  if (address == LNT_CODE_STATUS) return Access::kVolatile;
  return Access::kRefused;
}

Access Track::write_dump(uint32_t address, uint32_t value) {
  const uint32_t offset = address - LNT_DUMP_BASE;
  if (address == LNT_DUMP_NH_CODE) {
    nh_code_ = value & kNhCodeMask;
    return Access::kOkay;
  }
  if (offset >= 0x100u && offset < 0x100u + 4u * kChannels) {
    if ((value & kSecOffsetMask) >= 1800u) {
      return Access::kRefused;
    }
    channels_[(offset - 0x100u) >> 2].sec_phase_reg = value & (kPhaseValid | kSecOffsetMask);
    return Access::kOkay;
  }
  if (offset >= 0x200u && offset < 0x200u + 4u * kChannels) {
    if ((value & kNhOffsetMask) >= 20u) {
      return Access::kRefused;
    }
    channels_[(offset - 0x200u) >> 2].nh_phase_reg = value & (kPhaseValid | kNhOffsetMask);
    return Access::kOkay;
  }
  return Access::kRefused;
}

Access Track::read_dump(uint32_t address, uint32_t &value) const {
  const uint32_t offset = address - LNT_DUMP_BASE;
  if (address == LNT_DUMP_NH_CODE) {
    value = nh_code_;
    return Access::kOkay;
  }
  // The queue level depends on the drain timing
  if (address == LNT_DUMP_QUEUE_LEVEL) return Access::kVolatile;
  if (offset >= 0x100u && offset < 0x100u + 4u * kChannels) {
    value = channels_[(offset - 0x100u) >> 2].sec_phase_reg;
    return Access::kOkay;
  }
  if (offset >= 0x200u && offset < 0x200u + 4u * kChannels) {
    value = channels_[(offset - 0x200u) >> 2].nh_phase_reg;
    return Access::kOkay;
  }
  return Access::kRefused;
}

Access Track::write_nco(unsigned channel, unsigned offset, uint32_t value) {
  Channel &ch = channels_[channel];
  switch (offset) {
    case LNT_NCO_STG_B1C_PHASE:
      ch.staging.b1c_phase = value;
      return Access::kOkay;
    case LNT_NCO_STG_B1C_FREQ:
      ch.staging.b1c_freq = value;
      return Access::kOkay;
    case LNT_NCO_STG_B1I_PHASE:
      ch.staging.b1i_phase = value;
      return Access::kOkay;
    case LNT_NCO_STG_B1I_FREQ:
      ch.staging.b1i_freq = value;
      return Access::kOkay;
    case LNT_NCO_STG_CODE_FRAC:
      ch.staging.code_frac = value;
      return Access::kOkay;
    case LNT_NCO_STG_CODE_TICK:
      ch.staging.code_tick = value & kTickMask;
      return Access::kOkay;
    case LNT_NCO_STG_CODE_FREQ:
      ch.staging.code_freq = value;
      return Access::kOkay;
    case LNT_NCO_STG_EPOCH:
      ch.staging.epoch = value & kEpochMask;
      return Access::kOkay;
    case LNT_NCO_STG_START_LO:
      ch.staging.start = (ch.staging.start & ~uint64_t(0xFFFFFFFFu)) | value;
      return Access::kOkay;
    case LNT_NCO_STG_START_HI:
      ch.staging.start = (ch.staging.start & 0xFFFFFFFFu) | (uint64_t(value & kStartHiMask) << 32);
      return Access::kOkay;
    case LNT_NCO_START: {
      const bool go_bit = value & LNT_NCO_START_GO;
      const bool stop_bit = value & LNT_NCO_START_STOP;
      if (go_bit == stop_bit) return Access::kRefused;
      if (stop_bit) {
        stop_channel(ch);
        return Access::kOkay;
      }
      return start_request(channel) == StartResult::kRefused ? Access::kRefused : Access::kOkay;
    }
    case LNT_NCO_SHD_B1C_FREQ:
      ch.host_shadow.b1c_freq = value;
      return Access::kOkay;
    case LNT_NCO_SHD_B1I_FREQ:
      ch.host_shadow.b1i_freq = value;
      return Access::kOkay;
    case LNT_NCO_SHD_CODE_FREQ:
      ch.host_shadow.code_freq = value;
      return Access::kOkay;
    case LNT_NCO_SHD_SLEW_RATE: {
      const int64_t rate = int32_t(value);
      const int64_t magnitude = rate < 0 ? -rate : rate;
      if (magnitude > int64_t(loop_f_tick_ >> 1)) return Access::kRefused;
      ch.host_shadow.slew_rate = int32_t(value);
      return Access::kOkay;
    }
    case LNT_NCO_SHD_SLEW_COUNT:
      ch.host_shadow.slew_count = value & kSlewCountMask;
      return Access::kOkay;
    case LNT_NCO_SHD_STEP:
      ch.host_shadow.step = value & kStepMask;
      return Access::kOkay;
    case LNT_NCO_COMMIT: {
      const unsigned fields = value & kFieldsMask;
      if (fields == 0 || ch.run != kRunning) return Access::kRefused;
      shadow_commit(channel, fields, (value >> 8) & kGenMask, ch.host_shadow);
      return Access::kOkay;
    }
    default:
      // Status and live registers are read-only, the rest is unmapped
      return Access::kRefused;
  }
}

Access Track::read_nco(unsigned channel, unsigned offset, uint32_t &value) {
  Channel &ch = channels_[channel];
  const NcoContext &snap = ch.snapshot;
  switch (offset) {
    case LNT_NCO_STG_B1C_PHASE:
      value = ch.staging.b1c_phase;
      return Access::kOkay;
    case LNT_NCO_STG_B1C_FREQ:
      value = ch.staging.b1c_freq;
      return Access::kOkay;
    case LNT_NCO_STG_B1I_PHASE:
      value = ch.staging.b1i_phase;
      return Access::kOkay;
    case LNT_NCO_STG_B1I_FREQ:
      value = ch.staging.b1i_freq;
      return Access::kOkay;
    case LNT_NCO_STG_CODE_FRAC:
      value = ch.staging.code_frac;
      return Access::kOkay;
    case LNT_NCO_STG_CODE_TICK:
      value = ch.staging.code_tick;
      return Access::kOkay;
    case LNT_NCO_STG_CODE_FREQ:
      value = ch.staging.code_freq;
      return Access::kOkay;
    case LNT_NCO_STG_EPOCH:
      value = ch.staging.epoch;
      return Access::kOkay;
    case LNT_NCO_STG_START_LO:
      value = uint32_t(ch.staging.start);
      return Access::kOkay;
    case LNT_NCO_STG_START_HI:
      value = uint32_t(ch.staging.start >> 32);
      return Access::kOkay;
    case LNT_NCO_START:
    case LNT_NCO_COMMIT:
      return Access::kOkay;
    case LNT_NCO_STATUS:
      value = nco_status(channel);
      return Access::kOkay;
    case LNT_NCO_SHD_B1C_FREQ:
      value = ch.host_shadow.b1c_freq;
      return Access::kOkay;
    case LNT_NCO_SHD_B1I_FREQ:
      value = ch.host_shadow.b1i_freq;
      return Access::kOkay;
    case LNT_NCO_SHD_CODE_FREQ:
      value = ch.host_shadow.code_freq;
      return Access::kOkay;
    case LNT_NCO_SHD_SLEW_RATE:
      value = uint32_t(ch.host_shadow.slew_rate);
      return Access::kOkay;
    case LNT_NCO_SHD_SLEW_COUNT:
      value = ch.host_shadow.slew_count;
      return Access::kOkay;
    case LNT_NCO_SHD_STEP:
      value = ch.host_shadow.step;
      return Access::kOkay;
    case LNT_NCO_B1C_PHASE:
      ch.snapshot = ch.context;
      value = uint32_t(ch.snapshot.b1c_phase);
      return Access::kVolatile;
    case LNT_NCO_B1C_CYCLES:
      value = uint32_t(snap.b1c_phase >> 32);
      return Access::kVolatile;
    case LNT_NCO_B1C_FREQ:
      value = snap.b1c_freq;
      return Access::kVolatile;
    case LNT_NCO_B1I_PHASE:
      value = uint32_t(snap.b1i_phase);
      return Access::kVolatile;
    case LNT_NCO_B1I_CYCLES:
      value = uint32_t(snap.b1i_phase >> 32);
      return Access::kVolatile;
    case LNT_NCO_B1I_FREQ:
      value = snap.b1i_freq;
      return Access::kVolatile;
    case LNT_NCO_CODE_FRAC:
      value = snap.frac;
      return Access::kVolatile;
    case LNT_NCO_CODE_TICK:
      value = snap.tick;
      return Access::kVolatile;
    case LNT_NCO_CODE_FREQ:
      value = snap.code_freq;
      return Access::kVolatile;
    case LNT_NCO_EPOCH:
      value = snap.epoch;
      return Access::kVolatile;
    default:
      return Access::kRefused;
  }
}

uint32_t Track::nco_status(unsigned channel) const {
  const Channel &ch = channels_[channel];
  return uint32_t(ch.run) | (ch.start_late ? 1u << 2 : 0) | (ch.context.slew_count != 0 ? 1u << 3 : 0) |
         (ch.pending_fields << 4) | (ch.gen << 16);
}

// Shortcuts

void Track::load_code(unsigned entry, unsigned base_word, const Chips &chips) {
  const std::vector<uint32_t> words = pack_chips(chips);
  for (size_t w = 0; w < words.size(); ++w) code_ram_[(base_word + w) % kCodeRamWords] = words[w];
  code_entries_[entry].base = base_word & 0xFFFFu;
  code_entries_[entry].length = uint32_t(chips.size());
}

void Track::load_secondary(unsigned entry, unsigned base_word, const Chips &chips) {
  const std::vector<uint32_t> words = pack_chips(chips);
  for (size_t w = 0; w < words.size(); ++w) sec_ram_[(base_word + w) % kSecRamWords] = words[w];
  sec_entries_[entry].base = base_word & 0xFFFu;
  sec_entries_[entry].length = uint32_t(chips.size());
}

bool Track::set_config(unsigned channel, const ChannelConfig &config) {
  const uint32_t mode = (config.mode << LNT_CH_MODE_MODE_SHIFT) | (config.epochs << LNT_CH_MODE_EPOCHS_SHIFT) |
                        (config.dump_rec_en ? LNT_CH_MODE_DUMP_REC_EN : 0) | (config.sym_en ? LNT_CH_MODE_SYM_EN : 0);
  const uint32_t spacing =
      (config.spacing_b1i << LNT_CH_SPACING_B1I_SHIFT) | (config.spacing_b1c << LNT_CH_SPACING_B1C_SHIFT);
  const uint32_t codes = (config.code_b1i << LNT_CH_CODES_B1I_SHIFT) | (config.code_pilot << LNT_CH_CODES_PILOT_SHIFT) |
                         (config.code_data << LNT_CH_CODES_DATA_SHIFT) | (config.code_sec << LNT_CH_CODES_SEC_SHIFT);
  bool ok = write(LNT_CH_MODE(channel), mode) == Access::kOkay;
  ok = write(LNT_CH_SPACING(channel), spacing) == Access::kOkay && ok;
  ok = write(LNT_CH_CODES(channel), codes) == Access::kOkay && ok;
  ok = write(LNT_CH_PROFILE(channel), config.profile) == Access::kOkay && ok;
  ok = write(LNT_CH_TAG(channel), config.tag) == Access::kOkay && ok;
  return ok;
}

void Track::stage(unsigned channel, const Staging &staging) {
  Channel &ch = channels_[channel];
  ch.staging = staging;
  ch.staging.code_tick &= kTickMask;
  ch.staging.epoch &= kEpochMask;
  ch.staging.start &= (uint64_t(1) << 48) - 1;
}

StartResult Track::go(unsigned channel) { return start_request(channel); }

void Track::stop(unsigned channel) { stop_channel(channels_[channel]); }

bool Track::commit(unsigned channel, unsigned fields, unsigned gen, const ShadowValues &values) {
  const uint32_t block = LNT_NCO_BASE + LNT_NCO_STRIDE * channel;
  bool ok = true;
  if (fields & kFieldB1cFreq) ok = write(block + LNT_NCO_SHD_B1C_FREQ, values.b1c_freq) == Access::kOkay && ok;
  if (fields & kFieldB1iFreq) ok = write(block + LNT_NCO_SHD_B1I_FREQ, values.b1i_freq) == Access::kOkay && ok;
  if (fields & kFieldCodeFreq) ok = write(block + LNT_NCO_SHD_CODE_FREQ, values.code_freq) == Access::kOkay && ok;
  if (fields & kFieldSlew) {
    ok = write(block + LNT_NCO_SHD_SLEW_RATE, uint32_t(values.slew_rate)) == Access::kOkay && ok;
    ok = write(block + LNT_NCO_SHD_SLEW_COUNT, values.slew_count) == Access::kOkay && ok;
  }
  if (fields & kFieldStep) ok = write(block + LNT_NCO_SHD_STEP, values.step) == Access::kOkay && ok;
  if (!ok) return false;
  return write(block + LNT_NCO_COMMIT, (fields & kFieldsMask) | ((gen & kGenMask) << 8)) == Access::kOkay;
}

void Track::set_nh_phase(unsigned channel, bool valid, unsigned offset) {
  write(LNT_DUMP_NH_PHASE(channel), (valid ? kPhaseValid : 0) | offset);
}

void Track::set_sec_phase(unsigned channel, bool valid, unsigned offset) {
  write(LNT_DUMP_SEC_PHASE(channel), (valid ? kPhaseValid : 0) | offset);
}

void Track::set_track_enable(bool enable) {
  if (enable) {
    ctrl_ |= LNT_CTRL_TRACK_EN;
    return;
  }
  ctrl_ &= ~uint32_t(LNT_CTRL_TRACK_EN);
  for (auto &ch : channels_) stop_channel(ch);
}

void Track::set_sequencer(unsigned channel, bool single_epoch, bool pilot_confirmed) {
  channels_[channel].single_epoch = single_epoch;
  channels_[channel].pilot_confirmed = pilot_confirmed;
}

void Track::loop_commit(unsigned channel, unsigned gen, unsigned fields, const ShadowValues &values) {
  if (channels_[channel].run != kRunning) return;
  shadow_commit(channel, fields & kFieldsMask, gen & kGenMask, values);
}

// Start, stop and commit

StartResult Track::start_request(unsigned channel) {
  Channel &ch = channels_[channel];
  const ChannelConfig &config = ch.config;
  const Staging &staging = ch.staging;
  const unsigned mode = config.mode;
  if (!(ctrl_ & LNT_CTRL_TRACK_EN) || mode == kModeOff || ch.run == kStarting) return StartResult::kRefused;

  const unsigned length = mode == kModeB1iLegacy ? kB1iChips : kB1cTicks;
  if (staging.code_tick >= length || staging.epoch >= kEpochsPerFrame) return StartResult::kRefused;
  if (mode_has_b1c(mode) && staging.epoch % 10 != staging.code_tick / kTicksPerEpoch) return StartResult::kRefused;

  const CodeRef &b1i = code_entries_[config.code_b1i];
  const CodeRef &pilot = code_entries_[config.code_pilot];
  const CodeRef &data = code_entries_[config.code_data];
  if (mode_has_b1i_data(mode) && b1i.length != kB1iChips) return StartResult::kRefused;
  if (mode_has_b1c(mode) && pilot.length != kB1cChips) return StartResult::kRefused;
  if (mode == kModeB1cDataPilot && data.length != kB1cChips) return StartResult::kRefused;

  // The old run stops here, and nothing it had in progress is handed on
  ch.gen = (ch.gen + 1) & kGenMask;
  ch.pending_fields = 0;
  ch.run = kStarting;
  ch.start_late = false;

  ch.start_copy = staging;
  ch.run_config = config;
  ch.b1i = b1i;
  ch.pilot = pilot;
  ch.data = data;
  ch.sec = sec_entries_[config.code_sec];
  ch.length = length;
  ch.b1i_active = b1i.length == kB1iChips;
  ch.pilot_active = pilot.length == kB1cChips && length == kB1cTicks;
  ch.data_active = data.length == kB1cChips && length == kB1cTicks;

  if (staging.start < next_index_) {
    ch.run = kStopped;
    ch.start_late = true;
    return StartResult::kLate;
  }
  ch.start_guaranteed = staging.start >= next_index_ + kLongDelay;
  return ch.start_guaranteed ? StartResult::kScheduled : StartResult::kUncertain;
}

void Track::resolve_start_late(unsigned channel) {
  Channel &ch = channels_[channel];
  if (ch.run != kStarting) return;
  ch.run = kStopped;
  ch.start_late = true;
}

void Track::stop_channel(Channel &ch) {
  if (ch.run == kStopped) return;
  ch.run = kStopped;
  ch.gen = (ch.gen + 1) & kGenMask;
  ch.pending_fields = 0;
}

bool Track::shadow_commit(unsigned channel, unsigned fields, unsigned gen, const ShadowValues &values) {
  Channel &ch = channels_[channel];
  if (gen != ch.gen) {
    ++stale_drops_;
    return false;
  }
  if (fields & kFieldB1cFreq) ch.pending.b1c_freq = values.b1c_freq;
  if (fields & kFieldB1iFreq) ch.pending.b1i_freq = values.b1i_freq;
  if (fields & kFieldCodeFreq) ch.pending.code_freq = values.code_freq;
  if (fields & kFieldSlew) {
    ch.pending.slew_rate = values.slew_rate;
    ch.pending.slew_count = values.slew_count & kSlewCountMask;
  }
  if (fields & kFieldStep) ch.pending.step = values.step & kStepMask;
  ch.pending_fields |= fields;
  return true;
}

Wipe Track::wipe_from_registers(const Channel &ch) const {
  Wipe wipe;
  wipe.nh_valid = ch.nh_phase_reg & kPhaseValid;
  wipe.nh_offset = ch.nh_phase_reg & kNhOffsetMask;
  wipe.sec_valid = ch.sec_phase_reg & kPhaseValid;
  wipe.sec_offset = ch.sec_phase_reg & kSecOffsetMask;
  return wipe;
}

void Track::begin_run(unsigned channel) {
  Channel &ch = channels_[channel];
  const Staging &staging = ch.start_copy;
  NcoContext &x = ch.context;
  x = NcoContext();
  x.b1c_phase = staging.b1c_phase;
  x.b1c_freq = staging.b1c_freq;
  x.b1i_phase = staging.b1i_phase;
  x.b1i_freq = staging.b1i_freq;
  x.tick = staging.code_tick;
  x.frac = staging.code_frac;
  x.code_freq = staging.code_freq;
  x.epoch = staging.epoch;
  x.dither = uint16_t(kDitherSeed ^ (channel << 8));
  x.prbs = uint16_t(kPrbsSeed ^ channel);

  ch.run = kRunning;
  ch.load = true;
  ch.first_psum = true;
  // N_cur starts at 1, so the first epoch boundary after the start ends the
  // first integration.
  ch.n_cur = 1;
  ch.epochs_done = 0;
  ch.wipe = wipe_from_registers(ch);
  ch.pull_in = ch.single_epoch;
  ch.applied_step_b1c = false;
  ch.applied_step_b1i = false;
  ch.applied_slew_count = 0;
  ch.applied_slew_rate = 0;
  ch.first_integration = true;
  ch.sum_re.fill(0);
  ch.sum_im.fill(0);
  ch.fll_cross = 0;
  ch.fll_dot = 0;
  ch.have_h1 = false;
  ch.b1i_symbol = SymbolSum();
  ch.b1c_symbol = SymbolSum();
}

// Samples

void Track::step(const SmpOut &sample) {
  for (unsigned c = 0; c < kChannels; ++c) process(c, sample);
  next_index_ = sample.index + 1;
}

int Track::code_chip(const CodeRef &code, uint32_t chip) const {
  const uint32_t word = code_ram_[(code.base + (chip >> 5)) % kCodeRamWords];
  return int((word >> (chip & 31)) & 1);
}

int Track::sec_chip(const CodeRef &code, uint32_t chip) const {
  const uint32_t word = sec_ram_[(code.base + (chip >> 5)) % kSecRamWords];
  return int((word >> (chip & 31)) & 1);
}

void Track::process(unsigned channel, const SmpOut &sample) {
  Channel &ch = channels_[channel];
  if (ch.run == kStarting) {
    if (sample.index == ch.start_copy.start) {
      begin_run(channel);
    } else if (sample.index > ch.start_copy.start) {
      ch.run = kStopped;
      ch.start_late = true;
    }
  }
  if (ch.run != kRunning) return;

  NcoContext &x = ch.context;
  const uint32_t length = ch.length;

  // Code positions
  const uint32_t delta_i = uint32_t(ch.run_config.spacing_b1i) << 27;
  const uint32_t delta_c = uint32_t(ch.run_config.spacing_b1c) << 28;
  const uint32_t frac_p = x.frac;
  const uint32_t tick_p = x.tick;
  const auto early_tick = [&](uint32_t delta) {
    const uint32_t carry = uint32_t(frac_p + delta) < frac_p ? 1u : 0u;
    return (tick_p + carry) % length;
  };
  const auto late_tick = [&](uint32_t delta) {
    const uint32_t borrow = frac_p < delta ? 1u : 0u;
    return (tick_p + length - borrow) % length;
  };
  const uint32_t b1i_tick_e = early_tick(delta_i);
  const uint32_t b1i_tick_l = late_tick(delta_i);
  const uint32_t pilot_tick_e = early_tick(delta_c);
  const uint32_t pilot_tick_l = late_tick(delta_c);

  // Replicas
  std::array<int, kCorrelators> replica{};
  const auto b11 = [](uint32_t tick) { return (tick & 1) ? -1 : 1; };
  if (ch.b1i_active) {
    replica[kB1iE] = sign_of(code_chip(ch.b1i, b1i_tick_e % kB1iChips));
    replica[kB1iP] = sign_of(code_chip(ch.b1i, tick_p % kB1iChips));
    replica[kB1iL] = sign_of(code_chip(ch.b1i, b1i_tick_l % kB1iChips));
  }
  if (ch.pilot_active) {
    replica[kPilotP] = sign_of(code_chip(ch.pilot, tick_p >> 1)) * b11(tick_p);
    replica[kPilotE] = sign_of(code_chip(ch.pilot, pilot_tick_e >> 1)) * b11(pilot_tick_e);
    replica[kPilotL] = sign_of(code_chip(ch.pilot, pilot_tick_l >> 1)) * b11(pilot_tick_l);
    const bool boc6_odd = ((uint64_t(frac_p) * 6) >> 32) & 1;
    replica[kBoc6P] = sign_of(code_chip(ch.pilot, tick_p >> 1)) * (boc6_odd ? -1 : 1);
  }
  if (ch.data_active) replica[kDataP] = sign_of(code_chip(ch.data, tick_p >> 1)) * b11(tick_p);
  replica[kNoise] = (ch.b1i_active ? replica[kB1iP] : 1) * ((x.prbs & 1) ? -1 : 1);

  // Carrier wipe-off
  const unsigned k_c = carrier_wipe_.index(uint32_t(x.b1c_phase), x.dither);
  const unsigned k_i = carrier_wipe_.index(uint32_t(x.b1i_phase), x.dither);
  const int xi = sample.i;
  const int xq = sample.q;
  const int cos_c = carrier_wipe_.cos_values[k_c];
  const int sin_c = carrier_wipe_.sin_values[k_c];
  const int cos_i = carrier_wipe_.cos_values[k_i];
  const int sin_i = carrier_wipe_.sin_values[k_i];
  const int c_re = xi * cos_c + xq * sin_c;
  const int c_im = xq * cos_c - xi * sin_c;
  const int i_re = xi * cos_i + xq * sin_i;
  const int i_im = xq * cos_i - xi * sin_i;

  // Accumulators
  for (unsigned k = 0; k < kCorrelators; ++k) {
    const bool on_b1i = k <= kB1iL || k == kNoise;
    const int re = (on_b1i ? i_re : c_re) * replica[k];
    const int im = (on_b1i ? i_im : c_im) * replica[k];
    ch.acc_re[k] = ch.load ? re : wrap26(int64_t(ch.acc_re[k]) + re);
    ch.acc_im[k] = ch.load ? im : wrap26(int64_t(ch.acc_im[k]) + im);
  }
  ch.load = false;

  // NCO update
  const uint32_t word = x.code_freq + (x.slew_count > 0 ? uint32_t(x.slew_rate) : 0u);
  const uint64_t sum = uint64_t(x.frac) + word;
  const bool carry = (sum >> 32) != 0;
  x.frac = uint32_t(sum);
  x.tick = (x.tick + (carry ? 1u : 0u)) % length;
  x.slew_count = x.slew_count > 0 ? x.slew_count - 1 : 0;
  x.b1c_phase += uint64_t(int64_t(int32_t(x.b1c_freq)));
  x.b1i_phase += uint64_t(int64_t(int32_t(x.b1i_freq)));
  x.dither = dither_step(x.dither);
  if (carry) x.prbs = prbs_step(x.prbs);

  const bool half_end = carry && x.tick % kHalfEpochTicks == 0;
  const bool epoch_end = carry && x.tick % kTicksPerEpoch == 0;
  const unsigned epoch_before = x.epoch;
  if (epoch_end) x.epoch = (x.epoch + 1) % kEpochsPerFrame;
  if (half_end) close_half(channel, epoch_end, epoch_before, sample.index);

  if (sample.epoch) {
    Latch latch;
    latch.channel = channel;
    latch.gen = ch.gen;
    latch.sample = sample.index;
    latch.context = x;
    latches_.push_back(latch);
  }
}

unsigned Track::effective_length(const Channel &ch) const {
  const unsigned mode = ch.run_config.mode;
  for (unsigned n = ch.config.epochs; n > 1; --n) {
    bool allowed = true;
    if (mode_has_b1i_data(mode)) allowed = allowed && (ch.wipe.nh_valid ? divides(n, kEpochsPerB1iBit) : false);
    if (mode_has_b1c(mode)) allowed = allowed && (ch.pilot_confirmed || divides(n, kEpochsPerB1cSymbol));
    if (ch.single_epoch) allowed = false;
    if (allowed) return n;
  }
  return 1;
}

void Track::close_half(unsigned channel, bool epoch_end, unsigned epoch_before, uint64_t sample) {
  Channel &ch = channels_[channel];
  PartialSum psum;
  psum.channel = channel;
  psum.gen = ch.gen;
  psum.epoch = epoch_before;
  psum.half = epoch_end;
  psum.first = ch.first_psum;
  psum.wipe = ch.wipe;
  psum.re = ch.acc_re;
  psum.im = ch.acc_im;
  psum.sample = sample;

  if (epoch_end) {
    ++ch.epochs_done;
    const unsigned mode = ch.run_config.mode;
    bool grid = false;
    unsigned offset = 0;
    if (mode_has_b1i_data(mode)) {
      grid = ch.wipe.nh_valid;
      offset = ch.wipe.nh_offset;
    } else if (mode == kModeB1cPilot || mode == kModeB1cDataPilot) {
      grid = divides(ch.n_cur, kEpochsPerB1cSymbol);
    }
    const bool on_grid = grid && (ch.context.epoch + offset) % ch.n_cur == 0;
    psum.last = ch.epochs_done == ch.n_cur || on_grid;
  }

  ch.first_psum = false;
  ch.load = true;
  if (record_partial_sums_) partial_sums_.push_back(psum);
  integrate(channel, psum);
  if (psum.last) dump(ch);
}

// The dump sample has run on the old words. The new words and slew drive the
// next sample, and the step lands on the phase written back for it.
void Track::dump(Channel &ch) {
  NcoContext &x = ch.context;
  const unsigned fields = ch.pending_fields;
  ch.applied_step_b1c = false;
  ch.applied_step_b1i = false;
  ch.applied_slew_count = 0;
  ch.applied_slew_rate = 0;
  if (fields & kFieldB1cFreq) x.b1c_freq = ch.pending.b1c_freq;
  if (fields & kFieldB1iFreq) x.b1i_freq = ch.pending.b1i_freq;
  if (fields & kFieldCodeFreq) x.code_freq = ch.pending.code_freq;
  if (fields & kFieldSlew) {
    x.slew_rate = ch.pending.slew_rate;
    x.slew_count = ch.pending.slew_count;
    ch.applied_slew_rate = ch.pending.slew_rate;
    ch.applied_slew_count = ch.pending.slew_count;
  }
  if (fields & kFieldStep) {
    if (ch.pending.step & LNT_NCO_STEP_B1C_HALF) {
      x.b1c_phase += kHalfCycle;
      ch.applied_step_b1c = true;
    }
    if (ch.pending.step & LNT_NCO_STEP_B1I_HALF) {
      x.b1i_phase += kHalfCycle;
      ch.applied_step_b1i = true;
    }
  }
  ch.pending_fields = 0;

  ch.wipe = wipe_from_registers(ch);
  ch.pull_in = ch.single_epoch;
  ch.n_cur = effective_length(ch);
  ch.epochs_done = 0;
}

// Integrate-and-dump

void Track::integrate(unsigned channel, const PartialSum &psum) {
  Channel &ch = channels_[channel];
  const unsigned mode = ch.run_config.mode;

  // Secondary wipe-off
  CorrelatorSums re = psum.re;
  CorrelatorSums im = psum.im;
  if (mode_has_b1i_data(mode) && psum.wipe.nh_valid) {
    const unsigned chip = (psum.epoch + psum.wipe.nh_offset) % kNhChips;
    if ((nh_code_ >> chip) & 1) {
      for (unsigned k : {kB1iE, kB1iP, kB1iL}) {
        re[k] = -re[k];
        im[k] = -im[k];
      }
    }
  }
  // A secondary entry of another length cannot carry a phase, so it wipes nothing
  if (mode_has_b1c(mode) && psum.wipe.sec_valid && ch.sec.length == kSecondaryChips) {
    const unsigned chip = (psum.epoch / kEpochsPerB1cSymbol + psum.wipe.sec_offset) % kSecondaryChips;
    if (sec_chip(ch.sec, chip)) {
      for (unsigned k : {kPilotP, kPilotE, kPilotL, kBoc6P}) {
        re[k] = -re[k];
        im[k] = -im[k];
      }
    }
  }
  for (unsigned k = 0; k < kCorrelators; ++k) {
    ch.sum_re[k] += uint32_t(re[k]);
    ch.sum_im[k] += uint32_t(im[k]);
  }

  // FLL half-sums over early, prompt and late, before wipe-off. The prompt is
  // chosen once per epoch, with its first half.
  const bool b1i_level = mode == kModeB1iLegacy || ((mode == kModeB1iBpskLike || mode == kModeJoint) && ch.pull_in);
  const bool b1i_prompt = (psum.half && ch.have_h1) ? ch.h1_b1i : b1i_level;
  std::array<int64_t, 3> h_re;
  std::array<int64_t, 3> h_im;
  if (b1i_prompt) {
    h_re = {psum.re[kB1iE], psum.re[kB1iP], psum.re[kB1iL]};
    h_im = {psum.im[kB1iE], psum.im[kB1iP], psum.im[kB1iL]};
  } else {
    h_re = {psum.re[kPilotE], int64_t(psum.re[kPilotP]) - shift_down(3 * int64_t(psum.im[kBoc6P]), 3),
            psum.re[kPilotL]};
    h_im = {psum.im[kPilotE], int64_t(psum.im[kPilotP]) + shift_down(3 * int64_t(psum.re[kBoc6P]), 3),
            psum.im[kPilotL]};
  }
  if (!psum.half) {
    ch.h1_re = h_re;
    ch.h1_im = h_im;
    ch.h1_b1i = b1i_prompt;
    ch.have_h1 = true;
  } else {
    if (ch.have_h1) {
      for (unsigned x = 0; x < 3; ++x) {
        ch.fll_cross += h_im[x] * ch.h1_re[x] - h_re[x] * ch.h1_im[x];
        ch.fll_dot += h_re[x] * ch.h1_re[x] + h_im[x] * ch.h1_im[x];
      }
    }
    ch.have_h1 = false;
  }

  add_symbols(channel, psum, re, im);

  if (!psum.last) return;
  Integration intg;
  intg.channel = channel;
  intg.gen = ch.gen;
  intg.epoch = ch.context.epoch;
  intg.epochs = ch.epochs_done;
  intg.mode = mode;
  intg.first = ch.first_integration;
  intg.step_b1c = ch.applied_step_b1c;
  intg.step_b1i = ch.applied_step_b1i;
  intg.slew_count = ch.applied_slew_count;
  intg.slew_rate = ch.applied_slew_rate;
  intg.b1c_freq = ch.context.b1c_freq;
  intg.b1i_freq = ch.context.b1i_freq;
  intg.code_freq = ch.context.code_freq;
  for (unsigned k = 0; k < kCorrelators; ++k) {
    intg.re[k] = int32_t(ch.sum_re[k]);
    intg.im[k] = int32_t(ch.sum_im[k]);
  }
  intg.fll_cross = ch.fll_cross;
  intg.fll_dot = ch.fll_dot;
  intg.dump_rec_en = ch.config.dump_rec_en;
  intg.sample = psum.sample;
  integrations_.push_back(intg);

  ch.sum_re.fill(0);
  ch.sum_im.fill(0);
  ch.fll_cross = 0;
  ch.fll_dot = 0;
  ch.have_h1 = false;
  ch.first_integration = false;
}

// A symbol begins only at a half-epoch boundary crossed while running, so the
// partial sum that holds the start sample never opens one.
void Track::add_symbols(unsigned channel, const PartialSum &psum, const CorrelatorSums &wiped_re,
                        const CorrelatorSums &wiped_im) {
  Channel &ch = channels_[channel];
  const unsigned mode = ch.run_config.mode;
  const auto emit = [&](unsigned kind, const SymbolSum &sum) {
    Symbol symbol;
    symbol.channel = channel;
    symbol.gen = ch.gen;
    symbol.epoch = (psum.epoch + 1) % kEpochsPerFrame;
    symbol.kind = kind;
    symbol.tag = ch.config.tag;
    symbol.re = int32_t(sum.re);
    symbol.im = int32_t(sum.im);
    symbol.sym_en = ch.config.sym_en;
    symbol.sample = psum.sample;
    symbols_.push_back(symbol);
  };

  if (mode_has_b1i_data(mode)) {
    SymbolSum &sum = ch.b1i_symbol;
    if (!psum.wipe.nh_valid) {
      sum.active = false;
    } else {
      const unsigned index = (psum.epoch + psum.wipe.nh_offset) % kNhChips;
      if (index == 0 && !psum.half && !psum.first) {
        sum = SymbolSum();
        sum.active = true;
        sum.offset = psum.wipe.nh_offset;
      } else if (sum.active && sum.offset != psum.wipe.nh_offset) {
        sum.active = false;
      }
      if (sum.active) {
        sum.re += uint32_t(wiped_re[kB1iP]);
        sum.im += uint32_t(wiped_im[kB1iP]);
        if (index == kNhChips - 1 && psum.half) {
          emit(0, sum);
          sum.active = false;
        }
      }
    }
  }

  if (mode == kModeB1cDataPilot) {
    SymbolSum &sum = ch.b1c_symbol;
    const unsigned index = psum.epoch % kEpochsPerB1cSymbol;
    if (index == 0 && !psum.half && !psum.first) {
      sum = SymbolSum();
      sum.active = true;
    }
    if (sum.active) {
      sum.re += uint32_t(wiped_re[kDataP]);
      sum.im += uint32_t(wiped_im[kDataP]);
      if (index == kEpochsPerB1cSymbol - 1 && psum.half) {
        emit(1, sum);
        sum.active = false;
      }
    }
  }
}

}  // namespace lnt
