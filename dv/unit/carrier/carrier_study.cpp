// Carrier table and dither study: parked-carrier bias and the 0 Hz rows of target 3
#include <algorithm>
#include <atomic>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <thread>
#include <vector>

#include "lnt_loop_model.h"
#include "lnt_model.h"
#include "lnt_regs.h"
#include "lnt_track.h"

namespace {

using Complex = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
constexpr double kTwo32 = 4294967296.0;
constexpr double kFrameTs = 515592000.0;
constexpr unsigned kStudyChannel = 0;

// Candidates

struct Candidate {
  std::string name;
  lnt::CarrierWipe wipe;
};

// Entries 0 to 3 give the first octant. The rest follow by the mirror about
// 45 degrees and by quarter-cycle rotations, as in the specified table.
lnt::CarrierWipe octant_table(const int (&first)[4][2], unsigned shift) {
  lnt::CarrierWipe wipe;
  std::array<Complex, 8> quadrant;
  for (unsigned k = 0; k < 4; ++k) {
    quadrant[k] = Complex(first[k][0], first[k][1]);
    quadrant[7 - k] = Complex(first[k][1], first[k][0]);
  }
  for (unsigned q = 0; q < 4; ++q) {
    for (unsigned k = 0; k < 8; ++k) {
      Complex entry = quadrant[k];
      for (unsigned r = 0; r < q; ++r) entry *= Complex(0.0, 1.0);
      wipe.cos_values[8 * q + k] = int(std::lround(entry.real()));
      wipe.sin_values[8 * q + k] = int(std::lround(entry.imag()));
    }
  }
  wipe.dither_shift = shift;
  return wipe;
}

// The three-level table round(3 cos), round(3 sin) at the entry centres
lnt::CarrierWipe three_level_table(unsigned shift) {
  lnt::CarrierWipe wipe;
  for (unsigned k = 0; k < lnt::kCarrierEntries; ++k) {
    const double angle = 2.0 * kPi * (double(k) + 0.5) / double(lnt::kCarrierEntries);
    wipe.cos_values[k] = int(std::lround(3.0 * std::cos(angle)));
    wipe.sin_values[k] = int(std::lround(3.0 * std::sin(angle)));
  }
  wipe.dither_shift = shift;
  return wipe;
}

constexpr int kDistinct[4][2] = {{3, 0}, {3, 1}, {2, 1}, {3, 2}};
constexpr int kPairs[4][2] = {{3, 0}, {2, 1}, {3, 1}, {3, 3}};
constexpr int kQuads[4][2] = {{3, 0}, {3, 1}, {2, 1}, {2, 2}};
constexpr size_t kProposed = 6;

// The first row is the wipe-off the model ships with
std::vector<Candidate> candidates() {
  return {
      {"specified (shipped)", lnt::Track::specified_wipe()},
      {"three-level table, dither 1 step", three_level_table(11)},
      {"three-level table, dither 2 steps", three_level_table(12)},
      {"three-level table, dither 4 steps", three_level_table(13)},
      {"monotone 7-level table, 1 step", octant_table(kDistinct, 11)},
      {"monotone 7-level table, 2 steps", octant_table(kDistinct, 12)},
      {"pair-sum table, no correction", octant_table(kPairs, 12)},
      {"quad-sum table, dither 4 steps", octant_table(kQuads, 13)},
  };
}

const Candidate &proposed(const std::vector<Candidate> &all) { return all[kProposed]; }

double entry_power(const lnt::CarrierWipe &wipe) {
  double power = 0.0;
  for (unsigned k = 0; k < lnt::kCarrierEntries; ++k) {
    power += double(wipe.cos_values[k] * wipe.cos_values[k] + wipe.sin_values[k] * wipe.sin_values[k]);
  }
  return power / lnt::kCarrierEntries;
}

int largest_product(const lnt::CarrierWipe &wipe) {
  int largest = 0;
  for (unsigned k = 0; k < lnt::kCarrierEntries; ++k) {
    largest = std::max(largest, 128 * (std::abs(wipe.cos_values[k]) + std::abs(wipe.sin_values[k])));
  }
  return largest;
}

unsigned distinct_entries(const lnt::CarrierWipe &wipe) {
  unsigned count = 0;
  for (unsigned k = 0; k < lnt::kCarrierEntries; ++k) {
    bool seen = false;
    for (unsigned j = 0; j < k; ++j) {
      seen = seen || (wipe.cos_values[j] == wipe.cos_values[k] && wipe.sin_values[j] == wipe.sin_values[k]);
    }
    if (!seen) ++count;
  }
  return count;
}

// Parked-carrier sweep through the correlator model. Every channel runs legacy
// B1I on an all-zero code with its B1I carrier parked at one phase, and the
// input is a constant real sample, so the prompt is the mean table entry.

constexpr unsigned kSweepRuns = 16;
constexpr unsigned kSweepPhases = kSweepRuns * lnt::kChannels;
constexpr uint64_t kSweepStart = 4096;
constexpr uint64_t kSweepSamples = 40 * 20000;
constexpr int kSweepLevel = 100;

uint32_t nominal_code_word() { return uint32_t(std::llround(kTwo32 * 1023.0 / 20000.0)); }

uint32_t sweep_phase(unsigned j) { return uint32_t((uint64_t(j) << 32) / kSweepPhases); }

struct SweepResult {
  std::array<Complex, kSweepPhases> mean{};
  std::array<Complex, kSweepPhases> expected{};
  Complex fundamental;
  double worst_bias = 0.0;
  double worst_phase = 0.0;
  double mean_rotation = 0.0;
  double loss_db = 0.0;
  double model_mismatch = 0.0;
};

void sweep(const lnt::CarrierWipe &wipe, SweepResult &result) {
  for (unsigned run = 0; run < kSweepRuns; ++run) {
    lnt::Track track;
    track.set_carrier_wipe(wipe);
    track.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
    track.load_code(1, 0, lnt::Chips(lnt::kB1iChips, 0));
    lnt::ChannelConfig config;
    config.mode = lnt::kModeB1iLegacy;
    config.epochs = 1;
    config.code_b1i = 1;
    for (unsigned c = 0; c < lnt::kChannels; ++c) {
      track.set_config(c, config);
      lnt::Staging staging;
      staging.b1i_phase = sweep_phase(run * lnt::kChannels + c);
      staging.code_freq = nominal_code_word();
      staging.start = kSweepStart;
      track.stage(c, staging);
      track.go(c);
    }

    std::array<int64_t, lnt::kChannels> re{};
    std::array<int64_t, lnt::kChannels> im{};
    std::array<uint64_t, lnt::kChannels> first{};
    std::array<uint64_t, lnt::kChannels> last{};
    for (uint64_t n = 0; n < kSweepStart + kSweepSamples; ++n) {
      lnt::SmpOut sample{};
      sample.i = int8_t(kSweepLevel);
      sample.index = n;
      track.step(sample);
      for (const auto &psum : track.partial_sums()) {
        if (psum.first) {
          first[psum.channel] = psum.sample + 1;
          continue;
        }
        re[psum.channel] += psum.re[lnt::kB1iP];
        im[psum.channel] += psum.im[lnt::kB1iP];
        last[psum.channel] = psum.sample;
      }
      track.partial_sums().clear();
      track.integrations().clear();
    }

    // The same mean from the specification's formulas, stepping the LFSR here
    for (unsigned c = 0; c < lnt::kChannels; ++c) {
      const unsigned j = run * lnt::kChannels + c;
      const double count = double(last[c] - first[c] + 1);
      result.mean[j] = Complex(double(re[c]), -double(im[c])) / (kSweepLevel * count);
      uint16_t dither = uint16_t(lnt::kDitherSeed ^ (c << 8));
      Complex sum(0.0, 0.0);
      for (uint64_t n = kSweepStart; n <= last[c]; ++n) {
        if (n >= first[c]) {
          const unsigned k = wipe.index(sweep_phase(j), dither);
          sum += Complex(wipe.cos_values[k], wipe.sin_values[k]);
        }
        dither = uint16_t((dither >> 1) ^ ((dither & 1) ? lnt::kDitherMask : 0));
      }
      result.expected[j] = sum / count;
    }
  }

  // Fundamental of the mean entry over the carrier phase, then the angle of
  // each parked mean against it
  Complex fundamental(0.0, 0.0);
  for (unsigned j = 0; j < kSweepPhases; ++j) {
    fundamental += result.mean[j] * std::polar(1.0, -2.0 * kPi * double(sweep_phase(j)) / kTwo32);
  }
  fundamental /= double(kSweepPhases);
  result.fundamental = fundamental;
  result.mean_rotation = std::arg(fundamental) / (2.0 * kPi);
  for (unsigned j = 0; j < kSweepPhases; ++j) {
    const double phase = double(sweep_phase(j)) / kTwo32;
    const double bias = std::arg(result.mean[j] * std::polar(1.0, -2.0 * kPi * phase) / fundamental) / (2.0 * kPi);
    if (std::abs(bias) > std::abs(result.worst_bias)) {
      result.worst_bias = bias;
      result.worst_phase = phase;
    }
    result.model_mismatch = std::max(result.model_mismatch, std::abs(result.mean[j] - result.expected[j]));
  }
  result.loss_db = 10.0 * std::log10(std::norm(fundamental) / entry_power(wipe));
}

int run_bias() {
  const std::vector<Candidate> all = candidates();
  std::vector<SweepResult> results(all.size());
  std::vector<std::thread> workers;
  for (size_t i = 0; i < all.size(); ++i) workers.emplace_back(sweep, std::cref(all[i].wipe), std::ref(results[i]));
  for (auto &worker : workers) worker.join();

  std::printf("Parked-carrier bias through the correlator model, %u phases over one cycle\n", kSweepPhases);
  std::printf("%-34s %9s %9s %12s %9s %8s %8s %9s\n", "candidate", "distinct", "max bias", "delay bias", "at phase",
              "rotation", "loss", "product");
  std::printf("%-34s %9s %9s %12s %9s %8s %8s %9s\n", "", "entries", "(cycle)", "(T_s)", "(cycle)", "(cycle)", "(dB)",
              "");
  bool model_ok = true;
  for (size_t i = 0; i < all.size(); ++i) {
    const SweepResult &r = results[i];
    std::printf("%-34s %9u %9.5f %12.5f %9.4f %8.5f %8.3f %9d\n", all[i].name.c_str(), distinct_entries(all[i].wipe),
                std::abs(r.worst_bias), 2.0 * std::abs(r.worst_bias), r.worst_phase, r.mean_rotation, r.loss_db,
                largest_product(all[i].wipe));
    if (r.model_mismatch > 1e-9) {
      std::printf("FAIL %s: model mean differs from the formula by %.3g\n", all[i].name.c_str(), r.model_mismatch);
      model_ok = false;
    }
  }
  std::printf("Loss is the fundamental's power against the mean entry power, for a carrier that sweeps the table.\n");
  std::printf("%s: model means agree with the wipe-off formula for every candidate\n", model_ok ? "PASS" : "FAIL");
  return model_ok ? 0 : 1;
}

// Closed loop at 0 Hz apparent B1C Doppler. One synthesized stream feeds the
// correlator model once per table under study and a floating-point channel
// whose carrier wipe-off is exact. Each path has its own discriminators and
// loop filters, so all see the same noise.

// The COHERENT profile defaults to the specification's example lock profile
// (30 Hz third-order PLL, 2 Hz DLL) with a 2 Hz subcarrier branch
struct LoopSettings {
  double cn0_dbhz = 40.0;
  unsigned epochs = 1;
  unsigned phases = 8;
  unsigned seeds = 2;
  unsigned settle = 300;
  unsigned measure = 2000;
  uint64_t seed = 1;
  double pll_hz = 30.0;
  double dll_hz = 2.0;
  double sc_hz = 2.0;
  bool all_candidates = false;
};

constexpr unsigned kProfileCoherent = 2;
constexpr double kNoiseSigma = 1.0;
constexpr double kQuantizerGain = 16.0;
constexpr uint64_t kLoopStart = 8192;

lnt::LoopBandwidths coherent_bandwidths(const LoopSettings &settings) {
  lnt::LoopBandwidths bw;
  bw.pll_hz = settings.pll_hz;
  bw.dll_hz = settings.dll_hz;
  bw.sc_hz = settings.sc_hz;
  return bw;
}

lnt::ChannelConfig joint_config(unsigned epochs) {
  lnt::ChannelConfig config;
  config.mode = lnt::kModeJoint;
  config.epochs = epochs;
  config.spacing_b1i = 8;
  config.spacing_b1c = 4;
  config.code_b1i = 1;
  config.code_pilot = 2;
  config.code_data = 3;
  config.code_sec = 1;
  config.profile = kProfileCoherent << 8;
  return config;
}

uint32_t phase_word(double cycles) {
  const double wrapped = cycles - std::floor(cycles);
  return uint32_t(uint64_t(std::floor(wrapped * kTwo32)) & 0xFFFFFFFFu);
}

// Staged context of a handoff that matches the truth at sample s0
lnt::Staging truth_staging(const lnt::Satellite &sat, uint64_t s0) {
  const lnt::LoopConstants constants;
  lnt::Staging staging;
  const double position = sat.tick_position(s0);
  const uint64_t whole = uint64_t(std::floor(position));
  staging.code_tick = uint32_t(whole % lnt::kB1cTicks);
  staging.code_frac = uint32_t(uint64_t(std::floor((position - double(whole)) * kTwo32)) & 0xFFFFFFFFu);
  staging.epoch = uint32_t((whole / lnt::kTicksPerEpoch) % lnt::kEpochsPerFrame);
  staging.b1c_freq = 0;
  staging.b1i_freq = uint32_t(0 - uint32_t(lnt::q110(0)) - constants.f_sc);
  staging.code_freq = constants.f_tick + uint32_t(lnt::q770(0));
  staging.b1c_phase = phase_word(sat.carrier_cycles_b1c(s0) + 0.25);
  staging.b1i_phase = phase_word(sat.carrier_cycles_b1i(s0));
  staging.start = s0;
  return staging;
}

// Combined delay of a context in T_s, by the formulas of the specification
double combined_delay(const lnt::NcoContext &x) {
  const uint64_t ticks = uint64_t(lnt::kTicksPerEpoch) * x.epoch + x.tick % lnt::kTicksPerEpoch;
  const uint64_t c = 14u * ((ticks << 32) + x.frac);
  const uint32_t s = uint32_t(2u * (uint32_t(x.b1c_phase) - uint32_t(x.b1i_phase)) - 0x80000000u);
  const int64_t d = int64_t(c - s);
  const int64_t w = (d + (int64_t(1) << 31)) >> 32;
  const double cd = double(w) + double(s) / kTwo32;
  return cd - std::floor(cd / kFrameTs) * kFrameTs;
}

double wrap_frame(double ts) { return ts - std::floor(ts / kFrameTs + 0.5) * kFrameTs; }

// Delay errors of one path, after settling
struct Errors {
  std::vector<double> values;
  double mean() const {
    double sum = 0.0;
    for (double v : values) sum += v;
    return values.empty() ? 0.0 : sum / double(values.size());
  }
  double rms() const {
    double sum = 0.0;
    for (double v : values) sum += v * v;
    return values.empty() ? 0.0 : std::sqrt(sum / double(values.size()));
  }
};

lnt::IntgRecord record_of(const lnt::Integration &intg, const lnt::ForceWords &force) {
  lnt::IntgRecord rec;
  rec.channel = intg.channel;
  rec.gen = intg.gen;
  rec.epoch = intg.epoch;
  rec.epochs = intg.epochs;
  rec.mode = intg.mode;
  rec.first = intg.first;
  rec.force = force;
  rec.re = intg.re;
  rec.im = intg.im;
  rec.fll_cross = intg.fll_cross;
  rec.fll_dot = intg.fll_dot;
  return rec;
}

lnt::LoopRequest coherent_request(const lnt::IntgRecord &rec) {
  lnt::LoopRequest req;
  req.channel = rec.channel;
  req.gen = rec.gen;
  req.epoch = rec.epoch;
  req.epochs = rec.epochs;
  req.mode = rec.mode;
  req.state = lnt::kStateCoherent;
  req.first = rec.first;
  req.commit = true;
  req.sc_closed = true;
  req.force = rec.force;
  return req;
}

// Words a commit leaves in force, for the next integration's force record
void take_words(const lnt::LoopCommit &commit, lnt::ForceWords &next) {
  if (commit.fields & lnt::kFieldB1cFreq) next.b1c_freq = commit.b1c_freq;
  if (commit.fields & lnt::kFieldB1iFreq) next.b1i_freq = commit.b1i_freq;
  if (commit.fields & lnt::kFieldCodeFreq) next.code_freq = commit.code_freq;
}

// The correlator model with the integer discriminator and loop references
class ModelPath {
 public:
  ModelPath(const lnt::CarrierWipe &wipe, const lnt::CodeSet &codes, const lnt::Staging &staging,
            const LoopSettings &settings, const std::array<lnt::LoopProfile, lnt::kProfiles> &profiles)
      : profiles_(profiles) {
    track_.set_carrier_wipe(wipe);
    track_.set_record_partial_sums(false);
    track_.write(LNT_CTRL, LNT_CTRL_TRACK_EN);
    track_.load_code(1, 0, codes.b1i);
    track_.load_code(2, 64, codes.b1c_pilot);
    track_.load_code(3, 384, codes.b1c_data);
    track_.load_secondary(1, 0, codes.secondary);
    const lnt::ChannelConfig config = joint_config(settings.epochs);
    track_.set_config(kStudyChannel, config);
    track_.set_nh_phase(kStudyChannel, true, 0);
    track_.set_sequencer(kStudyChannel, false, true);
    track_.stage(kStudyChannel, staging);
    track_.go(kStudyChannel);
    loop_.start(kStudyChannel, track_.generation(kStudyChannel), lnt::kModeJoint, staging.b1c_freq,
                staging.b1i_freq, staging.code_freq, config);
    next_.b1c_freq = staging.b1c_freq;
    next_.b1i_freq = staging.b1i_freq;
    next_.code_freq = staging.code_freq;
  }

  // Returns true with the delay after a dump
  bool step(const lnt::SmpOut &sample, double &delay, uint64_t &after) {
    track_.step(sample);
    auto &queue = track_.integrations();
    if (queue.empty()) return false;
    const lnt::Integration intg = queue.front();
    queue.clear();

    lnt::ForceWords force = next_;
    force.b1c_freq = intg.b1c_freq;
    force.b1i_freq = intg.b1i_freq;
    force.code_freq = intg.code_freq;
    force.next_b1c_freq = next_.b1c_freq;
    force.next_b1i_freq = next_.b1i_freq;
    force.next_epochs = track_.integration_length(kStudyChannel);
    const lnt::IntgRecord rec = record_of(intg, force);
    const lnt::DiscExpect x = disc_.compute(rec, false, true, disc_settings_);
    const lnt::DiscRecord d = lnt::DiscReference::quantize(x, rec);
    lnt::LoopRequest req = coherent_request(rec);
    req.e_pll = d.e_pll;
    req.e_fll = d.e_fll;
    req.e_fll_long = d.e_fll_long;
    req.dll = d.dll;
    req.e_sc = d.e_sc_coherent;
    lnt::LoopCommit commit;
    if (loop_.update(req, profiles_, constants_, commit) == lnt::LoopReference::Outcome::kCommit) {
      lnt::ShadowValues values;
      values.b1c_freq = commit.b1c_freq;
      values.b1i_freq = commit.b1i_freq;
      values.code_freq = commit.code_freq;
      values.slew_rate = commit.slew_rate;
      values.slew_count = commit.slew_count;
      values.step = commit.step;
      track_.loop_commit(kStudyChannel, commit.gen, commit.fields, values);
      take_words(commit, next_);
    }
    delay = combined_delay(track_.context(kStudyChannel));
    after = intg.sample + 1;
    return true;
  }

 private:
  lnt::Track track_;
  lnt::DiscReference disc_;
  lnt::LoopReference loop_;
  lnt::DiscSettings disc_settings_;
  lnt::LoopConstants constants_;
  const std::array<lnt::LoopProfile, lnt::kProfiles> &profiles_;
  lnt::ForceWords next_;
};

// Floating-point channel: the specified NCOs, replicas and dump rules with an
// exact carrier wipe-off, double sums, the discriminators in double precision
// and the floating-point loop
class FloatPath {
 public:
  FloatPath(const lnt::CodeSet &codes, const lnt::Staging &staging, const LoopSettings &settings,
            const std::array<lnt::LoopBandwidths, lnt::kProfiles> &bandwidths)
      : codes_(codes), bandwidths_(bandwidths), epochs_(settings.epochs) {
    x_.b1c_phase = staging.b1c_phase;
    x_.b1c_freq = staging.b1c_freq;
    x_.b1i_phase = staging.b1i_phase;
    x_.b1i_freq = staging.b1i_freq;
    x_.tick = staging.code_tick;
    x_.frac = staging.code_frac;
    x_.code_freq = staging.code_freq;
    x_.epoch = staging.epoch;
    x_.prbs = uint16_t(lnt::kPrbsSeed ^ kStudyChannel);
    start_ = staging.start;
    loop_.start(lnt::kModeJoint, staging.b1c_freq, staging.b1i_freq, staging.code_freq,
                joint_config(settings.epochs));
    next_.b1c_freq = staging.b1c_freq;
    next_.b1i_freq = staging.b1i_freq;
    next_.code_freq = staging.code_freq;
  }

  bool step(const lnt::SmpOut &sample, double &delay, uint64_t &after) {
    if (sample.index < start_) return false;

    // Replicas
    const uint32_t delta_i = 8u << 27;
    const uint32_t delta_c = 4u << 28;
    const uint32_t tick = x_.tick;
    const uint32_t frac = x_.frac;
    const auto early = [&](uint32_t delta) { return (tick + (uint32_t(frac + delta) < frac ? 1u : 0u)) % lnt::kB1cTicks; };
    const auto late = [&](uint32_t delta) { return (tick + lnt::kB1cTicks - (frac < delta ? 1u : 0u)) % lnt::kB1cTicks; };
    const auto b1i = [&](uint32_t t) { return double(lnt::chip_sign(codes_.b1i[t % lnt::kB1iChips])); };
    const auto pilot = [&](uint32_t t) { return double(lnt::chip_sign(codes_.b1c_pilot[t >> 1]) * ((t & 1) ? -1 : 1)); };
    std::array<double, lnt::kCorrelators> replica{};
    replica[lnt::kB1iE] = b1i(early(delta_i));
    replica[lnt::kB1iP] = b1i(tick);
    replica[lnt::kB1iL] = b1i(late(delta_i));
    replica[lnt::kPilotP] = pilot(tick);
    replica[lnt::kPilotE] = pilot(early(delta_c));
    replica[lnt::kPilotL] = pilot(late(delta_c));
    const bool boc6_odd = ((uint64_t(frac) * 6) >> 32) & 1;
    replica[lnt::kBoc6P] = double(lnt::chip_sign(codes_.b1c_pilot[tick >> 1])) * (boc6_odd ? -1.0 : 1.0);
    replica[lnt::kDataP] = double(lnt::chip_sign(codes_.b1c_data[tick >> 1]) * ((tick & 1) ? -1 : 1));
    replica[lnt::kNoise] = replica[lnt::kB1iP] * ((x_.prbs & 1) ? -1.0 : 1.0);

    // Exact wipe-off, scaled to the table's amplitude
    const Complex input(sample.i, sample.q);
    const Complex y_c = kWipeScale * input * lnt::phasor(-double(uint32_t(x_.b1c_phase)) / kTwo32);
    const Complex y_i = kWipeScale * input * lnt::phasor(-double(uint32_t(x_.b1i_phase)) / kTwo32);
    for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
      const bool on_b1i = k <= lnt::kB1iL || k == lnt::kNoise;
      half_[k] += (on_b1i ? y_i : y_c) * replica[k];
    }

    // NCO update
    const uint64_t sum = uint64_t(x_.frac) + x_.code_freq;
    const bool carry = (sum >> 32) != 0;
    x_.frac = uint32_t(sum);
    x_.tick = (x_.tick + (carry ? 1u : 0u)) % lnt::kB1cTicks;
    x_.b1c_phase += uint64_t(int64_t(int32_t(x_.b1c_freq)));
    x_.b1i_phase += uint64_t(int64_t(int32_t(x_.b1i_freq)));
    if (carry) x_.prbs = lnt::Track::prbs_step(x_.prbs);
    const bool half_end = carry && x_.tick % lnt::kHalfEpochTicks == 0;
    const bool epoch_end = carry && x_.tick % lnt::kTicksPerEpoch == 0;
    const unsigned epoch_before = x_.epoch;
    if (epoch_end) x_.epoch = (x_.epoch + 1) % lnt::kEpochsPerFrame;
    if (!half_end) return false;

    // NH wipe-off of the B1I sums, offset 0
    const double nh = double(lnt::chip_sign(lnt::kNhCode[epoch_before % lnt::kNhChips]));
    for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
      intg_[k] += (k <= lnt::kB1iL ? nh : 1.0) * half_[k];
      half_[k] = 0.0;
    }
    if (!epoch_end) return false;
    ++done_;
    const bool last = first_integration_ || done_ == n_cur_ || x_.epoch % n_cur_ == 0;
    if (!last) return false;

    // Dump: the pending words apply and the next integration's length is set
    lnt::IntgRecord rec;
    rec.channel = kStudyChannel;
    rec.epoch = x_.epoch;
    rec.epochs = done_;
    rec.mode = lnt::kModeJoint;
    rec.first = first_integration_;
    rec.force.b1c_freq = x_.b1c_freq;
    rec.force.b1i_freq = x_.b1i_freq;
    rec.force.code_freq = x_.code_freq;
    rec.force.next_b1c_freq = next_.b1c_freq;
    rec.force.next_b1i_freq = next_.b1i_freq;
    for (unsigned k = 0; k < lnt::kCorrelators; ++k) {
      rec.re[k] = int32_t(std::lround(intg_[k].real()));
      rec.im[k] = int32_t(std::lround(intg_[k].imag()));
      intg_[k] = 0.0;
    }
    x_.b1c_freq = next_.b1c_freq;
    x_.b1i_freq = next_.b1i_freq;
    x_.code_freq = next_.code_freq;
    n_cur_ = epochs_;
    done_ = 0;
    first_integration_ = false;
    rec.force.next_epochs = n_cur_;

    const lnt::DiscExpect errors = disc_.compute(rec, false, true, disc_settings_);
    lnt::LoopRequest req = coherent_request(rec);
    lnt::LoopCommit commit;
    if (loop_.update(req, errors, bandwidths_, constants_, commit) != 0) take_words(commit, next_);
    delay = combined_delay(x_);
    after = sample.index + 1;
    return true;
  }

 private:
  static constexpr double kWipeScale = 3.0;
  const lnt::CodeSet &codes_;
  const std::array<lnt::LoopBandwidths, lnt::kProfiles> &bandwidths_;
  unsigned epochs_;
  lnt::NcoContext x_;
  uint64_t start_ = 0;
  std::array<Complex, lnt::kCorrelators> half_{};
  std::array<Complex, lnt::kCorrelators> intg_{};
  unsigned n_cur_ = 1;
  unsigned done_ = 0;
  bool first_integration_ = true;
  lnt::DiscReference disc_;
  lnt::FloatLoop loop_;
  lnt::DiscSettings disc_settings_;
  lnt::LoopConstants constants_;
  lnt::ForceWords next_;
};

struct PhaseResult {
  double phase = 0.0;
  std::vector<Errors> model;  // one per table under study
  Errors reference;
  double staged_mismatch = 0.0;
};

void run_phase(const LoopSettings &settings, const std::vector<Candidate> &tables, unsigned index,
               PhaseResult &result) {
  result.phase = 0.25 * (double(index % settings.phases) + 0.5) / double(settings.phases);
  const uint64_t seed = settings.seed * 1000 + index;
  const lnt::CodeSet codes = lnt::make_codes(seed);
  lnt::SatelliteParams params;
  params.cn0_dbhz = settings.cn0_dbhz;
  params.doppler_hz = 0.0;
  params.carrier_phase_cycles = result.phase;
  params.start_tick = double((seed * 7919) % 17000) * lnt::kTicksPerEpoch + 333.3;
  params.b1i_data_enable = false;
  params.nh_enable = true;
  params.b1c_data_symbols_enable = false;
  params.secondary_enable = false;
  lnt::Synthesizer synth(seed + 17, kNoiseSigma);
  synth.add(params, codes);
  const lnt::Satellite &sat = synth.satellites()[0];
  lnt::QuantizerConfig qconfig;
  qconfig.gain = kQuantizerGain;
  lnt::Quantizer quantizer(qconfig);
  lnt::SmpIn smp;

  const lnt::Staging staging = truth_staging(sat, kLoopStart);
  // The staged carriers must give the true code delay as the subcarrier delay
  lnt::NcoContext staged;
  staged.b1c_phase = staging.b1c_phase;
  staged.b1i_phase = staging.b1i_phase;
  staged.epoch = staging.epoch;
  staged.tick = staging.code_tick;
  staged.frac = staging.code_frac;
  result.staged_mismatch = std::abs(wrap_frame(combined_delay(staged) - 14.0 * sat.tick_position(kLoopStart)));

  std::array<lnt::LoopBandwidths, lnt::kProfiles> bandwidths{};
  bandwidths[kProfileCoherent] = coherent_bandwidths(settings);
  std::array<lnt::LoopProfile, lnt::kProfiles> profiles{};
  profiles[kProfileCoherent] = lnt::design_profile(coherent_bandwidths(settings), lnt::dll_gain_b1i(8));

  std::vector<std::unique_ptr<ModelPath>> models;
  for (const Candidate &table : tables) {
    models.push_back(std::make_unique<ModelPath>(table.wipe, codes, staging, settings, profiles));
  }
  FloatPath reference(codes, staging, settings, bandwidths);
  result.model.assign(tables.size(), Errors());

  std::vector<unsigned> counts(tables.size() + 1, 0);
  const unsigned total = settings.settle + settings.measure;
  const auto record = [&](Errors &errors, unsigned &count, double delay, uint64_t after) {
    ++count;
    if (count > settings.settle && count <= total) {
      errors.values.push_back(wrap_frame(delay - 14.0 * sat.tick_position(after)));
    }
  };
  bool running = true;
  while (running) {
    const uint64_t n = synth.index();
    const lnt::RawSample raw = quantizer.quantize(synth.next(), n);
    const lnt::SmpOut sample = smp.step(raw.i, raw.q);
    double delay = 0.0;
    uint64_t after = 0;
    for (size_t m = 0; m < models.size(); ++m) {
      if (models[m]->step(sample, delay, after)) record(result.model[m], counts[m], delay, after);
    }
    if (reference.step(sample, delay, after)) record(result.reference, counts.back(), delay, after);
    running = false;
    for (unsigned count : counts) running = running || count < total;
  }
}

int run_loop(const LoopSettings &settings) {
  const std::vector<Candidate> all = candidates();
  std::vector<Candidate> tables = {all[0], proposed(all)};
  if (settings.all_candidates) tables = all;

  // Runs of every parked phase with each seed, on a pool of workers
  const unsigned jobs = settings.phases * settings.seeds;
  std::vector<PhaseResult> runs(jobs);
  std::atomic<unsigned> next_job{0};
  const unsigned pool = std::max(1u, std::min(jobs, std::thread::hardware_concurrency()));
  std::vector<std::thread> workers;
  for (unsigned w = 0; w < pool; ++w) {
    workers.emplace_back([&]() {
      for (unsigned job = next_job++; job < jobs; job = next_job++) run_phase(settings, tables, job, runs[job]);
    });
  }
  for (auto &worker : workers) worker.join();

  // Pool the seeds of each phase
  std::vector<PhaseResult> results(settings.phases);
  bool setup_ok = true;
  for (unsigned job = 0; job < jobs; ++job) {
    const PhaseResult &run = runs[job];
    PhaseResult &r = results[job % settings.phases];
    r.phase = run.phase;
    r.model.resize(tables.size());
    r.reference.values.insert(r.reference.values.end(), run.reference.values.begin(), run.reference.values.end());
    for (size_t m = 0; m < tables.size(); ++m) {
      r.model[m].values.insert(r.model[m].values.end(), run.model[m].values.begin(), run.model[m].values.end());
      setup_ok = setup_ok && run.model[m].values.size() == settings.measure;
    }
    setup_ok = setup_ok && run.staged_mismatch <= 1e-3 && run.reference.values.size() == settings.measure;
  }

  const lnt::LoopBandwidths bw = coherent_bandwidths(settings);
  std::printf("Mode 5 in COHERENT at 0 Hz apparent B1C Doppler, %.0f dB-Hz, %u ms integration\n",
              settings.cn0_dbhz, settings.epochs);
  std::printf("COHERENT profile: %.1f Hz third-order PLL, %.2f Hz DLL, %.2f Hz subcarrier branch\n", bw.pll_hz,
              bw.dll_hz, bw.sc_hz);
  std::printf("%u integrations after %u to settle, %u parked phases over a quarter cycle, %u seeds each\n",
              settings.measure, settings.settle, settings.phases, settings.seeds);
  std::printf("Combined-delay error about the true delay, in T_s (1 T_s = 10.47 m)\n\n");
  std::printf("%8s %10s %10s", "phase", "float RMS", "mean");
  for (const Candidate &table : tables) std::printf(" | %-32.32s", table.name.c_str());
  std::printf("\n%8s %10s %10s", "(cycle)", "", "");
  for (size_t m = 0; m < tables.size(); ++m) std::printf(" | %10s %10s %10s", "RMS", "mean", "ratio");
  std::printf("\n");

  std::vector<double> pooled(tables.size(), 0.0);
  double pooled_reference = 0.0;
  for (const PhaseResult &r : results) {
    std::printf("%8.4f %10.5f %10.5f", r.phase, r.reference.rms(), r.reference.mean());
    pooled_reference += r.reference.rms() * r.reference.rms();
    for (size_t m = 0; m < tables.size(); ++m) {
      pooled[m] += r.model[m].rms() * r.model[m].rms();
      std::printf(" | %10.5f %10.5f %10.3f", r.model[m].rms(), r.model[m].mean(), r.model[m].rms() / r.reference.rms());
    }
    std::printf("\n");
  }
  pooled_reference = std::sqrt(pooled_reference / settings.phases);
  std::printf("%8s %10.5f %10s", "all", pooled_reference, "");
  for (size_t m = 0; m < tables.size(); ++m) {
    pooled[m] = std::sqrt(pooled[m] / settings.phases);
    std::printf(" | %10.5f %10s %10.3f", pooled[m], "", pooled[m] / pooled_reference);
  }
  std::printf("\n\n");
  if (!setup_ok) {
    std::printf("FAIL: the staged context does not match the truth, or a path ran short\n");
    return 1;
  }

  // Target 3: the RMS over all parked phases within 10% of the floating-point model's
  bool shipped_ok = true;
  for (size_t m = 0; m < tables.size(); ++m) {
    const double ratio = pooled[m] / pooled_reference;
    const bool ok = ratio <= 1.10;
    const bool shipped = m == 0;
    std::printf("%s %s: RMS ratio %.3f, target at most 1.10%s\n", ok ? "PASS" : "FAIL", tables[m].name.c_str(), ratio,
                shipped ? "" : " (study only)");
    if (shipped) shipped_ok = ok;
  }
  return shipped_ok ? 0 : 1;
}

int usage() {
  std::fprintf(stderr,
               "usage: carrier_study bias\n"
               "       carrier_study loop [--cn0 DBHZ] [--epochs N] [--phases P] [--seeds K] [--settle S]"
               " [--measure M] [--seed X] [--pll HZ] [--dll HZ] [--sc HZ] [--all]\n");
  return 2;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 2) return usage();
  const std::string command = argv[1];
  if (command == "bias") return run_bias();
  if (command != "loop") return usage();
  LoopSettings settings;
  for (int i = 2; i < argc; ++i) {
    const std::string option = argv[i];
    const bool has_value = i + 1 < argc;
    if (option == "--all") {
      settings.all_candidates = true;
    } else if (option == "--cn0" && has_value) {
      settings.cn0_dbhz = std::atof(argv[++i]);
    } else if (option == "--epochs" && has_value) {
      settings.epochs = unsigned(std::atoi(argv[++i]));
    } else if (option == "--phases" && has_value) {
      settings.phases = unsigned(std::atoi(argv[++i]));
    } else if (option == "--seeds" && has_value) {
      settings.seeds = unsigned(std::atoi(argv[++i]));
    } else if (option == "--pll" && has_value) {
      settings.pll_hz = std::atof(argv[++i]);
    } else if (option == "--dll" && has_value) {
      settings.dll_hz = std::atof(argv[++i]);
    } else if (option == "--sc" && has_value) {
      settings.sc_hz = std::atof(argv[++i]);
    } else if (option == "--settle" && has_value) {
      settings.settle = unsigned(std::atoi(argv[++i]));
    } else if (option == "--measure" && has_value) {
      settings.measure = unsigned(std::atoi(argv[++i]));
    } else if (option == "--seed" && has_value) {
      settings.seed = std::strtoull(argv[++i], nullptr, 0);
    } else {
      return usage();
    }
  }
  if (settings.phases == 0 || settings.seeds == 0 || settings.measure == 0 || settings.epochs == 0 || settings.epochs > 20 ||
      20 % settings.epochs != 0) {
    return usage();
  }
  return run_loop(settings);
}
