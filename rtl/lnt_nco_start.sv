// Run state and generation of the 24 channels, and the start handshake. A GO
// queues the channel, and the handshake takes queued channels one at a time.
// It holds the request until the dump, loop and code memory have each
// acknowledged it, then arms the channel for its start sample, or marks the
// start late if that sample has already been taken. A stop from the sequencer
// acts as a host STOP, and a GO in the same cycle follows it.
module lnt_nco_start
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic track_en,

    // Commands from the register window
    input logic                go_valid,
    input logic  [ CHAN_W-1:0] go_channel,
    input mode_e               go_mode,
    input logic  [ TICK_W-1:0] go_tick,
    input logic  [INDEX_W-1:0] go_index,
    input logic  [ FREQ_W-1:0] go_b1c_freq,
    input logic  [ FREQ_W-1:0] go_b1i_freq,
    input logic                stop_valid,
    input logic  [ CHAN_W-1:0] stop_channel,

    // Stop pulses from the sequencer
    input logic [NUM_CHANNELS-1:0] chan_stop,

    // Start samples met in the lanes
    input logic [NUM_ENGINES-1:0]             started_valid,
    input logic [NUM_ENGINES-1:0][SLOT_W-1:0] started_slot,
    input logic [    INDEX_W-1:0]             next_index,

    // Start handshake
    output logic               req_valid,
    output logic  [CHAN_W-1:0] req_channel,
    output logic  [ GEN_W-1:0] req_gen,
    output mode_e              req_mode,
    output logic  [TICK_W-1:0] req_tick,
    output logic  [FREQ_W-1:0] req_b1c_freq,
    output logic  [FREQ_W-1:0] req_b1i_freq,
    input  logic               dump_ack,
    input  logic               loop_ack,
    input  logic               code_ack,

    // Channel state
    output run_e [NUM_CHANNELS-1:0]              run_state,
    output logic [NUM_CHANNELS-1:0][  GEN_W-1:0] gen,
    output logic [NUM_CHANNELS-1:0]              running,
    output logic [NUM_CHANNELS-1:0]              armed,
    output logic [NUM_CHANNELS-1:0]              start_late,
    output logic [NUM_CHANNELS-1:0]              gen_bump,
    output logic [NUM_CHANNELS-1:0][INDEX_W-1:0] start_index
);

  typedef enum logic [1:0] {
    HS_IDLE = 2'd0,
    HS_REQUEST = 2'd1,
    HS_CHECK = 2'd2
  } handshake_e;

  // Staged words copied at the GO
  typedef struct packed {
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
  } words_t;

  run_e [NUM_CHANNELS-1:0] run_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CHANNELS-1:0] late_q;
  mode_e [NUM_CHANNELS-1:0] mode_q;
  logic [NUM_CHANNELS-1:0][TICK_W-1:0] tick_q;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] index_q;
  words_t [NUM_CHANNELS-1:0] words_q;
  words_t go_words;

  handshake_e hs_state_q;
  logic [CHAN_W-1:0] hs_channel_q;
  logic [GEN_W-1:0] hs_gen_q;
  mode_e hs_mode_q;
  logic [TICK_W-1:0] hs_tick_q;
  logic [INDEX_W-1:0] hs_index_q;
  words_t hs_words_q;
  logic hs_dump_seen_q;
  logic hs_loop_seen_q;
  logic hs_code_seen_q;

  logic [NUM_CHANNELS-1:0] stop_now;
  logic [NUM_CHANNELS-1:0] go_now;
  logic [NUM_CHANNELS-1:0] go_after_stop;
  logic [NUM_CHANNELS-1:0] started;
  logic [NUM_CHANNELS-1:0] queued;
  logic pick_valid;
  logic [CHAN_W-1:0] pick_channel;
  logic [GEN_W-1:0] pick_gen;
  mode_e pick_mode;
  logic [TICK_W-1:0] pick_tick;
  logic [INDEX_W-1:0] pick_index;
  words_t pick_words;
  run_e hs_run_sel;
  logic [GEN_W-1:0] hs_gen_sel;
  logic hs_stop_sel;
  logic acks_done;
  logic hs_current;
  logic [INDEX_W-1:0] hs_lead;
  logic hs_late;

  // Commands per channel; a stop of a stopped channel does nothing. A GO in
  // the cycle of a stop pulse or host STOP restarts the channel after the
  // stop, but clearing TRACK_EN wins over it.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      stop_now[c] = (run_q[c] != RUN_STOPPED) &&
          (!track_en || (stop_valid && (stop_channel == CHAN_W'(c))) || chan_stop[c]);
      go_now[c] = go_valid && (go_channel == CHAN_W'(c));
      go_after_stop[c] = go_now[c] && stop_now[c] && track_en;
      started[c] = started_valid[c/NUM_SLOTS] &&
          (started_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS));
      queued[c] = (run_q[c] == RUN_QUEUED) && !stop_now[c];
    end
  end

  assign gen_bump = stop_now | go_now;

  // Lowest queued channel goes next
  always_comb begin
    pick_valid = 1'b0;
    pick_channel = '0;
    pick_gen = '0;
    pick_mode = MODE_OFF;
    pick_tick = '0;
    pick_index = '0;
    pick_words = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (queued[c]) begin
        pick_valid = 1'b1;
        pick_channel = CHAN_W'(unsigned'(c));
        pick_gen = gen_q[c];
        pick_mode = mode_q[c];
        pick_tick = tick_q[c];
        pick_index = index_q[c];
        pick_words = words_q[c];
      end
    end
  end

  // Handshake
  assign acks_done = (hs_dump_seen_q || dump_ack) && (hs_loop_seen_q || loop_ack) &&
      (hs_code_seen_q || code_ack);
  always_comb begin
    hs_run_sel  = RUN_STOPPED;
    hs_gen_sel  = '0;
    hs_stop_sel = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (hs_channel_q == CHAN_W'(c)) begin
        hs_run_sel  = run_q[c];
        hs_gen_sel  = gen_q[c];
        hs_stop_sel = stop_now[c];
      end
    end
  end

  assign hs_current = (hs_run_sel == RUN_REQUEST) && (hs_gen_sel == hs_gen_q) && !hs_stop_sel;
  // Sample indices wrap at 2^48, so S0 has passed when S0 - next index is negative
  assign hs_lead = hs_index_q - next_index;
  assign hs_late = hs_lead[INDEX_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs_state_q <= HS_IDLE;
      hs_dump_seen_q <= 1'b0;
      hs_loop_seen_q <= 1'b0;
      hs_code_seen_q <= 1'b0;
    end else begin
      case (hs_state_q)
        HS_IDLE: begin
          if (pick_valid) begin
            hs_state_q <= HS_REQUEST;
          end
        end
        HS_REQUEST: begin
          hs_dump_seen_q <= hs_dump_seen_q || dump_ack;
          hs_loop_seen_q <= hs_loop_seen_q || loop_ack;
          hs_code_seen_q <= hs_code_seen_q || code_ack;
          if (acks_done) begin
            hs_state_q <= HS_CHECK;
            hs_dump_seen_q <= 1'b0;
            hs_loop_seen_q <= 1'b0;
            hs_code_seen_q <= 1'b0;
          end
        end
        HS_CHECK: begin
          hs_state_q <= HS_IDLE;
        end
        default: begin
          hs_state_q <= HS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs_channel_q <= '0;
      hs_gen_q <= '0;
      hs_mode_q <= MODE_OFF;
      hs_tick_q <= '0;
      hs_index_q <= '0;
      hs_words_q <= '0;
    end else if ((hs_state_q == HS_IDLE) && pick_valid) begin
      hs_channel_q <= pick_channel;
      hs_gen_q <= pick_gen;
      hs_mode_q <= pick_mode;
      hs_tick_q <= pick_tick;
      hs_index_q <= pick_index;
      hs_words_q <= pick_words;
    end
  end

  assign req_valid = hs_state_q == HS_REQUEST;
  assign req_channel = hs_channel_q;
  assign req_gen = hs_gen_q;
  assign req_mode = hs_mode_q;
  assign req_tick = hs_tick_q;
  assign req_b1c_freq = hs_words_q.b1c_freq;
  assign req_b1i_freq = hs_words_q.b1i_freq;

  assign go_words = '{b1c_freq: go_b1c_freq, b1i_freq: go_b1i_freq};

  // Channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        run_q[c]  <= RUN_STOPPED;
        mode_q[c] <= MODE_OFF;
      end
      gen_q   <= '0;
      late_q  <= '0;
      tick_q  <= '0;
      index_q <= '0;
      words_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (stop_now[c] && !go_after_stop[c]) begin
          run_q[c] <= RUN_STOPPED;
          gen_q[c] <= gen_q[c] + 1'b1;
        end else if (go_now[c]) begin
          run_q[c]   <= RUN_QUEUED;
          gen_q[c]   <= gen_q[c] + GEN_W'(go_after_stop[c]) + 1'b1;
          late_q[c]  <= 1'b0;
          mode_q[c]  <= go_mode;
          tick_q[c]  <= go_tick;
          index_q[c] <= go_index;
          words_q[c] <= go_words;
        end else if ((hs_state_q == HS_IDLE) && pick_valid && (pick_channel == CHAN_W'(c))) begin
          run_q[c] <= RUN_REQUEST;
        end else if ((hs_state_q == HS_CHECK) && hs_current && (hs_channel_q == CHAN_W'(c))) begin
          if (hs_late) begin
            run_q[c]  <= RUN_STOPPED;
            late_q[c] <= 1'b1;
          end else begin
            run_q[c] <= RUN_ARMED;
          end
        end else if (started[c] && (run_q[c] == RUN_ARMED)) begin
          run_q[c] <= RUN_RUNNING;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      running[c] = run_q[c] == RUN_RUNNING;
      armed[c]   = run_q[c] == RUN_ARMED;
    end
  end

  assign run_state = run_q;
  assign gen = gen_q;
  assign start_late = late_q;
  assign start_index = index_q;

endmodule
