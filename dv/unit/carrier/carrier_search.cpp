// Search of 3-bit carrier tables for each dither shape, by the mean wipe-off of a parked carrier
#include <algorithm>
#include <array>
#include <atomic>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <thread>
#include <vector>

namespace {

using Complex = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
constexpr unsigned kEntries = 32;
constexpr unsigned kQuarter = 8;
constexpr int kLevel = 3;
constexpr uint16_t kDitherSeed = 0xACE1u;
constexpr uint16_t kDitherMask = 0xB400u;

// Dither shapes

// Each shape maps the LFSR state D to the offset added to the 32-bit phase
struct Dither {
  std::string name;
  std::function<uint32_t(uint16_t)> offset;
};

// The two bytes of D are independent over the LFSR period, so a weighted sum
// of them gives a triangular or trapezoidal dither
uint32_t bytes(uint16_t d, unsigned low_weight, unsigned high_weight, unsigned shift) {
  return (uint32_t(d & 0xFFu) * low_weight + uint32_t(d >> 8) * high_weight) << shift;
}

// Byte-sum dithers over a grid of spans, in quarter steps
std::vector<Dither> grid_dithers() {
  std::vector<Dither> result;
  for (unsigned narrow = 0; narrow <= 16; ++narrow) {
    for (unsigned wide = std::max(narrow, 1u); wide <= 24; ++wide) {
      result.push_back({"bytes " + std::to_string(narrow) + "/4+" + std::to_string(wide) + "/4 steps",
                        [narrow, wide](uint16_t d) { return bytes(d, 2 * narrow, 2 * wide, 16); }});
    }
  }
  return result;
}

std::vector<Dither> dithers() {
  std::vector<Dither> result;
  for (unsigned steps = 1; steps <= 8; ++steps) {
    result.push_back({"uniform " + std::to_string(steps) + " steps",
                      [steps](uint16_t d) { return (uint32_t(d) * steps) << 11; }});
  }
  for (unsigned steps = 2; steps <= 8; ++steps) {
    result.push_back({"triangular " + std::to_string(steps) + " steps",
                      [steps](uint16_t d) { return bytes(d, steps, steps, 18); }});
  }
  // Trapezoids: a wide uniform part smoothed by a narrow one
  const unsigned pairs[][2] = {{1, 2}, {1, 3}, {2, 3}, {1, 4}, {2, 4}, {3, 4}, {1, 5}, {2, 5}, {2, 6}};
  for (const auto &pair : pairs) {
    const unsigned narrow = pair[0];
    const unsigned wide = pair[1];
    result.push_back({"trapezoid " + std::to_string(narrow) + "+" + std::to_string(wide) + " steps",
                      [narrow, wide](uint16_t d) { return bytes(d, 2 * narrow, 2 * wide, 18); }});
  }
  return result;
}

// Index weights. For a phase s / kSub of a step past an entry edge, weight j is
// the share of the LFSR period that reads the entry j steps on.
constexpr unsigned kSub = 256;
constexpr unsigned kMaxSpan = 12;

struct Weights {
  unsigned span = 0;  // entries touched, counting the first
  std::array<std::array<double, kMaxSpan>, kSub> w{};
  double mean_offset = 0.0;  // cycles
  Complex gain;              // dither's characteristic at the fundamental
};

Weights weights_of(const Dither &dither) {
  Weights result;
  std::vector<uint32_t> offsets;
  uint16_t d = kDitherSeed;
  do {
    offsets.push_back(dither.offset(d));
    d = uint16_t((d >> 1) ^ ((d & 1) ? kDitherMask : 0));
  } while (d != kDitherSeed);
  const double count = double(offsets.size());
  for (uint32_t u : offsets) {
    result.mean_offset += double(u) / 4294967296.0 / count;
    result.gain += std::polar(1.0, 2.0 * kPi * double(u) / 4294967296.0) / count;
  }
  for (unsigned s = 0; s < kSub; ++s) {
    const uint64_t phase = (uint64_t(s) << 27) / kSub;
    for (uint32_t u : offsets) {
      const unsigned j = unsigned((phase + u) >> 27);
      if (j >= kMaxSpan) {
        std::fprintf(stderr, "dither %s spans more than %u entries\n", dither.name.c_str(), kMaxSpan);
        std::exit(2);
      }
      result.w[s][j] += 1.0 / count;
      result.span = std::max(result.span, j + 1);
    }
  }
  return result;
}

// Tables

using Entry = std::array<int, 2>;  // cos, sin
using Quarter = std::array<Entry, kQuarter>;

// Entry k of the full table from the first quarter, turned by a quarter cycle
// per quarter
Complex entry(const Quarter &q, unsigned k) {
  Complex value(q[k % kQuarter][0], q[k % kQuarter][1]);
  for (unsigned r = 0; r < (k / kQuarter) % 4; ++r) value *= Complex(0.0, 1.0);
  return value;
}

// Fundamental of the table's staircase, for a carrier that sweeps it
Complex fundamental(const Quarter &q) {
  Complex sum(0.0, 0.0);
  for (unsigned k = 0; k < kEntries; ++k) {
    sum += entry(q, k) * std::polar(1.0, -2.0 * kPi * (double(k) + 0.5) / kEntries);
  }
  const double x = kPi / kEntries;
  return sum / double(kEntries) * (std::sin(x) / x);
}

double loss_db(const Quarter &q, const Weights &w) {
  double power = 0.0;
  for (unsigned k = 0; k < kQuarter; ++k) power += std::norm(entry(q, k));
  power /= kQuarter;
  return 10.0 * std::log10(std::norm(fundamental(q) * w.gain) / power);
}

struct Bias {
  double worst = 0.0;  // cycles
  double rms = 0.0;
  double at = 0.0;
};

// Angle of the mean wipe-off against the carrier, over one quarter cycle,
// about the rotation of the fundamental
Bias bias(const Quarter &q, const Weights &w, double reference) {
  Bias result;
  double sum = 0.0;
  for (unsigned k = 0; k < kQuarter; ++k) {
    for (unsigned s = 0; s < kSub; ++s) {
      Complex mean(0.0, 0.0);
      for (unsigned j = 0; j < w.span; ++j) mean += w.w[s][j] * entry(q, k + j);
      const double phase = (double(k) + double(s) / kSub) / kEntries;
      const double angle = std::arg(mean * std::polar(1.0, -2.0 * kPi * phase - reference)) / (2.0 * kPi);
      sum += angle * angle;
      if (std::abs(angle) > std::abs(result.worst)) {
        result.worst = angle;
        result.at = phase;
      }
    }
  }
  result.rms = std::sqrt(sum / (kQuarter * kSub));
  return result;
}

double reference_of(const Quarter &q, const Weights &w) { return std::arg(fundamental(q) * w.gain); }

// Entries allowed at each position: within the angle window of the entry's
// centre and of at least the given magnitude
std::vector<Entry> choices(unsigned k, double window_deg, double min_magnitude) {
  std::vector<Entry> result;
  const double centre = 2.0 * kPi * (double(k) + 0.5) / kEntries;
  for (int c = -kLevel; c <= kLevel; ++c) {
    for (int s = -kLevel; s <= kLevel; ++s) {
      const double magnitude = std::hypot(double(c), double(s));
      if (magnitude < min_magnitude) continue;
      double offset = std::atan2(double(s), double(c)) - centre;
      offset = std::remainder(offset, 2.0 * kPi);
      if (std::abs(offset) * 180.0 / kPi <= window_deg) result.push_back({c, s});
    }
  }
  return result;
}

// Best tables of one dither, exhaustive over the choices. The bias of the
// window that starts at entry k is known once entry k + span - 1 is placed,
// so a partial table is dropped as soon as one of its windows is past the bound.
struct Found {
  Quarter table{};
  Bias bias;
  double loss = 0.0;
};

double window_worst(const Quarter &q, const Weights &w, unsigned k, double reference) {
  double worst = 0.0;
  for (unsigned s = 0; s < kSub; ++s) {
    Complex mean(0.0, 0.0);
    for (unsigned j = 0; j < w.span; ++j) mean += w.w[s][j] * entry(q, k + j);
    const double phase = (double(k) + double(s) / kSub) / kEntries;
    worst = std::max(worst, std::abs(std::arg(mean * std::polar(1.0, -2.0 * kPi * phase - reference))) / (2.0 * kPi));
  }
  return worst;
}

struct SearchSettings {
  double window_deg = 24.0;
  double min_magnitude = 2.0;
  double bound = 0.0015;
  double max_loss_db = 0.5;
  bool mirror = false;
  unsigned keep = 8;
};

void place(unsigned k, Quarter &q, const std::vector<std::vector<Entry>> &options, const Weights &w,
           double reference, const SearchSettings &settings, double &bound, std::vector<Found> &best) {
  const unsigned free = settings.mirror ? kQuarter / 2 : kQuarter;
  if (k == free) {
    // Windows that wrap into the next quarter
    for (unsigned start = kQuarter - std::min(kQuarter, w.span - 1); start < kQuarter; ++start) {
      if (window_worst(q, w, start, reference) > bound) return;
    }
    Found found;
    found.table = q;
    found.loss = loss_db(q, w);
    if (-found.loss > settings.max_loss_db) return;
    found.bias = bias(q, w, reference_of(q, w));
    if (std::abs(found.bias.worst) > bound) return;
    best.push_back(found);
    std::sort(best.begin(), best.end(),
              [](const Found &a, const Found &b) { return std::abs(a.bias.worst) < std::abs(b.bias.worst); });
    if (best.size() > settings.keep) best.resize(settings.keep);
    if (best.size() == settings.keep) bound = std::abs(best.back().bias.worst);
    return;
  }
  for (const Entry &e : options[k]) {
    q[k] = e;
    if (settings.mirror) q[kQuarter - 1 - k] = {e[1], e[0]};
    // The window ending at the newest fixed entry
    bool pruned = false;
    if (!settings.mirror && k + 1 >= w.span) pruned = window_worst(q, w, k + 1 - w.span, reference) > bound * 1.02;
    if (!pruned) place(k + 1, q, options, w, reference, settings, bound, best);
  }
}

std::vector<Found> search(const Weights &w, const SearchSettings &settings) {
  std::vector<std::vector<Entry>> options;
  for (unsigned k = 0; k < kQuarter; ++k) options.push_back(choices(k, settings.window_deg, settings.min_magnitude));
  // The rotation of a table with the mirror symmetry is the dither's own. Others
  // are pruned against that rotation with a small margin and judged against
  // their own fundamental at the end.
  const double reference = 2.0 * kPi * w.mean_offset;
  double bound = settings.bound;
  std::vector<Found> best;
  Quarter q{};
  place(0, q, options, w, reference, settings, bound, best);
  return best;
}

void print_table(const Quarter &q) {
  std::printf("cos");
  for (unsigned k = 0; k < kQuarter; ++k) std::printf(" %2d", q[k][0]);
  std::printf("  sin");
  for (unsigned k = 0; k < kQuarter; ++k) std::printf(" %2d", q[k][1]);
}


// Phase correction. A small offset, looked up by the carrier phase's position
// within its quarter cycle, is added to the phase beside the dither. Cell
// offsets are in 1/kSub of a step.
constexpr unsigned kCellsPerStep = 8;
constexpr unsigned kCellWidth = kSub / kCellsPerStep;
constexpr unsigned kCells = kQuarter * kCellsPerStep;

Complex corrected_mean(const Quarter &q, const Weights &w, unsigned k, unsigned s, int offset) {
  // Kept positive by a full cycle, which entry() turns back
  const int position = int(k * kSub + s) + offset + int(4 * kQuarter * kSub);
  const unsigned base = unsigned(position) / kSub;
  const unsigned sub = unsigned(position) % kSub;
  Complex mean(0.0, 0.0);
  for (unsigned j = 0; j < w.span; ++j) mean += w.w[sub][j] * entry(q, base + j);
  return mean;
}

struct Correction {
  std::array<int, kCells> offset{};
  Bias bias;
  double loss = 0.0;
};

Complex corrected_fundamental(const Quarter &q, const Weights &w, const std::array<int, kCells> &offset) {
  Complex sum(0.0, 0.0);
  for (unsigned k = 0; k < kQuarter; ++k) {
    for (unsigned s = 0; s < kSub; ++s) {
      const double phase = (double(k) + double(s) / kSub) / kEntries;
      sum += corrected_mean(q, w, k, s, offset[(k * kSub + s) / kCellWidth]) * std::polar(1.0, -2.0 * kPi * phase);
    }
  }
  return sum / double(kQuarter * kSub);
}

Bias corrected_bias(const Quarter &q, const Weights &w, const std::array<int, kCells> &offset, double reference) {
  Bias result;
  double sum = 0.0;
  for (unsigned k = 0; k < kQuarter; ++k) {
    for (unsigned s = 0; s < kSub; ++s) {
      const double phase = (double(k) + double(s) / kSub) / kEntries;
      const Complex mean = corrected_mean(q, w, k, s, offset[(k * kSub + s) / kCellWidth]);
      const double angle = std::arg(mean * std::polar(1.0, -2.0 * kPi * phase - reference)) / (2.0 * kPi);
      sum += angle * angle;
      if (std::abs(angle) > std::abs(result.worst)) {
        result.worst = angle;
        result.at = phase;
      }
    }
  }
  result.rms = std::sqrt(sum / (kQuarter * kSub));
  return result;
}

Correction correct(const Quarter &q, const Weights &w, int limit) {
  Correction result;
  double reference = reference_of(q, w);
  for (unsigned pass = 0; pass < 3; ++pass) {
    for (unsigned cell = 0; cell < kCells; ++cell) {
      double best = 1e9;
      for (int c = -limit; c <= limit; ++c) {
        double worst = 0.0;
        for (unsigned i = 0; i < kCellWidth; ++i) {
          const unsigned x = cell * kCellWidth + i;
          const unsigned k = x / kSub;
          const unsigned s = x % kSub;
          const double phase = (double(k) + double(s) / kSub) / kEntries;
          const Complex mean = corrected_mean(q, w, k, s, c);
          worst = std::max(worst, std::abs(std::arg(mean * std::polar(1.0, -2.0 * kPi * phase - reference))));
        }
        if (worst < best) {
          best = worst;
          result.offset[cell] = c;
        }
      }
    }
    reference = std::arg(corrected_fundamental(q, w, result.offset));
  }
  result.bias = corrected_bias(q, w, result.offset, reference);
  double power = 0.0;
  for (unsigned k = 0; k < kQuarter; ++k) power += std::norm(entry(q, k));
  result.loss = 10.0 * std::log10(std::norm(corrected_fundamental(q, w, result.offset)) / (power / kQuarter));
  return result;
}

constexpr Quarter kSpecified = {{{3, 0}, {2, 1}, {3, 1}, {3, 3}, {3, 3}, {1, 3}, {1, 2}, {0, 3}}};

int usage() {
  std::fprintf(stderr, "usage: carrier_search [--window DEG] [--min-magnitude M] [--bound CYCLES] [--max-loss DB]"
                       " [--mirror] [--keep N] [--dither NAME]\n");
  return 2;
}

}  // namespace

int main(int argc, char **argv) {
  SearchSettings settings;
  std::string only;
  bool grid = false;
  int correction_limit = 0;
  for (int i = 1; i < argc; ++i) {
    const std::string option = argv[i];
    const bool has_value = i + 1 < argc;
    if (option == "--correct" && has_value) {
      correction_limit = std::atoi(argv[++i]);
    } else if (option == "--grid") {
      grid = true;
    } else if (option == "--mirror") {
      settings.mirror = true;
    } else if (option == "--window" && has_value) {
      settings.window_deg = std::atof(argv[++i]);
    } else if (option == "--min-magnitude" && has_value) {
      settings.min_magnitude = std::atof(argv[++i]);
    } else if (option == "--bound" && has_value) {
      settings.bound = std::atof(argv[++i]);
    } else if (option == "--max-loss" && has_value) {
      settings.max_loss_db = std::atof(argv[++i]);
    } else if (option == "--keep" && has_value) {
      settings.keep = unsigned(std::atoi(argv[++i]));
    } else if (option == "--dither" && has_value) {
      only = argv[++i];
    } else {
      return usage();
    }
  }

  const std::vector<Dither> all = grid ? grid_dithers() : dithers();
  std::vector<Weights> weights(all.size());
  std::vector<std::vector<Found>> found(all.size());
  std::atomic<size_t> next{0};
  std::vector<std::thread> workers;
  for (unsigned t = 0; t < std::max(1u, std::thread::hardware_concurrency()); ++t) {
    workers.emplace_back([&]() {
      for (size_t i = next++; i < all.size(); i = next++) {
        if (!only.empty() && all[i].name != only) continue;
        weights[i] = weights_of(all[i]);
        found[i] = search(weights[i], settings);
      }
    });
  }
  for (auto &worker : workers) worker.join();

  std::printf("Carrier tables by dither, %s, entries within %.0f degrees of their centres and of magnitude %.1f or more\n",
              settings.mirror ? "symmetric about 45 degrees" : "any first quarter", settings.window_deg,
              settings.min_magnitude);
  std::printf("Bias is the mean wipe-off's angle against the carrier over %u phases a step, in cycles\n\n", kSub);
  for (size_t i = 0; i < all.size(); ++i) {
    if (!only.empty() && all[i].name != only) continue;
    const Weights &w = weights[i];
    const Bias shipped = bias(kSpecified, w, reference_of(kSpecified, w));
    std::printf("%s: %u entries touched, mean offset %.4f cycle, dither gain %.3f dB\n", all[i].name.c_str(), w.span,
                w.mean_offset, 20.0 * std::log10(std::abs(w.gain)));
    std::printf("  specified table: worst %.5f, RMS %.5f, loss %.3f dB\n", std::abs(shipped.worst), shipped.rms,
                loss_db(kSpecified, w));
    if (correction_limit > 0) {
      const Correction c = correct(kSpecified, w, correction_limit);
      std::printf("  specified table with phase correction: worst %.5f at %.4f, RMS %.5f, loss %.3f dB, offsets",
                  std::abs(c.bias.worst), c.bias.at, c.bias.rms, c.loss);
      for (int o : c.offset) std::printf(" %d", o);
      std::printf("\n");
    }
    if (found[i].empty()) std::printf("  no table within the bound of %.5f cycle\n", settings.bound);
    for (const Found &f : found[i]) {
      std::printf("  worst %.5f at %.4f, RMS %.5f, loss %.3f dB  ", std::abs(f.bias.worst), f.bias.at, f.bias.rms,
                  f.loss);
      print_table(f.table);
      std::printf("\n");
    }
  }
  return 0;
}
