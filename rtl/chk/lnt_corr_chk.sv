// Assertions of one correlator engine, bound into lnt_corr_engine
module lnt_corr_chk
  import lnt_pkg::*;
#(
    parameter int unsigned ENGINE = 0,
    parameter int unsigned PUSH_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,

    // Slot record
    input logic                in_valid,
    input logic                in_active,
    input logic   [SLOT_W-1:0] in_slot,
    input logic   [CHAN_W-1:0] in_channel,
    input logic                in_load,
    input logic                in_push,
    input logic                in_last,
    input logic                in_parity,

    // Partial sums out
    input logic  out_valid,
    input logic  out_ready,
    input psum_t out_psum,
    input logic  overflow,

    // Write stage
    input logic                write_valid,
    input logic   [SLOT_W-1:0] write_slot,
    input logic                write_load,
    input logic                push_request,
    input logic                push_last,
    input logic                push_parity,
    input logic                push_lost,
    input logic                fifo_ready
);

  logic in_take;
  logic take_push;
  logic lost_push;
  logic [SLOT_W+1:0] in_control;

  assign in_take = in_valid && in_active;
  assign take_push = in_take && in_push;
  assign lost_push = push_request && !fifo_ready;
  assign in_control = {in_slot, in_load, in_push};

  // Records of the last cycles, newest first
  logic [PUSH_LATENCY-1:0] take_history_q;
  logic [PUSH_LATENCY-1:0] push_history_q;
  logic [PUSH_LATENCY-1:0][SLOT_W-1:0] slot_history_q;
  logic [PUSH_LATENCY-1:0] last_history_q;
  logic [PUSH_LATENCY-1:0] parity_history_q;
  logic [PUSH_LATENCY-1:0] slot_seen;
  psum_t held_psum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_history_q <= '0;
      push_history_q <= '0;
    end else begin
      take_history_q <= {take_history_q[PUSH_LATENCY-2:0], in_take};
      push_history_q <= {push_history_q[PUSH_LATENCY-2:0], take_push};
    end
    slot_history_q[0]  <= in_slot;
    last_history_q[0]  <= in_last;
    parity_history_q[0] <= in_parity;
    for (int unsigned d = 1; d < PUSH_LATENCY; d++) begin
      slot_history_q[d]  <= slot_history_q[d-1];
      last_history_q[d]  <= last_history_q[d-1];
      parity_history_q[d] <= parity_history_q[d-1];
    end
    held_psum_q <= out_psum;
  end

  always_comb begin
    for (int unsigned d = 0; d < PUSH_LATENCY; d++) begin
      slot_seen[d] = take_history_q[d] && (slot_history_q[d] == in_slot);
    end
  end

  // Slot stream contract
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));

  a_in_active_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_active));

  a_in_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> !$isunknown(in_control));

  a_in_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take |-> in_channel == {ENGINE[ENGINE_W-1:0], in_slot});

  a_push_loads :
  assert property (@(posedge clk) disable iff (!rst_n) take_push |-> in_load);

  // A slot must not come back before its accumulators are written
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> slot_seen == '0);

  // One push per push flag
  a_push_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n) take_push |-> ##PUSH_LATENCY push_request);

  a_push_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request |-> push_history_q[PUSH_LATENCY-1]);

  // A closing push carries the words row of the record that asked for it
  a_push_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request |-> push_last == last_history_q[PUSH_LATENCY-1]);

  a_push_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request && push_last |-> push_parity == parity_history_q[PUSH_LATENCY-1]);

  // A push meeting a full FIFO is counted, and nothing else is
  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (lost_push) |=> overflow);

  a_count_has_loss :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> $past(lost_push));

  // Lost flag on the next partial sum of the slot
  logic [NUM_SLOTS-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (write_valid) begin
      if (push_request) begin
        owed_q[write_slot] <= !fifo_ready;
      end else if (write_load) begin
        owed_q[write_slot] <= 1'b0;
      end
    end
  end

  a_lost_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request && fifo_ready |-> push_lost == owed_q[write_slot]);

  // Partial-sum handshake
  a_out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_out_psum_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_psum));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (out_valid && !out_ready) |=> out_valid && (out_psum == held_psum_q));

  c_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost_push);

  c_lost_last :
  cover property (@(posedge clk) disable iff (!rst_n) lost_push && push_last);

  c_lost_carried :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && fifo_ready && push_lost);

endmodule
