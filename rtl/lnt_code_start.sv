// Channel start of the code memory. On a start request we take the channel's
// generation, bases and active codes, clear its three buffers and wait until no
// old refill can still land. Then we ask for the two blocks around the staged
// prompt of every active code and acknowledge once all of them are in. The
// length checks that the slot scheduler needs for a GO are kept here too.
module lnt_code_start
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_start_if.code_mem start,
    lnt_cfg_if.sink       cfg,

    input code_len_e [NUM_CODE_ENTRIES-1:0]                  code_len,
    input logic      [NUM_CODE_ENTRIES-1:0][CODE_ADDR_W-1:0] code_base,
    input logic      [ NUM_SEC_ENTRIES-1:0]                  sec_used,

    // Channel state for the lookups and refills
    output logic [NUM_CHANNELS-1:0][    GEN_W-1:0]                  chan_gen,
    output logic [NUM_CHANNELS-1:0][NUM_CODES-1:0]                  chan_active,
    output logic [NUM_CHANNELS-1:0][NUM_CODES-1:0][CODE_ADDR_W-1:0] chan_base,

    // Buffer commands, to the engine of the channel
    output logic [NUM_ENGINES-1:0]                                   clear_valid,
    output logic [NUM_ENGINES-1:0]                                   set_valid,
    output logic [     SLOT_W-1:0]                                   clear_slot,
    output logic [     SLOT_W-1:0]                                   set_slot,
    output logic [  NUM_CODES-1:0][NUM_HALVES-1:0]                   set_mask,
    output logic [  NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] set_tag,
    input  logic [NUM_ENGINES-1:0][ NUM_SLOTS-1:0]                   slot_busy
);

  typedef enum logic [2:0] {
    START_IDLE   = 3'd0,
    START_REDUCE = 3'd1,
    START_SET    = 3'd2,
    START_WAIT   = 3'd3,
    START_DONE   = 3'd4
  } start_state_e;

  localparam int unsigned DRAIN_W = $clog2(FILL_DRAIN + 1);

  start_state_e state_q;
  logic [CHAN_W-1:0] channel_q;
  logic [GEN_W-1:0] gen_q;
  logic [TICK_W-1:0] remainder_q;
  logic [CHIP_W-1:0] b1c_chip_q;
  logic [DRAIN_W-1:0] drain_q;
  logic code_ack_q;

  logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen_q;
  logic [NUM_CHANNELS-1:0][NUM_CODES-1:0] chan_active_q;
  logic [NUM_CHANNELS-1:0][NUM_CODES-1:0][CODE_ADDR_W-1:0] chan_base_q;

  logic [NUM_CHANNELS-1:0] b1i_ok_q;
  logic [NUM_CHANNELS-1:0] pilot_ok_q;
  logic [NUM_CHANNELS-1:0] data_ok_q;
  logic [NUM_CHANNELS-1:0] sec_ok_q;

  logic new_request;
  logic request_gone;
  logic reduced;
  logic [ENGINE_W-1:0] engine;
  logic [CODE_ENTRY_W-1:0] request_b1i;
  logic [CODE_ENTRY_W-1:0] request_pilot;
  logic [CODE_ENTRY_W-1:0] request_data;
  logic [NUM_CODES-1:0] request_active;
  logic [NUM_CODES-1:0][CHIP_W-1:0] prompt;
  logic [NUM_CODES-1:0] active_q;
  logic channel_busy;

  assign engine = ENGINE_W'(channel_q >> SLOT_W);
  assign clear_slot = SLOT_W'(start.req_channel);
  assign set_slot = SLOT_W'(channel_q);

  // Entries of the requested channel
  always_comb begin
    request_b1i   = '0;
    request_pilot = '0;
    request_data  = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (start.req_channel == CHAN_W'(c)) begin
        request_b1i   = cfg.chan[c].code_b1i;
        request_pilot = cfg.chan[c].code_pilot;
        request_data  = cfg.chan[c].code_data;
      end
    end
  end

  // Refills of the starting channel still open
  always_comb begin
    channel_busy = 1'b0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (engine == ENGINE_W'(e)) begin
        channel_busy = slot_busy[e][set_slot];
      end
    end
  end

  assign new_request = (state_q == START_IDLE) && start.req_valid;
  assign request_gone = !start.req_valid || (start.req_channel != channel_q) ||
      (start.req_gen != gen_q);
  assign reduced = remainder_q < TICK_W'(TICKS_B1I);

  // Pilot and data correlate only where the tick count runs over the B1C period
  always_comb begin
    request_active[CODE_B1I] = code_len[request_b1i] == LEN_B1I;
    request_active[CODE_PILOT] = mode_has_b1c(start.req_mode) &&
        (code_len[request_pilot] == LEN_B1C);
    request_active[CODE_DATA] = mode_has_b1c(start.req_mode) && (code_len[request_data] == LEN_B1C);
  end

  // Start sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= START_IDLE;
      channel_q <= '0;
      gen_q <= '0;
      drain_q <= '0;
      code_ack_q <= 1'b0;
    end else begin
      code_ack_q <= 1'b0;
      case (state_q)
        START_IDLE: begin
          if (new_request) begin
            state_q <= START_REDUCE;
            channel_q <= start.req_channel;
            gen_q <= start.req_gen;
            drain_q <= DRAIN_W'(FILL_DRAIN);
          end
        end
        START_REDUCE: begin
          if (!start.req_valid) begin
            state_q <= START_IDLE;
          end else begin
            if (drain_q != '0) begin
              drain_q <= drain_q - 1'b1;
            end
            if (reduced && (drain_q == '0)) begin
              state_q <= START_SET;
            end
          end
        end
        START_SET: begin
          state_q <= start.req_valid ? START_WAIT : START_IDLE;
        end
        START_WAIT: begin
          if (!start.req_valid) begin
            state_q <= START_IDLE;
          end else if (!channel_busy) begin
            state_q <= START_DONE;
            code_ack_q <= 1'b1;
          end
        end
        START_DONE: begin
          if (request_gone) begin
            state_q <= START_IDLE;
          end
        end
        default: begin
          state_q <= START_IDLE;
        end
      endcase
    end
  end

  // B1I chip of the staged tick, by repeated subtraction of one B1I period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      remainder_q <= '0;
      b1c_chip_q <= '0;
    end else if (new_request) begin
      active_q <= request_active;
      remainder_q <= start.req_tick;
      b1c_chip_q <= CHIP_W'(start.req_tick >> 1);
    end else if ((state_q == START_REDUCE) && !reduced) begin
      remainder_q <= remainder_q - TICK_W'(TICKS_B1I);
    end
  end

  // Channel state, taken when the request arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_gen_q <= '0;
      chan_active_q <= '0;
      chan_base_q <= '0;
    end else if (new_request) begin
      chan_gen_q[start.req_channel] <= start.req_gen;
      chan_active_q[start.req_channel] <= request_active;
      chan_base_q[start.req_channel][CODE_B1I] <= code_base[request_b1i];
      chan_base_q[start.req_channel][CODE_PILOT] <= code_base[request_pilot];
      chan_base_q[start.req_channel][CODE_DATA] <= code_base[request_data];
    end
  end

  assign chan_gen = chan_gen_q;
  assign chan_active = chan_active_q;
  assign chan_base = chan_base_q;

  // Buffer commands
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      clear_valid[e] = new_request && (start.req_channel[CHAN_W-1:SLOT_W] == ENGINE_W'(e));
      set_valid[e]   = (state_q == START_SET) && (engine == ENGINE_W'(e));
    end
  end

  // The two blocks around each prompt. At the first chip of a block the late
  // replica may still sit in the block before, otherwise the early one may
  // reach into the block after.
  assign prompt[CODE_B1I]   = CHIP_W'(remainder_q);
  assign prompt[CODE_PILOT] = b1c_chip_q;
  assign prompt[CODE_DATA]  = b1c_chip_q;

  always_comb begin
    logic [BLOCK_W-1:0] block;
    logic [BLOCK_W-1:0] neighbour;
    for (int unsigned x = 0; x < NUM_CODES; x++) begin
      block = prompt[x][CHIP_W-1:OFFSET_W];
      if (prompt[x][OFFSET_W-1:0] == '0) begin
        neighbour = (block == '0) ? last_block(code_e'(x)) : block - 1'b1;
      end else begin
        neighbour = (block == last_block(code_e'(x))) ? '0 : block + 1'b1;
      end
      set_mask[x] = {NUM_HALVES{active_q[x]}};
      set_tag[x][block[0]] = block[BLOCK_W-1:1];
      set_tag[x][neighbour[0]] = neighbour[BLOCK_W-1:1];
    end
  end

  // The acknowledge is held back if the request went away or changed meanwhile
  assign start.code_ack = code_ack_q && !request_gone;

  // Length checks per channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1i_ok_q   <= '0;
      pilot_ok_q <= '0;
      data_ok_q  <= '0;
      sec_ok_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        b1i_ok_q[c]   <= code_len[cfg.chan[c].code_b1i] == LEN_B1I;
        pilot_ok_q[c] <= code_len[cfg.chan[c].code_pilot] == LEN_B1C;
        data_ok_q[c]  <= code_len[cfg.chan[c].code_data] == LEN_B1C;
        sec_ok_q[c]   <= sec_used[cfg.chan[c].code_sec];
      end
    end
  end

  assign start.b1i_ok   = b1i_ok_q;
  assign start.pilot_ok = pilot_ok_q;
  assign start.data_ok  = data_ok_q;
  assign start.sec_ok   = sec_ok_q;

endmodule
