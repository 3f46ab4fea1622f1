// Core side of lnt_smp_in: conversion, histogram, DC removal, blanking, index
#include "lnt_model.h"
#include "lnt_regs.h"

namespace lnt {

namespace {

constexpr uint32_t kWindowMask = 0xFFFu;
constexpr uint64_t kIndexMask = (uint64_t(1) << 48) - 1;

constexpr uint32_t offset_of(uint32_t address) { return address & kWindowMask; }

constexpr uint32_t kCfgMask = (LNT_SMP_CFG_BITS_MASK << LNT_SMP_CFG_BITS_SHIFT) | LNT_SMP_CFG_SIGN_MAG |
                              LNT_SMP_CFG_DC_EN | LNT_SMP_CFG_BLANK_EN |
                              (LNT_SMP_CFG_DC_SHIFT_MASK << LNT_SMP_CFG_DC_SHIFT_SHIFT);
constexpr uint32_t kBlankMask = (LNT_SMP_BLANK_THRESH_MASK << LNT_SMP_BLANK_THRESH_SHIFT) |
                                (LNT_SMP_BLANK_HOLD_MASK << LNT_SMP_BLANK_HOLD_SHIFT);
constexpr uint32_t kHistMask = (LNT_SMP_HIST_WINDOW_MASK << LNT_SMP_HIST_WINDOW_SHIFT) | LNT_SMP_HIST_EN;

int clamp8(int x) { return x > 127 ? 127 : (x < -128 ? -128 : x); }
int magnitude(int x) { return x < 0 ? -x : x; }

bool cfg_legal(uint32_t value) {
  const unsigned bits = (value >> LNT_SMP_CFG_BITS_SHIFT) & LNT_SMP_CFG_BITS_MASK;
  const unsigned shift = (value >> LNT_SMP_CFG_DC_SHIFT_SHIFT) & LNT_SMP_CFG_DC_SHIFT_MASK;
  return bits >= 2 && bits <= 8 && shift >= 4 && shift <= 20;
}

bool hist_legal(uint32_t value) {
  const unsigned window = (value >> LNT_SMP_HIST_WINDOW_SHIFT) & LNT_SMP_HIST_WINDOW_MASK;
  return window >= 4 && window <= 24;
}

}  // namespace

SmpIn::SmpIn(const SmpResetValues &reset_values) : reset_values_(reset_values) { reset(); }

void SmpIn::reset() {
  cfg_ = reset_values_.cfg & kCfgMask;
  blank_ = reset_values_.blank & kBlankMask;
  hist_cfg_ = reset_values_.hist_cfg & kHistMask;
  acc_i_ = 0;
  acc_q_ = 0;
  hold_ = 0;
  hist_counts_.fill(0);
  hist_bank_.fill(0);
  hist_samples_ = 0;
  hist_seq_ = 0;
  index_ = 0;
  index_hi_latch_ = 0;
  blanked_count_ = 0;
  gap_count_ = 0;
  hist_ready_event_ = false;
  blanked_event_ = false;
}

unsigned SmpIn::bits() const { return (cfg_ >> LNT_SMP_CFG_BITS_SHIFT) & LNT_SMP_CFG_BITS_MASK; }
bool SmpIn::sign_mag() const { return (cfg_ & LNT_SMP_CFG_SIGN_MAG) != 0; }
bool SmpIn::dc_enable() const { return (cfg_ & LNT_SMP_CFG_DC_EN) != 0; }
bool SmpIn::blank_enable() const { return (cfg_ & LNT_SMP_CFG_BLANK_EN) != 0; }
unsigned SmpIn::dc_shift() const { return (cfg_ >> LNT_SMP_CFG_DC_SHIFT_SHIFT) & LNT_SMP_CFG_DC_SHIFT_MASK; }
unsigned SmpIn::thresh() const { return (blank_ >> LNT_SMP_BLANK_THRESH_SHIFT) & LNT_SMP_BLANK_THRESH_MASK; }
unsigned SmpIn::hold() const { return (blank_ >> LNT_SMP_BLANK_HOLD_SHIFT) & LNT_SMP_BLANK_HOLD_MASK; }
unsigned SmpIn::hist_window() const { return (hist_cfg_ >> LNT_SMP_HIST_WINDOW_SHIFT) & LNT_SMP_HIST_WINDOW_MASK; }
bool SmpIn::hist_enable() const { return (hist_cfg_ & LNT_SMP_HIST_EN) != 0; }

bool SmpIn::write(uint32_t address, uint32_t value) {
  switch (offset_of(address)) {
    case offset_of(LNT_SMP_CFG):
      if (!cfg_legal(value)) return false;
      cfg_ = value & kCfgMask;
      if (!dc_enable()) {
        acc_i_ = 0;
        acc_q_ = 0;
      }
      return true;
    case offset_of(LNT_SMP_BLANK):
      blank_ = value & kBlankMask;
      return true;
    case offset_of(LNT_SMP_HIST_CFG):
      if (!hist_legal(value)) return false;
      hist_cfg_ = value & kHistMask;
      hist_counts_.fill(0);
      hist_samples_ = 0;
      return true;
    default:
      return false;
  }
}

bool SmpIn::read(uint32_t address, uint32_t &value) {
  const uint32_t offset = offset_of(address);
  const uint32_t bin0 = offset_of(LNT_SMP_HIST_BIN(0));
  if (offset >= bin0 && offset < bin0 + 4 * LNT_HIST_BINS && (offset & 3) == 0) {
    value = hist_bank_[(offset - bin0) / 4];
    return true;
  }
  switch (offset) {
    case offset_of(LNT_SMP_CFG):
      value = cfg_;
      return true;
    case offset_of(LNT_SMP_BLANK):
      value = blank_;
      return true;
    case offset_of(LNT_SMP_HIST_CFG):
      value = hist_cfg_;
      return true;
    case offset_of(LNT_SMP_HIST_SEQ):
      value = hist_seq_;
      return true;
    case offset_of(LNT_SMP_DC_EST):
      value = dc_est();
      return true;
    case offset_of(LNT_SMP_INDEX_LO):
      value = uint32_t(index_);
      index_hi_latch_ = uint32_t(index_ >> 32);
      return true;
    case offset_of(LNT_SMP_INDEX_HI):
      value = index_hi_latch_;
      return true;
    default:
      return false;
  }
}

int SmpIn::convert(uint8_t raw, unsigned bits, bool sign_mag) {
  const unsigned code = raw & ((1u << bits) - 1);
  const unsigned sign = (code >> (bits - 1)) & 1;
  if (!sign_mag) {
    const int value = sign ? int(code) - int(1u << bits) : int(code);
    return value * (1 << (8 - bits));
  }
  const int m = int(code & ((1u << (bits - 1)) - 1));
  const int a = m * (1 << (8 - bits)) + (bits < 8 ? (1 << (7 - bits)) : 0);
  return sign ? -a : a;
}

unsigned SmpIn::hist_bin(int v) {
  const unsigned bin = unsigned(magnitude(v)) >> 3;
  return bin > 15 ? 15 : bin;
}

// e = (A + 2^(k-1)) >>> k, with A far inside 32 bits for every legal k
int32_t SmpIn::estimate(int32_t acc) const {
  const unsigned k = dc_shift();
  const int64_t rounded = int64_t(acc) + (int64_t(1) << (k - 1));
  return int32_t(rounded >> k);
}

int32_t SmpIn::dc_estimate_i() const { return dc_enable() ? estimate(acc_i_) : 0; }
int32_t SmpIn::dc_estimate_q() const { return dc_enable() ? estimate(acc_q_) : 0; }

uint32_t SmpIn::dc_est() const {
  const uint32_t low = uint32_t(dc_estimate_i()) & 0xFFFFu;
  const uint32_t high = uint32_t(dc_estimate_q()) & 0xFFFFu;
  return (high << 16) | low;
}

SmpOut SmpIn::step(uint8_t raw_i, uint8_t raw_q, bool epoch, bool gap) {
  hist_ready_event_ = false;
  blanked_event_ = false;

  // Conversion
  const int v_i = convert(raw_i, bits(), sign_mag());
  const int v_q = convert(raw_q, bits(), sign_mag());

  // Histogram on the converted values
  if (hist_enable()) {
    ++hist_counts_[hist_bin(v_i)];
    ++hist_counts_[hist_bin(v_q)];
    ++hist_samples_;
    if (hist_samples_ == (uint32_t(1) << hist_window())) {
      hist_bank_ = hist_counts_;
      ++hist_seq_;
      hist_ready_event_ = true;
      hist_counts_.fill(0);
      hist_samples_ = 0;
    }
  }

  // DC removal
  int32_t e_i = 0;
  int32_t e_q = 0;
  int y_i = v_i;
  int y_q = v_q;
  if (dc_enable()) {
    e_i = estimate(acc_i_);
    e_q = estimate(acc_q_);
    y_i = clamp8(int(int64_t(v_i) - e_i));
    y_q = clamp8(int(int64_t(v_q) - e_q));
  } else {
    acc_i_ = 0;
    acc_q_ = 0;
  }

  // Blanking with hold
  bool blanked = false;
  if (blank_enable()) {
    const int mag = magnitude(y_i) > magnitude(y_q) ? magnitude(y_i) : magnitude(y_q);
    if (mag > int(thresh())) {
      blanked = true;
      hold_ = hold();
    } else if (hold_ != 0) {
      blanked = true;
      --hold_;
    }
  } else {
    hold_ = 0;
  }

  // The accumulator skips blanked samples so a pulse does not pull the estimate
  if (dc_enable() && !blanked) {
    acc_i_ = int32_t(uint32_t(acc_i_) + uint32_t(int32_t(v_i) - e_i));
    acc_q_ = int32_t(uint32_t(acc_q_) + uint32_t(int32_t(v_q) - e_q));
  }

  SmpOut out;
  out.i = int8_t(blanked ? 0 : y_i);
  out.q = int8_t(blanked ? 0 : y_q);
  out.index = index_;
  out.epoch = epoch;
  out.blank = blanked;
  out.gap = gap;

  index_ = (index_ + 1) & kIndexMask;
  if (blanked) {
    ++blanked_count_;
    blanked_event_ = true;
  }
  if (gap) ++gap_count_;
  return out;
}

}  // namespace lnt
