// DMA records: formatter, parser, combined delay and ring reader
#include "lnt_records.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>

#include "lnt_regs.h"

namespace lnt {

namespace {

constexpr uint64_t kLow32 = 0xFFFFFFFFull;
constexpr uint64_t kIndexMask = (uint64_t(1) << 48) - 1;

uint64_t field(uint64_t word, unsigned shift, uint64_t mask) { return (word >> shift) & mask; }

uint64_t put(uint64_t value, unsigned shift, uint64_t mask) { return (value & mask) << shift; }

uint64_t bit(bool value, unsigned shift) { return uint64_t(value ? 1 : 0) << shift; }

uint64_t header_bits(const RecordHeader &header) {
  return put(header.type, LNT_REC_HDR_TYPE_SHIFT, LNT_REC_HDR_TYPE_MASK) |
         put(header.channel, LNT_REC_HDR_CHANNEL_SHIFT, LNT_REC_HDR_CHANNEL_MASK) |
         put(header.gen, LNT_REC_HDR_GEN_SHIFT, LNT_REC_HDR_GEN_MASK) |
         put(header.epoch, LNT_REC_HDR_EPOCH_SHIFT, LNT_REC_HDR_EPOCH_MASK);
}

uint64_t pair(uint32_t low, uint32_t high) { return uint64_t(low) | (uint64_t(high) << 32); }

std::string text(const char *format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char *format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

// Header and length checks shared by the parsers. used is the mask of word 0
// bits the type defines above the header.
bool check_shape(const std::vector<uint64_t> &words, unsigned type, uint64_t used,
                 RecordHeader &header, std::string &why) {
  if (words.size() != record_words(type)) {
    why = text("%zu words for a record of type %u", words.size(), type);
    return false;
  }
  header = parse_header(words[0]);
  if (header.type != type) {
    why = text("header type %u, expected %u", header.type, type);
    return false;
  }
  const uint64_t defined = (uint64_t(1) << 30) - 1;
  const uint64_t spare = words[0] & ~(defined | used);
  if (spare != 0) {
    why = text("header word 0x%016" PRIx64 " sets undefined bits 0x%016" PRIx64, words[0], spare);
    return false;
  }
  return true;
}

template <typename T>
void differ(std::string &out, const char *name, T expected, T seen) {
  if (expected == seen) return;
  out += text(" %s 0x%" PRIx64 "/0x%" PRIx64, name, uint64_t(expected), uint64_t(seen));
}

}  // namespace

unsigned record_words(unsigned type) {
  switch (type) {
    case kRecordMeas:
      return kMeasRecordWords;
    case kRecordSymbol:
      return kSymbolRecordWords;
    case kRecordDump:
      return kDumpRecordWords;
    default:
      return 0;
  }
}

unsigned record_ring(unsigned type) { return type == kRecordMeas ? kRingMeas : kRingSymbol; }

RecordHeader parse_header(uint64_t word) {
  RecordHeader header;
  header.type = unsigned(field(word, LNT_REC_HDR_TYPE_SHIFT, LNT_REC_HDR_TYPE_MASK));
  header.channel = unsigned(field(word, LNT_REC_HDR_CHANNEL_SHIFT, LNT_REC_HDR_CHANNEL_MASK));
  header.gen = unsigned(field(word, LNT_REC_HDR_GEN_SHIFT, LNT_REC_HDR_GEN_MASK));
  header.epoch = unsigned(field(word, LNT_REC_HDR_EPOCH_SHIFT, LNT_REC_HDR_EPOCH_MASK));
  return header;
}

// Formatter

std::vector<uint64_t> format_record(const MeasRecord &r) {
  std::vector<uint64_t> words(kMeasRecordWords, 0);
  RecordHeader header = r.header;
  header.type = kRecordMeas;
  words[0] = header_bits(header) | put(r.mode, LNT_REC_MEAS_MODE_SHIFT, LNT_REC_MEAS_MODE_MASK) |
             put(r.state, LNT_REC_MEAS_STATE_SHIFT, LNT_REC_MEAS_STATE_MASK) |
             put(r.tag, LNT_REC_MEAS_TAG_SHIFT, LNT_REC_MEAS_TAG_MASK) |
             bit(r.gap, LNT_REC_MEAS_GAP_SHIFT) |
             bit(r.comb_valid, LNT_REC_MEAS_COMB_VALID_SHIFT) |
             bit(r.pll_locked, LNT_REC_MEAS_PLL_LOCKED_SHIFT) |
             bit(r.code_locked, LNT_REC_MEAS_CODE_LOCKED_SHIFT) |
             bit(r.sc_locked, LNT_REC_MEAS_SC_LOCKED_SHIFT);
  words[LNT_REC_MEAS_INDEX_WORD] =
      (r.index & kIndexMask) | put(r.cn0, LNT_REC_MEAS_CN0_SHIFT, LNT_REC_MEAS_CN0_MASK);
  words[LNT_REC_MEAS_CODE_WORD] =
      uint64_t(r.frac) | put(r.tick, LNT_REC_MEAS_TICK_SHIFT, LNT_REC_MEAS_TICK_MASK);
  words[LNT_REC_MEAS_B1C_WORD] = pair(r.b1c_phase, r.b1c_cycles);
  words[LNT_REC_MEAS_B1I_WORD] = pair(r.b1i_phase, r.b1i_cycles);
  words[LNT_REC_MEAS_DELAY_WORD] =
      uint64_t(r.delay_frac) |
      put(r.delay_int, LNT_REC_MEAS_DELAY_INT_SHIFT, LNT_REC_MEAS_DELAY_INT_MASK);
  words[LNT_REC_MEAS_FREQ_WORD] = pair(r.b1c_freq, r.b1i_freq);
  return words;
}

std::vector<uint64_t> format_record(const SymbolRecord &r) {
  std::vector<uint64_t> words(kSymbolRecordWords, 0);
  RecordHeader header = r.header;
  header.type = kRecordSymbol;
  words[0] = header_bits(header) | put(r.kind, LNT_REC_SYM_KIND_SHIFT, 1) |
             put(r.tag, LNT_REC_SYM_TAG_SHIFT, LNT_REC_SYM_TAG_MASK);
  words[LNT_REC_SYM_SUM_WORD] = pair(uint32_t(r.re), uint32_t(r.im));
  return words;
}

std::vector<uint64_t> format_record(const DumpRecord &r) {
  std::vector<uint64_t> words(kDumpRecordWords, 0);
  RecordHeader header = r.header;
  header.type = kRecordDump;
  words[0] = header_bits(header) |
             put(r.epochs, LNT_REC_DUMP_EPOCHS_SHIFT, LNT_REC_DUMP_EPOCHS_MASK) |
             bit(r.step_b1c, LNT_REC_DUMP_STEP_B1C_SHIFT) |
             bit(r.step_b1i, LNT_REC_DUMP_STEP_B1I_SHIFT) | bit(r.first, LNT_REC_DUMP_FIRST_SHIFT) |
             bit(r.underrun, LNT_REC_DUMP_UNDERRUN_SHIFT) | bit(r.lost, LNT_REC_DUMP_LOST_SHIFT) |
             put(r.slew_count, LNT_REC_DUMP_SLEW_COUNT_SHIFT, LNT_REC_DUMP_SLEW_COUNT_MASK);
  words[LNT_REC_DUMP_CARRIER_WORD] = pair(r.b1c_freq, r.b1i_freq);
  words[LNT_REC_DUMP_CODE_WORD] = pair(r.code_freq, uint32_t(r.slew_rate));
  for (unsigned k = 0; k < kCorrelators; ++k) {
    words[LNT_REC_DUMP_SUM_WORD(k)] = pair(uint32_t(r.re[k]), uint32_t(r.im[k]));
  }
  return words;
}

// Parser

bool parse_record(const std::vector<uint64_t> &words, MeasRecord &r, std::string &why) {
  const uint64_t used = (uint64_t(1) << 50) - (uint64_t(1) << 30);
  if (!check_shape(words, kRecordMeas, used, r.header, why)) return false;
  const uint64_t w0 = words[0];
  r.mode = unsigned(field(w0, LNT_REC_MEAS_MODE_SHIFT, LNT_REC_MEAS_MODE_MASK));
  r.state = unsigned(field(w0, LNT_REC_MEAS_STATE_SHIFT, LNT_REC_MEAS_STATE_MASK));
  r.tag = unsigned(field(w0, LNT_REC_MEAS_TAG_SHIFT, LNT_REC_MEAS_TAG_MASK));
  r.gap = field(w0, LNT_REC_MEAS_GAP_SHIFT, 1);
  r.comb_valid = field(w0, LNT_REC_MEAS_COMB_VALID_SHIFT, 1);
  r.pll_locked = field(w0, LNT_REC_MEAS_PLL_LOCKED_SHIFT, 1);
  r.code_locked = field(w0, LNT_REC_MEAS_CODE_LOCKED_SHIFT, 1);
  r.sc_locked = field(w0, LNT_REC_MEAS_SC_LOCKED_SHIFT, 1);
  const uint64_t w1 = words[LNT_REC_MEAS_INDEX_WORD];
  r.index = w1 & kIndexMask;
  r.cn0 = unsigned(field(w1, LNT_REC_MEAS_CN0_SHIFT, LNT_REC_MEAS_CN0_MASK));
  const uint64_t w2 = words[LNT_REC_MEAS_CODE_WORD];
  r.frac = uint32_t(w2);
  r.tick = unsigned(field(w2, LNT_REC_MEAS_TICK_SHIFT, LNT_REC_MEAS_TICK_MASK));
  if (w2 >> 47) {
    why = text("code word 0x%016" PRIx64 " sets bits above the tick count", w2);
    return false;
  }
  r.b1c_phase = uint32_t(words[LNT_REC_MEAS_B1C_WORD]);
  r.b1c_cycles = uint32_t(words[LNT_REC_MEAS_B1C_WORD] >> 32);
  r.b1i_phase = uint32_t(words[LNT_REC_MEAS_B1I_WORD]);
  r.b1i_cycles = uint32_t(words[LNT_REC_MEAS_B1I_WORD] >> 32);
  const uint64_t w5 = words[LNT_REC_MEAS_DELAY_WORD];
  r.delay_frac = uint32_t(w5);
  r.delay_int = uint32_t(field(w5, LNT_REC_MEAS_DELAY_INT_SHIFT, LNT_REC_MEAS_DELAY_INT_MASK));
  if (w5 >> 61) {
    why = text("delay word 0x%016" PRIx64 " sets bits above the delay integer", w5);
    return false;
  }
  r.b1c_freq = uint32_t(words[LNT_REC_MEAS_FREQ_WORD]);
  r.b1i_freq = uint32_t(words[LNT_REC_MEAS_FREQ_WORD] >> 32);
  return true;
}

bool parse_record(const std::vector<uint64_t> &words, SymbolRecord &r, std::string &why) {
  const uint64_t used = (uint64_t(1) << 39) - (uint64_t(1) << 30);
  if (!check_shape(words, kRecordSymbol, used, r.header, why)) return false;
  r.kind = unsigned(field(words[0], LNT_REC_SYM_KIND_SHIFT, 1));
  r.tag = unsigned(field(words[0], LNT_REC_SYM_TAG_SHIFT, LNT_REC_SYM_TAG_MASK));
  r.re = int32_t(uint32_t(words[LNT_REC_SYM_SUM_WORD]));
  r.im = int32_t(uint32_t(words[LNT_REC_SYM_SUM_WORD] >> 32));
  return true;
}

bool parse_record(const std::vector<uint64_t> &words, DumpRecord &r, std::string &why) {
  const uint64_t used = (uint64_t(1) << 56) - (uint64_t(1) << 30);
  if (!check_shape(words, kRecordDump, used, r.header, why)) return false;
  const uint64_t w0 = words[0];
  r.epochs = unsigned(field(w0, LNT_REC_DUMP_EPOCHS_SHIFT, LNT_REC_DUMP_EPOCHS_MASK));
  r.step_b1c = field(w0, LNT_REC_DUMP_STEP_B1C_SHIFT, 1);
  r.step_b1i = field(w0, LNT_REC_DUMP_STEP_B1I_SHIFT, 1);
  r.first = field(w0, LNT_REC_DUMP_FIRST_SHIFT, 1);
  r.underrun = field(w0, LNT_REC_DUMP_UNDERRUN_SHIFT, 1);
  r.lost = field(w0, LNT_REC_DUMP_LOST_SHIFT, 1);
  r.slew_count = unsigned(field(w0, LNT_REC_DUMP_SLEW_COUNT_SHIFT, LNT_REC_DUMP_SLEW_COUNT_MASK));
  r.b1c_freq = uint32_t(words[LNT_REC_DUMP_CARRIER_WORD]);
  r.b1i_freq = uint32_t(words[LNT_REC_DUMP_CARRIER_WORD] >> 32);
  r.code_freq = uint32_t(words[LNT_REC_DUMP_CODE_WORD]);
  r.slew_rate = int32_t(uint32_t(words[LNT_REC_DUMP_CODE_WORD] >> 32));
  for (unsigned k = 0; k < kCorrelators; ++k) {
    r.re[k] = int32_t(uint32_t(words[LNT_REC_DUMP_SUM_WORD(k)]));
    r.im[k] = int32_t(uint32_t(words[LNT_REC_DUMP_SUM_WORD(k)] >> 32));
  }
  return true;
}

// Combined delay

CombinedDelay combined_delay(unsigned epoch, unsigned tick, uint32_t frac, uint32_t b1c_phase,
                             uint32_t b1i_phase) {
  const uint64_t ticks = uint64_t(kTicksPerEpoch) * epoch + tick % kTicksPerEpoch;
  const uint64_t c = 14 * ((ticks << 32) + frac);
  const uint32_t s = uint32_t(2u * (b1c_phase - b1i_phase) - 0x80000000u);
  const int64_t d = int64_t(c) - int64_t(s);
  // Floor division by 2^32 of d + 2^31, which may be negative
  const int64_t shifted = d + (int64_t(1) << 31);
  const int64_t w = shifted >= 0 ? shifted / (int64_t(1) << 32)
                                 : -((-shifted + (int64_t(1) << 32) - 1) / (int64_t(1) << 32));
  const __int128 modulus = __int128(kDelayModulus) << 32;
  __int128 cd = (__int128(w) << 32) + s;
  cd %= modulus;
  if (cd < 0) cd += modulus;
  CombinedDelay delay;
  delay.integer = uint32_t(uint64_t(cd >> 32));
  delay.frac = uint32_t(uint64_t(cd) & kLow32);
  return delay;
}

// Expected records

DumpRecord expected_dump(const Integration &intg) {
  DumpRecord r;
  r.header = RecordHeader{kRecordDump, intg.channel, intg.gen, intg.epoch};
  r.epochs = intg.epochs;
  r.step_b1c = intg.step_b1c;
  r.step_b1i = intg.step_b1i;
  r.first = intg.first;
  r.slew_count = intg.slew_count;
  r.slew_rate = intg.slew_rate;
  r.b1c_freq = intg.b1c_freq;
  r.b1i_freq = intg.b1i_freq;
  r.code_freq = intg.code_freq;
  r.re = intg.re;
  r.im = intg.im;
  return r;
}

SymbolRecord expected_symbol(const Symbol &symbol) {
  SymbolRecord r;
  r.header = RecordHeader{kRecordSymbol, symbol.channel, symbol.gen, symbol.epoch};
  r.kind = symbol.kind;
  r.tag = symbol.tag;
  r.re = symbol.re;
  r.im = symbol.im;
  return r;
}

MeasRecord expected_latch(const Latch &latch) {
  const NcoContext &x = latch.context;
  MeasRecord r;
  r.header = RecordHeader{kRecordMeas, latch.channel, latch.gen, x.epoch};
  r.index = latch.sample;
  r.frac = x.frac;
  r.tick = x.tick;
  r.b1c_phase = uint32_t(x.b1c_phase);
  r.b1c_cycles = uint32_t(x.b1c_phase >> 32);
  r.b1i_phase = uint32_t(x.b1i_phase);
  r.b1i_cycles = uint32_t(x.b1i_phase >> 32);
  r.b1c_freq = x.b1c_freq;
  r.b1i_freq = x.b1i_freq;
  const CombinedDelay delay =
      combined_delay(x.epoch, x.tick, x.frac, uint32_t(x.b1c_phase), uint32_t(x.b1i_phase));
  r.delay_int = delay.integer;
  r.delay_frac = delay.frac;
  return r;
}

// Comparisons

std::string compare_records(const DumpRecord &e, const DumpRecord &s) {
  std::string out;
  differ(out, "channel", e.header.channel, s.header.channel);
  differ(out, "gen", e.header.gen, s.header.gen);
  differ(out, "epoch", e.header.epoch, s.header.epoch);
  differ(out, "N", e.epochs, s.epochs);
  differ(out, "step_b1c", e.step_b1c, s.step_b1c);
  differ(out, "step_b1i", e.step_b1i, s.step_b1i);
  differ(out, "first", e.first, s.first);
  differ(out, "underrun", e.underrun, s.underrun);
  differ(out, "lost", e.lost, s.lost);
  differ(out, "slew_count", e.slew_count, s.slew_count);
  differ(out, "slew_rate", uint32_t(e.slew_rate), uint32_t(s.slew_rate));
  differ(out, "W_C", e.b1c_freq, s.b1c_freq);
  differ(out, "W_I", e.b1i_freq, s.b1i_freq);
  differ(out, "W_K", e.code_freq, s.code_freq);
  for (unsigned k = 0; k < kCorrelators; ++k) {
    if (e.re[k] != s.re[k] || e.im[k] != s.im[k]) {
      out += text(" sum%u (%d,%d)/(%d,%d)", k, e.re[k], e.im[k], s.re[k], s.im[k]);
    }
  }
  return out;
}

std::string compare_records(const SymbolRecord &e, const SymbolRecord &s) {
  std::string out;
  differ(out, "channel", e.header.channel, s.header.channel);
  differ(out, "gen", e.header.gen, s.header.gen);
  differ(out, "epoch", e.header.epoch, s.header.epoch);
  differ(out, "kind", e.kind, s.kind);
  differ(out, "tag", e.tag, s.tag);
  differ(out, "re", uint32_t(e.re), uint32_t(s.re));
  differ(out, "im", uint32_t(e.im), uint32_t(s.im));
  return out;
}

std::string compare_latched(const MeasRecord &e, const MeasRecord &s) {
  std::string out;
  differ(out, "channel", e.header.channel, s.header.channel);
  differ(out, "gen", e.header.gen, s.header.gen);
  differ(out, "epoch", e.header.epoch, s.header.epoch);
  differ(out, "index", e.index, s.index);
  differ(out, "frac", e.frac, s.frac);
  differ(out, "tick", e.tick, s.tick);
  differ(out, "b1c_phase", e.b1c_phase, s.b1c_phase);
  differ(out, "b1c_cycles", e.b1c_cycles, s.b1c_cycles);
  differ(out, "b1i_phase", e.b1i_phase, s.b1i_phase);
  differ(out, "b1i_cycles", e.b1i_cycles, s.b1i_cycles);
  differ(out, "W_C", e.b1c_freq, s.b1c_freq);
  differ(out, "W_I", e.b1i_freq, s.b1i_freq);
  differ(out, "delay_int", e.delay_int, s.delay_int);
  differ(out, "delay_frac", e.delay_frac, s.delay_frac);
  return out;
}

std::string describe(const DumpRecord &r) {
  return text("dump ch %u gen %u epoch %u N %u first %d steps %d%d slew %d x %u W_C 0x%08x "
              "W_I 0x%08x W_K 0x%08x P_C (%d,%d)",
              r.header.channel, r.header.gen, r.header.epoch, r.epochs, r.first, r.step_b1c,
              r.step_b1i, r.slew_rate, r.slew_count, r.b1c_freq, r.b1i_freq, r.code_freq,
              r.re[kPilotP], r.im[kPilotP]);
}

std::string describe(const MeasRecord &r) {
  return text("meas ch %u gen %u epoch %u index %" PRIu64
              " mode %u state %u tag %u flags gap %d comb %d pll %d code %d sc %d cn0 %u "
              "tick %u frac 0x%08x delay %u+0x%08x",
              r.header.channel, r.header.gen, r.header.epoch, r.index, r.mode, r.state, r.tag,
              r.gap, r.comb_valid, r.pll_locked, r.code_locked, r.sc_locked, r.cn0, r.tick,
              r.frac, r.delay_int, r.delay_frac);
}

// Ring reader

RingReader::RingReader(unsigned ring, uint64_t base, uint32_t size)
    : ring_(ring), base_(base), size_(size) {}

void RingReader::reset(uint64_t base, uint32_t size) {
  base_ = base;
  size_ = size;
  rptr_ = 0;
}

bool RingReader::read(uint32_t wptr, const std::function<uint64_t(uint64_t)> &load,
                      std::vector<Record> &records, std::string &why) {
  if (wptr >= size_) {
    why = text("write pointer %u lies outside a ring of %u words", wptr, size_);
    return false;
  }
  while (rptr_ != wptr) {
    const uint32_t available = used(wptr);
    Record record;
    record.offset = rptr_;
    const uint64_t head = load(address(rptr_));
    record.type = parse_header(head).type;
    const unsigned length = record_words(record.type);
    if (length == 0 || record_ring(record.type) != ring_) {
      why = text("ring %u offset %u holds header 0x%016" PRIx64 ", not a record of this ring",
                 ring_, rptr_, head);
      return false;
    }
    if (length > available) {
      why = text("ring %u offset %u: a record of %u words, but only %u words lie before the "
                 "write pointer %u",
                 ring_, rptr_, length, available, wptr);
      return false;
    }
    for (unsigned k = 0; k < length; ++k) record.words.push_back(load(address(rptr_ + k)));
    rptr_ = (rptr_ + length) % size_;
    records.push_back(std::move(record));
  }
  return true;
}

}  // namespace lnt
