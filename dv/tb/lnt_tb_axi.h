// AXI4 write-only memory on the DMA master port, with protocol checks, stalls and error injection
#ifndef LNT_TB_AXI_H
#define LNT_TB_AXI_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "lnt_model.h"

namespace lnt_tb {

constexpr unsigned kAxiRings = 2;
constexpr unsigned kAxiBeatBytes = 8;
constexpr unsigned kAxiSizeCode = 3;
constexpr unsigned kAxiBurstIncr = 1;
constexpr unsigned kAxiMaxBeats = 16;
constexpr uint64_t kAxiPageBytes = 4096;
constexpr uint64_t kAxiAddressMask = (uint64_t(1) << 40) - 1;

// Master outputs as sampled at a rising edge of clk_core, with the reset the
// design samples at the same edge
struct AxiPins {
  bool rst_n = false;
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0;
  unsigned awsize = 0;
  unsigned awburst = 0;
  unsigned awcache = 0;
  unsigned awprot = 0;
  bool wvalid = false;
  uint64_t wdata = 0;
  unsigned wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

// Slave outputs for the next cycle
struct AxiDrive {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
};

struct AxiBurst {
  uint64_t serial = 0;      // accepted bursts, all IDs
  uint64_t ring_serial = 0; // accepted bursts of this ID
  unsigned id = 0;
  uint64_t addr = 0;
  unsigned beats = 0;
  unsigned received = 0;
  unsigned resp = 0;
  uint64_t accept_cycle = 0;
  uint64_t respond_after = 0;
  uint64_t response_cycle = 0;
  std::vector<uint64_t> data;
};

// Random stalls of one ready or valid: a span of 1 to max_span cycles
// starts with probability 1/mean_gap in each cycle that is not stalled, and
// not within min_gap cycles of the end of the previous span.
struct StallConfig {
  unsigned mean_gap = 0;  // 0 never stalls
  unsigned max_span = 0;
  unsigned drop_percent = 0;  // single cycles held low outside spans
  unsigned min_gap = 0;
};

// Spans started and the longest run of stalled cycles, per channel
struct StallStats {
  uint64_t spans = 0;
  uint64_t longest = 0;
};

class AxiMemory {
 public:
  explicit AxiMemory(uint64_t seed);

  void edge(const AxiPins &pins, uint64_t cycle, AxiDrive &drive);

  // What the design is programmed with, for the checks of each burst
  void set_ring(unsigned ring, uint64_t base, uint32_t words);
  void set_axi_cfg(unsigned cache, unsigned prot, unsigned max_len);
  // Any write while this is false is an error of the bench
  bool traffic_allowed = false;

  // Stalls of AW ready, W ready and the raising of B valid
  StallConfig aw_stall;
  StallConfig w_stall;
  StallConfig b_stall;
  unsigned response_latency_max = 8;

  // A burst for which this gives true is answered SLVERR and not stored
  std::function<bool(const AxiBurst &)> fail_when;

  // System memory, in 8-byte words at 8-byte aligned addresses
  uint64_t word(uint64_t addr) const;
  bool written(uint64_t addr) const;
  void fill(uint64_t addr, uint64_t words, uint64_t value);

  // Words stored through bursts of a ring, and bursts answered with an error
  uint64_t beats_stored(unsigned ring) const { return beats_stored_[ring]; }
  const std::vector<AxiBurst> &failed() const { return failed_; }
  uint64_t bursts() const { return serial_; }
  uint64_t outstanding() const;
  unsigned max_outstanding(unsigned ring) const { return max_outstanding_[ring]; }
  uint64_t stalled_cycles() const { return stalled_cycles_; }
  const StallStats &aw_stats() const { return aw_state_.stats; }
  const StallStats &w_stats() const { return w_state_.stats; }
  const StallStats &b_stats() const { return b_state_.stats; }
  unsigned violations() const { return violations_; }
  uint64_t abandoned() const { return abandoned_; }
  std::function<void(const AxiBurst &)> on_response;

 private:
  struct Ring {
    bool valid = false;
    uint64_t base = 0;
    uint64_t bytes = 0;
  };
  struct Stall {
    unsigned left = 0;
    unsigned quiet = 0;
    uint64_t run = 0;
    StallStats stats;
  };
  void violation(uint64_t cycle, const char *format, ...) __attribute__((format(printf, 3, 4)));
  bool stalled(const StallConfig &config, Stall &state);
  bool stall_step(const StallConfig &config, Stall &state);
  void accept_address(const AxiPins &pins, uint64_t cycle);
  void accept_data(const AxiPins &pins, uint64_t cycle);
  void complete(AxiBurst &burst, uint64_t cycle);
  void abandon();

  lnt::Rng rng_;
  std::array<Ring, kAxiRings> rings_{};
  unsigned cache_ = 3;
  unsigned prot_ = 0;
  unsigned max_len_ = 15;

  std::unordered_map<uint64_t, uint64_t> memory_;
  std::deque<AxiBurst> open_;             // address taken, data still due, in AW order
  std::deque<uint64_t> early_data_;       // beats that came before their address
  std::deque<bool> early_last_;
  std::array<std::deque<AxiBurst>, 16> responses_;  // per ID, in order
  bool b_presenting_ = false;
  AxiBurst b_burst_;

  AxiDrive driven_;
  AxiPins last_pins_;
  bool seen_edge_ = false;
  bool rst_prev_ = false;
  bool rst_prev2_ = false;
  bool aw_pending_ = false;
  bool w_pending_ = false;
  Stall aw_state_;
  Stall w_state_;
  Stall b_state_;

  uint64_t serial_ = 0;
  std::array<uint64_t, 16> id_serial_{};
  std::array<uint64_t, kAxiRings> beats_stored_{};
  std::array<unsigned, kAxiRings> max_outstanding_{};
  std::vector<AxiBurst> failed_;
  uint64_t stalled_cycles_ = 0;
  uint64_t abandoned_ = 0;
  unsigned violations_ = 0;
};

}  // namespace lnt_tb

#endif
