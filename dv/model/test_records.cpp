// Self-test of the record formatter, parser, combined delay and ring reader
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "lnt_model.h"
#include "lnt_records.h"

namespace {

int passed = 0;
int failed = 0;
bool verbose = false;

void check(bool condition, const std::string &name, const std::string &detail = "") {
  if (condition) {
    ++passed;
    if (verbose) std::printf("ok   %s %s\n", name.c_str(), detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string fmt(const char *format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

constexpr double kTwo32 = 4294967296.0;
constexpr double kFrameTs = 515592000.0;

uint64_t at(uint64_t value, unsigned low) { return value << low; }

// Bit positions as the record format tables print them
void test_layouts() {
  lnt::MeasRecord meas;
  meas.header = {lnt::kRecordMeas, 23, 0xA5, 17999};
  meas.mode = 5;
  meas.state = 8;
  meas.tag = 0xC3;
  meas.gap = true;
  meas.comb_valid = false;
  meas.pll_locked = true;
  meas.code_locked = false;
  meas.sc_locked = true;
  meas.index = 0xBEEF12345678ull;
  meas.cn0 = 0xABCD;
  meas.frac = 0x89ABCDEF;
  meas.tick = 20459;
  meas.b1c_phase = 0x11111111;
  meas.b1c_cycles = 0xFEDCBA98;
  meas.b1i_phase = 0x22222222;
  meas.b1i_cycles = 0x01234567;
  meas.delay_frac = 0x33333333;
  meas.delay_int = 515591999;
  meas.b1c_freq = 0x80000001;
  meas.b1i_freq = 0x7FFFFFFF;
  const std::vector<uint64_t> m = lnt::format_record(meas);
  const uint64_t m0 = at(1, 0) | at(23, 2) | at(0xA5, 7) | at(17999, 15) | at(5, 30) | at(8, 33) |
                      at(0xC3, 37) | at(1, 45) | at(0, 46) | at(1, 47) | at(0, 48) | at(1, 49);
  check(m.size() == 7, "measurement record has 7 words");
  check(m[0] == m0, "measurement word 0", fmt("0x%016" PRIx64 " / 0x%016" PRIx64, m[0], m0));
  check(m[1] == (0xBEEF12345678ull | at(0xABCD, 48)), "measurement word 1");
  check(m[2] == (0x89ABCDEFull | at(20459, 32)), "measurement word 2");
  check(m[3] == (0x11111111ull | at(0xFEDCBA98ull, 32)), "measurement word 3");
  check(m[4] == (0x22222222ull | at(0x01234567ull, 32)), "measurement word 4");
  check(m[5] == (0x33333333ull | at(515591999ull, 32)), "measurement word 5");
  check(m[6] == (0x80000001ull | at(0x7FFFFFFFull, 32)), "measurement word 6");

  lnt::SymbolRecord sym;
  sym.header = {lnt::kRecordSymbol, 7, 0x80, 20};
  sym.kind = 1;
  sym.tag = 0xFF;
  sym.re = -2;
  sym.im = 0x12345678;
  const std::vector<uint64_t> s = lnt::format_record(sym);
  check(s.size() == 2, "symbol record has 2 words");
  check(s[0] == (at(2, 0) | at(7, 2) | at(0x80, 7) | at(20, 15) | at(1, 30) | at(0xFF, 31)),
        "symbol word 0");
  check(s[1] == (0xFFFFFFFEull | at(0x12345678ull, 32)), "symbol word 1");

  lnt::DumpRecord dump;
  dump.header = {lnt::kRecordDump, 31, 0xFF, 0x7FFF};
  dump.epochs = 20;
  dump.step_b1c = true;
  dump.step_b1i = false;
  dump.first = true;
  dump.underrun = false;
  dump.lost = true;
  dump.slew_count = 0xFFFF;
  dump.b1c_freq = 0xDEADBEEF;
  dump.b1i_freq = 0x0BADF00D;
  dump.code_freq = 0x0D182A99;
  dump.slew_rate = -(1 << 26);
  for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
    dump.re[k] = int32_t(k * 1000) - 4000;
    dump.im[k] = -int32_t(k * 77);
  }
  const std::vector<uint64_t> d = lnt::format_record(dump);
  check(d.size() == 12, "dump record has 12 words");
  const uint64_t d0 = at(3, 0) | at(31, 2) | at(0xFF, 7) | at(0x7FFF, 15) | at(20, 30) |
                      at(1, 35) | at(0, 36) | at(1, 37) | at(0, 38) | at(1, 39) | at(0xFFFF, 40);
  check(d[0] == d0, "dump word 0", fmt("0x%016" PRIx64 " / 0x%016" PRIx64, d[0], d0));
  check(d[1] == (0xDEADBEEFull | at(0x0BADF00Dull, 32)), "dump word 1");
  check(d[2] == (0x0D182A99ull | at(0xFC000000ull, 32)), "dump word 2");
  bool sums = true;
  for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
    sums = sums && d[3 + k] == (uint64_t(uint32_t(dump.re[k])) | at(uint32_t(dump.im[k]), 32));
  }
  check(sums, "dump words 3 to 11 hold correlators 0 to 8");
}

void test_round_trip() {
  lnt::Rng rng(5);
  bool ok = true;
  for (int trial = 0; trial < 2000 && ok; ++trial) {
    lnt::DumpRecord d;
    d.header = {lnt::kRecordDump, unsigned(rng.below(24)), unsigned(rng.below(256)),
                unsigned(rng.below(18000))};
    d.epochs = 1 + unsigned(rng.below(20));
    d.step_b1c = rng.below(2);
    d.step_b1i = rng.below(2);
    d.first = rng.below(2);
    d.underrun = rng.below(2);
    d.lost = rng.below(2);
    d.slew_count = unsigned(rng.below(65536));
    d.b1c_freq = rng.next_u32();
    d.b1i_freq = rng.next_u32();
    d.code_freq = rng.next_u32();
    d.slew_rate = int32_t(rng.next_u32());
    for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
      d.re[k] = int32_t(rng.next_u32());
      d.im[k] = int32_t(rng.next_u32());
    }
    lnt::DumpRecord back;
    std::string why;
    ok = lnt::parse_record(lnt::format_record(d), back, why) &&
         lnt::compare_records(d, back).empty() && back.underrun == d.underrun &&
         back.lost == d.lost;

    lnt::MeasRecord m;
    m.header = {lnt::kRecordMeas, unsigned(rng.below(24)), unsigned(rng.below(256)),
                unsigned(rng.below(18000))};
    m.mode = unsigned(rng.below(6));
    m.state = unsigned(rng.below(9));
    m.tag = unsigned(rng.below(256));
    m.gap = rng.below(2);
    m.comb_valid = rng.below(2);
    m.pll_locked = rng.below(2);
    m.code_locked = rng.below(2);
    m.sc_locked = rng.below(2);
    m.index = rng.next() >> 16;
    m.cn0 = unsigned(rng.below(65536));
    m.frac = rng.next_u32();
    m.tick = unsigned(rng.below(20460));
    m.b1c_phase = rng.next_u32();
    m.b1c_cycles = rng.next_u32();
    m.b1i_phase = rng.next_u32();
    m.b1i_cycles = rng.next_u32();
    m.delay_frac = rng.next_u32();
    m.delay_int = uint32_t(rng.below(lnt::kDelayModulus));
    m.b1c_freq = rng.next_u32();
    m.b1i_freq = rng.next_u32();
    lnt::MeasRecord mb;
    ok = ok && lnt::parse_record(lnt::format_record(m), mb, why) &&
         lnt::compare_latched(m, mb).empty() && mb.mode == m.mode && mb.state == m.state &&
         mb.tag == m.tag && mb.gap == m.gap && mb.comb_valid == m.comb_valid &&
         mb.pll_locked == m.pll_locked && mb.code_locked == m.code_locked &&
         mb.sc_locked == m.sc_locked && mb.cn0 == m.cn0;

    lnt::SymbolRecord s;
    s.header = {lnt::kRecordSymbol, unsigned(rng.below(24)), unsigned(rng.below(256)),
                unsigned(rng.below(18000))};
    s.kind = unsigned(rng.below(2));
    s.tag = unsigned(rng.below(256));
    s.re = int32_t(rng.next_u32());
    s.im = int32_t(rng.next_u32());
    lnt::SymbolRecord sb;
    ok = ok && lnt::parse_record(lnt::format_record(s), sb, why) &&
         lnt::compare_records(s, sb).empty();
  }
  check(ok, "records survive formatting and parsing");

  std::string why;
  lnt::DumpRecord d;
  std::vector<uint64_t> words = lnt::format_record(d);
  words[0] |= uint64_t(1) << 60;
  check(!lnt::parse_record(words, d, why), "parser refuses a set undefined header bit", why);
  words = lnt::format_record(d);
  words.pop_back();
  check(!lnt::parse_record(words, d, why), "parser refuses a short record", why);
  lnt::MeasRecord m;
  check(!lnt::parse_record(lnt::format_record(lnt::SymbolRecord()), m, why),
        "parser refuses a record of another type", why);
  words = lnt::format_record(m);
  words[2] |= uint64_t(1) << 50;
  check(!lnt::parse_record(words, m, why), "parser refuses bits above the tick count", why);
}

// Delay in T_s as a double, for the property checks
double delay_of(const lnt::CombinedDelay &delay) {
  return double(delay.integer) + double(delay.frac) / kTwo32;
}

void test_combined_delay() {
  // c = 0.2 T_s and s = 0.9 T_s give -0.1 T_s, reported as 515,591,999.9
  const uint32_t frac_c = uint32_t(std::llround(0.2 / 14.0 * kTwo32));
  const uint32_t phase_c = uint32_t(std::llround(0.7 * kTwo32));
  lnt::CombinedDelay delay = lnt::combined_delay(0, 0, frac_c, phase_c, 0);
  check(delay.integer == 515591999 && std::fabs(double(delay.frac) / kTwo32 - 0.9) < 1e-8,
        "combined delay of c = 0.2 and s = 0.9",
        fmt("%u + %.9f", delay.integer, delay.frac / kTwo32));

  // c = 1.0 T_s and s = 0.5 T_s: c - s is 0.5, and the upper integer wins
  const uint32_t frac_one = uint32_t(0x100000000ull / 14);
  const uint64_t c_one = 14ull * frac_one;
  const uint32_t s_target = uint32_t(c_one - 0x80000000ull);
  // s = 2 (phi_C - phi_I) - 1/2, so phi_C = (s + 1/2) / 2
  const uint32_t phase_half = uint32_t((uint64_t(s_target) + 0x80000000ull) / 2);
  delay = lnt::combined_delay(0, 0, frac_one, phase_half, 0);
  check(delay.integer == 1 && delay.frac == s_target, "a tie of c - s rounds up",
        fmt("%u + 0x%08x", delay.integer, delay.frac));

  // Anywhere in the frame: the fraction is s and the delay lies within T_s/2 of c
  lnt::Rng rng(9);
  bool ok = true;
  std::string detail;
  for (int trial = 0; trial < 20000 && ok; ++trial) {
    const unsigned epoch = trial < 10 ? 17999 : unsigned(rng.below(18000));
    const unsigned tick = unsigned(rng.below(20460));
    const uint32_t frac = trial < 10 ? 0xFFFFFFFFu : rng.next_u32();
    const uint32_t phase_c = rng.next_u32();
    const uint32_t phase_i = rng.next_u32();
    delay = lnt::combined_delay(epoch, tick, frac, phase_c, phase_i);
    const double c = 14.0 * (2046.0 * epoch + tick % 2046 + frac / kTwo32);
    double s = 2.0 * (double(phase_c) - double(phase_i)) / kTwo32 - 0.5;
    s -= std::floor(s);
    double distance = delay_of(delay) - c;
    distance -= kFrameTs * std::round(distance / kFrameTs);
    const double frac_error = std::fabs(delay.frac / kTwo32 - s);
    ok = delay.integer < lnt::kDelayModulus && std::fabs(distance) <= 0.5 + 1e-6 &&
         (frac_error < 1e-6 || frac_error > 1.0 - 1e-6);
    if (!ok) {
      detail = fmt("E %u t %u f 0x%08x: delay %u + %.6f, c %.6f, s %.6f", epoch, tick, frac,
                   delay.integer, delay.frac / kTwo32, c, s);
    }
  }
  check(ok, "combined delay keeps s and lies within T_s/2 of c", detail);
}

void test_ring_reader() {
  constexpr uint64_t kBase = 0x12340000ull;
  constexpr uint32_t kSize = 40;
  std::map<uint64_t, uint64_t> memory;
  const auto load = [&](uint64_t addr) { return memory.count(addr) ? memory[addr] : 0; };
  uint32_t wptr = 30;
  const auto put_record = [&](const std::vector<uint64_t> &words) {
    for (uint64_t word : words) {
      memory[kBase + 8ull * wptr] = word;
      wptr = (wptr + 1) % kSize;
    }
  };

  lnt::RingReader ring(lnt::kRingSymbol, kBase, kSize);
  std::vector<lnt::RingReader::Record> records;
  std::string why;
  // Start the reader where the writer starts, near the end of the ring
  for (int k = 0; k < 3; ++k) put_record(lnt::format_record(lnt::SymbolRecord()));
  for (int k = 0; k < 2; ++k) put_record(std::vector<uint64_t>(1, 0));
  check(!ring.read(wptr, load, records, why), "a reader meeting filler words reports it", why);

  ring.reset(kBase, kSize);
  memory.clear();
  wptr = 0;
  for (int k = 0; k < 3; ++k) put_record(lnt::format_record(lnt::SymbolRecord()));
  records.clear();
  why.clear();
  check(ring.read(wptr, load, records, why) && records.size() == 3 && ring.rptr() == 6,
        "three symbol records read", why);

  lnt::DumpRecord dump;
  dump.header.epoch = 77;
  dump.re[8] = -5;
  put_record(lnt::format_record(lnt::SymbolRecord()));
  put_record(lnt::format_record(dump));
  put_record(lnt::format_record(dump));
  put_record(lnt::format_record(dump));
  records.clear();
  why.clear();
  const bool read_ok = ring.read(wptr, load, records, why);
  lnt::DumpRecord back;
  const bool wrapped = read_ok && records.size() == 4 && records[3].offset == 32 &&
                       lnt::parse_record(records[3].words, back, why) &&
                       lnt::compare_records(dump, back).empty();
  check(wrapped, "a dump record split across the ring end reads whole", why);
  check(ring.rptr() == (8u + 36u) % kSize && ring.used(wptr) == 0,
        "read pointer follows the records");

  put_record(lnt::format_record(dump));
  records.clear();
  why.clear();
  check(!ring.read((wptr + kSize - 3) % kSize, load, records, why),
        "a write pointer inside a record is reported", why);

  memory.clear();
  wptr = 0;
  put_record(lnt::format_record(lnt::SymbolRecord()));
  lnt::RingReader meas(lnt::kRingMeas, kBase, kSize);
  records.clear();
  why.clear();
  check(!meas.read(wptr, load, records, why), "a symbol record in ring 0 is reported", why);
}

}  // namespace

int main(int argc, char **argv) {
  verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_layouts();
  test_round_trip();
  test_combined_delay();
  test_ring_reader();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
