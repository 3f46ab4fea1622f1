// AXI4 write-only memory on the DMA master port
#include "lnt_tb_axi.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>

#include "lnt_tb.h"
#include "svdpi.h"

namespace lnt_tb {

namespace {

constexpr unsigned kRespOkayCode = 0;
constexpr unsigned kRespSlverrCode = 2;
constexpr unsigned kFullStrobe = 0xFF;
constexpr size_t kEarlyBeatLimit = 4 * kAxiMaxBeats;

}  // namespace

AxiMemory::AxiMemory(uint64_t seed) : rng_(seed) {}

void AxiMemory::set_ring(unsigned ring, uint64_t base, uint32_t words) {
  rings_.at(ring) = Ring{true, base & kAxiAddressMask, uint64_t(words) * kAxiBeatBytes};
}

void AxiMemory::set_axi_cfg(unsigned cache, unsigned prot, unsigned max_len) {
  cache_ = cache;
  prot_ = prot;
  max_len_ = max_len;
}

uint64_t AxiMemory::word(uint64_t addr) const {
  const auto found = memory_.find(addr & kAxiAddressMask & ~uint64_t(7));
  return found == memory_.end() ? 0 : found->second;
}

bool AxiMemory::written(uint64_t addr) const {
  return memory_.count(addr & kAxiAddressMask & ~uint64_t(7)) != 0;
}

void AxiMemory::fill(uint64_t addr, uint64_t words, uint64_t value) {
  for (uint64_t k = 0; k < words; ++k) memory_[(addr + 8 * k) & kAxiAddressMask] = value;
}

uint64_t AxiMemory::outstanding() const {
  uint64_t count = open_.size() + (b_presenting_ ? 1 : 0);
  for (const auto &queue : responses_) count += queue.size();
  return count;
}

void AxiMemory::violation(uint64_t cycle, const char *format, ...) {
  ++violations_;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  error("AXI4 master, cycle %" PRIu64 ": %s", cycle, text);
}

bool AxiMemory::stall_step(const StallConfig &config, Stall &state) {
  if (state.left > 0) {
    --state.left;
    if (state.left == 0) state.quiet = config.min_gap;
    return true;
  }
  if (state.quiet > 0) {
    --state.quiet;
  } else if (config.mean_gap != 0 && config.max_span != 0 && rng_.below(config.mean_gap) == 0) {
    state.left = unsigned(rng_.below(config.max_span));
    if (state.left == 0) state.quiet = config.min_gap;
    ++state.stats.spans;
    return true;
  }
  return config.drop_percent != 0 && rng_.below(100) < config.drop_percent;
}

bool AxiMemory::stalled(const StallConfig &config, Stall &state) {
  const bool stall = stall_step(config, state);
  state.run = stall ? state.run + 1 : 0;
  if (state.run > state.stats.longest) state.stats.longest = state.run;
  return stall;
}

// The interconnect is reset with the core, so whatever was in flight is gone
void AxiMemory::abandon() {
  abandoned_ += outstanding();
  open_.clear();
  early_data_.clear();
  early_last_.clear();
  for (auto &queue : responses_) queue.clear();
  b_presenting_ = false;
  aw_pending_ = false;
  w_pending_ = false;
}

void AxiMemory::accept_address(const AxiPins &pins, uint64_t cycle) {
  AxiBurst burst;
  burst.serial = serial_++;
  burst.id = pins.awid;
  burst.ring_serial = id_serial_[pins.awid & 15]++;
  burst.addr = pins.awaddr & kAxiAddressMask;
  burst.beats = pins.awlen + 1;
  burst.accept_cycle = cycle;

  if (pins.awburst != kAxiBurstIncr) violation(cycle, "AWBURST %u, not INCR", pins.awburst);
  if (pins.awsize != kAxiSizeCode) violation(cycle, "AWSIZE %u, not 8-byte beats", pins.awsize);
  if (pins.awlen > max_len_) {
    violation(cycle, "AWLEN %u exceeds DMA_AXI_CFG.MAX_LEN %u", pins.awlen, max_len_);
  }
  if (pins.awcache != cache_ || pins.awprot != prot_) {
    violation(cycle, "AWCACHE %u AWPROT %u, DMA_AXI_CFG holds %u and %u", pins.awcache,
              pins.awprot, cache_, prot_);
  }
  if (burst.addr % kAxiBeatBytes != 0) {
    violation(cycle, "AWADDR 0x%010" PRIx64 " is not 8-byte aligned", burst.addr);
  }
  const uint64_t end = burst.addr + uint64_t(burst.beats) * kAxiBeatBytes;
  if (burst.addr / kAxiPageBytes != (end - 1) / kAxiPageBytes) {
    violation(cycle, "burst at 0x%010" PRIx64 " of %u beats crosses a 4 KB boundary", burst.addr,
              burst.beats);
  }
  if (pins.awid >= kAxiRings || !rings_[pins.awid].valid) {
    violation(cycle, "AWID %u names no enabled ring", pins.awid);
  } else {
    const Ring &ring = rings_[pins.awid];
    if (burst.addr < ring.base || end > ring.base + ring.bytes) {
      violation(cycle,
                "burst at 0x%010" PRIx64 " of %u beats leaves ring %u (0x%010" PRIx64
                ", %" PRIu64 " bytes)",
                burst.addr, burst.beats, pins.awid, ring.base, ring.bytes);
    }
  }

  // Beats that came ahead of their address belong to the oldest open burst
  open_.push_back(burst);
  while (!early_data_.empty() && !open_.empty()) {
    AxiBurst *target = nullptr;
    for (auto &candidate : open_) {
      if (candidate.received < candidate.beats) {
        target = &candidate;
        break;
      }
    }
    if (target == nullptr) break;
    const uint64_t data = early_data_.front();
    const bool last = early_last_.front();
    early_data_.pop_front();
    early_last_.pop_front();
    const bool expect_last = target->received + 1 == target->beats;
    if (last != expect_last) {
      violation(cycle, "WLAST %d on beat %u of a %u-beat burst", last, target->received,
                target->beats);
    }
    target->data.push_back(data);
    ++target->received;
  }
  while (!open_.empty() && open_.front().received == open_.front().beats) {
    complete(open_.front(), cycle);
    open_.pop_front();
  }
}

void AxiMemory::accept_data(const AxiPins &pins, uint64_t cycle) {
  if (pins.wstrb != kFullStrobe) violation(cycle, "WSTRB 0x%02x, not all ones", pins.wstrb);
  AxiBurst *target = nullptr;
  for (auto &candidate : open_) {
    if (candidate.received < candidate.beats) {
      target = &candidate;
      break;
    }
  }
  if (target == nullptr) {
    early_data_.push_back(pins.wdata);
    early_last_.push_back(pins.wlast);
    if (early_data_.size() > kEarlyBeatLimit) {
      violation(cycle, "%zu write beats wait without an address", early_data_.size());
    }
    return;
  }
  const bool expect_last = target->received + 1 == target->beats;
  if (pins.wlast != expect_last) {
    violation(cycle, "WLAST %d on beat %u of a %u-beat burst", pins.wlast, target->received,
              target->beats);
  }
  target->data.push_back(pins.wdata);
  ++target->received;
  while (!open_.empty() && open_.front().received == open_.front().beats) {
    complete(open_.front(), cycle);
    open_.pop_front();
  }
}

void AxiMemory::complete(AxiBurst &burst, uint64_t cycle) {
  burst.resp = (fail_when && fail_when(burst)) ? kRespSlverrCode : kRespOkayCode;
  if (burst.resp == kRespOkayCode) {
    for (unsigned k = 0; k < burst.beats; ++k) {
      memory_[(burst.addr + uint64_t(k) * kAxiBeatBytes) & kAxiAddressMask] = burst.data[k];
    }
    if (burst.id < kAxiRings) beats_stored_[burst.id] += burst.beats;
  } else {
    failed_.push_back(burst);
  }
  burst.respond_after = cycle + 1 + rng_.below(response_latency_max + 1);
  responses_[burst.id & 15].push_back(burst);
}

void AxiMemory::edge(const AxiPins &pins, uint64_t cycle, AxiDrive &drive) {
  // Outputs now show the state left by the previous edge, arbitrary before the first
  const bool first_edge = !seen_edge_;
  seen_edge_ = true;
  if (!first_edge && !rst_prev_) {
    if (pins.awvalid || pins.wvalid) violation(cycle, "AWVALID or WVALID high during core reset");
    if (pins.bready) violation(cycle, "BREADY high during core reset");
  } else if (rst_prev2_ && !pins.bready) {
    violation(cycle, "BREADY low while the core is out of reset");
  }

  if (!pins.rst_n) {
    abandon();
    driven_ = AxiDrive();
    drive = driven_;
    rst_prev2_ = rst_prev_;
    rst_prev_ = false;
    last_pins_ = pins;
    return;
  }

  // Payload held while valid waits for ready
  if (rst_prev_ && aw_pending_) {
    if (!pins.awvalid) {
      violation(cycle, "AWVALID dropped before AWREADY");
    } else if (pins.awid != last_pins_.awid || pins.awaddr != last_pins_.awaddr ||
               pins.awlen != last_pins_.awlen || pins.awsize != last_pins_.awsize ||
               pins.awburst != last_pins_.awburst || pins.awcache != last_pins_.awcache ||
               pins.awprot != last_pins_.awprot) {
      violation(cycle, "AW payload changed while AWVALID waited");
    }
  }
  if (rst_prev_ && w_pending_) {
    if (!pins.wvalid) {
      violation(cycle, "WVALID dropped before WREADY");
    } else if (pins.wdata != last_pins_.wdata || pins.wstrb != last_pins_.wstrb ||
               pins.wlast != last_pins_.wlast) {
      violation(cycle, "W payload changed while WVALID waited");
    }
  }

  // Handshakes of this edge
  if (pins.awvalid && driven_.awready) accept_address(pins, cycle);
  if (pins.wvalid && driven_.wready) accept_data(pins, cycle);
  aw_pending_ = pins.awvalid && !driven_.awready;
  w_pending_ = pins.wvalid && !driven_.wready;
  if (b_presenting_ && pins.bready) {
    b_burst_.response_cycle = cycle;
    b_presenting_ = false;
    if (on_response) on_response(b_burst_);
  }

  for (unsigned ring = 0; ring < kAxiRings; ++ring) {
    unsigned count = unsigned(responses_[ring].size());
    for (const auto &burst : open_) count += burst.id == ring ? 1 : 0;
    if (b_presenting_ && b_burst_.id == ring) ++count;
    if (count > max_outstanding_[ring]) max_outstanding_[ring] = count;
  }

  // Next outputs
  AxiDrive next;
  next.awready = !stalled(aw_stall, aw_state_);
  next.wready = !stalled(w_stall, w_state_);
  if (!next.awready || !next.wready) ++stalled_cycles_;
  const bool b_hold = stalled(b_stall, b_state_);
  if (!b_presenting_ && !b_hold) {
    std::vector<unsigned> ready_ids;
    for (unsigned id = 0; id < responses_.size(); ++id) {
      if (!responses_[id].empty() && responses_[id].front().respond_after <= cycle) {
        ready_ids.push_back(id);
      }
    }
    if (!ready_ids.empty()) {
      const unsigned id = ready_ids[rng_.below(ready_ids.size())];
      b_burst_ = responses_[id].front();
      responses_[id].pop_front();
      b_presenting_ = true;
    }
  }
  next.bvalid = b_presenting_;
  next.bid = b_presenting_ ? b_burst_.id : 0;
  next.bresp = b_presenting_ ? b_burst_.resp : 0;

  driven_ = next;
  drive = next;
  rst_prev2_ = rst_prev_;
  rst_prev_ = true;
  last_pins_ = pins;
}

}  // namespace lnt_tb

extern "C" {

void lnt_tb_axi_edge(svBit rst_n, svBit awvalid, unsigned awid, unsigned long long awaddr,
                     unsigned awlen, unsigned awsize, unsigned awburst, unsigned awcache,
                     unsigned awprot, svBit wvalid, unsigned long long wdata, unsigned wstrb,
                     svBit wlast, svBit bready, svBit *awready, svBit *wready, svBit *bvalid,
                     unsigned *bid, unsigned *bresp) {
  lnt_tb::AxiPins pins;
  pins.rst_n = rst_n != 0;
  pins.awvalid = awvalid != 0;
  pins.awid = awid;
  pins.awaddr = awaddr;
  pins.awlen = awlen;
  pins.awsize = awsize;
  pins.awburst = awburst;
  pins.awcache = awcache;
  pins.awprot = awprot;
  pins.wvalid = wvalid != 0;
  pins.wdata = wdata;
  pins.wstrb = wstrb;
  pins.wlast = wlast != 0;
  pins.bready = bready != 0;
  lnt_tb::AxiDrive drive;
  if (lnt_tb::bench != nullptr) {
    lnt_tb::bench->axi.edge(pins, lnt_tb::bench->cycle + 1, drive);
  }
  *awready = drive.awready;
  *wready = drive.wready;
  *bvalid = drive.bvalid;
  *bid = drive.bid;
  *bresp = drive.bresp;
}
}
