// Formal harness of the slot scheduler, the start handshake and the three
// NCO lanes, at the full size of the package. A small model of lnt_nco_go
// stands in for the GO path: it takes any channel at any time and holds its
// context write until a lane grants it, as the real one does once its
// checks have passed. Every other input is left free.
module lnt_nco_once_formal
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Samples
    input logic                       smp_valid,
    input logic signed [SAMPLE_W-1:0] smp_i,
    input logic signed [SAMPLE_W-1:0] smp_q,
    input logic        [ INDEX_W-1:0] smp_index,
    input logic                       round_latch,

    // Commands
    input logic               track_en,
    input logic               go_request,
    input logic [ CHAN_W-1:0] go_request_channel,
    input logic [INDEX_W-1:0] go_request_index,
    input mode_e              go_mode,
    input logic [ TICK_W-1:0] go_tick,
    input logic [ FREQ_W-1:0] go_b1c_freq,
    input logic [ FREQ_W-1:0] go_b1i_freq,
    input context_t           go_context,
    input logic               stop_valid,
    input logic [ CHAN_W-1:0] stop_channel,
    input logic [NUM_CHANNELS-1:0] chan_stop,
    input logic               dump_ack,
    input logic               loop_ack,
    input logic               code_ack,

    // Lane inputs that carry data only
    input logic    [NUM_CHANNELS-1:0][EPOCHS_W-1:0] epochs,
    input logic    [NUM_CHANNELS-1:0]               single_epoch,
    input logic    [NUM_CHANNELS-1:0]               pilot_confirmed,
    input wipe_t   [NUM_CHANNELS-1:0]               phase,
    input shadow_t [NUM_CHANNELS-1:0]               pending,
    input fields_t [NUM_CHANNELS-1:0]               pending_fields,
    input logic    [ NUM_ENGINES-1:0]               host_rd_en,
    input logic    [      SLOT_W-1:0]               host_rd_slot
);

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  logic smp_ready;
  logic take;
  logic rd_valid;
  logic [SLOT_W-1:0] rd_slot;
  logic signed [SAMPLE_W-1:0] round_i;
  logic signed [SAMPLE_W-1:0] round_q;
  logic [INDEX_W-1:0] round_index;
  logic [INDEX_W-1:0] next_index;

  run_e [NUM_CHANNELS-1:0] run_state;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen;
  logic [NUM_CHANNELS-1:0] running;
  logic [NUM_CHANNELS-1:0] armed;
  logic [NUM_CHANNELS-1:0] start_late;
  logic [NUM_CHANNELS-1:0] gen_bump;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] start_index;

  logic req_valid;
  logic [CHAN_W-1:0] req_channel;
  logic [GEN_W-1:0] req_gen;
  mode_e req_mode;
  logic [TICK_W-1:0] req_tick;
  logic [FREQ_W-1:0] req_b1c_freq;
  logic [FREQ_W-1:0] req_b1i_freq;

  logic [NUM_ENGINES-1:0] started_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] started_slot;
  logic [NUM_ENGINES-1:0] dump_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] dump_slot;
  logic [NUM_ENGINES-1:0][EPOCH_W-1:0] dump_epoch;
  logic [NUM_ENGINES-1:0] host_rd_grant;
  context_t [NUM_ENGINES-1:0] host_rd_data;
  logic [NUM_ENGINES-1:0] ctx_wr_en;
  logic [NUM_ENGINES-1:0] ctx_wr_grant;
  logic [NUM_ENGINES-1:0] wb_write;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] wb_slot;
  logic [NUM_ENGINES-1:0] wb_slewing;
  logic [NUM_ENGINES-1:0] latch_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] latch_slot;
  latch_t [NUM_ENGINES-1:0] latch_data;
  logic [NUM_ENGINES-1:0] words_write;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] words_slot;
  logic [NUM_ENGINES-1:0] words_parity;
  force_t [NUM_ENGINES-1:0] words_data;
  logic [NUM_ENGINES-1:0] slot_valid;
  slot_t [NUM_ENGINES-1:0] slot_record;

  // GO model
  logic go_pending_q;
  logic [CHAN_W-1:0] go_channel_q;
  logic [INDEX_W-1:0] go_index_q;
  logic [ENGINE_W-1:0] go_lane;
  logic go_valid;

  assign go_lane = go_channel_q[CHAN_W-1:SLOT_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_pending_q <= 1'b0;
      go_channel_q <= '0;
      go_index_q <= '0;
    end else if (!go_pending_q) begin
      if (go_request && (go_request_channel < CHAN_W'(NUM_CHANNELS))) begin
        go_pending_q <= 1'b1;
        go_channel_q <= go_request_channel;
        go_index_q <= go_request_index;
      end
    end else if (ctx_wr_grant[go_lane]) begin
      go_pending_q <= 1'b0;
    end
  end

  always_comb begin
    ctx_wr_en = '0;
    ctx_wr_en[go_lane] = go_pending_q;
  end

  assign go_valid = go_pending_q && ctx_wr_grant[go_lane];

  lnt_nco_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .smp_valid(smp_valid),
      .smp_ready(smp_ready),
      .smp_i(smp_i),
      .smp_q(smp_q),
      .smp_index(smp_index),
      .take(take),
      .rd_valid(rd_valid),
      .rd_slot(rd_slot),
      .round_i(round_i),
      .round_q(round_q),
      .round_index(round_index),
      .next_index(next_index)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lane
    localparam int unsigned FIRST = e * NUM_SLOTS;

    lnt_nco_lane #(
        .ENGINE(e)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .rd_valid(rd_valid),
        .rd_slot(rd_slot),
        .sample_i(round_i),
        .sample_q(round_q),
        .sample_index(round_index),
        .round_latch(round_latch),
        .gen(gen[FIRST+:NUM_SLOTS]),
        .running(running[FIRST+:NUM_SLOTS]),
        .armed(armed[FIRST+:NUM_SLOTS]),
        .start_index(start_index[FIRST+:NUM_SLOTS]),
        .started_valid(started_valid[e]),
        .started_slot(started_slot[e]),
        .epochs(epochs[FIRST+:NUM_SLOTS]),
        .single_epoch(single_epoch[FIRST+:NUM_SLOTS]),
        .pilot_confirmed(pilot_confirmed[FIRST+:NUM_SLOTS]),
        .phase(phase[FIRST+:NUM_SLOTS]),
        .pending(pending[FIRST+:NUM_SLOTS]),
        .pending_fields(pending_fields[FIRST+:NUM_SLOTS]),
        .dump_valid(dump_valid[e]),
        .dump_slot(dump_slot[e]),
        .dump_epoch(dump_epoch[e]),
        .host_rd_en(host_rd_en[e]),
        .host_rd_slot(host_rd_slot),
        .host_rd_grant(host_rd_grant[e]),
        .host_rd_data(host_rd_data[e]),
        .host_wr_en(ctx_wr_en[e]),
        .host_wr_slot(go_channel_q[SLOT_W-1:0]),
        .host_wr_data(go_context),
        .host_wr_grant(ctx_wr_grant[e]),
        .wb_write(wb_write[e]),
        .wb_slot(wb_slot[e]),
        .wb_slewing(wb_slewing[e]),
        .latch_valid(latch_valid[e]),
        .latch_slot(latch_slot[e]),
        .latch_data(latch_data[e]),
        .words_write(words_write[e]),
        .words_slot(words_slot[e]),
        .words_parity(words_parity[e]),
        .words_data(words_data[e]),
        .slot_valid(slot_valid[e]),
        .slot_record(slot_record[e])
    );
  end

  lnt_nco_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .track_en(track_en),
      .go_valid(go_valid),
      .go_channel(go_channel_q),
      .go_mode(go_mode),
      .go_tick(go_tick),
      .go_index(go_index_q),
      .go_b1c_freq(go_b1c_freq),
      .go_b1i_freq(go_b1i_freq),
      .stop_valid(stop_valid),
      .stop_channel(stop_channel),
      .chan_stop(chan_stop),
      .started_valid(started_valid),
      .started_slot(started_slot),
      .next_index(next_index),
      .req_valid(req_valid),
      .req_channel(req_channel),
      .req_gen(req_gen),
      .req_mode(req_mode),
      .req_tick(req_tick),
      .req_b1c_freq(req_b1c_freq),
      .req_b1i_freq(req_b1i_freq),
      .dump_ack(dump_ack),
      .loop_ack(loop_ack),
      .code_ack(code_ack),
      .run_state(run_state),
      .gen(gen),
      .running(running),
      .armed(armed),
      .start_late(start_late),
      .gen_bump(gen_bump),
      .start_index(start_index)
  );

  lnt_nco_once_chk u_once_chk (
      .clk(clk),
      .rst_n(rst_n),
      .take(take),
      .take_index(smp_index),
      .round_index(round_index),
      .slot_valid(slot_valid),
      .slot_record(slot_record),
      .gen(gen),
      .gen_bump(gen_bump),
      .running(running),
      .armed(armed),
      .start_index(start_index),
      .started_valid(started_valid),
      .started_slot(started_slot),
      .go_valid(go_valid),
      .go_channel(go_channel_q),
      .ctx_wr_grant(ctx_wr_grant),
      .wb_write(wb_write),
      .wb_slot(wb_slot)
  );

`ifndef LNT_ONCE_NO_DELIVERY
  // Strengthening invariants of the delivery proof. Each one holds in every
  // state after the first reset, so the induction step starts only from
  // states that a run can reach. They read the state of the units by name.
  localparam int unsigned CYCLE_W = $clog2(ROUND_CYCLES);
  localparam logic [CYCLE_W-1:0] CYCLE_LAST = CYCLE_W'(ROUND_CYCLES - 1);
  localparam logic [CYCLE_W-1:0] CYCLE_READS = CYCLE_W'(NUM_SLOTS);

  logic in_round;
  logic [CYCLE_W-1:0] cycle;
  logic schedule_ok;
  logic [NUM_ENGINES-1:0] pipe_ok;
  logic [NUM_CHANNELS-1:0] count_ok;
  logic [NUM_CHANNELS-1:0] expect_ok;
  logic [NUM_CHANNELS-1:0] run_ok;
  logic [NUM_CHANNELS-1:0] read_ok;

  assign in_round = u_sched.in_round_q;
  assign cycle = u_sched.cycle_q;

  // Round counter
  assign schedule_ok = (cycle <= CYCLE_LAST) && (u_sched.live_q == u_once_chk.live_q) &&
      (!in_round || u_once_chk.round_seen_q);

  // Each lane reads slot s in cycle s, holds it in stage 1 in cycle s+1 and
  // sends its record in cycle s+2
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_pipe_inv
    logic s1_expected;
    logic record_expected;

    assign s1_expected = in_round && (cycle >= CYCLE_W'(1)) && (cycle <= CYCLE_READS);
    assign record_expected = in_round && (cycle >= CYCLE_W'(2)) && (cycle <= CYCLE_LAST);
    assign pipe_ok[e] = (g_lane[e].u_lane.s1_valid_q == s1_expected) &&
        (!s1_expected || (CYCLE_W'(g_lane[e].u_lane.s1_slot_q) == cycle - CYCLE_W'(1))) &&
        (slot_valid[e] == record_expected) &&
        (!record_expected || (CYCLE_W'(slot_record[e].slot) == cycle - CYCLE_W'(2)));
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_inv
    localparam int unsigned ENGINE = c / NUM_SLOTS;
    localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(c % NUM_SLOTS);

    logic to_read;
    logic in_s1;
    logic done;
    logic begun;
    logic gen_held;
    logic s1_live;
    run_e run;

    assign to_read = in_round && (cycle <= CYCLE_W'(SLOT));
    assign in_s1 = g_lane[ENGINE].u_lane.s1_valid_q && (g_lane[ENGINE].u_lane.s1_slot_q == SLOT);
    assign done = !in_round || (cycle >= CYCLE_W'(SLOT) + CYCLE_W'(3));
    assign begun = u_once_chk.begun_q[c] && (u_once_chk.begun_gen_q[c] == gen[c]);
    assign gen_held = gen[c] == u_once_chk.gen_q[c];
    assign s1_live = in_s1 && (g_lane[ENGINE].u_lane.s1_gen_q == gen[c]);
    assign run = run_state[c];

    // A round holds at most one record of the channel, and only once the
    // record has left the lane
    assign count_ok[c] = (u_once_chk.records_q[c] <= 2'd1) &&
        ((u_once_chk.records_q[c] == 2'd0) || done);

    // An expected channel is alive up to its read, alive in stage 1, active
    // in its record and counted after it
    assign expect_ok[c] = !u_once_chk.expected_q[c] || (u_once_chk.round_seen_q &&
        (!to_read || running[c] || (armed[c] && (start_index[c] == round_index))) &&
        (!in_s1 || (s1_live && (g_lane[ENGINE].u_lane.s1_running_q ||
                                g_lane[ENGINE].u_lane.s1_start_q))) &&
        (!(slot_valid[ENGINE] && (slot_record[ENGINE].slot == SLOT)) ||
         slot_record[ENGINE].active) &&
        (!done || (u_once_chk.records_q[c] == 2'd1)));

    // A running channel has met its start sample in its generation, and a
    // channel on its way to the start has not. The begun mark holds the
    // generation of the cycle before.
    assign run_ok[c] = (!u_once_chk.begun_q[c] ||
                        (u_once_chk.begun_gen_q[c] == u_once_chk.gen_q[c])) &&
        ((run != RUN_RUNNING) || (begun && gen_held)) &&
        (!((run == RUN_REQUEST) || (run == RUN_ARMED)) || (gen_held && !begun)) &&
        ((run != RUN_QUEUED) || !begun);

    // A live read in stage 1 still sees the state it was read with
    assign read_ok[c] = !s1_live ||
        ((!g_lane[ENGINE].u_lane.s1_running_q || (running[c] && begun && gen_held)) &&
         (!g_lane[ENGINE].u_lane.s1_start_q ||
          (armed[c] && (start_index[c] == round_index) && gen_held && !begun)));
  end

  always_comb begin
    if (!init_q) begin
      assert (schedule_ok);
      assert (pipe_ok == '1);
      assert (count_ok == '1);
      assert (expect_ok == '1);
      assert (run_ok == '1);
      assert (read_ok == '1);
    end
  end

  // The model checks the checker's clocked assertions a cycle late, from a
  // register. We assert the same three conditions in their own cycle as well,
  // so that one step of induction can assume them.
  always_comb begin
    if (!init_q && rst_n && u_once_chk.live_q) begin
      assert (u_once_chk.once_ok == '1);
      assert (u_once_chk.start_ok == '1);
      assert (u_once_chk.record_ok == '1);
    end
  end
`endif

endmodule
