// Mode 1 reacquisition handoffs through the acquisition model: the acq_reacq stimulus and a trial sweep
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "lnt_acq_model.h"
#include "lnt_model.h"

namespace {

using Complex = std::complex<double>;

constexpr double kTwo32 = 4294967296.0;
constexpr double kCn0 = 60.0;
constexpr double kQuantizerGain = 24.0;
constexpr uint32_t kStep = 26844;  // DOPP_STEP of acq_reacq, about 250 Hz
constexpr unsigned kBins = 3;
constexpr uint32_t kRatio = lnt::kAcqRatioReset;
constexpr uint32_t kCenter = uint32_t(0u - lnt::kLoopFScReset);

double word_hz(double word) { return word * lnt::kSampleRate / kTwo32; }

uint32_t hz_word(double hz) { return uint32_t(int32_t(std::llround(hz * kTwo32 / lnt::kSampleRate))); }

// The test's stimulus: the satellite of the first run and the start tick the
// signal returns with, drawn from the bench generator in the test's order
struct Stimulus {
  lnt::SatelliteParams first;
  lnt::SatelliteParams back;
  uint64_t signal_seed = 0;
};

Stimulus draw_stimulus(uint64_t seed) {
  lnt::Rng rng(seed);
  Stimulus s;
  const double magnitude = 800.0 + 1700.0 * rng.uniform();
  const double doppler = rng.uniform() < 0.5 ? -magnitude : magnitude;
  s.first.cn0_dbhz = kCn0;
  s.first.doppler_hz = doppler;
  s.first.doppler_rate_hz_s = 0.0;
  s.first.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  s.first.carrier_phase_cycles = rng.uniform();

  // Every switch of the signal restores the generator and draws the plan's
  // seed, so the start tick of the return is the draw after the seed
  s.signal_seed = rng.next() >> 8;
  s.back = s.first;
  s.back.start_tick = rng.uniform() * lnt::kTicksPerFrame;
  return s;
}

// Delivered samples from first on. Synthesizer sample 0 is delivered at
// offset, and the samples before it are noise of the same level.
std::vector<lnt::AcqSample> delivered(const lnt::SatelliteParams &params, uint64_t signal_seed,
                                      uint64_t offset, uint64_t first, size_t count) {
  lnt::QuantizerConfig config;
  config.bits = 8;
  config.gain = kQuantizerGain;
  lnt::Quantizer quantizer(config);
  lnt::Quantizer before_quantizer(config);
  lnt::Synthesizer synth(signal_seed * 3 + 1, 1.0);
  synth.add(params, lnt::make_codes(signal_seed * 101));
  lnt::Synthesizer noise(signal_seed * 7 + 5, 1.0);
  std::vector<lnt::AcqSample> out;
  out.reserve(count);
  for (uint64_t n = first; n < first + count; ++n) {
    lnt::RawSample raw;
    if (n < offset) {
      raw = before_quantizer.quantize(noise.next(), n);
    } else {
      while (synth.index() < n - offset) {
        const uint64_t k = synth.index();
        quantizer.quantize(synth.next(), k);
      }
      const uint64_t k = synth.index();
      raw = quantizer.quantize(synth.next(), k);
    }
    lnt::AcqSample sample;
    sample.i = int8_t(raw.i);
    sample.q = int8_t(raw.q);
    out.push_back(sample);
  }
  return out;
}

lnt::AcqGrid first_grid(uint32_t d_last) {
  lnt::AcqGrid grid;
  grid.dopp_start = lnt::acq_sequencer_start(true, d_last, 0, kStep, kBins);
  grid.dopp_step = kStep;
  grid.bins = kBins;
  grid.coh = 0;
  grid.boc = false;
  return grid;
}

// Sign of B1I (NH times data bit) in the epoch that holds tick position p
int b1i_sign(const lnt::CodeSet &codes, double p) {
  const uint64_t epoch = uint64_t(std::floor(p / lnt::kTicksPerEpoch));
  const int nh = lnt::chip_sign(lnt::kNhCode[epoch % lnt::kNhChips]);
  const int bit = lnt::chip_sign(codes.b1i_bits[(epoch / lnt::kEpochsPerB1iBit) % lnt::kB1iBitsPerFrame]);
  return nh * bit;
}

// Where the epoch edge falls in each 1 ms block of a snapshot, and whether the
// B1I sign changes there
std::string block_edges(const lnt::Satellite &sat, uint64_t n0) {
  std::string text;
  const double per_sample = lnt::kTickRate / lnt::kSampleRate;
  for (unsigned block = 0; block < 4; ++block) {
    const uint64_t start = n0 + uint64_t(block) * 40000;
    const double p = sat.tick_position(start);
    const double into = std::fmod(p, double(lnt::kTicksPerEpoch));
    const double edge = (lnt::kTicksPerEpoch - into) / per_sample / 40000.0;
    const bool flips = b1i_sign(sat.codes(), p) != b1i_sign(sat.codes(), p + lnt::kTicksPerEpoch - into + 0.5);
    char part[64];
    std::snprintf(part, sizeof part, " [edge at %.3f ms, %s]", edge, flips ? "sign change" : "no change");
    text += part;
  }
  return text;
}

// Floating-point check of the model's bins: the delivered samples correlated
// with the exact B1I replica at the truth's code phase, four 1 ms blocks
// summed non-coherently
double exact_power(const std::vector<lnt::AcqSample> &samples, const lnt::Satellite &sat, uint64_t n0,
                   uint32_t center, uint32_t w_b) {
  const double hz = word_hz(double(int32_t(center + w_b)));
  double total = 0.0;
  for (unsigned block = 0; block < 4; ++block) {
    Complex sum(0.0, 0.0);
    for (unsigned k = 0; k < 40000; ++k) {
      const unsigned j = block * 40000 + k;
      const double p = sat.tick_position(n0 + j);
      const unsigned chip = unsigned(std::fmod(p, double(lnt::kB1iChips)));
      const double replica = lnt::chip_sign(sat.codes().b1i[chip]);
      const Complex x(samples[j].i, samples[j].q);
      sum += x * replica * lnt::phasor(-hz * double(j) / lnt::kSampleRate);
    }
    total += std::norm(sum);
  }
  return total;
}

// The same for the noise-free B1I component, the shape an NH change gives
double signal_power(const lnt::Satellite &sat, uint64_t n0, double offset_hz) {
  const double truth_hz = word_hz(lnt::acq_true_doppler(sat, true)) + word_hz(double(int32_t(kCenter)));
  double total = 0.0;
  for (unsigned block = 0; block < 4; ++block) {
    Complex sum(0.0, 0.0);
    for (unsigned k = 0; k < 40000; k += 4) {
      const uint64_t n = n0 + block * 40000 + k;
      const double p = sat.tick_position(n);
      const unsigned chip = unsigned(std::fmod(p, double(lnt::kB1iChips)));
      const double replica = lnt::chip_sign(sat.codes().b1i[chip]);
      sum += sat.components(n).b1i * replica *
             lnt::phasor(-(truth_hz + offset_hz) * double(n - n0) / lnt::kSampleRate);
    }
    total += std::norm(sum);
  }
  return total;
}

// Model search of one snapshot
lnt::AcqResult search_at(const std::vector<lnt::AcqSample> &stream, uint64_t stream_first, uint64_t s0,
                         const lnt::Chips &code, const lnt::AcqGrid &grid) {
  const lnt::AcqSnapshot snapshot = lnt::acq_capture(stream, stream_first, s0, kCenter);
  return lnt::acq_search(snapshot, code, grid, kRatio);
}

void print_bins(const char *what, const std::vector<lnt::AcqSample> &stream, uint64_t stream_first,
                uint64_t s0, const lnt::Chips &code, const lnt::AcqGrid &grid, const lnt::Satellite &sat,
                uint64_t offset, double truth_word) {
  const lnt::AcqSnapshot snapshot = lnt::acq_capture(stream, stream_first, s0, kCenter);
  const std::vector<lnt::AcqSample> own(stream.begin() + long(s0 - stream_first),
                                        stream.begin() + long(s0 - stream_first) + lnt::kAcqCaptureSamples);
  for (unsigned b = 0; b < grid.bins; ++b) {
    const lnt::AcqBinSums sums = lnt::acq_bin(snapshot, code, grid, b);
    size_t best = 0;
    for (size_t j = 1; j < sums.values.size(); ++j) {
      if (sums.values[j] > sums.values[best]) best = j;
    }
    const uint32_t w_b = grid.dopp_start + b * grid.dopp_step;
    const double exact = exact_power(own, sat, s0 - offset, kCenter, w_b);
    std::printf("  %s bin %u: W_b %d, %+.1f Hz from the truth, model V %u at h %u, floating-point power %.4g\n",
                what, b, int32_t(w_b), word_hz(double(int32_t(w_b)) - truth_word), sums.values[best],
                sums.hypotheses[best], exact);
  }
}

int case_mode(int argc, char **argv) {
  uint64_t seed = 1;
  uint64_t s0_confirm = 2325734;
  uint32_t d_last = 211819;
  uint32_t h_seen = 1303;
  uint32_t w_seen = 158131;
  uint64_t tries_index = 2084861;
  for (int k = 2; k + 1 < argc; k += 2) {
    const std::string key = argv[k];
    const uint64_t value = std::strtoull(argv[k + 1], nullptr, 0);
    if (key == "--seed") seed = value;
    else if (key == "--s0-confirm") s0_confirm = value;
    else if (key == "--d-last") d_last = uint32_t(value);
    else if (key == "--h") h_seen = uint32_t(value);
    else if (key == "--w-b") w_seen = uint32_t(value);
    else if (key == "--tries-index") tries_index = value;
    else {
      std::fprintf(stderr, "unknown option %s\n", key.c_str());
      return 2;
    }
  }
  const Stimulus stim = draw_stimulus(seed);
  const lnt::CodeSet codes = lnt::make_codes(stim.signal_seed * 101);
  const lnt::Satellite sat(stim.back, codes, 1.0);
  const double truth = lnt::acq_true_doppler(sat, true);
  std::printf("case: seed %" PRIu64 ", fD %.2f Hz, B1I truth %.2f Hz (word %.0f), D_last %d (%.1f Hz, %+.1f Hz)\n",
              seed, stim.back.doppler_hz, word_hz(truth), truth, int32_t(d_last),
              word_hz(double(int32_t(d_last))), word_hz(double(int32_t(d_last)) - truth));

  // The return's offset: the delivered index of synthesizer sample 0, which
  // must put the truth at S0' on the seen hypothesis
  const uint32_t n_h = 2 * lnt::kB1iChips;
  std::vector<uint64_t> offsets;
  for (uint64_t o = tries_index; o < tries_index + 2000; ++o) {
    const double h = lnt::acq_true_hypothesis(sat, s0_confirm - o, false);
    double d = std::fabs(h - double(h_seen));
    d = std::min(d, double(n_h) - d);
    if (d < 0.25) offsets.push_back(o);
  }
  if (offsets.empty()) {
    std::printf("case: no offset within 2,000 samples of the failed try puts the truth at h %u\n", h_seen);
    return 1;
  }

  const uint64_t stream_first = tries_index - 1000;
  const size_t count = size_t(s0_confirm + lnt::kAcqCaptureSamples - stream_first) + 16;
  bool reproduced = false;
  for (uint64_t offset : offsets) {
    const std::vector<lnt::AcqSample> stream = delivered(stim.back, stim.signal_seed, offset, stream_first, count);
    const double h_truth = lnt::acq_true_hypothesis(sat, s0_confirm - offset, false);
    std::printf("case: offset %" PRIu64 ", truth at S0' %" PRIu64 " is h %.2f\n", offset, s0_confirm, h_truth);

    // Confirmation as the engine ran it, centred on the seen phase
    lnt::AcqGrid confirm = first_grid(d_last);
    confirm.dopp_step = kStep >> 1;
    confirm.bins = lnt::kAcqConfirmBins;
    confirm.dopp_start = w_seen;
    confirm.narrow = true;
    confirm.centre = h_seen;
    const lnt::AcqResult c = search_at(stream, stream_first, s0_confirm, codes.b1i, confirm);
    std::printf("case: model confirmation at S0' %" PRIu64 ": DETECTED %d, h %u, W_b %d (%.1f Hz), peak %u, second %u\n",
                s0_confirm, c.detected, c.code_phase, int32_t(c.doppler), word_hz(double(int32_t(c.doppler))),
                c.peak, c.second);
    const bool same = c.detected && c.code_phase == h_seen && c.doppler == w_seen;
    std::printf("case: %s the run's confirmation (h %u, W_b %d)\n", same ? "reproduces" : "does not reproduce",
                h_seen, int32_t(w_seen));
    if (!same) continue;
    reproduced = true;
    std::printf("case: S0' blocks:%s\n", block_edges(sat, s0_confirm - offset).c_str());
    print_bins("confirmation", stream, stream_first, s0_confirm, codes.b1i, confirm, sat, offset, truth);

    // First searches on the snapshots that may have preceded it. The first
    // snapshot starts one search time before S0' and a few samples either side
    // of the signal's return.
    const uint64_t search_samples = lnt::kAcqCaptureSamples + (kBins * 8 * 32004 + 2100 + 250) / 10;
    for (int64_t shift = -300; shift <= 100; shift += 50) {
      const uint64_t s0 = s0_confirm - search_samples + uint64_t(shift);
      const lnt::AcqGrid grid = first_grid(d_last);
      const lnt::AcqResult f = search_at(stream, stream_first, s0, codes.b1i, grid);
      const lnt::AcqGrid carried = lnt::acq_confirm_grid(grid, f.code_phase, f.doppler, s0, s0_confirm);
      const lnt::AcqResult fc = search_at(stream, stream_first, s0_confirm, codes.b1i, carried);
      std::printf("case: first snapshot S0 %" PRIu64 " (%+" PRId64 " from the return): DETECTED %d, bin %u "
                  "(%+.1f Hz from the truth), h %u; its confirmation: DETECTED %d, h %u, %+.1f Hz from the truth\n",
                  s0, int64_t(s0) - int64_t(offset), f.detected, f.bin,
                  word_hz(double(int32_t(f.doppler)) - truth), f.code_phase, fc.detected, fc.code_phase,
                  word_hz(double(int32_t(fc.doppler)) - truth));
      if (shift == -300) {
        std::printf("case: S0 blocks:%s\n", block_edges(sat, s0 > offset ? s0 - offset : 0).c_str());
        print_bins("first search", stream, stream_first, s0, codes.b1i, grid, sat, offset, truth);
      }
    }

    // The shape alone: noise-free B1I power against the offset from the truth
    std::printf("case: noise-free B1I power at S0' against the offset from the truth:");
    const double zero = signal_power(sat, s0_confirm - offset, 0.0);
    for (int f = -875; f <= 875; f += 125) {
      std::printf(" %+d Hz %.3f%s", f, signal_power(sat, s0_confirm - offset, f) / zero, f == 875 ? "\n" : ",");
    }
  }
  return reproduced ? 0 : 1;
}

// Trials: a signal at the truth, D_last a few hertz off, a first search of
// the test's window and the confirmation, over random code and NH phases
int sweep_mode(int argc, char **argv) {
  unsigned trials = 40;
  uint64_t seed = 11;
  for (int k = 2; k + 1 < argc; k += 2) {
    const std::string key = argv[k];
    const uint64_t value = std::strtoull(argv[k + 1], nullptr, 0);
    if (key == "--trials") trials = unsigned(value);
    else if (key == "--seed") seed = value;
    else {
      std::fprintf(stderr, "unknown option %s\n", key.c_str());
      return 2;
    }
  }
  lnt::Rng rng(seed);
  const double confirm_hz = word_hz(double(kStep >> 1));
  std::vector<unsigned> histogram(9, 0);
  unsigned detected = 0;
  double worst = 0.0;
  for (unsigned t = 0; t < trials; ++t) {
    lnt::SatelliteParams p;
    p.cn0_dbhz = kCn0;
    const double magnitude = 800.0 + 1700.0 * rng.uniform();
    p.doppler_hz = rng.uniform() < 0.5 ? -magnitude : magnitude;
    p.start_tick = rng.uniform() * lnt::kTicksPerFrame;
    p.carrier_phase_cycles = rng.uniform();
    const uint64_t signal_seed = rng.next() >> 8;
    const lnt::CodeSet codes = lnt::make_codes(signal_seed * 101);
    const lnt::Satellite sat(p, codes, 1.0);
    const double truth = lnt::acq_true_doppler(sat, true);
    const uint32_t d_last = uint32_t(int64_t(std::llround(truth)) + int64_t(hz_word((rng.uniform() - 0.5) * 20.0)));

    const uint64_t s0 = 1000;
    const uint64_t search_samples = lnt::kAcqCaptureSamples + (kBins * 8 * 32004 + 2100 + 250) / 10;
    const uint64_t s0_confirm = s0 + search_samples;
    const std::vector<lnt::AcqSample> stream =
        delivered(p, signal_seed, 0, 0, size_t(s0_confirm + lnt::kAcqCaptureSamples));
    const lnt::AcqGrid grid = first_grid(d_last);
    const lnt::AcqResult f = search_at(stream, 0, s0, codes.b1i, grid);
    if (!f.detected) {
      std::printf("trial %u: first search not detected (bin %u)\n", t, f.bin);
      continue;
    }
    const lnt::AcqGrid carried = lnt::acq_confirm_grid(grid, f.code_phase, f.doppler, s0, s0_confirm);
    const lnt::AcqResult c = search_at(stream, 0, s0_confirm, codes.b1i, carried);
    if (!c.detected) {
      std::printf("trial %u: confirmation not detected\n", t);
      continue;
    }
    ++detected;
    const double error_hz = word_hz(double(int32_t(c.doppler)) - truth);
    const double grid_hz = word_hz(double(int32_t(c.doppler - d_last)));
    const int steps = int(std::lround(grid_hz / confirm_hz));
    ++histogram[size_t(steps + 4)];
    worst = std::max(worst, std::fabs(error_hz));
    std::printf("trial %u: D_last %+.1f Hz from the truth, first bin %u, handoff %+.1f Hz from the truth "
                "(%+d confirmation steps from D_last), S0' blocks:%s\n",
                t, word_hz(double(int32_t(d_last)) - truth), f.bin, error_hz, steps,
                block_edges(sat, s0_confirm).c_str());
  }
  std::printf("sweep: %u of %u trials handed off; handoff in confirmation steps of %.1f Hz from D_last:",
              detected, trials, confirm_hz);
  for (int s = -4; s <= 4; ++s) std::printf(" %+d:%u", s, histogram[size_t(s + 4)]);
  std::printf("; largest error %.1f Hz\n", worst);
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc >= 2 && std::strcmp(argv[1], "case") == 0) return case_mode(argc, argv);
  if (argc >= 2 && std::strcmp(argv[1], "sweep") == 0) return sweep_mode(argc, argv);
  std::fprintf(stderr, "usage: reacq_study case [--seed N --s0-confirm S --d-last W --h H --w-b W --tries-index N]\n"
                       "       reacq_study sweep [--trials N --seed N]\n");
  return 2;
}
