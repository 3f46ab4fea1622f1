// Assertions on the slot schedule, channel starts, stops and shadows of lnt_nco
module lnt_nco_chk
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic smp_ready,
    input logic take,
    input logic [INDEX_W-1:0] take_index,
    input logic rd_valid,
    input logic [SLOT_W-1:0] rd_slot,
    input logic signed [SAMPLE_W-1:0] round_i,
    input logic signed [SAMPLE_W-1:0] round_q,

    // Slot records
    input logic  [NUM_ENGINES-1:0] slot_valid,
    input slot_t [NUM_ENGINES-1:0] slot_record,

    // Channel state
    input run_e [NUM_CHANNELS-1:0] run_state,
    input logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen,
    input logic [NUM_CHANNELS-1:0] gen_bump,
    input logic [NUM_CHANNELS-1:0] running,
    input logic [NUM_CHANNELS-1:0] armed,

    // Start handshake
    input logic              req_valid,
    input logic [CHAN_W-1:0] req_channel,
    input logic [ GEN_W-1:0] req_gen,
    input logic [TICK_W-1:0] req_tick,
    input logic [FREQ_W-1:0] req_b1c_freq,
    input logic [FREQ_W-1:0] req_b1i_freq,
    input logic              dump_ack,
    input logic              loop_ack,
    input logic              code_ack,

    // Context write ports
    input logic     [NUM_ENGINES-1:0] ctx_wr_grant,
    input logic                       go_valid,
    input logic     [     CHAN_W-1:0] go_channel,
    input logic     [    INDEX_W-1:0] go_index,
    // only the fields a handoff sets are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input context_t                   ctx_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       track_en,

    // Host GO and sequencer handoff at the start checks
    input logic                   host_go_valid,
    input logic     [        1:0] go_state,
    input logic                   go_handoff,
    input logic                   handoff_valid,
    input logic                   handoff_ready,
    input logic                   handoff_refused,
    input handoff_t               handoff_start,
    input logic     [INDEX_W-1:0] handoff_index,

    // Sequencer levels and stops
    input logic [NUM_CHANNELS-1:0][1:0] chanctl_run,
    input logic [NUM_CHANNELS-1:0] chanctl_start_late,
    input logic [NUM_CHANNELS-1:0][GEN_W-1:0] chanctl_gen,
    input logic [NUM_CHANNELS-1:0] start_late,
    input logic [NUM_CHANNELS-1:0] chan_stop,

    // Shadows
    input fields_t    [NUM_CHANNELS-1:0]             pending_fields,
    input logic       [ NUM_ENGINES-1:0]             dump_valid,
    input logic       [ NUM_ENGINES-1:0][SLOT_W-1:0] dump_slot,
    input logic                                      commit_valid,
    input logic       [      CHAN_W-1:0]             commit_channel,
    input fields_t                                   commit_fields,
    input logic                                      loop_apply,
    input logic                                      loop_valid,
    input logic                                      loop_ready,
    input shadow_wr_t                                loop_write,
    input logic       [ EVENT_INC_W-1:0]             late_update,

    // Epoch latch
    input logic latch_epoch,
    input logic latch_rd_en,
    input logic latch_rd_valid
);

  localparam int unsigned CYCLE_W = $clog2(ROUND_CYCLES + 1);
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] ONE_RECORD = 2'd1;
  localparam logic [EVENT_INC_W-1:0] ONE_EVENT = 2'd1;
  localparam logic [1:0] GO_STATE_IDLE = 2'd0;

  logic [CYCLE_W-1:0] since_take_q;
  logic round_seen_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] records_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] records_now;
  logic [NUM_CHANNELS-1:0] steady_q;
  logic [NUM_CHANNELS-1:0] dump_hit;
  logic [NUM_CHANNELS-1:0] commit_hit;
  logic [NUM_CHANNELS-1:0] loop_commit_hit;
  fields_t [NUM_CHANNELS-1:0] fields_set;
  logic [NUM_CHANNELS-1:0] request_state;
  logic [NUM_CHANNELS-1:0] go_hit;
  logic [NUM_CHANNELS-1:0][1:0] run_expected;
  logic hs_dump_q;
  logic hs_loop_q;
  logic hs_code_q;
  logic [INDEX_W-1:0] taken_index_q;
  logic loop_fields_open_q;
  logic [CHAN_W-1:0] loop_fields_channel_q;

  default clocking cb @(posedge clk);
  endclocking

  // Cycles since the last sample was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_take_q <= CYCLE_W'(ROUND_CYCLES);
      round_seen_q <= 1'b0;
    end else if (take) begin
      since_take_q <= '0;
      round_seen_q <= 1'b1;
    end else if (since_take_q != CYCLE_W'(ROUND_CYCLES)) begin
      since_take_q <= since_take_q + 1'b1;
    end
  end

  // Records of each channel in the round, and whether the channel ran through all of it
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      records_now[c] = records_q[c];
      dump_hit[c] = dump_valid[c/NUM_SLOTS] && (dump_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS));
      commit_hit[c] = commit_valid && (commit_channel == CHAN_W'(c));
      loop_commit_hit[c] = loop_valid && loop_ready && (loop_write.field == SHADOW_COMMIT) &&
          (loop_write.channel == CHAN_W'(c));
      fields_set[c] = (commit_hit[c] ? commit_fields : '0) |
          ((loop_apply && (loop_write.channel == CHAN_W'(c))) ?
           loop_write.data[COMMIT_FIELDS_LSB+:NUM_FIELDS] : '0);
      request_state[c] = run_state[c] == RUN_REQUEST;
      go_hit[c] = go_valid && (go_channel == CHAN_W'(c));
      case (run_state[c])
        RUN_STOPPED: run_expected[c] = STATUS_STOPPED;
        RUN_RUNNING: run_expected[c] = STATUS_RUNNING;
        default: run_expected[c] = STATUS_STARTING;
      endcase
    end
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (slot_valid[e] && slot_record[e].active) begin
        records_now[slot_record[e].channel] = records_now[slot_record[e].channel] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_q <= '0;
      steady_q  <= '0;
    end else if (take) begin
      records_q <= '0;
      steady_q  <= running & ~gen_bump;
    end else begin
      records_q <= records_now;
      steady_q  <= steady_q & running & ~gen_bump;
    end
  end

  // One round per sample, ten cycles with eight slot reads in order
  a_ready_in_reset :
  assert property (!rst_n ##1 !rst_n |-> !smp_ready);

  a_round_length :
  assert property (disable iff (!rst_n) rst_n && (take) |=> !take [* ROUND_CYCLES - 1]);

  a_slot_reads :
  assert property (disable iff (!rst_n)
      rd_valid == (since_take_q < CYCLE_W'(NUM_SLOTS)) &&
      (!rd_valid || (rd_slot == since_take_q[SLOT_W-1:0])));

  a_records_in_step :
  assert property (disable iff (!rst_n) slot_valid != '0 |-> slot_valid == '1 &&
      slot_record[0].slot == slot_record[1].slot && slot_record[0].slot == slot_record[2].slot);

  a_record_sample :
  assert property (disable iff (!rst_n) slot_valid[0] |->
      slot_record[0].i == round_i && slot_record[0].q == round_q);

  a_record_channel :
  assert property (disable iff (!rst_n) slot_valid != '0 |->
      slot_record[0].channel == CHAN_W'(slot_record[0].slot) &&
      slot_record[1].channel == CHAN_W'(slot_record[1].slot) + CHAN_W'(NUM_SLOTS) &&
      slot_record[2].channel == CHAN_W'(slot_record[2].slot) + CHAN_W'(2 * NUM_SLOTS));

  // A channel that ran through a whole round met its sample exactly once
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_once_per_round :
    assert property (disable iff (!rst_n) take && round_seen_q |->
        records_now[c] <= ONE_RECORD && (!steady_q[c] || records_now[c] == ONE_RECORD));

    a_start_from_armed :
    assert property (disable iff (!rst_n) $rose(running[c]) |-> $past(armed[c]));

    // Pending flags rise only with a commit, and fall only at the dump, a start or a stop
    a_pending_set :
    assert property (disable iff (!rst_n) (pending_fields[c] & ~$past(
        pending_fields[c]
    )) != '0 |-> $past(
        commit_hit[c] || loop_commit_hit[c]
    ));

    // A set of a pending flag wins over the dump's clear
    a_pending_set_wins :
    assert property (disable iff (!rst_n) rst_n && (fields_set[c] != '0 && !gen_bump[c]) |=>
        (pending_fields[c] & $past(
        fields_set[c]
    )) == $past(
        fields_set[c]
    ));

    a_pending_fall :
    assert property (disable iff (!rst_n) ($past(
        pending_fields[c]
    ) & ~pending_fields[c]) != '0 |-> $past(
        dump_hit[c] || gen_bump[c]
    ));

    c_start :
    cover property (disable iff (!rst_n) $rose(running[c]));

    // The sequencer sees the run state, generation and late flag of NCO_STATUS
    a_chanctl_levels :
    assert property (disable iff (!rst_n) chanctl_run[c] == run_expected[c] &&
        chanctl_gen[c] == gen[c] && chanctl_start_late[c] == start_late[c]);

    // A stop pulse acts as a host STOP, and a GO in the same cycle follows it
    a_stop_pulse :
    assert property (disable iff (!rst_n)
        rst_n && (chan_stop[c] && (run_state[c] != RUN_STOPPED) && !go_hit[c]) |=>
        (run_state[c] == RUN_STOPPED) && (gen[c] == $past(
        gen[c]
    ) + 1'b1));

    a_stop_then_go :
    assert property (disable iff (!rst_n)
        rst_n && (chan_stop[c] && (run_state[c] != RUN_STOPPED) && go_hit[c] && track_en) |=>
        (run_state[c] == RUN_QUEUED) && (gen[c] == $past(
        gen[c]
    ) + GEN_W'(2'd2)));

    a_stop_of_stopped :
    assert property (disable iff (!rst_n)
        rst_n && (chan_stop[c] && (run_state[c] == RUN_STOPPED) && !go_hit[c] && track_en) |=>
        (run_state[c] == RUN_STOPPED) && $stable(
        gen[c]
    ));

    c_stop_pulse :
    cover property (disable iff (!rst_n) chan_stop[c] && (run_state[c] != RUN_STOPPED));
  end

  // One start at a time, held until every unit has acknowledged it
  always_ff @(posedge clk) begin
    if (!rst_n || !req_valid) begin
      hs_dump_q <= 1'b0;
      hs_loop_q <= 1'b0;
      hs_code_q <= 1'b0;
    end else begin
      hs_dump_q <= hs_dump_q || dump_ack;
      hs_loop_q <= hs_loop_q || loop_ack;
      hs_code_q <= hs_code_q || code_ack;
    end
  end

  a_one_request :
  assert property (disable iff (!rst_n) $onehot0(request_state));

  a_request_held :
  assert property (disable iff (!rst_n)
      rst_n && (req_valid && !((hs_dump_q || dump_ack) && (hs_loop_q || loop_ack) && (hs_code_q || code_ack)))
      |=> req_valid && $stable(
      req_channel
  ) && $stable(
      req_gen
  ) && $stable(
      req_tick
  ) && $stable(
      {req_b1c_freq, req_b1i_freq}
  ));

  a_request_gap :
  assert property (disable iff (!rst_n) rst_n && ($fell(req_valid)) |=> !req_valid);

  a_request_known :
  assert property (disable iff (!rst_n) !$isunknown(req_valid));

  // A GO writes one context entry
  a_go_one_write :
  assert property (disable iff (!rst_n) go_valid |-> $onehot(ctx_wr_grant));

  // Host GO and handoff share the start checks, and the host goes first
  a_host_first :
  assert property (disable iff (!rst_n) rst_n && (go_state == GO_STATE_IDLE && host_go_valid) |=>
      go_state != GO_STATE_IDLE && !go_handoff);

  a_handoff_taken :
  assert property (disable iff (!rst_n)
      rst_n && (go_state == GO_STATE_IDLE && !host_go_valid && handoff_valid) |=>
      go_state != GO_STATE_IDLE && go_handoff);

  a_handoff_held :
  assert property (disable iff (!rst_n) rst_n && (handoff_valid && !handoff_ready) |=>
      handoff_valid && $stable(
      handoff_start
  ));

  a_handoff_refused :
  assert property (disable iff (!rst_n) handoff_refused |->
      handoff_valid && handoff_ready && !go_valid);

  a_handoff_ready_known :
  assert property (disable iff (!rst_n) !$isunknown({handoff_ready, handoff_refused}));

  // An accepted handoff starts its channel from the handed context, phases at 0
  a_handoff_start :
  assert property (disable iff (!rst_n) handoff_ready && !handoff_refused |->
      go_valid && go_channel == handoff_start.channel && go_index == handoff_start.start &&
      ctx_wr_data.b1c.phase == '0 && ctx_wr_data.b1i.phase == '0 &&
      ctx_wr_data.b1c.freq == handoff_start.b1c_freq &&
      ctx_wr_data.b1i.freq == handoff_start.b1i_freq &&
      ctx_wr_data.code_freq == handoff_start.code_freq && ctx_wr_data.tick == handoff_start.tick &&
      ctx_wr_data.frac == handoff_start.frac && ctx_wr_data.epoch == handoff_start.epoch);

  // I of a handoff is the index of the latest sample taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_index_q <= '0;
    end else if (take) begin
      taken_index_q <= take_index;
    end
  end

  a_handoff_index :
  assert property (disable iff (!rst_n) round_seen_q |-> handoff_index == taken_index_q);

  c_handoff :
  cover property (disable iff (!rst_n) handoff_ready && !handoff_refused);

  c_handoff_refused :
  cover property (disable iff (!rst_n) handoff_refused);

  c_handoff_waits_for_host :
  cover property (disable iff (!rst_n) go_state == GO_STATE_IDLE && host_go_valid && handoff_valid);

  // Loop fields and their commit come for one channel at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_fields_open_q <= 1'b0;
      loop_fields_channel_q <= '0;
    end else if (loop_valid && loop_ready) begin
      loop_fields_open_q <= loop_write.field != SHADOW_COMMIT;
      loop_fields_channel_q <= loop_write.channel;
    end
  end

  a_loop_ready_known :
  assert property (disable iff (!rst_n) !$isunknown(loop_ready));

  a_loop_one_channel :
  assert property (disable iff (!rst_n) loop_valid && loop_ready && loop_fields_open_q |->
      loop_write.channel == loop_fields_channel_q);

  a_loop_commit_gen :
  assert property (disable iff (!rst_n)
      loop_valid && loop_ready && (loop_write.field == SHADOW_COMMIT) |->
      loop_write.data[COMMIT_GEN_LSB+:GEN_W] == loop_write.gen);

  a_late_one :
  assert property (disable iff (!rst_n) late_update <= ONE_EVENT);

  // Epoch latch
  a_latch_epoch_pulse :
  assert property (disable iff (!rst_n) rst_n && (latch_epoch) |=> !latch_epoch);

  a_latch_read :
  assert property (disable iff (!rst_n) latch_rd_valid == $past(latch_rd_en));

  c_commit_in_dump_cycle :
  cover property (disable iff (!rst_n) loop_valid && loop_ready &&
      (loop_write.field == SHADOW_COMMIT) && dump_hit[loop_write.channel]);

  c_several_pending :
  cover property (disable iff (!rst_n) dump_valid[0] && !$onehot0(pending_fields[dump_slot[0]]));

endmodule
