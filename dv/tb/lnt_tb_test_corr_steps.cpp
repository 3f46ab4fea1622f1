// Channel setup, code loading, stimulus plans and test ends for the correlator-path tests
#include <cinttypes>
#include <cmath>

#include "lnt_tb_test_corr.h"

namespace lnt_tb {

namespace {

constexpr double kTwoTo32 = 4294967296.0;

// Satellite k of a source gets the codes of this seed, as the sample side makes them
uint64_t code_seed(uint64_t source_seed, size_t k) { return source_seed * 101 + k; }

}  // namespace

uint32_t ch_mode_value(const ChannelPlan &plan) {
  return (plan.mode << LNT_CH_MODE_MODE_SHIFT) | (plan.epochs << LNT_CH_MODE_EPOCHS_SHIFT) |
         LNT_CH_MODE_SYM_EN;
}

uint32_t nco_reg(unsigned channel, uint32_t offset) { return LNT_NCO_REG(channel, offset); }

ChannelPlan plan_for(const CodeEntries &codes, unsigned mode, unsigned epochs) {
  ChannelPlan plan;
  plan.mode = mode;
  plan.epochs = epochs;
  plan.code_b1i = codes.b1i;
  plan.code_pilot = codes.pilot;
  plan.code_data = codes.data;
  plan.code_sec = codes.sec;
  return plan;
}

void start_channel(CorrPath &corr, unsigned channel, const ChannelPlan &plan) {
  configure_channel(corr, channel, plan);
  if (go(corr, channel) != kRespOkay) error("stimulus: GO of channel %u refused", channel);
}

void configure_channel(CorrPath &corr, unsigned channel, const ChannelPlan &plan) {
  corr.write(LNT_CH_MODE(channel), ch_mode_value(plan));
  corr.write(LNT_CH_SPACING(channel), (plan.spacing_b1i << LNT_CH_SPACING_B1I_SHIFT) |
                                          (plan.spacing_b1c << LNT_CH_SPACING_B1C_SHIFT));
  corr.write(LNT_CH_CODES(channel), (plan.code_b1i << LNT_CH_CODES_B1I_SHIFT) |
                                        (plan.code_pilot << LNT_CH_CODES_PILOT_SHIFT) |
                                        (plan.code_data << LNT_CH_CODES_DATA_SHIFT) |
                                        (plan.code_sec << LNT_CH_CODES_SEC_SHIFT));
  corr.write(LNT_CH_TAG(channel), plan.tag);
  corr.write(LNT_DUMP_NH_PHASE(channel),
             (plan.nh_valid ? LNT_DUMP_PHASE_VALID : 0) | plan.nh_offset);
  corr.write(LNT_DUMP_SEC_PHASE(channel),
             (plan.sec_valid ? LNT_DUMP_PHASE_VALID : 0) | plan.sec_offset);
  stage_channel(corr, channel, plan.staging);
}

void stage_channel(CorrPath &corr, unsigned channel, const lnt::Staging &staging) {
  corr.write(nco_reg(channel, LNT_NCO_STG_B1C_PHASE), staging.b1c_phase);
  corr.write(nco_reg(channel, LNT_NCO_STG_B1C_FREQ), staging.b1c_freq);
  corr.write(nco_reg(channel, LNT_NCO_STG_B1I_PHASE), staging.b1i_phase);
  corr.write(nco_reg(channel, LNT_NCO_STG_B1I_FREQ), staging.b1i_freq);
  corr.write(nco_reg(channel, LNT_NCO_STG_CODE_FRAC), staging.code_frac);
  corr.write(nco_reg(channel, LNT_NCO_STG_CODE_TICK), staging.code_tick);
  corr.write(nco_reg(channel, LNT_NCO_STG_CODE_FREQ), staging.code_freq);
  corr.write(nco_reg(channel, LNT_NCO_STG_EPOCH), staging.epoch);
  corr.write(nco_reg(channel, LNT_NCO_STG_START_LO), uint32_t(staging.start));
  corr.write(nco_reg(channel, LNT_NCO_STG_START_HI), uint32_t(staging.start >> 32));
}

uint8_t go(CorrPath &corr, unsigned channel) {
  return corr.write(nco_reg(channel, LNT_NCO_START), LNT_NCO_START_GO);
}

void write_shadows(CorrPath &corr, unsigned channel, unsigned fields,
                   const lnt::ShadowValues &values) {
  if (fields & lnt::kFieldB1cFreq) {
    corr.write(nco_reg(channel, LNT_NCO_SHD_B1C_FREQ), values.b1c_freq);
  }
  if (fields & lnt::kFieldB1iFreq) {
    corr.write(nco_reg(channel, LNT_NCO_SHD_B1I_FREQ), values.b1i_freq);
  }
  if (fields & lnt::kFieldCodeFreq) {
    corr.write(nco_reg(channel, LNT_NCO_SHD_CODE_FREQ), values.code_freq);
  }
  if (fields & lnt::kFieldSlew) {
    corr.write(nco_reg(channel, LNT_NCO_SHD_SLEW_RATE), uint32_t(values.slew_rate));
    corr.write(nco_reg(channel, LNT_NCO_SHD_SLEW_COUNT), values.slew_count);
  }
  if (fields & lnt::kFieldStep) corr.write(nco_reg(channel, LNT_NCO_SHD_STEP), values.step);
}

void commit(CorrPath &corr, unsigned channel, unsigned fields, unsigned gen,
            const lnt::ShadowValues &values) {
  write_shadows(corr, channel, fields, values);
  corr.write(nco_reg(channel, LNT_NCO_COMMIT),
             (fields << LNT_NCO_COMMIT_FIELDS_SHIFT) | ((gen & 0xFFu) << LNT_NCO_COMMIT_GEN_SHIFT));
}

unsigned generation(CorrPath &corr, unsigned channel) {
  const uint32_t status = corr.read(nco_reg(channel, LNT_NCO_STATUS));
  return (status >> LNT_NCO_STATUS_GEN_SHIFT) & LNT_NCO_STATUS_GEN_MASK;
}

CodeEntries load_codes(CorrPath &corr, const lnt::CodeSet &codes, unsigned entry,
                       unsigned word_base, unsigned sec_entry, unsigned sec_word_base) {
  CodeEntries entries{entry, entry + 1, entry + 2, sec_entry};
  const lnt::Chips *primary[] = {&codes.b1i, &codes.b1c_pilot, &codes.b1c_data};
  unsigned word = word_base;
  for (unsigned k = 0; k < 3; ++k) {
    const std::vector<uint32_t> words = lnt::pack_chips(*primary[k]);
    corr.write(LNT_CODE_ENTRY_BASE(entry + k), word);
    corr.write(LNT_CODE_ENTRY_LEN(entry + k), uint32_t(primary[k]->size()));
    for (size_t w = 0; w < words.size(); ++w) {
      corr.write(LNT_CODE_RAM((word + w) % LNT_CODE_RAM_WORDS), words[w]);
    }
    word += unsigned(words.size());
  }
  const std::vector<uint32_t> secondary = lnt::pack_chips(codes.secondary);
  corr.write(LNT_SEC_ENTRY_BASE(sec_entry), sec_word_base);
  corr.write(LNT_SEC_ENTRY_LEN(sec_entry), uint32_t(codes.secondary.size()));
  for (size_t w = 0; w < secondary.size(); ++w) {
    corr.write(LNT_SEC_RAM((sec_word_base + w) % LNT_SEC_RAM_WORDS), secondary[w]);
  }

  // A few words read back through the window
  corr.read(LNT_CODE_RAM(word_base));
  corr.read(LNT_CODE_RAM((word - 1) % LNT_CODE_RAM_WORDS));
  corr.read(LNT_SEC_RAM(sec_word_base));
  corr.read(LNT_CODE_ENTRY_LEN(entry + 1));
  return entries;
}

SignalPlan signal_plan(Bench &tb, const std::vector<lnt::SatelliteParams> &satellites,
                       unsigned epoch_min, unsigned epoch_max) {
  SignalPlan plan;
  plan.seed = tb.rng.next() >> 8;
  plan.source.quantized = true;
  plan.source.noise_sigma = 1.0;
  plan.source.quantizer.bits = 8;
  plan.source.quantizer.gain = 24.0;
  plan.source.satellites = satellites;
  plan.source.epoch_spacing_min = epoch_min;
  plan.source.epoch_spacing_max = epoch_max;
  for (size_t k = 0; k < satellites.size(); ++k) {
    plan.codes.push_back(lnt::make_codes(code_seed(plan.seed, k)));
  }
  return plan;
}

// The synthesizer restarts at its sample 0 on the next sample edge, which
// reaches the core a few samples after the last one delivered now.
void start_signal(Bench &tb, CorrPath &corr, SignalPlan &plan) {
  corr.wait_for_index(corr.last_index() + 1);
  tb.smp.set_source(plan.source, plan.seed);
  plan.offset = int64_t(corr.last_index()) + 3;
}

uint32_t carrier_word(double hz) {
  return uint32_t(int32_t(std::llround(hz * kTwoTo32 / lnt::kSampleRate)));
}

uint32_t b1i_word_for(uint32_t b1c_word) {
  const int64_t word = int32_t(b1c_word);
  const int64_t q110 = (word * int64_t(LNT_LOOP_RECIP_110) + (int64_t(1) << 31)) >> 32;
  return uint32_t(word - q110) - LNT_LOOP_F_SC_RESET;
}

lnt::Staging follow(const SignalPlan &plan, unsigned satellite, unsigned mode, uint64_t s0) {
  const lnt::Satellite sat(plan.source.satellites.at(satellite), plan.codes.at(satellite),
                           plan.source.noise_sigma);
  const int64_t m = int64_t(s0) - plan.offset;
  if (m < 0) fail_now("stimulus: start sample %" PRIu64 " lies before the signal", s0);
  const uint64_t n = uint64_t(m);
  const double position = sat.tick_position(n);
  const double whole = std::floor(position);
  const uint64_t tick = uint64_t(whole);
  const unsigned length = mode == lnt::kModeB1iLegacy ? lnt::kB1iChips : lnt::kB1cTicks;
  const double doppler = sat.doppler(n);
  const double b1c_cycles = sat.carrier_cycles_b1c(n) + 0.25;
  const double b1i_cycles = sat.carrier_cycles_b1i(n);

  lnt::Staging staging;
  staging.epoch = unsigned((tick / lnt::kTicksPerEpoch) % lnt::kEpochsPerFrame);
  staging.code_tick = unsigned(tick % length);
  staging.code_frac = uint32_t(std::min((position - whole) * kTwoTo32, kTwoTo32 - 1.0));
  staging.code_freq =
      uint32_t(std::llround((lnt::kTickRate + doppler / 770.0) / lnt::kSampleRate * kTwoTo32));
  staging.b1c_freq = carrier_word(doppler);
  staging.b1i_freq = b1i_word_for(staging.b1c_freq);
  staging.b1c_phase = uint32_t(std::llround((b1c_cycles - std::floor(b1c_cycles)) * kTwoTo32));
  staging.b1i_phase = uint32_t(std::llround((b1i_cycles - std::floor(b1i_cycles)) * kTwoTo32));
  staging.start = s0;
  return staging;
}

// The design's loss counters against the model at the end of a test.
// STALE_DROP also counts work of an old run met in flight, which the model
// leaves open, so its expected value is a range.
void finish_corr(CorrPath &corr, uint64_t stale_expected_min, uint64_t stale_expected_max) {
  Bench &tb = *bench;
  corr.settle();

  corr.expect_counter(LNT_CNT_CHIP_UNDERRUN, 0, "end of test");
  corr.expect_counter(LNT_CNT_PSUM_OVERFLOW, 0, "end of test");
  corr.expect_counter(LNT_CNT_DUMPQ_OVERFLOW, 0, "end of test");
  corr.expect_counter(LNT_CNT_LATE_UPDATE, 0, "end of test");
  uint32_t stale = 0;
  if (tb.raw_read(LNT_COUNTER(LNT_CNT_STALE_DROP), stale) != kRespOkay) {
    error("COUNTER(STALE_DROP) read refused");
  }
  if (stale < stale_expected_min || stale > stale_expected_max) {
    error("STALE_DROP reads %u, expected %" PRIu64 " to %" PRIu64, stale, stale_expected_min,
          stale_expected_max);
  }

  // Clear STALE_DROP and its status bit, so the common end checks see zero
  if (stale != 0) {
    tb.regs.irq_event(LNT_CNT_STALE_DROP, tb.cycle);
    tb.wait_cycles(unsigned(RegModel::kSettleCycles) + 8);
    tb.write(LNT_COUNTER(LNT_CNT_STALE_DROP), 0);
    tb.write(LNT_IRQ_STATUS, LNT_IRQ_COUNTER(LNT_CNT_STALE_DROP));
  }

  uint64_t integrations = 0;
  for (unsigned c = 0; c < kCorrChannels; ++c) integrations += corr.matched_integrations(c);
  note("correlator path: %" PRIu64 " integrations, %" PRIu64 " symbols and %" PRIu64
       " latch sets (%" PRIu64 " running channels) matched the model, STALE_DROP %u",
       integrations, corr.matched_symbols(), corr.matched_latch_sets(), corr.latched_entries(),
       stale);
  corr.detach();
}

}  // namespace lnt_tb
