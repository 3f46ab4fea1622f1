// Messages, the host coroutine and the AXI4-Lite master
#include <cstdarg>
#include <cstdio>

#include "lnt_tb.h"

namespace lnt_tb {

namespace {

unsigned errors = 0;
constexpr unsigned kErrorLimit = 30;
HostTask *running_task = nullptr;

void print(const char *kind, const char *format, va_list args) {
  const Cycle cycle = bench ? bench->cycle : 0;
  std::printf("[lnt_tb] %s cycle %llu: ", kind, static_cast<unsigned long long>(cycle));
  std::vprintf(format, args);
  std::printf("\n");
  std::fflush(stdout);
}

}  // namespace

void error(const char *format, ...) {
  ++errors;
  if (errors > kErrorLimit) return;
  va_list args;
  va_start(args, format);
  print("ERROR", format, args);
  va_end(args);
  if (errors == kErrorLimit) std::printf("[lnt_tb] the test ends at this error\n");
}

void note(const char *format, ...) {
  va_list args;
  va_start(args, format);
  print("note", format, args);
  va_end(args);
}

unsigned error_count() { return errors; }

bool error_limit_reached() { return errors >= kErrorLimit; }

// Ends the test body at once: the coroutine is left and never resumed
void fail_now(const char *format, ...) {
  ++errors;
  va_list args;
  va_start(args, format);
  print("ERROR", format, args);
  va_end(args);
  if (bench) bench->task.abandon();
}

// Host coroutine

void HostTask::trampoline() {
  HostTask *task = running_task;
  task->body_();
  task->finished_ = true;
}

void HostTask::start(std::function<void()> body) {
  constexpr size_t kStackBytes = size_t(8) << 20;
  body_ = std::move(body);
  stack_.assign(kStackBytes, 0);
  getcontext(&host_context_);
  host_context_.uc_stack.ss_sp = stack_.data();
  host_context_.uc_stack.ss_size = stack_.size();
  host_context_.uc_link = &sim_context_;
  makecontext(&host_context_, trampoline, 0);
  finished_ = false;
}

void HostTask::resume() {
  if (finished_) return;
  running_task = this;
  swapcontext(&sim_context_, &host_context_);
}

void HostTask::yield() { swapcontext(&host_context_, &sim_context_); }

void HostTask::abandon() {
  finished_ = true;
  swapcontext(&host_context_, &sim_context_);
}

// AXI4-Lite master

OpPtr AxilMaster::write(uint32_t addr, uint32_t data, uint8_t strb, unsigned aw_delay,
                        unsigned w_delay) {
  auto op = std::make_shared<AxilOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  op->aw_delay = aw_delay;
  op->w_delay = w_delay;
  op->t_queued = bench->cycle;
  writes_.push_back(op);
  return op;
}

OpPtr AxilMaster::read(uint32_t addr, unsigned ar_delay) {
  auto op = std::make_shared<AxilOp>();
  op->addr = addr;
  op->ar_delay = ar_delay;
  op->t_queued = bench->cycle;
  reads_.push_back(op);
  return op;
}

// The oldest request not yet taken on a channel, within the outstanding limit
OpPtr AxilMaster::presenting(std::deque<OpPtr> &ops, bool AxilOp::*done) const {
  for (size_t k = 0; k < ops.size() && k < max_outstanding; ++k) {
    if (!(ops[k].get()->*done)) return ops[k];
  }
  return OpPtr();
}

void AxilMaster::edge(const CoreInputs &in, bool in_reset, bool check_ready, Cycle cycle) {
  if (in_reset && check_ready && (in.awready || in.wready || in.arready)) {
    error("AXI4-Lite ready is high while rst_core_n is low (awready %d wready %d arready %d)",
          in.awready, in.wready, in.arready);
  }

  // Responses hold until taken
  if (bvalid_seen_ && (!in.bvalid || in.bresp != bresp_seen_)) {
    error("BVALID or BRESP changed before BREADY");
  }
  if (rvalid_seen_ && (!in.rvalid || in.rresp != rresp_seen_ || in.rdata != rdata_seen_)) {
    error("RVALID, RRESP or RDATA changed before RREADY");
  }
  bvalid_seen_ = in.bvalid && !driven_.bready;
  bresp_seen_ = in.bresp;
  rvalid_seen_ = in.rvalid && !driven_.rready;
  rresp_seen_ = in.rresp;
  rdata_seen_ = in.rdata;

  if (in.bvalid && driven_.bready) {
    if (writes_.empty() || writes_.front()->t_accept == 0) {
      error("write response without a write in flight");
    } else {
      OpPtr op = writes_.front();
      writes_.pop_front();
      op->resp = in.bresp;
      op->t_resp = cycle;
      op->done = true;
      if (on_write_done) on_write_done(op, cycle);
    }
  }
  if (in.rvalid && driven_.rready) {
    if (reads_.empty() || !reads_.front()->ar_done) {
      error("read response without a read in flight");
    } else {
      OpPtr op = reads_.front();
      reads_.pop_front();
      op->resp = in.rresp;
      op->rdata = in.rdata;
      op->t_resp = cycle;
      op->done = true;
    }
  }

  // Requests, after the responses so that a response never answers a request
  // taken at the same edge
  if (!in_reset) {
    if (aw_op_ && driven_.awvalid && in.awready) aw_op_->aw_done = true;
    if (w_op_ && driven_.wvalid && in.wready) w_op_->w_done = true;
    if (ar_op_ && driven_.arvalid && in.arready) {
      ar_op_->ar_done = true;
      ar_op_->t_accept = cycle;
    }
  }
  for (const OpPtr &op : writes_) {
    if (op->aw_done && op->w_done && op->t_accept == 0) {
      op->t_accept = cycle;
      if (on_write_accept) on_write_accept(op, cycle);
    }
  }
}

void AxilMaster::drive(CoreOutputs &out) {
  // Payload lines carry noise whenever valid is low
  out.awaddr = rng_.next_u32();
  out.wdata = rng_.next_u32();
  out.wstrb = uint8_t(rng_.below(16));
  out.araddr = rng_.next_u32();
  out.awvalid = false;
  out.wvalid = false;
  out.arvalid = false;

  aw_op_ = presenting(writes_, &AxilOp::aw_done);
  w_op_ = presenting(writes_, &AxilOp::w_done);
  ar_op_ = presenting(reads_, &AxilOp::ar_done);
  if (aw_op_) {
    if (aw_op_->aw_delay > 0) {
      --aw_op_->aw_delay;
    } else {
      out.awvalid = true;
      out.awaddr = aw_op_->addr;
    }
  }
  if (w_op_) {
    if (w_op_->w_delay > 0) {
      --w_op_->w_delay;
    } else {
      out.wvalid = true;
      out.wdata = w_op_->data;
      out.wstrb = w_op_->strb;
    }
  }
  if (ar_op_) {
    if (ar_op_->ar_delay > 0) {
      --ar_op_->ar_delay;
    } else {
      out.arvalid = true;
      out.araddr = ar_op_->addr;
    }
  }

  const bool b_hold = !writes_.empty() && writes_.front()->hold_response;
  const bool r_hold = !reads_.empty() && reads_.front()->hold_response;
  out.bready = !b_hold && rng_.below(100) < bready_percent;
  out.rready = !r_hold && rng_.below(100) < rready_percent;
  driven_ = out;
}

// Accesses already taken by the slave are lost with the reset
void AxilMaster::core_reset() {
  auto drop_taken = [](std::deque<OpPtr> &ops, bool write) {
    while (!ops.empty()) {
      const OpPtr &op = ops.front();
      const bool taken = write ? (op->aw_done || op->w_done) : op->ar_done;
      if (!taken) break;
      op->lost = true;
      op->done = true;
      ops.pop_front();
    }
  };
  drop_taken(writes_, true);
  drop_taken(reads_, false);
  bvalid_seen_ = false;
  rvalid_seen_ = false;
}

}  // namespace lnt_tb
