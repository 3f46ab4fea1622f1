// Self-test of the acquisition model
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>

#include "lnt_acq_model.h"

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

constexpr double kPi = 3.14159265358979323846;

// Table, requantizer and step limits against their defining formulas
void test_tables() {
  bool table = true;
  for (unsigned k = 0; k < 32; ++k) {
    const double angle = 2.0 * kPi * (k + 0.5) / 32.0;
    table = table && lnt::acq_cos(k) == int(std::floor(3.0 * std::cos(angle) + 0.5));
    table = table && lnt::acq_sin(k) == int(std::floor(3.0 * std::sin(angle) + 0.5));
  }
  check(table, "carrier table is round(3 cos) and round(3 sin) at (k + 1/2)/32 cycle");

  const int sums[] = {0, 31, 32, -32, -33, -96, -97, 447, 448, 1000, -479, -480, -481, -1000};
  const int want[] = {0, 0, 1, 0, -1, -1, -2, 7, 7, 7, -7, -7, -8, -8};
  for (size_t n = 0; n < sizeof sums / sizeof sums[0]; ++n) {
    check(lnt::acq_requantize(sums[n]) == want[n], "requantize", fmt("Y %d gives %d, expected %d", sums[n],
                                                                      lnt::acq_requantize(sums[n]), want[n]));
  }

  const uint32_t limits[] = {53687, 26843, 17895, 13421};
  for (unsigned coh = 0; coh < 4; ++coh) {
    check(lnt::acq_step_limit(coh) == limits[coh], "DOPP_STEP limit", fmt("COH %u: %u", coh, lnt::acq_step_limit(coh)));
  }
}

void test_peak_list() {
  {
    lnt::AcqPeakList list(4092);
    list.offer(100, 10, 0);
    list.offer(150, 12, 1);
    check(list.entries().size() == 1 && list.peak().value == 150 && list.peak().hypothesis == 12 &&
              list.peak().bin == 1,
          "a larger value within 3 hypotheses in another bin replaces the entry");
    list.offer(120, 9, 2);
    list.offer(150, 15, 2);
    check(list.entries().size() == 1 && list.peak().value == 150 && list.peak().hypothesis == 12,
          "a value not larger than its neighbourhood is discarded, ties included");
    list.offer(149, 16, 0);
    check(list.entries().size() == 2 && list.second() == 149, "four hypotheses apart is a separate peak");
  }
  {
    // One peak spread over neighbouring hypotheses and bins fills one entry
    lnt::AcqPeakList list(4092);
    const uint32_t spread[][3] = {{900, 99, 0}, {1000, 100, 0}, {950, 101, 0}, {800, 102, 0},
                                  {920, 99, 1}, {990, 100, 1}, {700, 103, 1}, {300, 500, 1}};
    for (const auto &s : spread) list.offer(s[0], s[1], s[2]);
    check(list.entries().size() == 2 && list.peak().value == 1000 && list.second() == 300 && list.detected(384),
          "a spread peak and its neighbours fill one entry, the second comes from elsewhere",
          fmt("entries %zu second %u", list.entries().size(), list.second()));
  }
  {
    // A running peak that moves keeps the value it moved away from
    lnt::AcqPeakList list(4092);
    list.offer(30, 97, 0);
    list.offer(100, 100, 0);
    list.offer(90, 104, 0);
    list.offer(95, 107, 0);
    check(list.entries().size() == 2 && list.peak().value == 100 && list.second() == 95,
          "a value four hypotheses beyond a moved peak stays a separate entry");
  }
  {
    lnt::AcqPeakList list(4092);
    list.offer(50, 4090, 0);
    list.offer(60, 1, 0);
    check(list.entries().size() == 1 && list.peak().hypothesis == 1, "neighbourhood wraps modulo 2 L_a");
    lnt::AcqPeakList boc(40920);
    boc.offer(50, 40918, 0);
    boc.offer(60, 2, 0);
    check(boc.entries().size() == 2, "hypotheses 4 apart across the wrap are separate");
  }
  {
    lnt::AcqPeakList list(4092);
    list.offer(10, 0, 0);
    list.offer(20, 100, 0);
    list.offer(30, 200, 0);
    list.offer(40, 300, 0);
    list.offer(10, 400, 0);
    check(list.entries().size() == 4 && list.second() == 30, "a full list discards a value equal to its smallest");
    list.offer(11, 500, 0);
    bool kept = false;
    for (const auto &e : list.entries()) kept = kept || e.hypothesis == 500;
    check(kept && list.entries().size() == 4, "a full list replaces its smallest with a larger value");
    list.offer(40, 600, 1);
    check(list.peak().hypothesis == 300, "the earliest of two equal peaks is the peak");
    check(list.second() == 40 && !list.detected(257) && list.detected(256), "equal peaks give a ratio of exactly 1");
  }
  {
    lnt::AcqPeakList list(4092);
    check(!list.detected(0) && list.peak().value == 0, "an empty list is not a detection");
    list.offer(3, 5, 0);
    list.offer(2, 50, 0);
    check(list.detected(384) && !list.detected(385), "peak * 256 >= second * RATIO at the boundary");
    lnt::AcqPeakList single(4092);
    single.offer(1, 5, 0);
    check(single.second() == 0 && single.detected(0xFFFF), "a single entry has a second of 0");
  }
}

// The search against a direct evaluation of the sums, one hypothesis at a time
uint32_t direct_sum(const lnt::AcqSnapshot &snap, const lnt::Chips &code, const lnt::AcqGrid &grid, unsigned bin,
                    uint32_t h) {
  const uint32_t n_h = 2 * lnt::acq_code_ticks(grid.boc);
  const unsigned t = grid.coh + 1;
  const uint32_t w_b = grid.dopp_start + bin * grid.dopp_step;
  uint64_t v = 0;
  for (unsigned i = 0; i < 4 / t; ++i) {
    int64_t re = 0;
    int64_t im = 0;
    for (uint32_t g = 8000 * t * i; g < 8000 * t * (i + 1); ++g) {
      const uint32_t rho = uint32_t(g * 5u * w_b);
      const unsigned k = rho >> 27;
      const int z_re = snap.re[g] * lnt::acq_cos(k) + snap.im[g] * lnt::acq_sin(k);
      const int z_im = snap.im[g] * lnt::acq_cos(k) - snap.re[g] * lnt::acq_sin(k);
      const uint64_t u = (uint64_t(g) * 5 * grid.f_tick) >> 31;
      const uint32_t m = uint32_t((h + u) % n_h);
      const uint32_t tick = m >> 1;
      int r = 1;
      if (grid.boc) {
        r = (code[tick >> 1] ? -1 : 1) * ((tick & 1) ? -1 : 1);
      } else {
        r = code[tick] ? -1 : 1;
      }
      re += z_re * r;
      im += z_im * r;
    }
    const uint64_t mag = std::min<uint64_t>(uint64_t(re * re + im * im) >> 10, 0xFFFFFFFFull);
    v = std::min<uint64_t>(v + mag, 0xFFFFFFFFull);
  }
  return uint32_t(v);
}

void test_search_sums() {
  lnt::Rng rng(5);
  lnt::AcqSnapshot snap;
  snap.re.resize(lnt::kAcqGroups);
  snap.im.resize(lnt::kAcqGroups);
  const lnt::CodeSet codes = lnt::make_codes(21);
  // A weak copy of the code under noise, so that sums are not all small
  for (uint32_t g = 0; g < lnt::kAcqGroups; ++g) {
    const uint32_t m = uint32_t(((uint64_t(g) * 5 * lnt::kLoopFTickReset) >> 31) + 700) % 4092;
    const int s = codes.b1i[m >> 1] ? -3 : 3;
    snap.re[g] = int8_t(std::clamp(int(rng.below(9)) - 4 + s, -8, 7));
    snap.im[g] = int8_t(int(rng.below(16)) - 8);
  }
  for (unsigned coh = 0; coh < 4; ++coh) {
    for (int boc = 0; boc < 2; ++boc) {
      lnt::AcqGrid grid;
      grid.boc = boc != 0;
      grid.coh = coh;
      grid.dopp_start = uint32_t(-3000);
      grid.dopp_step = 1700;
      grid.bins = 3;
      const lnt::Chips &code = grid.boc ? codes.b1c_pilot : codes.b1i;
      const uint32_t n_h = 2 * lnt::acq_code_ticks(grid.boc);
      const lnt::AcqBinSums sums = lnt::acq_bin(snap, code, grid, 2);
      bool same = sums.values.size() == n_h;
      const uint32_t picks[] = {0, 1, 699, 700, 701, n_h - 1, n_h / 2 + 3};
      for (uint32_t h : picks) {
        same = same && sums.hypotheses[h] == h && sums.values[h] == direct_sum(snap, code, grid, 2, h);
      }
      check(same, "bin sums equal the direct sums", fmt("COH %u BOC %d", coh, boc));
      if (!grid.boc && coh == 0) {
        uint32_t best = 0;
        for (uint32_t h = 0; h < n_h; ++h) {
          if (sums.values[h] > sums.values[best]) best = h;
        }
        check(best == 700 || best == 701, "the planted code phase is the largest sum", fmt("h %u", best));
      }
    }
  }

  // Confirmation pass of 512 hypotheses around a code phase, across the wrap
  lnt::AcqGrid grid;
  grid.dopp_step = 1000;
  const lnt::AcqGrid narrow = lnt::acq_confirm_grid(grid, 100, 4000, 77, 77);
  check(narrow.bins == 5 && narrow.dopp_step == 500 && narrow.dopp_start == 3000 && narrow.narrow &&
            narrow.centre == 100,
        "confirmation grid: 5 bins at half the step centred on the detected bin");
  // 40,000 samples are just under 2,046 ticks and round to one code period
  check(lnt::acq_confirm_grid(grid, 100, 4000, 5, 40005).centre == 100 &&
            lnt::acq_confirm_grid(grid, 100, 4000, 5, 20005).centre == 100 + 2046,
        "confirmation centre carried over whole and half code periods");
  grid.dopp_step = 1001;
  check(lnt::acq_confirm_grid(grid, 4090, 0, (uint64_t(1) << 48) - 3, 7).centre == (4090 + 1) % 4092 &&
            lnt::acq_confirm_grid(grid, 0, 0, 0, 0).dopp_step == 500,
        "confirmation centre across the index wrap, odd step halved down");
  const lnt::AcqBinSums sums = lnt::acq_bin(snap, codes.b1i, narrow, 4);
  bool same = sums.hypotheses.size() == 512 && sums.hypotheses[0] == 4092 - 156 && sums.hypotheses[256] == 100 &&
              sums.hypotheses[511] == 355;
  for (size_t j : {size_t(0), size_t(155), size_t(156), size_t(511)}) {
    same = same && sums.values[j] == direct_sum(snap, codes.b1i, narrow, 4, sums.hypotheses[j]);
  }
  check(same, "confirmation hypotheses are (h - 256 + k) mod 2 L_a with the direct sums");

  check(lnt::acq_sequencer_start(true, 1000, 7, 300, 5) == 400 && lnt::acq_sequencer_start(true, 1000, 7, 300, 4) == 700 &&
            lnt::acq_sequencer_start(false, 1000, 7, 300, 5) == 7,
        "sequencer DOPP_START from d_last");
}

void test_capture() {
  lnt::Rng rng(9);
  std::vector<lnt::AcqSample> stream(lnt::kAcqCaptureSamples + 40);
  for (auto &s : stream) {
    s.i = int8_t(int(rng.below(255)) - 127);
    s.q = int8_t(int(rng.below(255)) - 127);
  }
  const uint32_t center = 0xA4000123u;
  lnt::AcqSnapshot snap = lnt::acq_capture(stream, 1000, 1003, center);
  bool same = snap.start == 1003 && snap.re.size() == lnt::kAcqGroups;
  for (uint32_t g : {0u, 1u, 4095u, 32767u}) {
    int re = 0;
    int im = 0;
    for (uint32_t j = 0; j < 5; ++j) {
      const uint32_t n = 5 * g + j;
      const unsigned k = uint32_t(n * center) >> 27;
      const auto &x = stream[3 + n];
      re += x.i * lnt::acq_cos(k) + x.q * lnt::acq_sin(k);
      im += x.q * lnt::acq_cos(k) - x.i * lnt::acq_sin(k);
    }
    const int want_re = std::clamp(int(std::floor((re + 32) / 64.0)), -8, 7);
    const int want_im = std::clamp(int(std::floor((im + 32) / 64.0)), -8, 7);
    same = same && snap.re[g] == want_re && snap.im[g] == want_im;
  }
  check(same, "capture mixes, sums five and requantizes");

  stream[3 + 777].gap = true;
  snap = lnt::acq_capture(stream, 1000, 1003, center);
  check(snap.start == 1003 + 778 && snap.re.empty(), "a gap restarts the capture at the next sample");
  stream[3 + 777].gap = false;
  stream[3].gap = true;
  snap = lnt::acq_capture(stream, 1000, 1003, center);
  check(snap.start == 1004 && !snap.re.empty(), "a gap on the first sample restarts at once");
}

// Queue rules: refusals, the host limit counts unread results, takes wait
// for a free entry, a cancel removes only the channel's queued request
void test_queue() {
  using Refusal = lnt::AcqQueue::Refusal;
  lnt::AcqQueue q;
  lnt::AcqRequest host;
  host.entry = 1;
  host.dopp_step = 53687;
  check(q.push(host, 2046) == Refusal::kNone, "a push at the 1 ms step limit is accepted");
  lnt::AcqRequest wide = host;
  wide.dopp_step = 53688;
  check(q.push(wide, 2046) == Refusal::kStep, "a push over the step limit is refused");
  lnt::AcqRequest boc = host;
  boc.boc = true;
  check(q.push(boc, 2046) == Refusal::kLength && q.push(host, 10230) == Refusal::kLength &&
            q.push(host, 0) == Refusal::kLength,
        "a push whose entry length does not match the BOC bit is refused");
  lnt::AcqRequest seq = host;
  seq.host = false;
  seq.channel = 7;
  check(q.take(seq) && q.take(seq) && q.take(seq) && !q.take(seq) && q.full(), "takes stop at four queued");
  check(q.push(host, 2046) == Refusal::kQueueFull, "a push to a full queue is refused");
  check(q.cancel(7) && q.queued() == 1 && q.host() == 1, "a cancel removes the channel's queued requests");
  for (int k = 0; k < 3; ++k) q.push(host, 2046);
  check(q.queued() == 4 && q.host() == 4, "four host requests queued");
  for (int k = 0; k < 4; ++k) {
    const lnt::AcqRequest r = q.start();
    q.finish(r, lnt::AcqResult{});
  }
  check(q.queued() == 0 && q.results() == 4 && q.push(host, 2046) == Refusal::kHostLimit,
        "unread results count toward the host limit");
  check(q.pop() && q.push(host, 2046) == Refusal::kNone, "a pop makes room for a host request");
  for (int k = 0; k < 3; ++k) q.pop();
  check(!q.pop() && q.results() == 0 && q.host() == 1, "a pop of an empty FIFO is refused");
}

// Synthesized satellites against truth
struct Scene {
  lnt::SatelliteParams params;
  lnt::CodeSet codes;
  std::vector<lnt::AcqSample> stream;
};

Scene make_scene(uint64_t seed, double cn0, double doppler, double start_tick, uint64_t samples) {
  Scene scene;
  scene.codes = lnt::make_codes(seed);
  scene.params.cn0_dbhz = cn0;
  scene.params.doppler_hz = doppler;
  scene.params.start_tick = start_tick;
  lnt::Synthesizer synth(seed * 7 + 1, 1.0);
  synth.add(scene.params, scene.codes);
  scene.stream.resize(samples);
  for (auto &s : scene.stream) s = lnt::acq_sample_of(synth.next(), 18.0);
  return scene;
}

double wrap_distance(double a, double b, double period) {
  double d = std::fmod(std::fabs(a - b), period);
  return std::min(d, period - d);
}

void test_synthesized() {
  // B1I at +37.3 kHz, midway between hypotheses and between bins 1 and 2
  {
    const double doppler = 37300.0;
    const double start_tick = 1001.25 - 2 * 1023.0 / 20000.0;
    Scene scene = make_scene(3, 45.0, doppler, start_tick, lnt::kAcqCaptureSamples + 10);
    lnt::Satellite sat(scene.params, scene.codes);
    const double truth_w = lnt::acq_true_doppler(sat, true);
    lnt::AcqGrid grid;
    grid.coh = 0;
    grid.dopp_step = 50000;
    grid.bins = 4;
    grid.dopp_start = uint32_t(int32_t(std::floor(truth_w - 1.5 * grid.dopp_step)));
    const lnt::AcqSnapshot snap = lnt::acq_capture(scene.stream, 0, 0, uint32_t(-int32_t(lnt::kLoopFScReset)));
    // The B1I center is -F_SC; the synthesizer puts B1I at -f_sc too
    const lnt::AcqResult r = lnt::acq_search(snap, scene.codes.b1i, grid, lnt::kAcqRatioReset);
    const double h_true = lnt::acq_true_hypothesis(sat, 0, false);
    const double w = double(int32_t(r.doppler));
    check(r.detected, "B1I at 45 dB-Hz is detected", fmt("peak %u second %u", r.peak, r.second));
    check(wrap_distance(r.code_phase, h_true, 4092) <= 1.0 + std::fabs(lnt::acq_code_drift(sat)),
          "B1I code phase within a hypothesis of truth", fmt("h %u truth %.2f", r.code_phase, h_true));
    check(std::fabs(w - truth_w) <= 0.75 * grid.dopp_step, "B1I Doppler within the neighbouring bins of truth",
          fmt("bin %u word %.0f truth %.0f", r.bin, w, truth_w));

    const lnt::CodeSet other = lnt::make_codes(99);
    const lnt::AcqResult absent = lnt::acq_search(snap, other.b1i, grid, lnt::kAcqRatioReset);
    check(!absent.detected, "an absent B1I code is not detected", fmt("peak %u second %u", absent.peak, absent.second));
  }

  // B1C pilot at -12.4 kHz, two bins with the truth midway
  {
    const double doppler = -12400.0;
    const double start_tick = 3000.125 - 2 * 1023.0 / 20000.0;
    Scene scene = make_scene(4, 45.0, doppler, start_tick, lnt::kAcqCaptureSamples + 10);
    lnt::Satellite sat(scene.params, scene.codes);
    const double truth_w = lnt::acq_true_doppler(sat, false);
    lnt::AcqGrid grid;
    grid.boc = true;
    grid.coh = 3;
    grid.dopp_step = 13000;
    grid.bins = 2;
    grid.dopp_start = uint32_t(int32_t(std::floor(truth_w - 0.5 * grid.dopp_step)));
    const lnt::AcqSnapshot snap = lnt::acq_capture(scene.stream, 0, 0, 0);
    const lnt::AcqResult r = lnt::acq_search(snap, scene.codes.b1c_pilot, grid, lnt::kAcqRatioReset);
    const double h_true = lnt::acq_true_hypothesis(sat, 0, true);
    check(r.detected, "B1C at 45 dB-Hz is detected", fmt("peak %u second %u", r.peak, r.second));
    check(wrap_distance(r.code_phase, h_true, 40920) <= 1.0 + std::fabs(lnt::acq_code_drift(sat)),
          "B1C code phase within a hypothesis of truth", fmt("h %u truth %.2f", r.code_phase, h_true));
  }
}

// A detection is confirmed on a fresh snapshot that starts when the first
// search ends, as the sequencer's requests do. A bin of 8 passes replays for
// 8 x 32,768 cycles, which is 26,214 samples.
void test_confirmation() {
  const double doppler = -20300.0;
  for (unsigned bins : {3u, 2u}) {
    const uint64_t later = lnt::kAcqCaptureSamples + bins * 26214;
    Scene scene = make_scene(8, 45.0, doppler, 900.3, later + lnt::kAcqCaptureSamples + 10);
    lnt::Satellite sat(scene.params, scene.codes);
    const double truth_w = lnt::acq_true_doppler(sat, true);
    const uint32_t center = uint32_t(-int32_t(lnt::kLoopFScReset));
    lnt::AcqGrid grid;
    grid.dopp_step = 40000;
    grid.bins = bins;
    grid.dopp_start = uint32_t(int32_t(std::floor(truth_w - 0.5 * grid.dopp_step)));
    const lnt::AcqSnapshot first_snap = lnt::acq_capture(scene.stream, 0, 0, center);
    const lnt::AcqResult first = lnt::acq_search(first_snap, scene.codes.b1i, grid, lnt::kAcqRatioReset);
    const lnt::AcqSnapshot snap = lnt::acq_capture(scene.stream, 0, later, center);
    const lnt::AcqGrid narrow = lnt::acq_confirm_grid(grid, first.code_phase, first.doppler, 0, later);
    const lnt::AcqResult confirm = lnt::acq_search(snap, scene.codes.b1i, narrow, lnt::kAcqRatioReset);
    const double h_true = lnt::acq_true_hypothesis(sat, later, false);
    check(first.detected && confirm.detected &&
              wrap_distance(confirm.code_phase, h_true, 4092) <= 1.0 + std::fabs(lnt::acq_code_drift(sat)),
          "a detection is confirmed on the snapshot after the search",
          fmt("%u bins: first h %u, confirmation S0 %llu h %u detected %d, truth there %.1f", bins, first.code_phase,
              static_cast<unsigned long long>(later), confirm.code_phase, confirm.detected, h_true));
  }
}

}  // namespace

int main(int argc, char **argv) {
  verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_tables();
  test_peak_list();
  test_search_sums();
  test_capture();
  test_queue();
  test_synthesized();
  test_confirmation();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
