// Stimulus sources and register steps shared by the tests
#include <algorithm>

#include "lnt_tb_steps.h"

namespace lnt_tb {

uint32_t smp_cfg_value(unsigned bits, bool sign_mag, bool dc_en, bool blank_en,
                       unsigned dc_shift) {
  return (bits << LNT_SMP_CFG_BITS_SHIFT) | (sign_mag ? LNT_SMP_CFG_SIGN_MAG : 0) |
         (dc_en ? LNT_SMP_CFG_DC_EN : 0) | (blank_en ? LNT_SMP_CFG_BLANK_EN : 0) |
         (dc_shift << LNT_SMP_CFG_DC_SHIFT_SHIFT);
}

SourceConfig uniform_source(unsigned epoch_min, unsigned epoch_max) {
  SourceConfig source;
  source.epoch_spacing_min = epoch_min;
  source.epoch_spacing_max = epoch_max;
  return source;
}

SourceConfig signal_source(lnt::Rng &rng, unsigned bits, bool sign_mag, double dc_i,
                           double dc_q) {
  SourceConfig source;
  source.quantized = true;
  source.noise_sigma = 1.0;
  source.quantizer.bits = bits;
  source.quantizer.sign_mag = sign_mag;
  source.quantizer.gain = std::max(24.0, 1.6 * double(1u << (8 - bits)));
  source.quantizer.dc_i = dc_i;
  source.quantizer.dc_q = dc_q;
  source.quantizer.upper = lnt::UpperBits::kRandom;
  source.quantizer.upper_seed = rng.next();
  for (int k = 0; k < 2; ++k) {
    lnt::SatelliteParams satellite;
    satellite.cn0_dbhz = 44.0 + 6.0 * rng.uniform();
    satellite.doppler_hz = (2.0 * rng.uniform() - 1.0) * 4000.0;
    satellite.start_tick = rng.uniform() * lnt::kTicksPerFrame;
    satellite.carrier_phase_cycles = rng.uniform();
    source.satellites.push_back(satellite);
  }
  source.epoch_spacing_min = 40;
  source.epoch_spacing_max = 200;
  return source;
}

void start_traffic(Bench &tb, const SourceConfig &source) {
  tb.smp.set_source(source, tb.rng.next());
  tb.wait_locked();
  wait_smp_ready(tb);
}

void wait_smp_ready(Bench &tb) {
  const uint32_t wanted = LNT_STATUS_SMP_READY;
  const uint32_t mask = LNT_STATUS_SMP_READY | LNT_STATUS_SMP_FLUSHING;
  for (int k = 0;; ++k) {
    if ((tb.read(LNT_STATUS) & mask) == wanted) return;
    if (k == 200) fail_now("STATUS never showed SMP_READY without SMP_FLUSHING");
    tb.wait_cycles(20);
  }
}

void check_dc_est(Bench &tb) {
  const uint32_t value = tb.read(LNT_SMP_DC_EST);
  const Cycle from = tb.last_read_accept - Bench::kReadSlack;
  const Cycle to = tb.last_read_resp + Bench::kReadSlack;
  tb.wait_cycles(unsigned(Bench::kReadSlack) + 2);
  if (!tb.stream.dc_est_seen(value, from, to)) {
    error("SMP_DC_EST reads 0x%08x, which the model never had while the read was in flight "
          "(model now 0x%08x)",
          value, tb.stream.model().dc_est());
  }
}

void check_index(Bench &tb) {
  const uint32_t low = tb.read(LNT_SMP_INDEX_LO);
  const Cycle from = tb.last_read_accept - Bench::kReadSlack;
  const Cycle to = tb.last_read_resp + Bench::kReadSlack;
  tb.wait_cycles(30);
  const uint32_t high = tb.read(LNT_SMP_INDEX_HI);
  const uint64_t index = (uint64_t(high) << 32) | low;
  tb.wait_cycles(unsigned(Bench::kReadSlack));
  if (!tb.stream.index_seen(index, from, to)) {
    error("SMP_INDEX reads %llu (high half latched with the low read), the model had %llu "
          "samples delivered around that read",
          static_cast<unsigned long long>(index),
          static_cast<unsigned long long>(tb.stream.model().index()));
  }
}

void check_blanked(Bench &tb) {
  const uint32_t value = tb.read(LNT_COUNTER(LNT_CNT_BLANKED));
  const Cycle from = tb.last_read_accept - Bench::kReadSlack;
  const Cycle to = tb.last_read_resp + Bench::kReadSlack;
  tb.wait_cycles(unsigned(Bench::kReadSlack) + 2);
  if (!tb.stream.blanked_seen(value + tb.blanked_base, from, to)) {
    error("counter BLANKED reads %u, the model counts %llu since the counter was cleared",
          value,
          static_cast<unsigned long long>(tb.stream.model().blanked_count() - tb.blanked_base));
  }
}

bool check_hist_bank(Bench &tb, unsigned window, uint32_t full_from, uint32_t &seq) {
  const uint32_t seq_before = tb.read(LNT_SMP_HIST_SEQ);
  const Cycle from = tb.last_read_accept - Bench::kReadSlack;
  std::array<uint32_t, 16> bank{};
  for (unsigned bin = 0; bin < LNT_HIST_BINS; ++bin) bank[bin] = tb.read(LNT_SMP_HIST_BIN(bin));
  const uint32_t seq_after = tb.read(LNT_SMP_HIST_SEQ);
  const Cycle to = tb.last_read_resp + Bench::kReadSlack;
  seq = seq_before;
  if (seq_before != seq_after) return false;

  tb.wait_cycles(unsigned(Bench::kReadSlack) + 2);
  if (!tb.stream.hist_seq_seen(seq_before, from, to)) {
    error("SMP_HIST_SEQ reads %u, the model had %u", seq_before, tb.stream.model().hist_seq());
  }
  if (!tb.stream.banks_match(seq_before, bank)) {
    error("histogram bank %u differs from the model (bin 0 %u, bin 15 %u)", seq_before, bank[0],
          bank[15]);
  }
  uint64_t total = 0;
  for (uint32_t count : bank) total += count;
  if (window != 0 && seq_before >= full_from && seq_before != 0 &&
      total != (uint64_t(2) << window)) {
    error("histogram bank %u holds %llu counts, a window of 2^%u samples gives %llu", seq_before,
          static_cast<unsigned long long>(total), window,
          static_cast<unsigned long long>(uint64_t(2) << window));
  }
  return true;
}

uint32_t tmark_ctrl(Bench &tb) {
  uint32_t value = 0;
  if (tb.raw_read(LNT_SMP_TMARK_CTRL, value) != kRespOkay) error("TMARK_CTRL read refused");
  return value;
}

void arm_time_mark(Bench &tb, uint64_t target) {
  tb.write(LNT_SMP_TMARK_LO, uint32_t(target));
  tb.write(LNT_SMP_TMARK_HI, uint32_t(target >> 32));
  if (tb.raw_write(LNT_SMP_TMARK_CTRL, LNT_SMP_TMARK_ARM) != kRespOkay) {
    error("ARM of the time mark refused while it was idle");
    return;
  }
  tb.smp.expect_mark(target);
  tb.wait_until(
      [&] {
        return (tmark_ctrl(tb) & (LNT_SMP_TMARK_BUSY | LNT_SMP_TMARK_ARMED)) ==
               LNT_SMP_TMARK_ARMED;
      },
      4000, "TMARK_CTRL to show ARMED without BUSY");
}

}  // namespace lnt_tb
