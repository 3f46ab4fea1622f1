// Channel start checks and the context write of a start. A host GO brings a
// copy of the channel's staging registers and a sequencer handoff its own
// context, and both take the same path: the GO refusals, then the start
// context written into the stopped slot's entry through a free cycle of the
// lane's write port. One start is handled at a time, and a host GO that
// arrives with a handoff goes first.
module lnt_nco_go
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and channel state
    input logic                         track_en,
    input chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg,
    input logic      [NUM_CHANNELS-1:0] b1i_ok,
    input logic      [NUM_CHANNELS-1:0] pilot_ok,
    input logic      [NUM_CHANNELS-1:0] data_ok,
    input run_e      [NUM_CHANNELS-1:0] run_state,

    // Host GO, held until done
    input  logic                  host_valid,
    input  logic     [CHAN_W-1:0] host_channel,
    input  staging_t              host_staging,
    output logic                  host_done,
    output logic                  host_refused,

    // Sequencer handoff, held until ready
    input  logic     handoff_valid,
    output logic     handoff_ready,
    input  handoff_t handoff_start,
    output logic     handoff_refused,

    // Accepted start
    output logic                go_valid,
    output logic  [ CHAN_W-1:0] go_channel,
    output mode_e               go_mode,
    output logic  [ TICK_W-1:0] go_tick,
    output logic  [INDEX_W-1:0] go_index,
    output logic  [ FREQ_W-1:0] go_b1c_freq,
    output logic  [ FREQ_W-1:0] go_b1i_freq,

    // Write port of the lanes' context arrays
    output logic     [NUM_ENGINES-1:0] ctx_wr_en,
    output logic     [     SLOT_W-1:0] ctx_wr_slot,
    output context_t                   ctx_wr_data,
    input  logic     [NUM_ENGINES-1:0] ctx_wr_grant
);

  // floor(E / 20) as (E * 52429) >> 20, exact for every 15-bit E
  localparam int unsigned EPOCH_RECIP = 52429;
  localparam int unsigned EPOCH_RECIP_SHIFT = 20;
  localparam int unsigned EPOCH_PRODUCT_W = EPOCH_W + 16;
  localparam int unsigned EPOCH_QUOTIENT_W = EPOCH_PRODUCT_W - EPOCH_RECIP_SHIFT;
  localparam int unsigned TICK_QUOTIENT_W = 4;

  typedef enum logic [1:0] {
    GO_IDLE  = 2'd0,
    GO_PREP  = 2'd1,
    GO_CHECK = 2'd2,
    GO_WRITE = 2'd3
  } go_e;

  go_e state_q;
  logic handoff_q;
  logic [CHAN_W-1:0] channel_q;
  staging_t staged_q;
  mode_e mode_q;
  logic [SPACING_W-1:0] spacing_b1i_q;
  logic [SPACING_W-1:0] spacing_b1c_q;
  logic [EPOCH_QUOTIENT_W-1:0] epoch_quotient_q;
  logic [TICK_QUOTIENT_W-1:0] tick_quotient_q;
  context_t start_context_q;

  staging_t handoff_staging;
  logic [ENGINE_W-1:0] lane;
  run_e run_sel;
  logic b1i_ok_sel;
  logic pilot_ok_sel;
  logic data_ok_sel;
  mode_e mode_sel;
  logic [SPACING_W-1:0] spacing_b1i_sel;
  logic [SPACING_W-1:0] spacing_b1c_sel;
  logic wr_grant_sel;
  logic channel_starting;

  logic [EPOCH_QUOTIENT_W-1:0] epoch_quotient;
  logic [TICK_QUOTIENT_W-1:0] tick_quotient;
  logic [EPOCH_MOD_W-1:0] epoch_mod;
  logic [EPOCH_MOD_W-1:0] epoch_mod_10;
  logic [EPOCH_TICK_W-1:0] epoch_tick;
  logic refused;
  logic written;
  context_t start_context;

  // A handoff starts from both carrier phases at 0
  always_comb begin
    handoff_staging = '0;
    handoff_staging.b1c_freq = handoff_start.b1c_freq;
    handoff_staging.b1i_freq = handoff_start.b1i_freq;
    handoff_staging.code_frac = handoff_start.frac;
    handoff_staging.code_tick = handoff_start.tick;
    handoff_staging.code_freq = handoff_start.code_freq;
    handoff_staging.epoch = handoff_start.epoch;
    handoff_staging.start_index = handoff_start.start;
  end

  // Channel selects
  assign lane = channel_q[CHAN_W-1:SLOT_W];

  always_comb begin
    run_sel = RUN_STOPPED;
    b1i_ok_sel = 1'b0;
    pilot_ok_sel = 1'b0;
    data_ok_sel = 1'b0;
    mode_sel = MODE_OFF;
    spacing_b1i_sel = '0;
    spacing_b1c_sel = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel_q == CHAN_W'(c)) begin
        run_sel = run_state[c];
        b1i_ok_sel = b1i_ok[c];
        pilot_ok_sel = pilot_ok[c];
        data_ok_sel = data_ok[c];
        mode_sel = chan_cfg[c].mode;
        spacing_b1i_sel = chan_cfg[c].spacing_b1i;
        spacing_b1c_sel = chan_cfg[c].spacing_b1c;
      end
    end
  end

  always_comb begin
    wr_grant_sel = 1'b0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (lane == ENGINE_W'(e)) begin
        wr_grant_sel = ctx_wr_grant[e];
      end
    end
  end

  // Quotients first, remainders with the checks a cycle later
  assign epoch_quotient = EPOCH_QUOTIENT_W'((EPOCH_PRODUCT_W'(staged_q.epoch) *
                                             EPOCH_PRODUCT_W'(EPOCH_RECIP)) >> EPOCH_RECIP_SHIFT);

  always_comb begin
    tick_quotient = '0;
    for (int unsigned k = 1; k < PRIMARY_EPOCHS; k++) begin
      if (staged_q.code_tick >= TICK_W'(k * TICKS_B1I)) begin
        tick_quotient = TICK_QUOTIENT_W'(k);
      end
    end
  end

  assign epoch_mod = EPOCH_MOD_W'(staged_q.epoch - EPOCH_W'(epoch_quotient_q) * EPOCH_W'(EPOCH_MOD));
  assign epoch_mod_10 = (epoch_mod >= EPOCH_MOD_W'(PRIMARY_EPOCHS)) ?
      epoch_mod - EPOCH_MOD_W'(PRIMARY_EPOCHS) : epoch_mod;
  assign epoch_tick = EPOCH_TICK_W'(staged_q.code_tick -
                                    TICK_W'(tick_quotient_q) * TICK_W'(TICKS_B1I));

  // Refusals of a GO
  assign channel_starting = run_sel inside {RUN_QUEUED, RUN_REQUEST, RUN_ARMED};

  always_comb begin
    refused = !track_en || (mode_q == MODE_OFF) || (mode_q > MODE_JOINT) || channel_starting ||
        (staged_q.code_tick > code_ticks_last(mode_q)) || (staged_q.epoch > EPOCH_LAST);
    if (mode_has_b1c(mode_q) && (epoch_mod_10 != EPOCH_MOD_W'(tick_quotient_q))) begin
      refused = 1'b1;
    end
    if (mode_has_b1i_data(mode_q) && !b1i_ok_sel) begin
      refused = 1'b1;
    end
    if (mode_has_b1c(mode_q) && !pilot_ok_sel) begin
      refused = 1'b1;
    end
    if ((mode_q == MODE_B1C_DATA_PILOT) && !data_ok_sel) begin
      refused = 1'b1;
    end
  end

  // Context of the start sample
  always_comb begin
    start_context = '0;
    start_context.mode = mode_q;
    start_context.spacing_b1i = spacing_b1i_q;
    start_context.spacing_b1c = spacing_b1c_q;
    start_context.b1c.phase = staged_q.b1c_phase;
    start_context.b1c.freq = staged_q.b1c_freq;
    start_context.b1i.phase = staged_q.b1i_phase;
    start_context.b1i.freq = staged_q.b1i_freq;
    start_context.tick = staged_q.code_tick;
    start_context.epoch_tick = epoch_tick;
    start_context.frac = staged_q.code_frac;
    start_context.code_freq = staged_q.code_freq;
    start_context.code_rate = staged_q.code_freq;
    start_context.epoch = staged_q.epoch;
    start_context.epoch_mod = epoch_mod;
    start_context.dither = DITHER_SEED ^ (DITHER_W'(channel_q) << 8);
    start_context.prbs = PRBS_SEED ^ PRBS_W'(channel_q);
    start_context.epochs_cur = EPOCHS_W'(1);
    start_context.end_next = 1'b1;
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= GO_IDLE;
      handoff_q <= 1'b0;
    end else begin
      case (state_q)
        GO_IDLE: begin
          if (host_valid) begin
            state_q   <= GO_PREP;
            handoff_q <= 1'b0;
          end else if (handoff_valid) begin
            state_q   <= GO_PREP;
            handoff_q <= 1'b1;
          end
        end
        GO_PREP: begin
          state_q <= GO_CHECK;
        end
        GO_CHECK: begin
          state_q <= refused ? GO_IDLE : GO_WRITE;
        end
        GO_WRITE: begin
          if (wr_grant_sel) begin
            state_q <= GO_IDLE;
          end
        end
        default: begin
          state_q <= GO_IDLE;
        end
      endcase
    end
  end

  // Copies of the start
  always_ff @(posedge clk) begin
    if (state_q == GO_IDLE) begin
      channel_q <= host_valid ? host_channel : handoff_start.channel;
      staged_q  <= host_valid ? host_staging : handoff_staging;
    end
    if (state_q == GO_PREP) begin
      mode_q <= mode_sel;
      spacing_b1i_q <= spacing_b1i_sel;
      spacing_b1c_q <= spacing_b1c_sel;
      epoch_quotient_q <= epoch_quotient;
      tick_quotient_q <= tick_quotient;
    end
    if (state_q == GO_CHECK) begin
      start_context_q <= start_context;
    end
  end

  assign written = (state_q == GO_WRITE) && wr_grant_sel;

  assign host_done = !handoff_q && (((state_q == GO_CHECK) && refused) || written);
  assign host_refused = (state_q == GO_CHECK) && refused;
  assign handoff_ready = handoff_q && (((state_q == GO_CHECK) && refused) || written);
  assign handoff_refused = handoff_q && (state_q == GO_CHECK) && refused;

  assign go_valid = written;
  assign go_channel = channel_q;
  assign go_mode = start_context_q.mode;
  assign go_tick = start_context_q.tick;
  assign go_index = staged_q.start_index;
  assign go_b1c_freq = start_context_q.b1c.freq;
  assign go_b1i_freq = start_context_q.b1i.freq;

  always_comb begin
    ctx_wr_en = '0;
    if (state_q == GO_WRITE) begin
      ctx_wr_en[lane] = 1'b1;
    end
  end

  assign ctx_wr_slot = channel_q[SLOT_W-1:0];
  assign ctx_wr_data = start_context_q;

endmodule
