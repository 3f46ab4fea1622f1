// Functions the SystemVerilog side of the testbench imports
#include <cstdio>

#include "lnt_tb.h"
#include "svdpi.h"

using lnt_tb::bench;

namespace lnt_tb {

std::map<std::string, TestInfo> &tests() {
  static std::map<std::string, TestInfo> registry;
  return registry;
}

}  // namespace lnt_tb

extern "C" {

int lnt_tb_start(const char *test_name, unsigned long long seed, svBit verbose) {
  auto &registry = lnt_tb::tests();
  auto found = registry.find(test_name);
  if (found == registry.end()) {
    std::printf("[lnt_tb] unknown test %s; the tests are:", test_name);
    for (const auto &entry : registry) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 0;
  }
  std::printf("[lnt_tb] test %s, seed %llu\n", test_name, seed);
  bench = new lnt_tb::Bench(test_name, seed);
  bench->verbose = verbose != 0;
  const auto body = found->second.body;
  bench->task.start([body] {
    body(*bench);
    bench->finish_checks();
  });
  return int(found->second.watchdog);
}

unsigned lnt_tb_smp_phase() { return bench->smp.start_phase(); }

unsigned lnt_tb_smp_period() { return bench->smp.next_period(); }

void lnt_tb_smp_edge(unsigned long long now, svBit time_mark_seen, unsigned char *next_i,
                     unsigned char *next_q, svBit *next_rst_n, svBit *epoch_value,
                     unsigned *epoch_delay) {
  uint8_t i = 0;
  uint8_t q = 0;
  bool rst_n = false;
  bool epoch = false;
  uint32_t delay = 0;
  bench->smp_edge(now, time_mark_seen != 0, i, q, rst_n, epoch, delay);
  *next_i = i;
  *next_q = q;
  *next_rst_n = rst_n;
  *epoch_value = epoch;
  *epoch_delay = delay;
}

int lnt_tb_core_edge(unsigned long long now, svBit awready, svBit wready, svBit bvalid,
                     unsigned char bresp, svBit arready, svBit rvalid, unsigned rdata,
                     unsigned char rresp, svBit irq_seen, svBit stream_valid, svBit stream_ready,
                     unsigned char stream_i, unsigned char stream_q,
                     unsigned long long stream_index, svBit stream_epoch, svBit stream_blank,
                     svBit stream_gap, svBit dma_awvalid, svBit dma_wvalid, svBit *next_rst_n,
                     svBit *next_awvalid, unsigned *next_awaddr, svBit *next_wvalid,
                     unsigned *next_wdata, unsigned char *next_wstrb, svBit *next_bready,
                     svBit *next_arvalid, unsigned *next_araddr, svBit *next_rready) {
  lnt_tb::CoreInputs in;
  in.now = now;
  in.awready = awready;
  in.wready = wready;
  in.bvalid = bvalid;
  in.bresp = bresp;
  in.arready = arready;
  in.rvalid = rvalid;
  in.rdata = rdata;
  in.rresp = rresp;
  in.irq = irq_seen;
  in.stream_valid = stream_valid;
  in.stream_ready = stream_ready;
  in.stream_i = int8_t(stream_i);
  in.stream_q = int8_t(stream_q);
  in.stream_index = stream_index & ((1ULL << 48) - 1);
  in.stream_epoch = stream_epoch;
  in.stream_blank = stream_blank;
  in.stream_gap = stream_gap;
  in.dma_awvalid = dma_awvalid;
  in.dma_wvalid = dma_wvalid;

  lnt_tb::CoreOutputs out;
  const bool finished = bench->core_edge(in, out);
  *next_rst_n = out.rst_n;
  *next_awvalid = out.awvalid;
  *next_awaddr = out.awaddr;
  *next_wvalid = out.wvalid;
  *next_wdata = out.wdata;
  *next_wstrb = out.wstrb;
  *next_bready = out.bready;
  *next_arvalid = out.arvalid;
  *next_araddr = out.araddr;
  *next_rready = out.rready;
  return finished ? 1 : 0;
}

unsigned lnt_tb_errors() { return lnt_tb::error_count(); }

svBit lnt_tb_hold_integrations() { return bench != nullptr && bench->hold_integrations ? 1 : 0; }

svBit lnt_tb_hold_symbols() { return bench != nullptr && bench->hold_symbols ? 1 : 0; }

void lnt_tb_report(const char *message) { lnt_tb::error("%s", message); }

unsigned lnt_tb_finish() {
  const unsigned errors = lnt_tb::error_count();
  std::printf("[lnt_tb] %s: test %s, seed %llu, %llu core cycles, %u error(s)\n",
              errors == 0 ? "PASS" : "FAIL", bench->test_name.c_str(),
              static_cast<unsigned long long>(bench->seed),
              static_cast<unsigned long long>(bench->cycle), errors);
  std::fflush(stdout);
  return errors;
}
}
