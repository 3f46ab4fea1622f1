// Handoff starts of the channel sequencer. A confirmed detection is kept per
// channel in a small RAM until CTRL.TRACK_EN is 1 and the handoff unit is free.
// We then take the waiting channels in round-robin order, one at a time: compute
// the start context, clear both phase registers and offer the start to the NCO.
// A channel whose detection is withdrawn meanwhile is dropped before the offer.
// A channel in manual operation keeps its detection but is not picked, while
// a launch already begun for it runs on to its offer.
module lnt_chan_seq_launch
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           track_en,
    input mode_e [NUM_CHANNELS-1:0]       cfg_mode,
    input logic  [      FREQ_W-1:0]       f_sc,
    input logic  [      FREQ_W-1:0]       f_tick,

    // Detections accepted by the control, and the channels that wait
    input logic                    detect,
    input acq_res_t                res,
    input logic [NUM_CHANNELS-1:0] handing,
    input logic [NUM_CHANNELS-1:0] manual,

    // Outcome of an offered start
    output logic              hand_done,
    output logic [CHAN_W-1:0] hand_channel,
    output logic              hand_refused,

    // Phase register clears, taken in a cycle without a bit sync write
    output logic              clear_valid,
    input  logic              clear_ready,
    output logic [CHAN_W-1:0] clear_channel,
    output logic              clear_nh,

    // Start offered to the NCO
    output logic                 offer_valid,
    input  logic                 offer_ready,
    output handoff_t             offer_start,
    input  logic                 offer_refused,
    input  logic [INDEX_W-1:0]   index
);

  localparam int unsigned RESULT_W = $bits(acq_res_t);

  typedef enum logic [2:0] {
    LAUNCH_IDLE = 3'd0,
    LAUNCH_LOAD = 3'd1,
    LAUNCH_COMPUTE = 3'd2,
    LAUNCH_WAIT = 3'd3,
    LAUNCH_CLEAR_NH = 3'd4,
    LAUNCH_CLEAR_SEC = 3'd5,
    LAUNCH_OFFER = 3'd6
  } launch_e;

  launch_e state_q;
  logic [CHAN_W-1:0] channel_q;
  logic [CHAN_W-1:0] last_q;
  logic aborted_q;
  acq_res_t result_q;
  mode_e mode_q;
  handoff_t start_q;

  logic [NUM_CHANNELS-1:0] above_last;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] candidates;
  logic any_waiting;
  logic [CHAN_W-1:0] pick;
  logic picking;
  logic still_waiting;
  mode_e channel_mode;
  logic [RESULT_W-1:0] read_data;
  logic write_valid_q;
  acq_res_t write_res_q;
  logic forward;
  logic forward_q;

  logic compute_valid;
  logic compute_ready;
  logic done_valid;
  logic done_ready;
  handoff_t computed;

  // Round-robin pick, starting after the channel taken last
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      above_last[c] = CHAN_W'(c) > last_q;
    end
  end

  // Manual operation only holds back the pick. The still_waiting check below
  // reads handing alone, so MANUAL never aborts a launch that has begun.
  assign eligible = handing & ~manual;
  assign candidates = ((eligible & above_last) != '0) ? (eligible & above_last) : eligible;
  assign any_waiting = eligible != '0;

  always_comb begin
    pick = '0;
    for (int unsigned c = NUM_CHANNELS; c > 0; c--) begin
      if (candidates[c-1]) begin
        pick = CHAN_W'(c - 1);
      end
    end
  end

  // Channel select, by compare so that no read passes the end of an array
  always_comb begin
    still_waiting = 1'b0;
    channel_mode  = MODE_OFF;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel_q == CHAN_W'(c)) begin
        still_waiting = handing[c];
        channel_mode  = cfg_mode[c];
      end
    end
  end

  assign picking = (state_q == LAUNCH_IDLE) && track_en && any_waiting;

  // The RAM is written a cycle after the control accepts a detection, so that
  // the engine's take and result logic does not reach its write port. A pick
  // of that channel in the write cycle would read the older word, so it takes
  // the detection from the write register instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_res_q   <= '0;
    end else begin
      write_valid_q <= detect;
      write_res_q   <= res;
    end
  end

  assign forward = write_valid_q && (write_res_q.channel == pick);

  // Detections, one word per channel
  lnt_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(RESULT_W)
  ) u_results (
      .wr_clk   (clk),
      .wr_enable(write_valid_q),
      .wr_addr  (write_res_q.channel),
      .wr_data  (write_res_q),
      .rd_clk   (clk),
      .rd_enable(picking),
      .rd_addr  (pick),
      .rd_data  (read_data)
  );

  // Start context
  lnt_chan_seq_handoff u_handoff (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(compute_valid),
      .start_ready(compute_ready),
      .result     (result_q),
      .mode       (mode_q),
      .f_sc       (f_sc),
      .f_tick     (f_tick),
      .index      (index),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .start      (computed)
  );

  assign compute_valid = state_q == LAUNCH_COMPUTE;
  assign done_ready = state_q == LAUNCH_WAIT;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LAUNCH_IDLE;
      channel_q <= '0;
      last_q <= CHAN_W'(NUM_CHANNELS - 1);
      aborted_q <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      if ((state_q != LAUNCH_IDLE) && !still_waiting) begin
        aborted_q <= 1'b1;
      end
      case (state_q)
        LAUNCH_IDLE: begin
          aborted_q <= 1'b0;
          if (picking) begin
            channel_q <= pick;
            last_q <= pick;
            forward_q <= forward;
            state_q <= LAUNCH_LOAD;
          end
        end
        LAUNCH_LOAD: begin
          state_q <= LAUNCH_COMPUTE;
        end
        LAUNCH_COMPUTE: begin
          if (compute_ready) begin
            state_q <= LAUNCH_WAIT;
          end
        end
        LAUNCH_WAIT: begin
          if (done_valid) begin
            state_q <= (aborted_q || !still_waiting) ? LAUNCH_IDLE : LAUNCH_CLEAR_NH;
          end
        end
        LAUNCH_CLEAR_NH: begin
          if (aborted_q || !still_waiting) begin
            state_q <= LAUNCH_IDLE;
          end else if (clear_ready) begin
            state_q <= LAUNCH_CLEAR_SEC;
          end
        end
        // A start offered while tracking is disabled would be refused, so we
        // go back and compute it again from a fresh sample index
        LAUNCH_CLEAR_SEC: begin
          if (aborted_q || !still_waiting || !track_en) begin
            state_q <= LAUNCH_IDLE;
          end else if (clear_ready) begin
            state_q <= LAUNCH_OFFER;
          end
        end
        LAUNCH_OFFER: begin
          if (offer_ready) begin
            state_q <= LAUNCH_IDLE;
          end
        end
        default: begin
          state_q <= LAUNCH_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= '0;
      mode_q <= MODE_OFF;
      start_q <= '0;
    end else begin
      if (picking && forward) begin
        result_q <= write_res_q;
      end
      if (state_q == LAUNCH_LOAD) begin
        if (!forward_q) begin
          result_q <= acq_res_t'(read_data);
        end
        mode_q <= channel_mode;
      end
      if ((state_q == LAUNCH_WAIT) && done_valid) begin
        start_q <= computed;
      end
    end
  end

  assign clear_valid = ((state_q == LAUNCH_CLEAR_NH) || (state_q == LAUNCH_CLEAR_SEC)) &&
      !aborted_q && still_waiting && ((state_q == LAUNCH_CLEAR_NH) || track_en);
  assign clear_channel = channel_q;
  assign clear_nh = state_q == LAUNCH_CLEAR_NH;

  assign offer_valid = state_q == LAUNCH_OFFER;
  assign offer_start = start_q;

  assign hand_done = (state_q == LAUNCH_OFFER) && offer_ready;
  assign hand_channel = channel_q;
  assign hand_refused = offer_refused;

endmodule
