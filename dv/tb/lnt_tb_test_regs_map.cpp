// Register map of the unit windows that the axil test leaves out, swept from a typed table
#include <algorithm>
#include <cinttypes>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "lnt_tb_steps.h"

namespace lnt_tb {

namespace {

enum class Access { kReadWrite, kReadOnly, kWriteOneClear, kWriteOnly, kClearOnWrite, kMemory };

// One register as the specification lists it. Addresses, reset values and
// fields are typed from the register tables, not taken from the header.
struct RegSpec {
  std::string name;
  uint32_t addr = 0;
  uint32_t header_addr = 0;  // the same register in include/lnt_regs.h
  Access access = Access::kReadWrite;
  bool volatile_reset = false;
  uint32_t reset = 0;
  uint32_t mask = 0;  // bits that keep a written value
  std::function<bool(uint32_t)> legal;
  std::vector<uint32_t> values;  // values worth a try besides the common patterns
  bool full_sweep = true;
};

struct Window {
  const char *name;
  uint32_t base;
  uint32_t size;
};

const Window kWindows[] = {
    {"code memory", 0x03000u, 0x1000u},  {"integrate and dump", 0x04000u, 0x1000u},
    {"discriminator", 0x05000u, 0x1000u}, {"loop filter", 0x06000u, 0x1000u},
    {"sequencer", 0x07000u, 0x1000u},     {"measurement", 0x08000u, 0x1000u},
    {"acquisition", 0x09000u, 0x1000u},   {"DMA", 0x0A000u, 0x1000u},
    {"NCO", 0x10000u, 0x1800u},
};

constexpr uint32_t kAll = 0xFFFFFFFFu;
constexpr unsigned kChannels = 24;
constexpr unsigned kEntries = 64;
constexpr unsigned kProfiles = 8;

// Largest DOPP_STEP of a coherent block of COH + 1 ms (Search grid)
constexpr uint32_t kDoppStepLimit[4] = {53687u, 26843u, 17895u, 13421u};
constexpr uint32_t kTickRateReset = 0x0D182A99u;

uint32_t field(uint32_t value, unsigned shift, uint32_t mask) { return (value >> shift) & mask; }

std::function<bool(uint32_t)> field_range(unsigned shift, uint32_t mask, uint32_t low,
                                          uint32_t high) {
  return [=](uint32_t value) {
    const uint32_t f = field(value, shift, mask);
    return f >= low && f <= high;
  };
}

std::function<bool(uint32_t)> field_one_of(unsigned shift, uint32_t mask,
                                           std::vector<uint32_t> allowed) {
  return [=](uint32_t value) {
    const uint32_t f = field(value, shift, mask);
    return std::find(allowed.begin(), allowed.end(), f) != allowed.end();
  };
}

RegSpec rw(const std::string &name, uint32_t addr, uint32_t header_addr, uint32_t reset,
           uint32_t mask, std::function<bool(uint32_t)> legal = nullptr,
           std::vector<uint32_t> values = {}) {
  RegSpec spec;
  spec.name = name;
  spec.addr = addr;
  spec.header_addr = header_addr;
  spec.access = Access::kReadWrite;
  spec.reset = reset;
  spec.mask = mask;
  spec.legal = std::move(legal);
  spec.values = std::move(values);
  return spec;
}

RegSpec ro(const std::string &name, uint32_t addr, uint32_t header_addr, uint32_t reset,
           bool volatile_reset = false) {
  RegSpec spec;
  spec.name = name;
  spec.addr = addr;
  spec.header_addr = header_addr;
  spec.access = Access::kReadOnly;
  spec.reset = reset;
  spec.volatile_reset = volatile_reset;
  return spec;
}

RegSpec special(const std::string &name, uint32_t addr, uint32_t header_addr, Access access,
                uint32_t mask = 0) {
  RegSpec spec;
  spec.name = name;
  spec.addr = addr;
  spec.header_addr = header_addr;
  spec.access = access;
  spec.mask = mask;
  spec.volatile_reset = access == Access::kMemory;
  return spec;
}

std::string indexed(const char *name, unsigned n) { return std::string(name) + "(" + std::to_string(n) + ")"; }

// Indices that get every pattern; the others get their reset value and one write
bool sweep_fully(unsigned n, unsigned count, unsigned extra) {
  return n == 0 || n == count - 1 || n == extra;
}

std::vector<RegSpec> code_registers(lnt::Rng &rng) {
  std::vector<RegSpec> table;
  const unsigned extra = unsigned(rng.below(kEntries));
  for (unsigned e = 0; e < kEntries; ++e) {
    const bool full = sweep_fully(e, kEntries, extra);
    table.push_back(rw(indexed("CODE_ENTRY_BASE", e), 0x03000u + 8 * e, LNT_CODE_ENTRY_BASE(e), 0,
                       0x0000FFFFu));
    table.push_back(rw(indexed("CODE_ENTRY_LEN", e), 0x03004u + 8 * e, LNT_CODE_ENTRY_LEN(e), 0,
                       0x00003FFFu, field_one_of(0, 0x3FFFu, {0u, 2046u, 10230u}),
                       {2046u, 10230u, 0xFFFFC7FEu, 2045u, 2047u, 10229u, 10231u, 1u, 0x3FFFu,
                        0x1FFEu}));
    table.push_back(rw(indexed("SEC_ENTRY_BASE", e), 0x03200u + 8 * e, LNT_SEC_ENTRY_BASE(e), 0,
                       0x00000FFFu));
    table.push_back(rw(indexed("SEC_ENTRY_LEN", e), 0x03204u + 8 * e, LNT_SEC_ENTRY_LEN(e), 0,
                       0x000007FFu, field_one_of(0, 0x7FFu, {0u, 1800u}),
                       {1800u, 0xFFFFF708u, 1799u, 1801u, 1u, 0x7FFu, 57u}));
    for (size_t k = table.size() - 4; k < table.size(); ++k) table[k].full_sweep = full;
  }
  table.push_back(ro("CODE_STATUS", 0x03400u, LNT_CODE_STATUS, 0));
  const uint32_t code_words[] = {0u, 1u, uint32_t(rng.below(65536)), 65535u};
  for (uint32_t w : code_words) {
    table.push_back(special(indexed("CODE_RAM", w), 0x40000u + 4 * w, LNT_CODE_RAM(w),
                            Access::kMemory, kAll));
  }
  const uint32_t sec_words[] = {0u, uint32_t(rng.below(4096)), 4095u};
  for (uint32_t w : sec_words) {
    table.push_back(special(indexed("SEC_RAM", w), 0x80000u + 4 * w, LNT_SEC_RAM(w),
                            Access::kMemory, kAll));
  }
  return table;
}

std::vector<RegSpec> dump_registers(lnt::Rng &rng) {
  std::vector<RegSpec> table;
  table.push_back(rw("DUMP_NH_CODE", 0x04000u, LNT_DUMP_NH_CODE, 0x00072B20u, 0x000FFFFFu));
  table.push_back(ro("DUMP_QUEUE_LEVEL", 0x04004u, LNT_DUMP_QUEUE_LEVEL, 0));
  const unsigned extra = unsigned(rng.below(kChannels));
  for (unsigned c = 0; c < kChannels; ++c) {
    const bool full = sweep_fully(c, kChannels, extra);
    table.push_back(rw(indexed("DUMP_SEC_PHASE", c), 0x04100u + 4 * c, LNT_DUMP_SEC_PHASE(c), 0,
                       0x800007FFu, field_range(0, 0x7FFu, 0, 1799),
                       {1799u, 1800u, 0x80000000u | 1799u, 0x80000000u | 1800u, 0x7FFFF800u,
                        0x800007FFu, 0x7FFu}));
    table.push_back(rw(indexed("DUMP_NH_PHASE", c), 0x04200u + 4 * c, LNT_DUMP_NH_PHASE(c), 0,
                       0x8000001Fu, field_range(0, 0x1Fu, 0, 19),
                       {19u, 20u, 0x80000013u, 0x80000014u, 0x1Fu, 0x7FFFFFE0u}));
    table[table.size() - 1].full_sweep = full;
    table[table.size() - 2].full_sweep = full;
  }
  return table;
}

std::vector<RegSpec> disc_registers() {
  return {
      rw("DISC_CN0_SCALE", 0x05000u, LNT_DISC_CN0_SCALE, 0, 0x0000FFFFu),
      rw("DISC_LOCK_FILTER", 0x05004u, LNT_DISC_LOCK_FILTER, 0x00000004u, 0x0000000Fu,
         field_range(0, 0xFu, 1, 10), {0u, 1u, 10u, 11u, 15u, 0xFFFFFFF1u, 0xFFFFFFF0u, 7u}),
  };
}

std::vector<RegSpec> loop_registers(lnt::Rng &rng) {
  std::vector<RegSpec> table;
  const char *names[] = {"PROF_PLL_K1", "PROF_PLL_K2", "PROF_PLL_K3", "PROF_FLL_K1", "PROF_FLL_K2",
                         "PROF_DLL_K1", "PROF_DLL_K2", "PROF_SC_K1",  "PROF_SC_K2"};
  const unsigned extra = unsigned(rng.below(kProfiles));
  for (unsigned p = 0; p < kProfiles; ++p) {
    const bool full = sweep_fully(p, kProfiles, extra);
    const uint32_t header_addrs[] = {LNT_PROF_PLL_K1(p), LNT_PROF_PLL_K2(p), LNT_PROF_PLL_K3(p),
                                     LNT_PROF_FLL_K1(p), LNT_PROF_FLL_K2(p), LNT_PROF_DLL_K1(p),
                                     LNT_PROF_DLL_K2(p), LNT_PROF_SC_K1(p),  LNT_PROF_SC_K2(p)};
    for (unsigned k = 0; k < 9; ++k) {
      table.push_back(rw(indexed(names[k], p), 0x06000u + 0x40u * p + 4 * k, header_addrs[k], 0,
                         0xFFFFFF3Fu, nullptr, {0x80000000u | 63u, 0x7FFFFF00u}));
      table.back().full_sweep = full;
    }
    table.push_back(rw(indexed("PROF_PULLIN_AVG", p), 0x06024u + 0x40u * p,
                       LNT_PROF_PULLIN_AVG(p), 0x00001004u, 0x00003107u,
                       field_range(12, 0x3u, 1, 3),
                       {0x00000004u, 0x00000107u, 0x00001000u, 0x00002000u, 0x00003107u,
                        0xFFFFCEF8u, 0xFFFFDEF8u}));
    table.back().full_sweep = full;
  }
  table.push_back(rw("LOOP_F_SC", 0x06400u, LNT_LOOP_F_SC, 0x5BA92A30u, kAll));
  table.push_back(rw("LOOP_F_TICK", 0x06404u, LNT_LOOP_F_TICK, kTickRateReset, kAll));
  return table;
}

std::vector<RegSpec> seq_registers(lnt::Rng &rng) {
  const auto nonzero16 = field_range(0, 0xFFFFu, 1, 0xFFFFu);
  const std::vector<uint32_t> counts = {1u, 0xFFFFu, 0x10000u, 0xFFFF0000u, 0x00010001u};
  std::vector<RegSpec> table = {
      rw("SEQ_PLL_LOCK_THR", 0x07000u, LNT_SEQ_PLL_LOCK_THR, 0x00004CCDu, 0xFFFFu),
      rw("SEQ_CODE_LOCK_THR", 0x07004u, LNT_SEQ_CODE_LOCK_THR, 0x00001A00u, 0xFFFFu),
      rw("SEQ_SC_LOCK_THR", 0x07008u, LNT_SEQ_SC_LOCK_THR, 0x00004CCDu, 0xFFFFu),
      rw("SEQ_DWELL_PULLIN", 0x0700Cu, LNT_SEQ_DWELL_PULLIN, 120u, 0xFFFFu, nonzero16, counts),
      rw("SEQ_DWELL_PLL", 0x07010u, LNT_SEQ_DWELL_PLL, 50u, 0xFFFFu, nonzero16, counts),
      rw("SEQ_DWELL_SC", 0x07014u, LNT_SEQ_DWELL_SC, 50u, 0xFFFFu, nonzero16, counts),
      rw("SEQ_AMBIG_EPOCHS", 0x07018u, LNT_SEQ_AMBIG_EPOCHS, 50u, 0xFFFFu, nonzero16, counts),
      rw("SEQ_FALLBACK_DWELL", 0x0701Cu, LNT_SEQ_FALLBACK_DWELL, 1000u, 0xFFFFu, nonzero16,
         counts),
      rw("SEQ_RETRY_LIMIT", 0x07020u, LNT_SEQ_RETRY_LIMIT, 0x00000303u, 0x00000F0Fu,
         field_range(8, 0xFu, 1, 15), {0x00000100u, 0x00000F00u, 0x0000000Fu, 0x00000F0Fu,
                                       0xFFFFF0F0u, 0xFFFFF1F0u}),
      rw("SEQ_LOSS_COUNT", 0x07024u, LNT_SEQ_LOSS_COUNT, 20u, 0xFFFFu, nonzero16, counts),
      rw("SEQ_DWELL_FLL", 0x07028u, LNT_SEQ_DWELL_FLL, 0u, 0xFFFFu, nullptr, counts),
      ro("SEQ_EVENT_SUMMARY", 0x07040u, LNT_SEQ_EVENT_SUMMARY, 0),
  };
  const unsigned extra = unsigned(rng.below(kChannels));
  for (unsigned c = 0; c < kChannels; ++c) {
    const bool full = sweep_fully(c, kChannels, extra);
    table.push_back(special(indexed("SEQ_CH_CMD", c), 0x07100u + 0x10u * c, LNT_SEQ_CH_CMD(c),
                            Access::kWriteOnly));
    table.push_back(ro(indexed("SEQ_CH_STATE", c), 0x07104u + 0x10u * c, LNT_SEQ_CH_STATE(c), 0));
    RegSpec event = special(indexed("SEQ_CH_EVENT", c), 0x07108u + 0x10u * c, LNT_SEQ_CH_EVENT(c),
                            Access::kWriteOneClear, 0xFFu);
    table.push_back(event);
    table.push_back(rw(indexed("SEQ_CH_EVENT_EN", c), 0x0710Cu + 0x10u * c,
                       LNT_SEQ_CH_EVENT_EN(c), 0, 0xFFu));
    table.back().full_sweep = full;
  }
  return table;
}

std::vector<RegSpec> meas_registers() {
  return {
      rw("MEAS_CFG", 0x08000u, LNT_MEAS_CFG, 0, 0x1u),
      ro("MEAS_STATUS", 0x08004u, LNT_MEAS_STATUS, 0),
      ro("MEAS_EPOCHS", 0x08008u, LNT_MEAS_EPOCHS, 0),
  };
}

std::vector<RegSpec> acq_registers() {
  return {
      rw("ACQ_CENTER", 0x09000u, LNT_ACQ_CENTER, 0, kAll),
      rw("ACQ_CODE", 0x09004u, LNT_ACQ_CODE, 0, 0x0000013Fu),
      rw("ACQ_DOPP_START", 0x09008u, LNT_ACQ_DOPP_START, 0, kAll),
      rw("ACQ_DOPP_STEP", 0x0900Cu, LNT_ACQ_DOPP_STEP, 0, 0xFFFFu),
      rw("ACQ_GRID", 0x09010u, LNT_ACQ_GRID, 0x00000001u, 0x000003FFu,
         field_range(0, 0xFFu, 1, 255), {0x00000300u, 0x00000301u, 0x000003FFu, 0xFFFFFC00u,
                                         0xFFFFFC01u, 0x100u}),
      rw("ACQ_RATIO", 0x09014u, LNT_ACQ_RATIO, 0x00000180u, 0xFFFFu),
      rw("ACQ_TAG", 0x09018u, LNT_ACQ_TAG, 0, 0xFFu),
      special("ACQ_PUSH", 0x0901Cu, LNT_ACQ_PUSH, Access::kWriteOnly),
      ro("ACQ_STATUS", 0x09020u, LNT_ACQ_STATUS, 0),
      ro("ACQ_RES_STATUS", 0x09040u, LNT_ACQ_RES_STATUS, 0),
      ro("ACQ_RES_PEAK", 0x09044u, LNT_ACQ_RES_PEAK, 0),
      ro("ACQ_RES_SECOND", 0x09048u, LNT_ACQ_RES_SECOND, 0),
      ro("ACQ_RES_CODE_PHASE", 0x0904Cu, LNT_ACQ_RES_CODE_PHASE, 0),
      ro("ACQ_RES_DOPPLER", 0x09050u, LNT_ACQ_RES_DOPPLER, 0),
      ro("ACQ_RES_INDEX_LO", 0x09054u, LNT_ACQ_RES_INDEX_LO, 0),
      ro("ACQ_RES_INDEX_HI", 0x09058u, LNT_ACQ_RES_INDEX_HI, 0),
      special("ACQ_RES_POP", 0x0905Cu, LNT_ACQ_RES_POP, Access::kWriteOnly),
  };
}

// Ring registers with the ring disabled. RING_CTRL is left to the directed
// checks, because EN changes what the other registers take.
std::vector<RegSpec> dma_registers() {
  std::vector<RegSpec> table;
  for (unsigned r = 0; r < 2; ++r) {
    const uint32_t block = 0x0A000u + 0x40u * r;
    table.push_back(rw(indexed("DMA_BASE_LO", r), block + 0x00u, LNT_DMA_BASE_LO(r), 0, kAll,
                       [](uint32_t v) { return (v & 7u) == 0; },
                       {0xFFFFFFF8u, 0x1004u, 0x1001u, 0x80000000u, 0x00001008u}));
    table.push_back(rw(indexed("DMA_BASE_HI", r), block + 0x04u, LNT_DMA_BASE_HI(r), 0, 0xFFu));
    table.push_back(rw(indexed("DMA_SIZE", r), block + 0x08u, LNT_DMA_SIZE(r), 0x10u, 0x00FFFFFFu,
                       field_range(0, 0xFFFFFFu, 16, 0xFFFFFFu),
                       {15u, 16u, 17u, 0xFF00000Fu, 0xFF000010u, 0x00FFFFFFu, 0x01000000u}));
    table.push_back(ro(indexed("DMA_WPTR", r), block + 0x0Cu, LNT_DMA_WPTR(r), 0));
    // SIZE is back at its reset value of 16 when RPTR is swept
    table.push_back(rw(indexed("DMA_RPTR", r), block + 0x10u, LNT_DMA_RPTR(r), 0, 0x00FFFFFFu,
                       field_range(0, 0xFFFFFFu, 0, 15),
                       {15u, 16u, 0xFF00000Fu, 0xFF000010u, 1u, 0x00FFFFFFu}));
    table.push_back(special(indexed("DMA_RING_STATUS", r), block + 0x18u, LNT_DMA_RING_STATUS(r),
                            Access::kWriteOneClear, 0x3u));
    table.push_back(rw(indexed("DMA_RING_THRESH", r), block + 0x1Cu, LNT_DMA_RING_THRESH(r), 0,
                       0x00FFFFFFu));
  }
  table.push_back(rw("DMA_AXI_CFG", 0x0A100u, LNT_DMA_AXI_CFG, 0x00000F03u, 0x00000F7Fu, nullptr,
                     {0x00000F7Fu, 0u, 0x00000080u, 0xFFFFF080u}));
  // No record enters the FIFO in this test, so the peak reads 0 throughout
  table.push_back(special("DMA_FIFO_PEAK", 0x0A104u, LNT_DMA_FIFO_PEAK, Access::kClearOnWrite));
  return table;
}

// The slew limit is LOOP_F_TICK >> 1 at its reset value here
bool slew_legal(uint32_t value) {
  const int64_t rate = int32_t(value);
  const int64_t limit = int64_t(kTickRateReset >> 1);
  return rate <= limit && rate >= -limit;
}

std::vector<RegSpec> nco_registers(lnt::Rng &rng) {
  struct Field {
    const char *name;
    uint32_t offset;
    uint32_t header_offset;
    uint32_t mask;
  };
  const Field staging[] = {
      {"NCO_STG_B1C_PHASE", 0x00u, LNT_NCO_STG_B1C_PHASE, kAll},
      {"NCO_STG_B1C_FREQ", 0x04u, LNT_NCO_STG_B1C_FREQ, kAll},
      {"NCO_STG_B1I_PHASE", 0x08u, LNT_NCO_STG_B1I_PHASE, kAll},
      {"NCO_STG_B1I_FREQ", 0x0Cu, LNT_NCO_STG_B1I_FREQ, kAll},
      {"NCO_STG_CODE_FRAC", 0x10u, LNT_NCO_STG_CODE_FRAC, kAll},
      {"NCO_STG_CODE_TICK", 0x14u, LNT_NCO_STG_CODE_TICK, 0x7FFFu},
      {"NCO_STG_CODE_FREQ", 0x18u, LNT_NCO_STG_CODE_FREQ, kAll},
      {"NCO_STG_EPOCH", 0x1Cu, LNT_NCO_STG_EPOCH, 0x7FFFu},
      {"NCO_STG_START_LO", 0x20u, LNT_NCO_STG_START_LO, kAll},
      {"NCO_STG_START_HI", 0x24u, LNT_NCO_STG_START_HI, 0xFFFFu},
      {"NCO_SHD_B1C_FREQ", 0x40u, LNT_NCO_SHD_B1C_FREQ, kAll},
      {"NCO_SHD_B1I_FREQ", 0x44u, LNT_NCO_SHD_B1I_FREQ, kAll},
      {"NCO_SHD_CODE_FREQ", 0x48u, LNT_NCO_SHD_CODE_FREQ, kAll},
      {"NCO_SHD_SLEW_COUNT", 0x50u, LNT_NCO_SHD_SLEW_COUNT, 0xFFFFu},
      {"NCO_SHD_STEP", 0x54u, LNT_NCO_SHD_STEP, 0x3u},
  };
  const Field live[] = {
      {"NCO_B1C_PHASE", 0x80u, LNT_NCO_B1C_PHASE, 0},   {"NCO_B1C_CYCLES", 0x84u, LNT_NCO_B1C_CYCLES, 0},
      {"NCO_B1C_FREQ", 0x88u, LNT_NCO_B1C_FREQ, 0},     {"NCO_B1I_PHASE", 0x8Cu, LNT_NCO_B1I_PHASE, 0},
      {"NCO_B1I_CYCLES", 0x90u, LNT_NCO_B1I_CYCLES, 0}, {"NCO_B1I_FREQ", 0x94u, LNT_NCO_B1I_FREQ, 0},
      {"NCO_CODE_FRAC", 0x98u, LNT_NCO_CODE_FRAC, 0},   {"NCO_CODE_TICK", 0x9Cu, LNT_NCO_CODE_TICK, 0},
      {"NCO_CODE_FREQ", 0xA0u, LNT_NCO_CODE_FREQ, 0},   {"NCO_EPOCH", 0xA4u, LNT_NCO_EPOCH, 0},
  };
  const uint32_t limit = kTickRateReset >> 1;
  std::vector<RegSpec> table;
  const unsigned extra = unsigned(rng.below(kChannels));
  for (unsigned c = 0; c < kChannels; ++c) {
    const bool full = sweep_fully(c, kChannels, extra);
    const uint32_t block = 0x10000u + 0x100u * c;
    for (const Field &f : staging) {
      table.push_back(rw(indexed(f.name, c), block + f.offset, LNT_NCO_REG(c, f.header_offset), 0,
                         f.mask));
      table.back().full_sweep = full;
    }
    table.push_back(rw(indexed("NCO_SHD_SLEW_RATE", c), block + 0x4Cu,
                       LNT_NCO_REG(c, LNT_NCO_SHD_SLEW_RATE), 0, kAll, slew_legal,
                       {limit, limit + 1, uint32_t(-int32_t(limit)), uint32_t(-int32_t(limit) - 1),
                        0x80000000u, 0x7FFFFFFFu, 1u, kAll}));
    table.back().full_sweep = full;
    table.push_back(special(indexed("NCO_START", c), block + 0x28u, LNT_NCO_REG(c, LNT_NCO_START),
                            Access::kWriteOnly));
    table.push_back(ro(indexed("NCO_STATUS", c), block + 0x2Cu, LNT_NCO_REG(c, LNT_NCO_STATUS), 0));
    table.push_back(special(indexed("NCO_COMMIT", c), block + 0x5Cu,
                            LNT_NCO_REG(c, LNT_NCO_COMMIT), Access::kWriteOnly));
    for (const Field &f : live) {
      table.push_back(ro(indexed(f.name, c), block + f.offset, LNT_NCO_REG(c, f.header_offset), 0,
                         true));
    }
  }
  return table;
}

// Host side of the sweep: raw accesses with the expected response, the
// REG_REFUSED count kept in the bench's register model
class MapSweep {
 public:
  explicit MapSweep(Bench &bench_ref) : tb(bench_ref) {}

  uint8_t write(uint32_t addr, uint32_t value, bool taken, const std::string &what,
                uint8_t strb = 0xF) {
    const uint8_t resp = tb.raw_write(addr, value, strb);
    const uint8_t expected = taken ? kRespOkay : kRespSlverr;
    if (resp != expected) {
      error("%s: write 0x%08x strobes %x to 0x%05x gave BRESP %u, expected %s", what.c_str(), value,
            strb, addr, resp, taken ? "OKAY" : "SLVERR");
    }
    if (resp == kRespSlverr) tb.regs.count_refused();
    ++accesses;
    return resp;
  }

  uint32_t read(uint32_t addr, const std::string &what) {
    uint32_t value = 0;
    const uint8_t resp = tb.raw_read(addr, value);
    if (resp != kRespOkay) {
      error("%s: read 0x%05x gave RRESP %u, expected OKAY", what.c_str(), addr, resp);
      if (resp == kRespSlverr) tb.regs.count_refused();
    }
    ++accesses;
    return value;
  }

  void expect(uint32_t addr, uint32_t expected, const std::string &what) {
    const uint32_t value = read(addr, what);
    if (value != expected) {
      error("%s: read 0x%05x gave 0x%08x, expected 0x%08x", what.c_str(), addr, value, expected);
    }
  }

  void expect_field(uint32_t addr, uint32_t expected, uint32_t mask, const std::string &what) {
    const uint32_t value = read(addr, what);
    if ((value & mask) != (expected & mask)) {
      error("%s: read 0x%05x gave 0x%08x, expected 0x%08x under mask 0x%08x", what.c_str(), addr,
            value, expected, mask);
    }
  }

  void expect_unmapped(uint32_t addr, const std::string &what) {
    uint32_t value = 0;
    const uint8_t resp = tb.raw_read(addr, value);
    if (resp != kRespSlverr || value != 0) {
      error("%s: read 0x%05x gave RRESP %u data 0x%08x, expected SLVERR with data 0",
            what.c_str(), addr, resp, value);
    }
    if (resp == kRespSlverr) tb.regs.count_refused();
    write(addr, tb.rng.next_u32(), false, what);
    ++accesses;
  }

  // One register by its access type
  void sweep(const RegSpec &spec) {
    if (spec.addr != spec.header_addr) {
      error("%s: the specification places it at 0x%05x, include/lnt_regs.h at 0x%05x",
            spec.name.c_str(), spec.addr, spec.header_addr);
    }
    switch (spec.access) {
      case Access::kReadWrite:
        sweep_read_write(spec);
        break;
      case Access::kReadOnly: {
        const uint32_t before = read(spec.addr, spec.name + " reset value");
        if (!spec.volatile_reset && before != spec.reset) {
          error("%s: reset value 0x%08x, expected 0x%08x", spec.name.c_str(), before, spec.reset);
        }
        write(spec.addr, spec.full_sweep ? kAll : tb.rng.next_u32(), false,
              spec.name + " (read only)");
        if (!spec.volatile_reset) expect(spec.addr, spec.reset, spec.name + " after a refused write");
        break;
      }
      case Access::kWriteOneClear:
        expect(spec.addr, 0, spec.name + " reset value");
        write(spec.addr, kAll, true, spec.name + " (write one to clear)");
        expect(spec.addr, 0, spec.name + " after writing ones with no bit set");
        write(spec.addr, 0, true, spec.name + " (write zeros)");
        expect(spec.addr, 0, spec.name + " after writing zeros");
        break;
      case Access::kWriteOnly:
        expect(spec.addr, 0, spec.name + " (write only reads 0)");
        break;
      case Access::kClearOnWrite:
        expect(spec.addr, 0, spec.name + " reset value");
        write(spec.addr, kAll, true, spec.name + " (any write clears)");
        expect(spec.addr, 0, spec.name + " after writing ones");
        write(spec.addr, tb.rng.next_u32(), true, spec.name + " (any write clears)");
        expect(spec.addr, 0, spec.name + " after a random write");
        break;
      case Access::kMemory: {
        const uint32_t values[] = {kAll, 0u, tb.rng.next_u32(), tb.rng.next_u32()};
        for (uint32_t value : values) {
          write(spec.addr, value, true, spec.name);
          expect(spec.addr, value, spec.name + " read back");
        }
        break;
      }
    }
  }

  void sweep_read_write(const RegSpec &spec) {
    uint32_t held = spec.reset;
    expect(spec.addr, held, spec.name + " reset value");
    std::vector<uint32_t> patterns;
    if (spec.full_sweep) {
      patterns = {kAll, 0u, spec.mask, ~spec.mask, tb.rng.next_u32(), tb.rng.next_u32()};
      patterns.insert(patterns.end(), spec.values.begin(), spec.values.end());
    } else {
      patterns = {tb.rng.next_u32()};
      if (!spec.values.empty()) patterns.push_back(spec.values[tb.rng.below(spec.values.size())]);
    }
    for (uint32_t value : patterns) {
      const bool taken = !spec.legal || spec.legal(value);
      char what[160];
      std::snprintf(what, sizeof what, "%s value 0x%08x (%s)", spec.name.c_str(), value,
                    taken ? "in range" : "refused");
      write(spec.addr, value, taken, what);
      if (taken) held = value & spec.mask;
      expect(spec.addr, held, std::string(what) + " read back");
    }
    // Back to the reset value, which is always in range
    write(spec.addr, spec.reset, true, spec.name + " reset value written back");
    if (spec.full_sweep) expect(spec.addr, spec.reset, spec.name + " after the reset value");
  }

  // A strobe other than 4'b1111 and an unaligned address are refused and change nothing
  void access_rules(const RegSpec &spec) {
    const uint8_t strobes[] = {0x0, 0x1, 0x7, 0xE};
    const uint8_t strb = strobes[tb.rng.below(4)];
    write(spec.addr, ~spec.reset, false, spec.name + " with partial strobes", strb);
    for (uint32_t low = 1; low < 4; ++low) {
      uint32_t value = 0;
      const uint8_t resp = tb.raw_read(spec.addr + low, value);
      if (resp != kRespSlverr || value != 0) {
        error("%s: unaligned read at 0x%05x gave RRESP %u data 0x%08x, expected SLVERR and 0",
              spec.name.c_str(), spec.addr + low, resp, value);
      }
      if (resp == kRespSlverr) tb.regs.count_refused();
      write(spec.addr + low, ~spec.reset, false, spec.name + " unaligned");
    }
    expect(spec.addr, spec.reset, spec.name + " after refused accesses");
  }

  Bench &tb;
  uint64_t accesses = 0;
};

// Unmapped addresses of a window: the edges of each gap in the table and a
// few random words that no register occupies
void sweep_holes(MapSweep &sweep, const Window &window, const std::vector<RegSpec> &table) {
  std::set<uint32_t> mapped;
  for (const RegSpec &spec : table) mapped.insert(spec.addr);
  std::set<uint32_t> holes;
  const uint32_t end = window.base + window.size;
  for (uint32_t addr = window.base; addr < end; addr += 4) {
    const bool here = mapped.count(addr) != 0;
    const bool before = addr > window.base && mapped.count(addr - 4) != 0;
    const bool after = addr + 4 < end && mapped.count(addr + 4) != 0;
    if (!here && (before || after || addr == window.base || addr + 4 == end)) holes.insert(addr);
  }
  for (int k = 0; k < 6; ++k) {
    const uint32_t addr = window.base + 4 * uint32_t(sweep.tb.rng.below(window.size / 4));
    if (mapped.count(addr) == 0) holes.insert(addr);
  }
  for (uint32_t addr : holes) {
    sweep.expect_unmapped(addr, std::string(window.name) + " window hole");
  }
  note("%s window: %zu registers swept, %zu unmapped words checked", window.name, table.size(),
       holes.size());
}

// Every register of a window, for the hole search, whether or not it is swept
std::vector<RegSpec> every_register(unsigned window, lnt::Rng &rng) {
  switch (window) {
    case 0:
      return code_registers(rng);
    case 1:
      return dump_registers(rng);
    case 2:
      return disc_registers();
    case 3:
      return loop_registers(rng);
    case 4:
      return seq_registers(rng);
    case 5:
      return meas_registers();
    case 6:
      return acq_registers();
    case 7: {
      std::vector<RegSpec> table = dma_registers();
      for (unsigned r = 0; r < 2; ++r) {
        table.push_back(rw(indexed("DMA_RING_CTRL", r), 0x0A014u + 0x40u * r,
                           LNT_DMA_RING_CTRL(r), 0, 0x1u));
      }
      return table;
    }
    default:
      return nco_registers(rng);
  }
}

// Ring registers that depend on EN
void dma_directed(MapSweep &sweep) {
  for (unsigned r = 0; r < 2; ++r) {
    const uint32_t block = 0x0A000u + 0x40u * r;
    const std::string ring = "ring " + std::to_string(r);
    sweep.expect(block + 0x14u, 0, ring + " DMA_RING_CTRL reset value");
    sweep.write(block + 0x14u, 0xFFFFFFFEu, true, ring + " DMA_RING_CTRL undefined bits");
    sweep.expect(block + 0x14u, 0, ring + " DMA_RING_CTRL undefined bits read as zero");

    sweep.write(block + 0x08u, 40u, true, ring + " DMA_SIZE 40");
    sweep.write(block + 0x10u, 39u, true, ring + " DMA_RPTR 39 with SIZE 40");
    sweep.expect(block + 0x10u, 39u, ring + " DMA_RPTR");
    sweep.write(block + 0x10u, 40u, false, ring + " DMA_RPTR equal to SIZE");
    sweep.expect(block + 0x10u, 39u, ring + " DMA_RPTR after a refused value");
    sweep.write(block + 0x00u, 0x00002000u, true, ring + " DMA_BASE_LO");
    sweep.write(block + 0x04u, 0x12u, true, ring + " DMA_BASE_HI");

    // Setting EN clears both pointers, and the base and size are then locked
    sweep.write(block + 0x14u, 1u, true, ring + " DMA_RING_CTRL EN");
    sweep.expect(block + 0x14u, 1u, ring + " DMA_RING_CTRL");
    sweep.expect(block + 0x10u, 0u, ring + " DMA_RPTR after EN was set");
    sweep.expect(block + 0x0Cu, 0u, ring + " DMA_WPTR after EN was set");
    sweep.expect_field(block + 0x18u, 0u, 0x7u, ring + " DMA_RING_STATUS after EN was set");
    sweep.write(block + 0x00u, 0x00004000u, false, ring + " DMA_BASE_LO while enabled");
    sweep.write(block + 0x04u, 0x34u, false, ring + " DMA_BASE_HI while enabled");
    sweep.write(block + 0x08u, 64u, false, ring + " DMA_SIZE while enabled");
    sweep.expect(block + 0x00u, 0x00002000u, ring + " DMA_BASE_LO kept");
    sweep.expect(block + 0x04u, 0x12u, ring + " DMA_BASE_HI kept");
    sweep.expect(block + 0x08u, 40u, ring + " DMA_SIZE kept");
    sweep.write(block + 0x10u, 17u, true, ring + " DMA_RPTR while enabled");
    sweep.expect(block + 0x10u, 17u, ring + " DMA_RPTR while enabled");
    sweep.write(block + 0x10u, 41u, false, ring + " DMA_RPTR beyond SIZE while enabled");
    sweep.write(block + 0x1Cu, 9u, true, ring + " DMA_RING_THRESH while enabled");
    sweep.expect(block + 0x1Cu, 9u, ring + " DMA_RING_THRESH while enabled");
    sweep.write(block + 0x14u, 1u, true, ring + " DMA_RING_CTRL EN written again");
    sweep.expect(block + 0x10u, 17u, ring + " DMA_RPTR kept when EN stays 1");

    // Cleared again, the ring takes a new base and size
    sweep.write(block + 0x14u, 0u, true, ring + " DMA_RING_CTRL cleared");
    sweep.write(block + 0x00u, 0u, true, ring + " DMA_BASE_LO after EN was cleared");
    sweep.write(block + 0x04u, 0u, true, ring + " DMA_BASE_HI after EN was cleared");
    sweep.write(block + 0x10u, 0u, true, ring + " DMA_RPTR to 0");
    sweep.write(block + 0x08u, 16u, true, ring + " DMA_SIZE after EN was cleared");
    sweep.write(block + 0x1Cu, 0u, true, ring + " DMA_RING_THRESH to 0");
    sweep.expect(block + 0x08u, 16u, ring + " DMA_SIZE back at 16");
  }
}

// The slew limit follows LOOP_F_TICK
void slew_directed(MapSweep &sweep) {
  const unsigned c = unsigned(sweep.tb.rng.below(kChannels));
  const uint32_t addr = 0x10000u + 0x100u * c + 0x4Cu;
  const uint32_t rates[] = {1000u, 1001u, 0x7FFFFFFFu, 0xFFFFFFFFu};
  for (uint32_t rate : rates) {
    sweep.write(0x06404u, rate, true, "LOOP_F_TICK");
    const int64_t limit = int64_t(rate >> 1);
    const uint32_t values[] = {uint32_t(limit), uint32_t(limit + 1), uint32_t(-limit),
                               uint32_t(-limit - 1), 0u};
    uint32_t held = 0;
    sweep.write(addr, 0, true, "NCO_SHD_SLEW_RATE 0");
    for (uint32_t value : values) {
      const int64_t signed_value = int32_t(value);
      const bool taken = signed_value <= limit && signed_value >= -limit;
      char what[120];
      std::snprintf(what, sizeof what, "NCO_SHD_SLEW_RATE(%u) 0x%08x with LOOP_F_TICK 0x%08x", c,
                    value, rate);
      sweep.write(addr, value, taken, what);
      if (taken) held = value;
      sweep.expect(addr, held, std::string(what) + " read back");
    }
  }
  sweep.write(0x06404u, kTickRateReset, true, "LOOP_F_TICK reset value");
  sweep.write(addr, 0, true, "NCO_SHD_SLEW_RATE 0");
}

uint32_t mode_value(unsigned mode, unsigned epochs) { return mode | (epochs << 8); }

// GO, STOP and COMMIT on stopped channels: every refusal of a start that
// needs no running channel, with NCO_STATUS left at zero
void nco_directed(MapSweep &sweep) {
  Bench &tb = sweep.tb;
  const unsigned c = 1 + unsigned(tb.rng.below(kChannels - 1));
  const uint32_t block = 0x10000u + 0x100u * c;
  const uint32_t start = block + 0x28u;
  const uint32_t status = block + 0x2Cu;
  const uint32_t commit = block + 0x5Cu;

  sweep.write(start, 0u, false, "NCO_START with neither GO nor STOP");
  sweep.write(start, 3u, false, "NCO_START with GO and STOP");
  sweep.write(start, 1u, false, "NCO_START GO while TRACK_EN is 0");
  sweep.write(start, 2u, true, "NCO_START STOP on a stopped channel");
  sweep.write(start, 0xFFFFFFFEu, true, "NCO_START STOP with undefined bits");
  sweep.expect(status, 0u, "NCO_STATUS after a STOP with nothing pending");
  sweep.write(commit, 0u | (0u << 8), false, "NCO_COMMIT with FIELDS 0");
  sweep.write(commit, 0x1Fu, false, "NCO_COMMIT on a stopped channel");
  sweep.write(commit, 0x01u | (0x5Au << 8), false, "NCO_COMMIT of another generation, stopped");
  sweep.expect(status, 0u, "NCO_STATUS after refused commits");

  tb.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
  sweep.write(start, 1u, false, "NCO_START GO with MODE 0");

  // Entries 10 and 13 hold the B1I length, 11 and 12 the B1C length
  sweep.write(0x03004u + 8 * 10, 2046u, true, "CODE_ENTRY_LEN(10)");
  sweep.write(0x03004u + 8 * 11, 10230u, true, "CODE_ENTRY_LEN(11)");
  sweep.write(0x03004u + 8 * 12, 10230u, true, "CODE_ENTRY_LEN(12)");
  sweep.write(0x03004u + 8 * 13, 2046u, true, "CODE_ENTRY_LEN(13)");
  auto codes = [](unsigned b1i, unsigned pilot, unsigned data) {
    return b1i | (pilot << 8) | (data << 16);
  };
  struct Case {
    const char *what;
    unsigned mode;
    uint32_t codes;
    uint32_t tick;
    uint32_t epoch;
  };
  const Case cases[] = {
      {"mode 1 with a B1C entry for B1I", 1, codes(11, 11, 12), 0, 0},
      {"mode 1 with an unused B1I entry", 1, codes(20, 11, 12), 0, 0},
      {"mode 1 with the tick at L", 1, codes(10, 0, 0), 2046, 0},
      {"mode 1 with the epoch at 18000", 1, codes(10, 0, 0), 100, 18000},
      {"mode 3 with a B1I-length pilot entry", 3, codes(0, 13, 0), 0, 0},
      {"mode 3 with the tick at L", 3, codes(0, 11, 0), 20460, 0},
      {"mode 3 with the tick at the top of its field", 3, codes(0, 11, 0), 0x7FFF, 0},
      {"mode 3 with E mod 10 off the tick period", 3, codes(0, 11, 0), 2046 * 3, 5},
      {"mode 3 with E mod 10 one period ahead", 3, codes(0, 11, 0), 2046 * 9 + 2045, 17990},
      {"mode 3 with the epoch at 18000", 3, codes(0, 11, 0), 0, 18000},
      {"mode 2 with E mod 10 off the tick period", 2, codes(10, 11, 0), 2046, 0},
      {"mode 4 with a B1I-length data entry", 4, codes(0, 11, 13), 0, 0},
      {"mode 4 with an unused data entry", 4, codes(0, 11, 30), 0, 0},
      {"mode 5 with a B1C entry for B1I", 5, codes(12, 11, 0), 0, 0},
      {"mode 5 with a B1I-length pilot entry", 5, codes(10, 13, 0), 0, 0},
  };
  for (const Case &k : cases) {
    tb.write(LNT_CH_MODE(c), mode_value(k.mode, 1));
    tb.write(LNT_CH_CODES(c), k.codes);
    sweep.write(block + 0x14u, k.tick, true, "NCO_STG_CODE_TICK");
    sweep.write(block + 0x1Cu, k.epoch, true, "NCO_STG_EPOCH");
    sweep.write(block + 0x20u, 0xFFFFFFF0u, true, "NCO_STG_START_LO");
    sweep.write(block + 0x24u, 0xFFFFu, true, "NCO_STG_START_HI");
    sweep.write(start, 1u, false, std::string("NCO_START GO, ") + k.what);
    sweep.expect(status, 0u, std::string("NCO_STATUS after a refused GO, ") + k.what);
  }

  // A legal GO is taken, a second one during the start is refused, and so is a
  // commit, because the channel is not running yet
  for (uint32_t w = 0; w < 64; ++w) {
    sweep.write(0x40000u + 4 * (0x100u + w), tb.rng.next_u32(), true, "CODE_RAM of entry 10");
  }
  sweep.write(0x03000u + 8 * 10, 0x100u, true, "CODE_ENTRY_BASE(10)");
  tb.write(LNT_CH_MODE(c), mode_value(1, 1));
  tb.write(LNT_CH_CODES(c), codes(10, 0, 0));
  uint32_t index = 0;
  tb.raw_read(LNT_SMP_INDEX_LO, index);
  sweep.write(block + 0x14u, 2000u, true, "NCO_STG_CODE_TICK");
  sweep.write(block + 0x1Cu, 0u, true, "NCO_STG_EPOCH");
  sweep.write(block + 0x20u, index + 200000u, true, "NCO_STG_START_LO");
  sweep.write(block + 0x24u, 0u, true, "NCO_STG_START_HI");
  sweep.write(start, 1u, true, "NCO_START GO in mode 1 with a B1I entry");
  sweep.expect_field(status, 1u | (1u << 16), 0x3u | (0xFFu << 16),
                     "NCO_STATUS RUN and GEN after the GO");
  sweep.write(start, 1u, false, "NCO_START GO while the channel is starting");
  sweep.write(commit, 0x01u | (1u << 8), false, "NCO_COMMIT while the channel is starting");
  sweep.write(start, 2u, true, "NCO_START STOP during the start");
  sweep.expect_field(status, 2u << 16, 0x3u | (0xFFu << 16), "NCO_STATUS after the STOP");
  sweep.write(0x07108u + 0x10u * c, 0xFFu, true, "SEQ_CH_EVENT clear after the start");
  sweep.write(0x03000u + 8 * 10, 0u, true, "CODE_ENTRY_BASE(10)");

  // Back to reset
  tb.write(LNT_CH_MODE(c), LNT_CH_MODE_RESET);
  tb.write(LNT_CH_CODES(c), 0);
  for (unsigned e = 10; e <= 13; ++e) sweep.write(0x03004u + 8 * e, 0u, true, "CODE_ENTRY_LEN");
  for (uint32_t offset : {0x14u, 0x1Cu, 0x20u, 0x24u}) {
    sweep.write(block + offset, 0u, true, "NCO staging register");
  }
  tb.write(LNT_CTRL, 0);
}

// Commands that do not need a running channel
void seq_directed(MapSweep &sweep) {
  Bench &tb = sweep.tb;
  const unsigned c = unsigned(tb.rng.below(kChannels));
  const uint32_t cmd = 0x07100u + 0x10u * c;
  const uint32_t state = 0x07104u + 0x10u * c;
  for (uint32_t value : {0u, 5u, 6u, 7u, 8u, 15u, 0xFFFFFFF0u}) {
    sweep.write(cmd, value, false, "SEQ_CH_CMD with an undefined command");
  }
  sweep.write(cmd, 1u, false, "SEQ_CH_CMD ACQUIRE with MODE 0");
  sweep.write(cmd, 2u, true, "SEQ_CH_CMD STOP on an idle channel");
  sweep.expect(state, 0u, "SEQ_CH_STATE after STOP on an idle channel");
  sweep.write(cmd, 0xFFFFFFF3u, true, "SEQ_CH_CMD MANUAL with undefined bits set");
  sweep.expect(state, 1u << 11, "SEQ_CH_STATE in manual operation");
  sweep.expect(cmd, 0u, "SEQ_CH_CMD reads 0");
  sweep.write(cmd, 4u, true, "SEQ_CH_CMD AUTO");
  sweep.expect(state, 0u, "SEQ_CH_STATE after AUTO");

  // ACQUIRE refusals: the search entry's length and the bin step
  sweep.write(0x03004u + 8 * 20, 10230u, true, "CODE_ENTRY_LEN(20)");
  sweep.write(0x03004u + 8 * 21, 2046u, true, "CODE_ENTRY_LEN(21)");
  tb.write(LNT_CH_MODE(c), mode_value(3, 1));
  tb.write(LNT_CH_CODES(c), 21u << 8);
  sweep.write(cmd, 1u, false, "SEQ_CH_CMD ACQUIRE with a B1I-length pilot entry in mode 3");
  tb.write(LNT_CH_MODE(c), mode_value(1, 1));
  tb.write(LNT_CH_CODES(c), 20u);
  sweep.write(cmd, 1u, false, "SEQ_CH_CMD ACQUIRE with a B1C-length B1I entry in mode 1");
  tb.write(LNT_CH_CODES(c), 21u);
  for (unsigned coh = 0; coh < 4; ++coh) {
    sweep.write(0x09010u, 1u | (coh << 8), true, "ACQ_GRID");
    sweep.write(0x0900Cu, kDoppStepLimit[coh] + 1, true, "ACQ_DOPP_STEP above the limit");
    sweep.write(cmd, 1u, false, "SEQ_CH_CMD ACQUIRE with DOPP_STEP above the limit of COH " +
                                    std::to_string(coh));
  }
  sweep.expect(state, 0u, "SEQ_CH_STATE after refused commands");

  // An ACQUIRE taken: REACQ with the request queued (the engine is off), and
  // STOP withdraws it
  sweep.write(0x09010u, 1u, true, "ACQ_GRID");
  sweep.write(0x0900Cu, kDoppStepLimit[0], true, "ACQ_DOPP_STEP at the limit");
  sweep.write(cmd, 1u, true, "SEQ_CH_CMD ACQUIRE in mode 1");
  sweep.expect_field(state, 8u, 0xFu, "SEQ_CH_STATE state after ACQUIRE");
  sweep.expect_field(0x09020u, 1u, 0x7u, "ACQ_STATUS QUEUED with the sequencer request");
  sweep.expect_field(0x09020u, 0u, 0x700u, "ACQ_STATUS HOST with a sequencer request only");
  sweep.write(cmd, 2u, true, "SEQ_CH_CMD STOP in REACQ");
  sweep.expect_field(state, 0u, 0xFu | (1u << 10), "SEQ_CH_STATE after STOP in REACQ");
  sweep.expect_field(0x09020u, 0u, 0x7u, "ACQ_STATUS QUEUED after the request was withdrawn");

  // The ACQUIRE set the STATE event; it clears by writing one
  const uint32_t event = 0x07108u + 0x10u * c;
  const uint32_t events = sweep.read(event, "SEQ_CH_EVENT after ACQUIRE and STOP");
  if (!(events & 1u)) error("SEQ_CH_EVENT(%u) reads 0x%08x, the STATE event is not set", c, events);
  if (events & ~1u) error("SEQ_CH_EVENT(%u) reads 0x%08x, more than the STATE event", c, events);
  sweep.expect(0x07040u, 0u, "SEQ_EVENT_SUMMARY with the event not enabled");
  sweep.write(0x0710Cu + 0x10u * c, 0x01u, true, "SEQ_CH_EVENT_EN STATE");
  sweep.expect(0x07040u, 1u << c, "SEQ_EVENT_SUMMARY once the set event is enabled");
  sweep.write(event, 0xFEu, true, "SEQ_CH_EVENT write of ones to bits that are clear");
  sweep.expect(event, 1u, "SEQ_CH_EVENT after writing ones elsewhere");
  sweep.write(event, 0x01u, true, "SEQ_CH_EVENT write one to clear STATE");
  sweep.expect(event, 0u, "SEQ_CH_EVENT after the clear");
  sweep.expect(0x07040u, 0u, "SEQ_EVENT_SUMMARY after the clear");
  sweep.write(0x0710Cu + 0x10u * c, 0u, true, "SEQ_CH_EVENT_EN");

  tb.write(LNT_CH_MODE(c), LNT_CH_MODE_RESET);
  tb.write(LNT_CH_CODES(c), 0);
  sweep.write(0x0900Cu, 0u, true, "ACQ_DOPP_STEP");
  sweep.write(0x03004u + 8 * 20, 0u, true, "CODE_ENTRY_LEN(20)");
  sweep.write(0x03004u + 8 * 21, 0u, true, "CODE_ENTRY_LEN(21)");
}

// Host pushes with the engine off: refusals count twice, and the host limit
// of four holds the fifth
void acq_directed(MapSweep &sweep, uint32_t &acq_refused) {
  auto refused_push = [&](const char *what) {
    sweep.write(0x0901Cu, 1u, false, what);
    ++acq_refused;
  };
  sweep.write(0x0901Cu, 0u, true, "ACQ_PUSH with bit 0 clear");
  sweep.write(0x0901Cu, 0xFFFFFFFEu, true, "ACQ_PUSH with bit 0 clear and undefined bits");
  sweep.expect(0x09020u, 0u, "ACQ_STATUS after pushes with bit 0 clear");
  refused_push("ACQ_PUSH of an unused entry");
  sweep.write(0x03004u + 8 * 40, 2046u, true, "CODE_ENTRY_LEN(40)");
  sweep.write(0x03004u + 8 * 41, 10230u, true, "CODE_ENTRY_LEN(41)");
  sweep.write(0x09004u, 40u | 0x100u, true, "ACQ_CODE B1I entry with BOC");
  refused_push("ACQ_PUSH of a B1I entry with BOC");
  sweep.write(0x09004u, 41u, true, "ACQ_CODE B1C entry without BOC");
  refused_push("ACQ_PUSH of a B1C entry without BOC");
  sweep.write(0x09004u, 40u, true, "ACQ_CODE B1I entry");
  for (unsigned coh = 0; coh < 4; ++coh) {
    sweep.write(0x09010u, 3u | (coh << 8), true, "ACQ_GRID");
    sweep.write(0x0900Cu, kDoppStepLimit[coh] + 1, true, "ACQ_DOPP_STEP");
    refused_push("ACQ_PUSH with DOPP_STEP above the limit");
  }
  sweep.expect(0x09020u, 0u, "ACQ_STATUS after refused pushes");

  // Four requests at the limit of each block length are taken
  for (unsigned coh = 0; coh < 4; ++coh) {
    sweep.write(0x09010u, 3u | (coh << 8), true, "ACQ_GRID");
    sweep.write(0x0900Cu, kDoppStepLimit[coh], true, "ACQ_DOPP_STEP at the limit");
    sweep.write(0x09018u, 0xA0u + coh, true, "ACQ_TAG");
    sweep.write(0x0901Cu, 1u, true, "ACQ_PUSH at the DOPP_STEP limit of COH " + std::to_string(coh));
    const uint32_t expected = (coh + 1) | ((coh + 1) << 8);
    sweep.expect(0x09020u, expected, "ACQ_STATUS with requests waiting for ACQ_EN");
  }
  sweep.write(0x0900Cu, 0u, true, "ACQ_DOPP_STEP");
  refused_push("ACQ_PUSH with the queue full");
  sweep.expect(0x09020u, 4u | (4u << 8), "ACQ_STATUS after a refused fifth push");

  // Nothing to pop, and the result registers read 0 while the FIFO is empty
  sweep.write(0x0905Cu, 0u, true, "ACQ_RES_POP with bit 0 clear");
  sweep.write(0x0905Cu, 1u, false, "ACQ_RES_POP with the result FIFO empty");
  for (uint32_t addr = 0x09040u; addr <= 0x09058u; addr += 4) {
    sweep.expect(addr, 0u, "result register with the result FIFO empty");
  }
  sweep.write(0x03004u + 8 * 40, 0u, true, "CODE_ENTRY_LEN(40)");
  sweep.write(0x03004u + 8 * 41, 0u, true, "CODE_ENTRY_LEN(41)");
}

}  // namespace

LNT_TEST(regs_map, 1500000) {
  start_traffic(tb, uniform_source(0, 0));
  MapSweep sweep(tb);

  // Reset values, writable bits, refused values and holes, window by window
  for (unsigned w = 0; w < sizeof kWindows / sizeof kWindows[0]; ++w) {
    lnt::Rng table_rng(tb.rng.next());
    const std::vector<RegSpec> table = every_register(w, table_rng);
    for (const RegSpec &spec : table) {
      if (spec.name.rfind("DMA_RING_CTRL", 0) == 0) continue;
      sweep.sweep(spec);
    }
    sweep_holes(sweep, kWindows[w], table);
    tb.check_counters();
  }

  // The SRAM windows end exactly at their last word
  sweep.write(0x40000u + 4 * 65535u, 0x12345678u, true, "CODE_RAM(65535)");
  sweep.expect(0x40000u + 4 * 65535u, 0x12345678u, "CODE_RAM(65535)");
  sweep.write(0x80000u + 4 * 4095u, 0x9ABCDEF0u, true, "SEC_RAM(4095)");
  sweep.expect(0x80000u + 4 * 4095u, 0x9ABCDEF0u, "SEC_RAM(4095)");
  sweep.expect_unmapped(0x84000u, "past the secondary-code SRAM");
  sweep.expect_unmapped(0x11800u, "past the last NCO block");
  sweep.write(0x40000u + 4 * 7u, 0x0F0F0F0Fu, false, "CODE_RAM with partial strobes", 0x3);
  sweep.write(0x80000u + 4 * 9u, 0x0F0F0F0Fu, false, "SEC_RAM with partial strobes", 0xC);

  // Partial strobes and unaligned addresses, one register of each window
  const RegSpec rules[] = {
      rw("CODE_ENTRY_BASE(5)", 0x03028u, LNT_CODE_ENTRY_BASE(5), 0, 0xFFFFu),
      rw("DUMP_NH_CODE", 0x04000u, LNT_DUMP_NH_CODE, 0x00072B20u, 0xFFFFFu),
      rw("DISC_LOCK_FILTER", 0x05004u, LNT_DISC_LOCK_FILTER, 4u, 0xFu),
      rw("LOOP_F_SC", 0x06400u, LNT_LOOP_F_SC, 0x5BA92A30u, kAll),
      rw("SEQ_LOSS_COUNT", 0x07024u, LNT_SEQ_LOSS_COUNT, 20u, 0xFFFFu),
      rw("MEAS_CFG", 0x08000u, LNT_MEAS_CFG, 0u, 1u),
      rw("ACQ_RATIO", 0x09014u, LNT_ACQ_RATIO, 0x180u, 0xFFFFu),
      rw("DMA_AXI_CFG", 0x0A100u, LNT_DMA_AXI_CFG, 0xF03u, 0xF7Fu),
      ro("DMA_FIFO_PEAK", 0x0A104u, LNT_DMA_FIFO_PEAK, 0u),
      rw("NCO_STG_CODE_FREQ(23)", 0x10000u + 0x100u * 23 + 0x18u,
         LNT_NCO_REG(23, LNT_NCO_STG_CODE_FREQ), 0u, kAll),
  };
  for (const RegSpec &spec : rules) sweep.access_rules(spec);
  tb.check_counters();

  // Registers whose refusals depend on other registers
  dma_directed(sweep);
  slew_directed(sweep);
  nco_directed(sweep);
  seq_directed(sweep);
  uint32_t acq_refused = 0;
  acq_directed(sweep, acq_refused);

  // ACQ_REFUSED has counted every refused push, REG_REFUSED every SLVERR. The
  // bench's register model does not follow ACQ_REFUSED, so it is cleared here.
  uint32_t counted = 0;
  if (tb.raw_read(LNT_COUNTER(14), counted) != kRespOkay) error("COUNTER(14) read refused");
  if (counted != acq_refused) {
    error("ACQ_REFUSED reads %u after %u refused pushes", counted, acq_refused);
  }
  uint32_t status = 0;
  tb.raw_read(LNT_IRQ_STATUS, status);
  const uint32_t expected_bits = (1u << 13) | (1u << 14);
  if ((status & expected_bits) != expected_bits) {
    error("IRQ_STATUS 0x%08x lacks REG_REFUSED or ACQ_REFUSED", status);
  }
  // A channel event that was set before its enable does not set CHAN_EVENT
  if (status & ~expected_bits) {
    error("IRQ_STATUS 0x%08x has bits set that no event of this test sets", status);
  }
  tb.write(LNT_COUNTER(14), 0);
  tb.regs.irq_event(14, tb.cycle);
  tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
  tb.write(LNT_IRQ_STATUS, 1u << 14);
  tb.check_counters();
  note("%" PRIu64 " register accesses, REG_REFUSED %u", sweep.accesses, tb.regs.reg_refused);
}

}  // namespace lnt_tb
