// Exactly-once delivery of samples by the slot scheduler, the lanes and the
// start handshake. Every property is written twice: as an immediate assertion
// that the proof in dv/formal takes, and as concurrent SVA for simulation.
module lnt_nco_once_chk
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic               take,
    input logic [INDEX_W-1:0] take_index,
    input logic [INDEX_W-1:0] round_index,

    // Slot records
    input logic  [NUM_ENGINES-1:0] slot_valid,
    input slot_t [NUM_ENGINES-1:0] slot_record,

    // Channel state
    input logic [NUM_CHANNELS-1:0][  GEN_W-1:0] gen,
    input logic [NUM_CHANNELS-1:0]              gen_bump,
    input logic [NUM_CHANNELS-1:0]              running,
    input logic [NUM_CHANNELS-1:0]              armed,
    input logic [NUM_CHANNELS-1:0][INDEX_W-1:0] start_index,

    // Starts met in the lanes
    input logic [NUM_ENGINES-1:0]             started_valid,
    input logic [NUM_ENGINES-1:0][SLOT_W-1:0] started_slot,

    // Start writes and write-backs of the context arrays
    input logic                                go_valid,
    input logic [     CHAN_W-1:0]              go_channel,
    input logic [NUM_ENGINES-1:0]              ctx_wr_grant,
    input logic [NUM_ENGINES-1:0]              wb_write,
    input logic [NUM_ENGINES-1:0][SLOT_W-1:0]  wb_slot
);

  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] ONE_RECORD = 2'd1;

  logic live_q;
  logic round_seen_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] records_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] records_now;
  logic [NUM_CHANNELS-1:0] expected_q;
  logic [NUM_CHANNELS-1:0] expected_now;
  logic [NUM_CHANNELS-1:0] record_hit;
  logic [NUM_CHANNELS-1:0] started_hit;
  logic [NUM_CHANNELS-1:0] wb_hit;
  logic [NUM_CHANNELS-1:0] begun_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] begun_gen_q;
  logic [NUM_CHANNELS-1:0] begun_now;
  logic [NUM_CHANNELS-1:0] fresh_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CHANNELS-1:0] once_ok;
  logic [NUM_CHANNELS-1:0] start_ok;
  logic [NUM_CHANNELS-1:0] record_ok;
  logic [NUM_CHANNELS-1:0] replace_ok;
  logic [NUM_ENGINES-1:0] port_ok;

  // Channel views of the lane outputs
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      record_hit[c] = 1'b0;
      started_hit[c] = started_valid[c/NUM_SLOTS] &&
          (started_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS));
      wb_hit[c] = wb_write[c/NUM_SLOTS] && (wb_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS));
    end
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid[e] && slot_record[e].active && (slot_record[e].slot == SLOT_W'(s))) begin
          record_hit[e*NUM_SLOTS+s] = 1'b1;
        end
      end
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      records_now[c] = records_q[c] + COUNT_W'(record_hit[c]);
      if (records_q[c] == '1) begin
        records_now[c] = records_q[c];
      end
    end
  end

  // A channel that is running when its sample is taken, or armed for exactly
  // that sample, must meet it once unless a stop or GO comes in the round
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expected_now[c] = (running[c] || (armed[c] && (start_index[c] == take_index))) &&
          !gen_bump[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      round_seen_q <= 1'b0;
      records_q <= '0;
      expected_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (take) begin
        round_seen_q <= 1'b1;
        records_q <= '0;
        expected_q <= expected_now;
      end else begin
        records_q <= records_now;
        expected_q <= expected_q & ~gen_bump;
      end
    end
  end

  // The generation that last met its start sample. The mark is dropped a
  // cycle after the generation changes, since the record of a slot read
  // before a stop still leaves the lane in that cycle. A start write leaves
  // the slot fresh until its start sample.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begun_q <= '0;
      begun_gen_q <= '0;
      fresh_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (started_hit[c]) begin
          begun_q[c] <= 1'b1;
          begun_gen_q[c] <= gen[c];
        end else if (gen[c] != gen_q[c]) begin
          begun_q[c] <= 1'b0;
        end
        if (go_valid && (go_channel == CHAN_W'(c))) begin
          fresh_q[c] <= 1'b1;
        end else if (started_hit[c]) begin
          fresh_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      begun_now[c] = begun_q[c] && (begun_gen_q[c] == gen[c]);
    end
  end

  always_ff @(posedge clk) begin
    gen_q <= gen;
  end

  // Properties as single expressions
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      // Each round closes with at most one record of the channel, and with
      // exactly one where the channel was expected throughout
      once_ok[c] = !(take && round_seen_q) || ((records_now[c] <= ONE_RECORD) &&
          (!expected_q[c] || (records_now[c] == ONE_RECORD)));

      // A start meets the lane with the channel's start sample, once
      start_ok[c] = !started_hit[c] || ((round_index == start_index[c]) && !begun_now[c]);

      // An active record belongs to the generation of its read, and a
      // generation delivers nothing before its start sample
      record_ok[c] = !record_hit[c] || ((slot_record[c/NUM_SLOTS].gen == gen_q[c]) &&
          begun_q[c] && (begun_gen_q[c] == gen_q[c]));

      // The start write is not overwritten by a write-back before the start
      // sample reads it
      replace_ok[c] = !(wb_hit[c] && fresh_q[c]);
    end
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      port_ok[e] = !(ctx_wr_grant[e] && wb_write[e]);
    end
  end

  // The proof takes the delivery and the context writes as separate jobs,
  // which leave out the other group with these defines
  always_ff @(posedge clk) begin
    if (rst_n && live_q) begin
`ifndef LNT_ONCE_NO_DELIVERY
      assert (once_ok == '1);
      assert (start_ok == '1);
      assert (record_ok == '1);
`endif
`ifndef LNT_ONCE_NO_WRITES
      assert (replace_ok == '1);
      assert (port_ok == '1);
`endif
    end
  end

`ifndef FORMAL
  default clocking cb @(posedge clk);
  endclocking

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_once :
    assert property (disable iff (!rst_n) live_q && take && round_seen_q |->
        records_now[c] <= ONE_RECORD && (!expected_q[c] || records_now[c] == ONE_RECORD));

    a_start_sample :
    assert property (disable iff (!rst_n) live_q && started_hit[c] |->
        round_index == start_index[c] && !begun_now[c]);

    a_record_generation :
    assert property (disable iff (!rst_n) live_q && record_hit[c] |->
        slot_record[c/NUM_SLOTS].gen == $past(gen[c]) && begun_q[c] && begun_gen_q[c] == $past(gen[c]));

    a_start_write_kept :
    assert property (disable iff (!rst_n) live_q && fresh_q[c] |-> !wb_hit[c]);

    c_start :
    cover property (disable iff (!rst_n) started_hit[c]);
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lane
    a_write_port :
    assert property (disable iff (!rst_n) live_q && ctx_wr_grant[e] |-> !wb_write[e]);
  end
`endif

endmodule
