// Request queue of four entries, kept in order with the head in entry 0. A
// host push or one pending channel enters per cycle, the host first, and the
// channels take turns round robin. A cancel removes every queued request of
// its channel in the same cycle.
module lnt_acq_queue
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host pushes
    input logic     host_push,
    input request_t host_request,

    // Sequencer requests
    input  logic  [NUM_CHANNELS-1:0]                   pending,
    input  logic  [NUM_CHANNELS-1:0]                   from_loss,
    input  logic  [NUM_CHANNELS-1:0][      FREQ_W-1:0] d_last,
    input  logic  [NUM_CHANNELS-1:0]                   cancel,
    input  mode_e [NUM_CHANNELS-1:0]                   chan_mode,
    input  logic  [NUM_CHANNELS-1:0][CODE_ENTRY_W-1:0] chan_code_b1i,
    input  logic  [NUM_CHANNELS-1:0][CODE_ENTRY_W-1:0] chan_code_pilot,
    output logic  [NUM_CHANNELS-1:0]                   take,

    // Acquisition registers and loop constants for sequencer requests
    input logic [ FREQ_W-1:0] reg_dopp_start,
    input logic [ STEP_W-1:0] reg_step,
    input logic [  BIN_W-1:0] reg_bins,
    input logic [  COH_W-1:0] reg_coh,
    input logic [RATIO_W-1:0] reg_ratio,
    input logic [ FREQ_W-1:0] f_sc,

    // Head
    input  logic                   pop,
    output logic                   head_valid,
    output logic                   head_cancel,
    output request_t               head,
    output logic     [COUNT_W-1:0] count,
    output logic     [COUNT_W-1:0] host_count
);

  localparam int unsigned SLOT_INDEX_W = $clog2(QUEUE_DEPTH);

  logic [QUEUE_DEPTH-1:0] valid_q;
  request_t entry_q[QUEUE_DEPTH];
  logic [CHAN_W-1:0] turn_q;

  function automatic logic channel_cancelled(logic [NUM_CHANNELS-1:0] cancelled,
                                             logic [CHAN_W-1:0] channel);
    logic hit;
    hit = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      hit = hit || ((channel == CHAN_W'(c)) && cancelled[c]);
    end
    return hit;
  endfunction

  // Round robin from the channel after the last one taken
  logic [NUM_CHANNELS-1:0] candidates;
  logic [NUM_CHANNELS-1:0] upper;
  logic [CHAN_W-1:0] chosen;
  logic any_candidate;
  logic any_upper;
  logic room;
  logic seq_enter;
  request_t seq_request;

  assign candidates = pending & ~cancel;
  assign room = !valid_q[QUEUE_DEPTH-1];

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      upper[c] = candidates[c] && (CHAN_W'(c) >= turn_q);
    end
  end

  always_comb begin
    chosen = '0;
    any_upper = 1'b0;
    any_candidate = 1'b0;
    // Scanning down leaves the lowest channel at or above the turn, else the
    // lowest channel of all
    for (int unsigned i = 0; i < NUM_CHANNELS; i++) begin
      if (candidates[NUM_CHANNELS-1-i] && !any_upper) begin
        chosen = CHAN_W'(NUM_CHANNELS - 1 - i);
        any_candidate = 1'b1;
      end
      if (upper[NUM_CHANNELS-1-i]) begin
        chosen = CHAN_W'(NUM_CHANNELS - 1 - i);
        any_upper = 1'b1;
      end
    end
  end

  assign seq_enter = room && any_candidate && !host_push;

  always_comb begin
    take = '0;
    take[chosen] = seq_enter;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (seq_enter) begin
      turn_q <= (chosen == CHAN_W'(NUM_CHANNELS - 1)) ? '0 : chosen + 1'b1;
    end
  end

  // Request of the chosen channel. The selects compare against every channel,
  // so that no read of a 24-entry array can pass its end.
  mode_e chosen_mode;
  logic [CODE_ENTRY_W-1:0] chosen_b1i;
  logic [CODE_ENTRY_W-1:0] chosen_pilot;
  logic chosen_loss;
  logic [FREQ_W-1:0] chosen_d_last;

  always_comb begin
    chosen_mode = MODE_OFF;
    chosen_b1i = '0;
    chosen_pilot = '0;
    chosen_loss = 1'b0;
    chosen_d_last = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (chosen == CHAN_W'(c)) begin
        chosen_mode = chan_mode[c];
        chosen_b1i = chan_code_b1i[c];
        chosen_pilot = chan_code_pilot[c];
        chosen_loss = from_loss[c];
        chosen_d_last = d_last[c];
      end
    end
  end

  always_comb begin
    seq_request = '{
        host: 1'b0,
        channel: chosen,
        entry: chosen_pilot,
        boc: 1'b1,
        center: '0,
        dopp_start: chosen_loss ? chosen_d_last : reg_dopp_start,
        centered: chosen_loss,
        step: reg_step,
        bin_count: reg_bins,
        coh: reg_coh,
        ratio: reg_ratio,
        tag: '0
    };
    if (chosen_mode == MODE_B1I_LEGACY) begin
      seq_request.entry = chosen_b1i;
      seq_request.boc = 1'b0;
      seq_request.center = -f_sc;
    end
  end

  // Queue update
  logic [QUEUE_DEPTH-1:0] keep;
  logic [QUEUE_DEPTH-1:0] new_valid;
  request_t new_entry[QUEUE_DEPTH];
  logic enter;
  request_t enter_request;

  assign enter = (host_push && room) || seq_enter;
  assign enter_request = host_push ? host_request : seq_request;

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      keep[e] = valid_q[e] &&
          !(entry_q[e].host == 1'b0 && channel_cancelled(cancel, entry_q[e].channel));
    end
    keep[0] = keep[0] && !pop;
  end

  always_comb begin
    int unsigned position;
    position  = 0;
    new_valid = '0;
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      new_entry[e] = entry_q[e];
    end
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      if (keep[e]) begin
        new_entry[position[SLOT_INDEX_W-1:0]] = entry_q[e];
        new_valid[position[SLOT_INDEX_W-1:0]] = 1'b1;
        position = position + 1;
      end
    end
    if (enter) begin
      new_entry[position[SLOT_INDEX_W-1:0]] = enter_request;
      new_valid[position[SLOT_INDEX_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= new_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      entry_q[e] <= new_entry[e];
    end
  end

  // Head and counts
  assign head_valid = valid_q[0];
  assign head = entry_q[0];
  assign head_cancel = !entry_q[0].host && channel_cancelled(cancel, entry_q[0].channel);

  always_comb begin
    count = '0;
    host_count = '0;
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      count = count + COUNT_W'(valid_q[e]);
      host_count = host_count + COUNT_W'(valid_q[e] && entry_q[e].host);
    end
  end

endmodule
