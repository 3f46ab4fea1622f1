// Tracking state machines of the 24 channels. A record at the update stage
// moves its channel's dwell and loss counts and may change its state, while
// run changes reported by the NCO and host commands act on any channel in the
// same cycle. They are applied in that order, so a command wins over a run
// change and both win over a record. A loss stops the channel and leaves a
// request pending, since there is no acquisition engine to take it yet.
module lnt_chan_seq_ctrl
  import lnt_pkg::*;
  import lnt_chan_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input seq_dwell_t                    dwell,
    input mode_e      [NUM_CHANNELS-1:0] cfg_mode,

    // NCO run status and stops
    input  logic [NUM_CHANNELS-1:0][      1:0] run,
    input  logic [NUM_CHANNELS-1:0]            start_late,
    input  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen,
    output logic [NUM_CHANNELS-1:0]            stop,

    // Host commands
    input logic                  cmd_valid,
    input logic     [CHAN_W-1:0] cmd_channel,
    input seq_cmd_e              cmd,

    // Update stage of the record pipeline
    input  logic     upd_valid,
    input  seq_rec_t upd_rec,
    output logic     upd_current,
    output logic     upd_acts,
    output logic     upd_locked,
    output logic     upd_commit,
    output logic     upd_confirmed,
    input  logic     upd_step_b1c,
    input  logic     upd_pilot_confirm,
    input  logic     upd_pilot_clear,
    input  logic     upd_bit_sync,

    output logic          decision_valid,
    output seq_decision_t decision,

    output seq_status_t [NUM_CHANNELS-1:0]            status,
    output mode_e       [NUM_CHANNELS-1:0]            mode,
    output logic        [NUM_CHANNELS-1:0][CN0_W-1:0] cn0,
    output seq_events_t [NUM_CHANNELS-1:0]            event_set
);

  typedef struct packed {
    chan_state_e state;
    mode_e mode;
    logic manual;
    logic req_pending;
    // PLL lock declared in this visit of the tracking states
    logic declared;
    logic [DEADLINE_W-1:0] dwell;
    logic [DWELL_W-1:0] held;
    logic [DWELL_W-1:0] code_miss;
    logic [DWELL_W-1:0] pll_miss;
    logic pll_locked;
    logic code_locked;
    logic sc_locked;
    logic nh_valid;
    logic sec_valid;
    logic confirmed;
    logic [CN0_W-1:0] cn0;
  } chan_t;

  chan_t [NUM_CHANNELS-1:0] chan_q;
  chan_t [NUM_CHANNELS-1:0] chan_next;
  logic [NUM_CHANNELS-1:0][1:0] run_q;
  logic [NUM_CHANNELS-1:0] stop_q;
  logic [NUM_CHANNELS-1:0] stop_next;

  // Update stage
  logic [CHAN_W-1:0] upd_channel;
  chan_t upd_chan;
  logic [GEN_W-1:0] upd_gen;
  chan_t rec_chan;
  logic [DEADLINE_W-1:0] dwell_sum;
  logic [DWELL_W-1:0] held_sum;
  logic [DWELL_W-1:0] code_miss_sum;
  logic [DWELL_W-1:0] pll_miss_sum;
  logic declare_now;
  logic pullin_done;
  logic lock_timeout;
  logic code_loss;
  logic carrier_loss;
  logic rec_leave;
  logic rec_lock;

  function automatic logic [DEADLINE_W-1:0] add_dwell(logic [DEADLINE_W-1:0] count,
                                                      logic [EPOCHS_W-1:0] epochs);
    logic [DEADLINE_W:0] sum;
    sum = {1'b0, count} + (DEADLINE_W + 1)'(epochs);
    return sum[DEADLINE_W] ? '1 : sum[DEADLINE_W-1:0];
  endfunction

  function automatic logic [DWELL_W-1:0] add_count(logic [DWELL_W-1:0] count,
                                                   logic [EPOCHS_W-1:0] epochs);
    logic [DWELL_W:0] sum;
    sum = {1'b0, count} + (DWELL_W + 1)'(epochs);
    return sum[DWELL_W] ? '1 : sum[DWELL_W-1:0];
  endfunction

  function automatic chan_t restart_counts(chan_t entry);
    chan_t result;
    result = entry;
    result.dwell = '0;
    result.held = '0;
    result.code_miss = '0;
    result.pll_miss = '0;
    return result;
  endfunction

  // Nothing of the run is kept when a channel leaves tracking
  function automatic chan_t leave_tracking(chan_t entry, chan_state_e next_state);
    chan_t result;
    result = restart_counts(entry);
    result.state = next_state;
    result.declared = 1'b0;
    result.pll_locked = 1'b0;
    result.code_locked = 1'b0;
    result.sc_locked = 1'b0;
    result.nh_valid = 1'b0;
    result.sec_valid = 1'b0;
    result.confirmed = 1'b0;
    result.cn0 = '0;
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // Record at the update stage

  assign upd_channel = upd_rec.channel;

  // Channel select, by compare so that no read passes the end of an array
  always_comb begin
    upd_chan = '0;
    upd_gen  = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (upd_channel == CHAN_W'(c)) begin
        upd_chan = chan_q[c];
        upd_gen  = gen[c];
      end
    end
  end

  assign upd_current = upd_valid && (upd_rec.gen == upd_gen);
  assign upd_acts = upd_current && !upd_chan.manual && state_tracking(upd_chan.state);
  assign upd_locked = state_locked(upd_chan.state);
  assign upd_confirmed = upd_chan.confirmed;

  // Dwell and loss counts in epochs
  assign dwell_sum = add_dwell(upd_chan.dwell, upd_rec.epochs);
  assign held_sum = upd_rec.pll_ok ? add_count(upd_chan.held, upd_rec.epochs) : '0;
  assign code_miss_sum = upd_rec.code_ok ? '0 : add_count(upd_chan.code_miss, upd_rec.epochs);
  assign pll_miss_sum = upd_rec.pll_ok ? '0 : add_count(upd_chan.pll_miss, upd_rec.epochs);

  assign declare_now = upd_locked && !upd_chan.declared && (held_sum >= dwell.dwell_pll);
  assign pullin_done = (upd_chan.state == STATE_PULL_IN) &&
      (dwell_sum >= DEADLINE_W'(dwell.dwell_pullin));
  assign lock_timeout = (upd_chan.state == STATE_PLL_LOCK) && !upd_chan.declared && !declare_now &&
      (dwell_sum >= dwell.pll_deadline);

  assign code_loss = (pullin_done && !upd_rec.code_ok) ||
      (upd_locked && (code_miss_sum >= dwell.loss_count));
  assign carrier_loss = lock_timeout ||
      (upd_locked && upd_chan.declared && (pll_miss_sum >= dwell.loss_count));

  assign rec_leave = upd_acts && (code_loss || carrier_loss);
  assign rec_lock = upd_acts && pullin_done && upd_rec.code_ok;
  assign upd_commit = upd_acts && !rec_leave;

  // Joint mode would move on to SC_ENABLE at the declaration. That state is
  // not built, so every mode stays in PLL_LOCK.
  always_comb begin
    rec_chan = upd_chan;
    if (upd_current) begin
      rec_chan.pll_locked = upd_rec.pll_ok;
      rec_chan.code_locked = upd_rec.code_ok;
      rec_chan.sc_locked = upd_rec.sc_ok;
      rec_chan.nh_valid = upd_rec.nh_valid;
      rec_chan.sec_valid = upd_rec.sec_valid;
      rec_chan.cn0 = upd_rec.cn0;
      if (upd_pilot_clear) begin
        rec_chan.confirmed = 1'b0;
      end else if (upd_pilot_confirm) begin
        rec_chan.confirmed = 1'b1;
      end
    end
    if (rec_leave) begin
      rec_chan = leave_tracking(rec_chan, STATE_REACQ);
      rec_chan.req_pending = 1'b1;
    end else if (rec_lock) begin
      rec_chan = restart_counts(rec_chan);
      rec_chan.state = STATE_PLL_LOCK;
    end else if (upd_acts) begin
      rec_chan.dwell = dwell_sum;
      rec_chan.held = held_sum;
      rec_chan.code_miss = code_miss_sum;
      rec_chan.pll_miss = pll_miss_sum;
      rec_chan.declared = upd_chan.declared || declare_now;
    end
  end

  assign decision_valid = upd_valid;
  assign decision = seq_decision_t'{
          state: upd_chan.state,
          commit: upd_commit,
          sc_closed: (upd_rec.mode == MODE_JOINT) && state_sc_closed(upd_chan.state),
          sc_coherent: upd_chan.state == STATE_COHERENT,
          step_b1c: upd_step_b1c
      };

  //--------------------------------------------------------------------------
  // Record, run changes, then commands

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      logic record;
      logic started;
      logic halted;
      logic command;

      record = upd_valid && (upd_channel == CHAN_W'(c));
      started = (run[c] == CHAN_STARTING) && (run_q[c] != CHAN_STARTING);
      halted = (run[c] == CHAN_STOPPED) && (run_q[c] != CHAN_STOPPED);
      command = cmd_valid && (cmd_channel == CHAN_W'(c));

      chan_next[c] = record ? rec_chan : chan_q[c];
      stop_next[c] = record && rec_leave;

      event_set[c] = '0;
      event_set[c].code_loss = record && rec_leave && code_loss;
      event_set[c].carrier_loss = record && rec_leave && carrier_loss;
      event_set[c].bit_sync = record && upd_bit_sync;
      event_set[c].pilot = record && upd_pilot_confirm;
      event_set[c].start_late = halted && (run_q[c] == CHAN_STARTING) && start_late[c];

      // A start takes the mode in any case, and the state only in automatic operation
      if (started) begin
        chan_next[c] = leave_tracking(chan_next[c], chan_next[c].state);
        chan_next[c].mode = cfg_mode[c];
        if (!chan_next[c].manual) begin
          chan_next[c].state = STATE_HANDOFF;
          chan_next[c].req_pending = 1'b0;
        end
      end

      // The sequencer's own stops find the channel in REACQ or IDLE already
      if (halted) begin
        if ((chan_next[c].state == STATE_HANDOFF) || state_tracking(chan_next[c].state)) begin
          chan_next[c] = leave_tracking(chan_next[c], STATE_IDLE);
        end else begin
          chan_next[c] = leave_tracking(chan_next[c], chan_next[c].state);
        end
      end

      if (!chan_next[c].manual && (chan_next[c].state == STATE_HANDOFF) &&
          (run[c] == CHAN_RUNNING)) begin
        chan_next[c] = restart_counts(chan_next[c]);
        chan_next[c].state = STATE_PULL_IN;
      end

      if (command) begin
        case (cmd)
          CMD_ACQUIRE: begin
            chan_next[c] = leave_tracking(chan_next[c], STATE_REACQ);
            chan_next[c].mode = cfg_mode[c];
            chan_next[c].req_pending = 1'b1;
            stop_next[c] = run[c] != CHAN_STOPPED;
          end
          CMD_STOP: begin
            chan_next[c] = leave_tracking(chan_next[c], STATE_IDLE);
            chan_next[c].req_pending = 1'b0;
            stop_next[c] = run[c] != CHAN_STOPPED;
          end
          CMD_MANUAL: begin
            chan_next[c].manual = 1'b1;
          end
          CMD_AUTO: begin
            chan_next[c] = restart_counts(chan_next[c]);
            chan_next[c].manual = 1'b0;
          end
          default: begin
          end
        endcase
      end

      event_set[c].state = chan_next[c].state != chan_q[c].state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        chan_q[c] <= '{state: STATE_IDLE, mode: MODE_OFF, default: '0};
      end
      run_q  <= '0;
      stop_q <= '0;
    end else begin
      chan_q <= chan_next;
      run_q  <= run;
      stop_q <= stop_next;
    end
  end

  assign stop = stop_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      status[c] = seq_status_t'{
          state: chan_q[c].state,
          pll_locked: chan_q[c].pll_locked,
          code_locked: chan_q[c].code_locked,
          sc_locked: chan_q[c].sc_locked,
          nh_valid: chan_q[c].nh_valid,
          sec_valid: chan_q[c].sec_valid,
          pilot_confirmed: chan_q[c].confirmed,
          req_pending: chan_q[c].req_pending,
          manual: chan_q[c].manual
      };
      mode[c] = chan_q[c].mode;
      cn0[c] = chan_q[c].cn0;
    end
  end

endmodule
