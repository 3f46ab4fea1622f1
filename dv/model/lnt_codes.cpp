// Harness codes and their packing for the code memory
#include "lnt_model.h"

namespace lnt {

const uint8_t kNhCode[kNhChips] = {0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0};

Chips random_chips(Rng &rng, size_t length) {
  Chips chips(length);
  uint64_t word = 0;
  for (size_t a = 0; a < length; ++a) {
    if ((a & 63) == 0) word = rng.next();
    chips[a] = uint8_t((word >> (a & 63)) & 1);
  }
  return chips;
}

std::vector<uint32_t> pack_chips(const Chips &chips) {
  std::vector<uint32_t> words((chips.size() + 31) / 32, 0);
  for (size_t a = 0; a < chips.size(); ++a) {
    if (chips[a] & 1) words[a >> 5] |= 1u << (a & 31);
  }
  return words;
}

Chips unpack_chips(const std::vector<uint32_t> &words, size_t length) {
  Chips chips(length, 0);
  for (size_t a = 0; a < length && (a >> 5) < words.size(); ++a) {
    chips[a] = uint8_t((words[a >> 5] >> (a & 31)) & 1);
  }
  return chips;
}

// Each field has its own stream, so adding a field later leaves the others alone
CodeSet make_codes(uint64_t seed) {
  CodeSet codes;
  Rng rng(seed);
  Rng b1i(rng.next());
  Rng pilot(rng.next());
  Rng data(rng.next());
  Rng secondary(rng.next());
  Rng bits(rng.next());
  Rng symbols(rng.next());
  codes.b1i = random_chips(b1i, kB1iChips);
  codes.b1c_pilot = random_chips(pilot, kB1cChips);
  codes.b1c_data = random_chips(data, kB1cChips);
  codes.secondary = random_chips(secondary, kSecondaryChips);
  codes.b1i_bits = random_chips(bits, kB1iBitsPerFrame);
  codes.b1c_symbols = random_chips(symbols, kB1cSymbolsPerFrame);
  return codes;
}

}  // namespace lnt
