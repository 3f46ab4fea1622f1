// Equivalence of M010 in its readers' view. The gold lnt_nco_start and the
// mutated copy (lnt_nco_start_gate) get the same inputs. Every output but
// start_index must match, and start_index must match wherever a lane reads
// it: a lane compares it with the round's sample index, for any index, only
// while the channel is armed (s1_start_q in lnt_nco_lane), and lnt_nco has no
// other reader. The lanes' started pulses are free inputs, shared by both.
module M010_pair
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                track_en,
    input logic                                go_valid,
    input logic  [ CHAN_W-1:0]                 go_channel,
    input mode_e                               go_mode,
    input logic  [ TICK_W-1:0]                 go_tick,
    input logic  [INDEX_W-1:0]                 go_index,
    input logic  [ FREQ_W-1:0]                 go_b1c_freq,
    input logic  [ FREQ_W-1:0]                 go_b1i_freq,
    input logic                                stop_valid,
    input logic  [ CHAN_W-1:0]                 stop_channel,
    input logic  [NUM_CHANNELS-1:0]            chan_stop,
    input logic  [NUM_ENGINES-1:0]             started_valid,
    input logic  [NUM_ENGINES-1:0][SLOT_W-1:0] started_slot,
    input logic  [INDEX_W-1:0]                 next_index,
    input logic  [INDEX_W-1:0]                 sample_index,
    input logic                                dump_ack,
    input logic                                loop_ack,
    input logic                                code_ack
);

  logic first_q = 1'b1;
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  typedef struct packed {
    logic req_valid;
    logic [CHAN_W-1:0] req_channel;
    logic [GEN_W-1:0] req_gen;
    mode_e req_mode;
    logic [TICK_W-1:0] req_tick;
    logic [FREQ_W-1:0] req_b1c_freq;
    logic [FREQ_W-1:0] req_b1i_freq;
    run_e [NUM_CHANNELS-1:0] run_state;
    logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen;
    logic [NUM_CHANNELS-1:0] running;
    logic [NUM_CHANNELS-1:0] armed;
    logic [NUM_CHANNELS-1:0] start_late;
    logic [NUM_CHANNELS-1:0] gen_bump;
  } seen_t;

  seen_t gold;
  seen_t gate;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] gold_index;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] gate_index;
  logic [NUM_CHANNELS-1:0] gold_start;
  logic [NUM_CHANNELS-1:0] gate_start;

  lnt_nco_start u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .track_en(track_en),
      .go_valid(go_valid),
      .go_channel(go_channel),
      .go_mode(go_mode),
      .go_tick(go_tick),
      .go_index(go_index),
      .go_b1c_freq(go_b1c_freq),
      .go_b1i_freq(go_b1i_freq),
      .stop_valid(stop_valid),
      .stop_channel(stop_channel),
      .chan_stop(chan_stop),
      .started_valid(started_valid),
      .started_slot(started_slot),
      .next_index(next_index),
      .req_valid(gold.req_valid),
      .req_channel(gold.req_channel),
      .req_gen(gold.req_gen),
      .req_mode(gold.req_mode),
      .req_tick(gold.req_tick),
      .req_b1c_freq(gold.req_b1c_freq),
      .req_b1i_freq(gold.req_b1i_freq),
      .dump_ack(dump_ack),
      .loop_ack(loop_ack),
      .code_ack(code_ack),
      .run_state(gold.run_state),
      .gen(gold.gen),
      .running(gold.running),
      .armed(gold.armed),
      .start_late(gold.start_late),
      .gen_bump(gold.gen_bump),
      .start_index(gold_index)
  );

  lnt_nco_start_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .track_en(track_en),
      .go_valid(go_valid),
      .go_channel(go_channel),
      .go_mode(go_mode),
      .go_tick(go_tick),
      .go_index(go_index),
      .go_b1c_freq(go_b1c_freq),
      .go_b1i_freq(go_b1i_freq),
      .stop_valid(stop_valid),
      .stop_channel(stop_channel),
      .chan_stop(chan_stop),
      .started_valid(started_valid),
      .started_slot(started_slot),
      .next_index(next_index),
      .req_valid(gate.req_valid),
      .req_channel(gate.req_channel),
      .req_gen(gate.req_gen),
      .req_mode(gate.req_mode),
      .req_tick(gate.req_tick),
      .req_b1c_freq(gate.req_b1c_freq),
      .req_b1i_freq(gate.req_b1i_freq),
      .dump_ack(dump_ack),
      .loop_ack(loop_ack),
      .code_ack(code_ack),
      .run_state(gate.run_state),
      .gen(gate.gen),
      .running(gate.running),
      .armed(gate.armed),
      .start_late(gate.start_late),
      .gen_bump(gate.gen_bump),
      .start_index(gate_index)
  );

  // The lanes' read of the start index
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      gold_start[c] = gold.armed[c] && (gold_index[c] == sample_index);
      gate_start[c] = gate.armed[c] && (gate_index[c] == sample_index);
    end
  end

  // Invariants of the induction. Both copies hold the same state, except that
  // a stopped channel's start index may differ, since only a GO loads it and
  // a stopped channel leaves the stopped state only through a GO.
  logic same_handshake;
  logic [NUM_CHANNELS-1:0] same_channel;

  assign same_handshake = (u_gold.hs_state_q == u_gate.hs_state_q) &&
      (u_gold.hs_channel_q == u_gate.hs_channel_q) && (u_gold.hs_gen_q == u_gate.hs_gen_q) &&
      (u_gold.hs_mode_q == u_gate.hs_mode_q) && (u_gold.hs_tick_q == u_gate.hs_tick_q) &&
      (u_gold.hs_index_q == u_gate.hs_index_q) && (u_gold.hs_words_q == u_gate.hs_words_q) &&
      (u_gold.hs_dump_seen_q == u_gate.hs_dump_seen_q) &&
      (u_gold.hs_loop_seen_q == u_gate.hs_loop_seen_q) &&
      (u_gold.hs_code_seen_q == u_gate.hs_code_seen_q);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      same_channel[c] = (u_gold.run_q[c] == u_gate.run_q[c]) &&
          (u_gold.gen_q[c] == u_gate.gen_q[c]) && (u_gold.late_q[c] == u_gate.late_q[c]) &&
          (u_gold.mode_q[c] == u_gate.mode_q[c]) && (u_gold.tick_q[c] == u_gate.tick_q[c]) &&
          (u_gold.words_q[c] == u_gate.words_q[c]) &&
          ((u_gold.run_q[c] == RUN_STOPPED) || (u_gold.index_q[c] == u_gate.index_q[c]));
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (gold == gate);
      assert (gold_start == gate_start);
      assert (same_handshake);
      assert (same_channel == '1);
    end
  end

endmodule
