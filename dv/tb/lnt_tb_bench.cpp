// Per-cycle bench and the blocking host steps the tests are written with
#include <cinttypes>

#include "lnt_tb_steps.h"

namespace lnt_tb {

Bench *bench = nullptr;

Bench::Bench(const std::string &test, uint64_t seed_value)
    : rng(seed_value),
      delay_rng(seed_value ^ 0xD1B54A32D192ED03ULL),
      smp(seed_value ^ 0x9E3779B97F4A7C15ULL),
      axil(delay_rng),
      stream(smp.log(), lnt::SmpResetValues()),
      axi(seed_value ^ 0xA0761D6478BD642FULL),
      test_name(test),
      seed(seed_value) {
  smp.set_source(uniform_source(), seed_value);
  smp.set_drift(600, 2);

  axil.on_write_accept = [this](const OpPtr &op, Cycle at) {
    if (RegModel::smp_config_register(op->addr) &&
        regs.write_allowed(op->addr, op->data, op->strb)) {
      stream.add_write(op->addr, op->data, at);
      op->tracked = true;
    }
  };
  axil.on_write_done = [this](const OpPtr &op, Cycle at) {
    if (op->tracked) stream.write_done(at);
    if (verbose) {
      note("write 0x%05x = 0x%08x strobes %x: BRESP %u", op->addr, op->data, op->strb, op->resp);
    }
  };
  smp.on_reset_start = [this](uint64_t) {
    const bool gap = !core_in_reset;
    stream.sample_reset(smp.segment(), gap);
    if (gap) regs.irq_pending(LNT_CNT_SAMPLE_GAP);
  };
  smp.on_mark = [this] { regs.irq_event(17, cycle); };
}

// Simulator side

void Bench::smp_edge(uint64_t now, bool time_mark_seen, uint8_t &next_i, uint8_t &next_q,
                     bool &next_rst_n, bool &epoch_value, uint32_t &epoch_delay) {
  smp.edge(now, time_mark_seen, next_i, next_q, next_rst_n, epoch_value, epoch_delay);
}

bool Bench::core_edge(const CoreInputs &in, CoreOutputs &out) {
  ++cycle;
  if (verbose && cycle == 1) {
    note("outputs at the first edge: awready %d wready %d arready %d bvalid %d rvalid %d irq %d "
         "stream valid %d",
         in.awready, in.wready, in.arready, in.bvalid, in.rvalid, in.irq, in.stream_valid);
  }
  const bool rst_seen = core_rst_driven_;
  core_in_reset = !rst_seen;
  if (!rst_seen && core_rst_seen_prev_) core_reset_seen(in.now);

  // Ports while the core is in reset
  if (!rst_seen && !core_rst_seen_prev_ && in.stream_valid) {
    error("the sample stream is valid while rst_core_n is low");
  }
  if (cycle > 1 && (in.dma_awvalid || in.dma_wvalid) && !axi.traffic_allowed && !dma_reported_) {
    error("the DMA master requests a write, but the test never enabled DMA");
    dma_reported_ = true;
  }

  // The state before the first edge is arbitrary, so ready is checked from the second
  axil.edge(in, !rst_seen, cycle > 1, cycle);

  // Delivered samples
  if (rst_seen && in.stream_valid && in.stream_ready) {
    const StreamChecker::Events before = stream.events;
    const Delivered delivered{in.stream_i,     in.stream_q,     in.stream_index, in.stream_epoch,
                              in.stream_blank, in.stream_gap, cycle};
    stream.deliver(delivered);
    if (on_deliver) on_deliver(delivered);
    if (stream.events.hist_ready != before.hist_ready) {
      regs.irq_event(16, cycle);
      if (verbose) note("model: histogram window %u ended", stream.model().hist_seq());
    }
    if (stream.events.blanked != before.blanked) regs.irq_event(LNT_CNT_BLANKED, cycle);
    // An epoch sample is latched by lnt_meas, which sets MEAS_EPOCH a few cycles later
    if (delivered.epoch) regs.irq_event(18, cycle);
    if (stream.events.gaps != before.gaps) {
      ++regs.sample_gaps;
      regs.irq_event(LNT_CNT_SAMPLE_GAP, cycle);
    }
  }
  irq = in.irq;
  core_rst_seen_prev_ = rst_seen;

  task.resume();

  axil.drive(out);
  bool drive_rst_n = true;
  if (initial_core_reset_ > 0) {
    --initial_core_reset_;
    drive_rst_n = false;
  } else if (core_reset_left_ > 0) {
    --core_reset_left_;
    drive_rst_n = false;
  }
  core_rst_driven_ = drive_rst_n;
  out.rst_n = drive_rst_n;
  return task.finished() || error_limit_reached();
}

void Bench::core_reset_seen(uint64_t now) {
  regs.reset();
  blanked_base = 0;
  stream.core_reset(now, cycle);
  axil.core_reset();
}

// Host side: waits

void Bench::wait_cycles(unsigned cycles) {
  for (unsigned k = 0; k < cycles; ++k) task.yield();
}

void Bench::wait_until(const std::function<bool()> &condition, unsigned timeout,
                       const char *what) {
  for (unsigned k = 0; !condition(); ++k) {
    if (k >= timeout) fail_now("timed out after %u cycles waiting for %s", timeout, what);
    task.yield();
  }
}

void Bench::wait_op(const OpPtr &op, unsigned timeout) {
  wait_until([&] { return op->done; }, timeout, "an AXI4-Lite response");
  if (op->lost) fail_now("an AXI4-Lite access to 0x%05x was lost to a core reset", op->addr);
}

void Bench::wait_samples(uint64_t samples) {
  const uint64_t target = stream.delivered() + samples;
  wait_until([&] { return stream.delivered() >= target; }, unsigned(samples * 12 + 400),
             "delivered samples");
}

void Bench::wait_locked() {
  wait_until([&] { return stream.locked(); }, 20000, "the sample stream to align");
}

// Host side: register access

OpPtr Bench::start_write(uint32_t addr, uint32_t data, uint8_t strb) {
  const unsigned aw_delay = unsigned(delay_rng.below(max_delay + 1));
  const unsigned w_delay = unsigned(delay_rng.below(max_delay + 1));
  return axil.write(addr, data, strb, aw_delay, w_delay);
}

OpPtr Bench::start_read(uint32_t addr) {
  return axil.read(addr, unsigned(delay_rng.below(max_delay + 1)));
}

uint8_t Bench::raw_write(uint32_t addr, uint32_t data, uint8_t strb) {
  OpPtr op = start_write(addr, data, strb);
  wait_op(op);
  return op->resp;
}

uint8_t Bench::raw_read(uint32_t addr, uint32_t &data) {
  OpPtr op = start_read(addr);
  wait_op(op);
  data = op->rdata;
  return op->resp;
}

void Bench::write(uint32_t addr, uint32_t data, uint8_t strb) {
  if (addr == LNT_SMP_TMARK_CTRL) fail_now("testbench: arm the time mark with its own steps");
  OpPtr op = start_write(addr, data, strb);
  wait_op(op);
  const bool taken = regs.write(addr, data, strb);
  // BLANKED is cleared only while no sample is blanked, so the model count is exact here
  if (taken && addr == LNT_COUNTER(LNT_CNT_BLANKED)) blanked_base = stream.model().blanked_count();
  const uint8_t expected = taken ? kRespOkay : kRespSlverr;
  if (op->resp != expected) {
    error("write 0x%08x strobes %x to 0x%05x: BRESP %u, expected %u", data, strb, addr, op->resp,
          expected);
  }
}

uint32_t Bench::read(uint32_t addr) {
  OpPtr op = start_read(addr);
  wait_op(op);
  if (verbose) note("read 0x%05x = 0x%08x: RRESP %u", addr, op->rdata, op->resp);
  uint32_t expected = 0;
  const ReadKind kind = regs.read(addr, expected);
  if (kind == ReadKind::kError) {
    if (op->resp != kRespSlverr || op->rdata != 0) {
      error("read 0x%05x: RRESP %u data 0x%08x, expected SLVERR with data 0", addr, op->resp,
            op->rdata);
    }
    return op->rdata;
  }
  if (op->resp != kRespOkay) error("read 0x%05x: RRESP %u, expected OKAY", addr, op->resp);
  if (kind == ReadKind::kValue && op->rdata != expected) {
    error("read 0x%05x: 0x%08x, expected 0x%08x", addr, op->rdata, expected);
  }
  last_read_accept = op->t_accept;
  last_read_resp = op->t_resp;
  return op->rdata;
}

void Bench::expect_read(uint32_t addr, uint32_t expected, uint32_t mask, const char *what) {
  const uint32_t value = read(addr);
  if ((value & mask) != (expected & mask)) {
    error("%s: read 0x%08x from 0x%05x, expected 0x%08x under mask 0x%08x", what, value, addr,
          expected, mask);
  }
}

void Bench::check_counters() {
  for (unsigned n = 0; n < LNT_NUM_COUNTERS; ++n) {
    if (n == LNT_CNT_BLANKED) continue;
    read(LNT_COUNTER(n));
  }
}

// The model may learn of a sample-path event some cycles after the design
// raised it, so the reads are judged once those cycles have passed.
void Bench::check_irq_status() {
  const uint32_t status = read(LNT_IRQ_STATUS);
  const Cycle from = last_read_accept;
  const uint32_t model_status = regs.irq_status();
  const uint32_t model_enable = regs.irq_enable();
  uint32_t unsure = regs.irq_unsure_mask(from);
  const uint32_t pending = read(LNT_IRQ_PENDING);
  wait_cycles(unsigned(RegModel::kSettleCycles) + 2);
  unsure |= regs.irq_unsure_mask(from);
  if ((status ^ model_status) & ~unsure) {
    error("IRQ_STATUS reads 0x%08x, expected 0x%08x outside the unsettled bits 0x%08x", status,
          model_status, unsure);
  }
  if ((pending ^ (model_status & model_enable)) & ~unsure) {
    error("IRQ_PENDING reads 0x%08x, expected 0x%08x outside the unsettled bits 0x%08x", pending,
          model_status & model_enable, unsure);
  }
}

void Bench::check_irq_pin() {
  wait_cycles(4);
  const bool seen = irq;
  const Cycle from = cycle;
  const uint32_t model_status = regs.irq_status();
  const uint32_t model_enable = regs.irq_enable();
  wait_cycles(unsigned(RegModel::kSettleCycles) + 2);
  const uint32_t unsure = regs.irq_unsure_mask(from - 4) | regs.irq_unsure_mask(from);
  if (model_enable & unsure) return;
  const bool expected = (model_status & model_enable) != 0;
  if (seen != expected) {
    error("irq is %d, expected %d (IRQ_STATUS 0x%08x, IRQ_ENABLE 0x%08x)", seen, expected,
          model_status, model_enable);
  }
}

// Host side: the end of every test

void Bench::finish_checks() {
  wait_until([&] { return axil.idle(); }, 4000, "the register bus to go idle");
  wait_until([&] { return stream.writes_settled(cycle); }, 200, "register writes to settle");
  if (stream.delivered() == 0) error("no sample was delivered during the test");
  check_counters();
  check_blanked(*this);
  check_irq_status();
  note("%" PRIu64 " samples delivered and checked, %" PRIu64 " alignments, %u time marks",
       stream.delivered(), stream.syncs(), smp.marks_fired());
}

}  // namespace lnt_tb
