// DMA records: formatter, parser, combined delay and the ring reader of host software
#ifndef LNT_RECORDS_H
#define LNT_RECORDS_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "lnt_track.h"

namespace lnt {

enum RecordType : unsigned { kRecordMeas = 1, kRecordSymbol = 2, kRecordDump = 3 };

constexpr unsigned kMeasRecordWords = 7;
constexpr unsigned kSymbolRecordWords = 2;
constexpr unsigned kDumpRecordWords = 12;
constexpr uint32_t kDelayModulus = 515592000u;
constexpr unsigned kRingMeas = 0;
constexpr unsigned kRingSymbol = 1;

// Words of a record of this type, 0 for a type that does not exist
unsigned record_words(unsigned type);
// Ring that carries a record of this type
unsigned record_ring(unsigned type);

struct RecordHeader {
  unsigned type = 0;
  unsigned channel = 0;
  unsigned gen = 0;
  unsigned epoch = 0;
};

struct MeasRecord {
  RecordHeader header{kRecordMeas, 0, 0, 0};
  unsigned mode = 0;
  unsigned state = 0;
  unsigned tag = 0;
  bool gap = false;
  bool comb_valid = false;
  bool pll_locked = false;
  bool code_locked = false;
  bool sc_locked = false;
  uint64_t index = 0;
  unsigned cn0 = 0;
  uint32_t frac = 0;
  unsigned tick = 0;
  uint32_t b1c_phase = 0;
  uint32_t b1c_cycles = 0;
  uint32_t b1i_phase = 0;
  uint32_t b1i_cycles = 0;
  uint32_t delay_frac = 0;
  uint32_t delay_int = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
};

struct SymbolRecord {
  RecordHeader header{kRecordSymbol, 0, 0, 0};
  unsigned kind = 0;
  unsigned tag = 0;
  int32_t re = 0;
  int32_t im = 0;
};

struct DumpRecord {
  RecordHeader header{kRecordDump, 0, 0, 0};
  unsigned epochs = 0;
  bool step_b1c = false;
  bool step_b1i = false;
  bool first = false;
  bool underrun = false;
  bool lost = false;
  unsigned slew_count = 0;
  uint32_t b1c_freq = 0;
  uint32_t b1i_freq = 0;
  uint32_t code_freq = 0;
  int32_t slew_rate = 0;
  CorrelatorSums re{};
  CorrelatorSums im{};
};

std::vector<uint64_t> format_record(const MeasRecord &record);
std::vector<uint64_t> format_record(const SymbolRecord &record);
std::vector<uint64_t> format_record(const DumpRecord &record);

// Parsers give false, with the reason, for words that break the format:
// another type or length, or a bit set where the format holds zero.
RecordHeader parse_header(uint64_t word);
bool parse_record(const std::vector<uint64_t> &words, MeasRecord &record, std::string &why);
bool parse_record(const std::vector<uint64_t> &words, SymbolRecord &record, std::string &why);
bool parse_record(const std::vector<uint64_t> &words, DumpRecord &record, std::string &why);

// Combined delay in T_s, 32 fraction bits, from a latched context
struct CombinedDelay {
  uint32_t integer = 0;
  uint32_t frac = 0;
};
CombinedDelay combined_delay(unsigned epoch, unsigned tick, uint32_t frac, uint32_t b1c_phase,
                             uint32_t b1i_phase);

// Records the model predicts. A measurement record gets its latched fields,
// header and combined delay here. Mode, state, tag, flags and C/N0 come from
// the sequencer and the discriminators, which the caller supplies.
DumpRecord expected_dump(const Integration &intg);
SymbolRecord expected_symbol(const Symbol &symbol);
MeasRecord expected_latch(const Latch &latch);

// Field-by-field comparison, empty when they agree. The measurement
// comparison covers the latched fields, the header and the combined delay.
std::string compare_records(const DumpRecord &expected, const DumpRecord &seen);
std::string compare_records(const SymbolRecord &expected, const SymbolRecord &seen);
std::string compare_latched(const MeasRecord &expected, const MeasRecord &seen);

std::string describe(const DumpRecord &record);
std::string describe(const MeasRecord &record);

// One ring as host software reads it: whole records from the read pointer up
// to the write pointer, words loaded from system memory, wrapping at SIZE.
class RingReader {
 public:
  struct Record {
    unsigned type = 0;
    uint32_t offset = 0;
    std::vector<uint64_t> words;
  };

  RingReader(unsigned ring = 0, uint64_t base = 0, uint32_t size = 16);
  void reset(uint64_t base, uint32_t size);
  // Every record in [rptr, wptr); false with the reason if the words do not
  // parse into whole records of this ring
  bool read(uint32_t wptr, const std::function<uint64_t(uint64_t)> &load,
            std::vector<Record> &records, std::string &why);
  uint32_t rptr() const { return rptr_; }
  uint32_t used(uint32_t wptr) const { return (wptr + size_ - rptr_) % size_; }
  uint64_t address(uint32_t offset) const { return base_ + 8ull * (offset % size_); }
  uint64_t base() const { return base_; }
  uint32_t size() const { return size_; }

 private:
  unsigned ring_;
  uint64_t base_;
  uint32_t size_;
  uint32_t rptr_ = 0;
};

}  // namespace lnt

#endif
