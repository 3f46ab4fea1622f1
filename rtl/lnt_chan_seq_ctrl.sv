// Tracking state machines of the 24 channels. A record at the update stage
// moves its channel's dwell, lock and loss counts and may change its state.
// In the same cycle a host STOP arrives from the NCO, the acquisition engine
// takes requests and reports results, the handoff unit reports a start, the
// NCO reports run changes and the host gives commands. They act in that order
// on the record's outcome, so a command wins over everything else.
module lnt_chan_seq_ctrl
  import lnt_pkg::*;
  import lnt_chan_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The ambiguity window's length is read by the pipeline
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_dwell_t                    dwell,
    /* verilator lint_on UNUSEDSIGNAL */
    input mode_e      [NUM_CHANNELS-1:0] cfg_mode,
    input logic                          track_en,

    // NCO run status and stops
    input  logic [NUM_CHANNELS-1:0][      1:0] run,
    input  logic [NUM_CHANNELS-1:0]            start_late,
    input  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen,
    input  logic [NUM_CHANNELS-1:0]            host_stop,
    output logic [NUM_CHANNELS-1:0]            stop,

    // Host commands
    input logic                  cmd_valid,
    input logic     [CHAN_W-1:0] cmd_channel,
    input seq_cmd_e              cmd,

    // Update stage of the record pipeline
    input  logic                    upd_valid,
    // The channel comes decoded on upd_select
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_rec_t                upd_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_CHANNELS-1:0] upd_select,
    output logic                    upd_current,
    output logic                    upd_acts,
    output logic                    upd_locked,
    output logic                    upd_commit,
    output logic                    upd_confirmed,
    output logic                    upd_ambiguity,
    input  logic                    upd_ambig_pass,
    input  logic                    upd_step_b1c,
    input  logic                    upd_pilot_confirm,
    input  logic                    upd_pilot_clear,
    input  logic                    upd_bit_sync,

    // Acquisition requests and results
    output logic     [NUM_CHANNELS-1:0]             search_pending,
    output logic     [NUM_CHANNELS-1:0]             search_from_loss,
    output logic     [NUM_CHANNELS-1:0][FREQ_W-1:0] search_d_last,
    output logic     [NUM_CHANNELS-1:0]             search_cancel,
    input  logic     [NUM_CHANNELS-1:0]             search_take,
    input  logic                                    res_valid,
    // The handoff unit keeps the rest of a result
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_res_t                                res,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    detect,

    // Handoffs: a detection waits per channel until the handoff unit reports
    output logic [NUM_CHANNELS-1:0] handing,
    input  logic                    hand_done,
    input  logic [      CHAN_W-1:0] hand_channel,
    input  logic                    hand_refused,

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
    // request waiting for the queue, search running, detection waiting for its handoff
    logic req_pending;
    logic searching;
    logic handing;
    logic from_loss;
    logic [FREQ_W-1:0] d_last;
    // a handoff start that a command withdrew too late is stopped when it shows
    logic stop_on_start;
    logic [RETRY_W-1:0] acq_tries;
    logic [RETRY_W-1:0] sc_retries;
    // PLL lock declared in this visit of the tracking states
    logic declared;
    logic [DEADLINE_W-1:0] dwell;
    logic [DWELL_W-1:0] held;
    logic [DWELL_W-1:0] sc_held;
    logic [DWELL_W-1:0] code_miss;
    logic [DWELL_W-1:0] pll_miss;
    logic [DWELL_W-1:0] sc_miss;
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
  logic track_en_q;
  logic track_off;
  logic [NUM_CHANNELS-1:0] stop_q;
  logic [NUM_CHANNELS-1:0] stop_next;
  logic [NUM_CHANNELS-1:0] cancel_q;
  logic [NUM_CHANNELS-1:0] cancel_next;
  logic [NUM_CHANNELS-1:0] detect_vector;
  logic [NUM_CHANNELS-1:0] kept_tries_spent;
  logic upd_tries_spent;
  logic first_try_spent;

  // Update stage
  localparam int unsigned CHAN_BITS = $bits(chan_t);

  logic [CHAN_BITS-1:0] upd_bits;
  chan_t upd_chan;
  logic [GEN_W-1:0] upd_gen;
  chan_t rec_chan;
  logic [DEADLINE_W-1:0] dwell_sum;
  logic [DWELL_W-1:0] held_sum;
  logic [DWELL_W-1:0] sc_held_sum;
  logic [DWELL_W-1:0] code_miss_sum;
  logic [DWELL_W-1:0] pll_miss_sum;
  logic [DWELL_W-1:0] sc_miss_sum;
  logic [DEADLINE_W:0] pullin_need;
  logic [DEADLINE_W:0] pll_deadline_need;
  logic [DEADLINE_W:0] sc_deadline_need;
  logic [DEADLINE_W:0] fallback_need;
  logic [DWELL_W:0] pll_need;
  logic [DWELL_W:0] sc_need;
  logic [DWELL_W:0] loss_need;
  logic dwell_pll_zero;
  logic dwell_sc_zero;
  logic loss_count_zero;
  logic pll_held_done;
  logic sc_held_done;
  logic code_miss_done;
  logic pll_miss_done;
  logic sc_miss_done;
  logic in_pull_in;
  logic in_pll_lock;
  logic in_sc_enable;
  logic in_ambiguity;
  logic in_coherent;
  logic in_fallback;
  logic declare_now;
  logic pullin_done;
  logic lock_timeout;
  logic code_loss;
  logic carrier_loss;
  logic sc_pass;
  logic sc_timeout;
  logic sc_loss;
  logic sc_retry;
  logic rec_leave;
  logic rec_lock;
  logic rec_fallback;
  logic rec_forward;
  chan_state_e forward_state;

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

  // A saturating sum reaches a threshold of its own width exactly when the
  // plain sum does, so the test count + epochs >= threshold is made as
  // count >= threshold - epochs. The difference comes from registers and is
  // formed while the record is read, which keeps the add off the decision.
  function automatic logic [DEADLINE_W:0] deadline_need(logic [DEADLINE_W-1:0] threshold,
                                                        logic [EPOCHS_W-1:0] epochs);
    return {1'b0, threshold} - (DEADLINE_W + 1)'(epochs);
  endfunction

  function automatic logic [DWELL_W:0] count_need(logic [DWELL_W-1:0] threshold,
                                                  logic [EPOCHS_W-1:0] epochs);
    return {1'b0, threshold} - (DWELL_W + 1)'(epochs);
  endfunction

  // A negative need is met by every count
  function automatic logic deadline_reached(logic [DEADLINE_W-1:0] count,
                                            logic [DEADLINE_W:0] need);
    return need[DEADLINE_W] || (count >= need[DEADLINE_W-1:0]);
  endfunction

  function automatic logic count_reached(logic [DWELL_W-1:0] count, logic [DWELL_W:0] need);
    return need[DWELL_W] || (count >= need[DWELL_W-1:0]);
  endfunction

  function automatic chan_t restart_counts(chan_t entry);
    chan_t result;
    result = entry;
    result.dwell = '0;
    result.held = '0;
    result.sc_held = '0;
    result.code_miss = '0;
    result.pll_miss = '0;
    result.sc_miss = '0;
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

  // A request withdrawn by a command or a start
  function automatic chan_t drop_request(chan_t entry);
    chan_t result;
    result = entry;
    result.req_pending = 1'b0;
    result.searching = 1'b0;
    result.handing = 1'b0;
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // Record at the update stage

  // Channel select, one-hot from the pipeline
  always_comb begin
    upd_bits = '0;
    upd_gen  = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      upd_bits = upd_bits | ({CHAN_BITS{upd_select[c]}} & CHAN_BITS'(chan_q[c]));
      upd_gen  = upd_gen | ({GEN_W{upd_select[c]}} & gen[c]);
    end
  end

  assign upd_chan = chan_t'(upd_bits);

  assign upd_current = upd_valid && (upd_rec.gen == upd_gen);
  assign upd_acts = upd_current && !upd_chan.manual && state_tracking(upd_chan.state);
  assign upd_locked = state_locked(upd_chan.state);
  assign upd_confirmed = upd_chan.confirmed;

  assign in_pull_in = upd_chan.state == STATE_PULL_IN;
  assign in_pll_lock = upd_chan.state == STATE_PLL_LOCK;
  assign in_sc_enable = upd_chan.state == STATE_SC_ENABLE;
  assign in_ambiguity = upd_chan.state == STATE_AMBIGUITY;
  assign in_coherent = upd_chan.state == STATE_COHERENT;
  assign in_fallback = upd_chan.state == STATE_FALLBACK;
  assign upd_ambiguity = upd_acts && in_ambiguity;

  // Dwell, lock and loss counts in epochs
  assign dwell_sum = add_dwell(upd_chan.dwell, upd_rec.epochs);
  assign held_sum = upd_rec.pll_ok ? add_count(upd_chan.held, upd_rec.epochs) : '0;
  assign sc_held_sum = upd_rec.sc_ok ? add_count(upd_chan.sc_held, upd_rec.epochs) : '0;
  assign code_miss_sum = upd_rec.code_ok ? '0 : add_count(upd_chan.code_miss, upd_rec.epochs);
  assign pll_miss_sum = upd_rec.pll_ok ? '0 : add_count(upd_chan.pll_miss, upd_rec.epochs);
  assign sc_miss_sum = upd_rec.sc_ok ? '0 : add_count(upd_chan.sc_miss, upd_rec.epochs);

  // Thresholds less the record's epochs
  assign pullin_need = deadline_need(DEADLINE_W'(dwell.dwell_pullin), upd_rec.epochs);
  assign pll_deadline_need = deadline_need(dwell.pll_deadline, upd_rec.epochs);
  assign sc_deadline_need = deadline_need(dwell.sc_deadline, upd_rec.epochs);
  assign fallback_need = deadline_need(DEADLINE_W'(dwell.fallback_dwell), upd_rec.epochs);
  assign pll_need = count_need(dwell.dwell_pll, upd_rec.epochs);
  assign sc_need = count_need(dwell.dwell_sc, upd_rec.epochs);
  assign loss_need = count_need(dwell.loss_count, upd_rec.epochs);
  assign dwell_pll_zero = dwell.dwell_pll == '0;
  assign dwell_sc_zero = dwell.dwell_sc == '0;
  assign loss_count_zero = dwell.loss_count == '0;

  // A count that the record clears meets only a zero threshold
  assign pll_held_done = upd_rec.pll_ok ? count_reached(upd_chan.held, pll_need) : dwell_pll_zero;
  assign sc_held_done = upd_rec.sc_ok ? count_reached(upd_chan.sc_held, sc_need) : dwell_sc_zero;
  assign code_miss_done = upd_rec.code_ok ? loss_count_zero : count_reached(
      upd_chan.code_miss, loss_need
  );
  assign pll_miss_done = upd_rec.pll_ok ? loss_count_zero : count_reached(
      upd_chan.pll_miss, loss_need
  );
  assign sc_miss_done = upd_rec.sc_ok ? loss_count_zero : count_reached(
      upd_chan.sc_miss, loss_need
  );

  // PULL_IN and PLL_LOCK
  assign declare_now = upd_locked && !upd_chan.declared && pll_held_done;
  assign pullin_done = in_pull_in && deadline_reached(upd_chan.dwell, pullin_need);
  assign lock_timeout = in_pll_lock && !upd_chan.declared && !declare_now && deadline_reached(
      upd_chan.dwell, pll_deadline_need
  );

  // Subcarrier states
  assign sc_pass = in_sc_enable && sc_held_done;
  assign sc_timeout = in_sc_enable && !sc_pass && deadline_reached(
      upd_chan.dwell, sc_deadline_need
  );
  assign sc_loss = (in_ambiguity || in_coherent) && sc_miss_done;
  assign sc_retry = in_fallback && deadline_reached(
      upd_chan.dwell, fallback_need
  ) && (upd_chan.sc_retries < dwell.retry_sc);

  // Losses from PLL_LOCK on
  assign code_loss = (pullin_done && !upd_rec.code_ok) || (upd_locked && code_miss_done);
  assign carrier_loss = lock_timeout || (upd_locked && upd_chan.declared && pll_miss_done);

  // A loss wins over a subcarrier fallback, which wins over a step forward
  always_comb begin
    forward_state = upd_chan.state;
    rec_forward   = 1'b0;
    if (in_pll_lock && declare_now && (upd_rec.mode == MODE_JOINT)) begin
      forward_state = STATE_SC_ENABLE;
      rec_forward   = 1'b1;
    end
    if (sc_pass) begin
      forward_state = STATE_AMBIGUITY;
      rec_forward   = 1'b1;
    end
    if (in_ambiguity && upd_ambig_pass) begin
      forward_state = STATE_COHERENT;
      rec_forward   = 1'b1;
    end
    if (sc_retry) begin
      forward_state = STATE_SC_ENABLE;
      rec_forward   = 1'b1;
    end
  end

  assign rec_leave = upd_acts && (code_loss || carrier_loss);
  assign rec_lock = upd_acts && pullin_done && upd_rec.code_ok;
  assign rec_fallback = upd_acts && !rec_leave && (sc_timeout || sc_loss);
  assign upd_commit = upd_acts && !rec_leave;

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
    if (upd_acts) begin
      rec_chan.dwell = dwell_sum;
      rec_chan.held = held_sum;
      rec_chan.sc_held = sc_held_sum;
      rec_chan.code_miss = code_miss_sum;
      rec_chan.pll_miss = pll_miss_sum;
      rec_chan.sc_miss = sc_miss_sum;
      rec_chan.declared = upd_chan.declared || declare_now;
    end
    // A step between the states from PLL_LOCK on keeps the miss counts, so a
    // loss is counted across it
    if (rec_leave) begin
      rec_chan = leave_tracking(rec_chan, STATE_REACQ);
      rec_chan.req_pending = 1'b1;
      rec_chan.from_loss = 1'b1;
      rec_chan.d_last = upd_rec.doppler;
      rec_chan.acq_tries = '0;
    end else if (rec_lock) begin
      rec_chan = restart_counts(rec_chan);
      rec_chan.state = STATE_PLL_LOCK;
    end else if (rec_fallback) begin
      rec_chan.state = STATE_FALLBACK;
      rec_chan.dwell = '0;
      rec_chan.held = '0;
      rec_chan.sc_held = '0;
    end else if (upd_acts && rec_forward) begin
      rec_chan.state = forward_state;
      rec_chan.dwell = '0;
      rec_chan.held = '0;
      rec_chan.sc_held = '0;
      if (sc_retry) begin
        rec_chan.sc_retries = upd_chan.sc_retries + 1'b1;
      end
    end
  end

  assign decision_valid = upd_valid;
  assign decision = seq_decision_t'{
          withdraw: rec_leave,
          state: upd_chan.state,
          freq_pull: in_pull_in && (upd_chan.dwell < DEADLINE_W'(dwell.dwell_fll)),
          commit: upd_commit,
          sc_closed: (upd_rec.mode == MODE_JOINT) && state_sc_closed(upd_chan.state),
          sc_coherent: in_coherent,
          step_b1c: upd_step_b1c
      };

  //--------------------------------------------------------------------------
  // Record, host stops, requests, results, handoffs, run changes, then commands

  // Clearing TRACK_EN acts as a STOP on every channel, stopped ones included
  assign track_off = track_en_q && !track_en;

  // Only a record's withdrawal moves the try count ahead of a result, so the
  // retry limit is tested on each count it can hold. This keeps the compare
  // off the record's decision.
  assign upd_tries_spent = (upd_chan.acq_tries + 1'b1) >= dwell.retry_acq;
  assign first_try_spent = RETRY_W'(1'b1) >= dwell.retry_acq;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      kept_tries_spent[c] = (chan_q[c].acq_tries + 1'b1) >= dwell.retry_acq;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      logic record;
      logic result;
      logic handed;
      logic started;
      logic halted;
      logic command;
      logic request_active;
      logic [RETRY_W-1:0] tries;
      logic tries_spent;

      record = upd_valid && upd_select[c];
      result = res_valid && (res.channel == CHAN_W'(c));
      handed = hand_done && (hand_channel == CHAN_W'(c));
      started = (run[c] == CHAN_STARTING) && (run_q[c] != CHAN_STARTING);
      halted = (run[c] == CHAN_STOPPED) && (run_q[c] != CHAN_STOPPED);
      command = cmd_valid && (cmd_channel == CHAN_W'(c));

      chan_next[c] = record ? rec_chan : chan_q[c];
      stop_next[c] = record && rec_leave;
      cancel_next[c] = 1'b0;
      detect_vector[c] = 1'b0;

      event_set[c] = '0;
      event_set[c].code_loss = record && rec_leave && code_loss;
      event_set[c].carrier_loss = record && rec_leave && carrier_loss;
      event_set[c].sc_loss = record && rec_fallback && sc_loss && in_coherent;
      event_set[c].bit_sync = record && upd_bit_sync;
      event_set[c].pilot = record && upd_pilot_confirm;
      event_set[c].start_late = halted && (run_q[c] == CHAN_STARTING) && start_late[c];

      // A host STOP, or clearing TRACK_EN, acts as the STOP command, also on a
      // stopped channel that waits for a search. It goes ahead of a start in
      // the same cycle, which the NCO took after the stop.
      if (host_stop[c] || track_off) begin
        cancel_next[c] = chan_next[c].req_pending || chan_next[c].searching;
        chan_next[c]   = drop_request(leave_tracking(chan_next[c], STATE_IDLE));
      end

      // The engine took the request into its queue
      if (search_take[c] && chan_next[c].req_pending) begin
        chan_next[c].req_pending = 1'b0;
        chan_next[c].searching   = 1'b1;
      end

      // A result for a request that was withdrawn meanwhile is ignored
      tries = chan_next[c].acq_tries + 1'b1;
      if (!record) begin
        tries_spent = kept_tries_spent[c];
      end else if (rec_leave) begin
        tries_spent = first_try_spent;
      end else begin
        tries_spent = upd_tries_spent;
      end
      if (result && chan_next[c].searching) begin
        chan_next[c].searching = 1'b0;
        if (res.detected) begin
          chan_next[c].handing = 1'b1;
          detect_vector[c] = 1'b1;
        end else begin
          chan_next[c].acq_tries = tries;
          if (tries_spent) begin
            chan_next[c] = leave_tracking(chan_next[c], STATE_IDLE);
            event_set[c].acq_fail = 1'b1;
          end else begin
            chan_next[c].req_pending = 1'b1;
          end
        end
      end

      // A handoff start that the NCO took or refused
      if (handed) begin
        if (chan_next[c].handing) begin
          chan_next[c].handing = 1'b0;
          if (hand_refused) begin
            chan_next[c] = leave_tracking(chan_next[c], STATE_IDLE);
            event_set[c].acq_fail = 1'b1;
          end else begin
            chan_next[c] = leave_tracking(chan_next[c], STATE_HANDOFF);
          end
        end else if (!hand_refused && ((chan_next[c].state == STATE_IDLE) ||
                                       (chan_next[c].state == STATE_REACQ))) begin
          chan_next[c].stop_on_start = 1'b1;
        end
      end

      request_active = chan_next[c].req_pending || chan_next[c].searching;

      // A start takes the mode in any case, and the state only in automatic operation
      if (started) begin
        if (chan_next[c].stop_on_start) begin
          chan_next[c].stop_on_start = 1'b0;
          stop_next[c] = 1'b1;
        end else begin
          cancel_next[c] = request_active;
          chan_next[c] = drop_request(leave_tracking(chan_next[c], chan_next[c].state));
          chan_next[c].mode = cfg_mode[c];
          chan_next[c].acq_tries = '0;
          chan_next[c].sc_retries = '0;
          if (!chan_next[c].manual) begin
            chan_next[c].state = STATE_HANDOFF;
          end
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

      request_active = chan_next[c].req_pending || chan_next[c].searching;

      if (command) begin
        case (cmd)
          CMD_ACQUIRE: begin
            cancel_next[c] = request_active;
            chan_next[c] = drop_request(leave_tracking(chan_next[c], STATE_REACQ));
            chan_next[c].mode = cfg_mode[c];
            chan_next[c].req_pending = 1'b1;
            chan_next[c].from_loss = 1'b0;
            chan_next[c].acq_tries = '0;
            stop_next[c] = run[c] != CHAN_STOPPED;
          end
          CMD_STOP: begin
            cancel_next[c] = request_active;
            chan_next[c]   = drop_request(leave_tracking(chan_next[c], STATE_IDLE));
            stop_next[c]   = run[c] != CHAN_STOPPED;
          end
          // A queued or running search is withdrawn and waits for AUTO
          CMD_MANUAL: begin
            chan_next[c].manual = 1'b1;
            if (chan_next[c].searching) begin
              cancel_next[c] = 1'b1;
              chan_next[c].searching = 1'b0;
              chan_next[c].req_pending = 1'b1;
            end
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
      run_q <= '0;
      track_en_q <= 1'b0;
      stop_q <= '0;
      cancel_q <= '0;
    end else begin
      chan_q <= chan_next;
      run_q <= run;
      track_en_q <= track_en;
      stop_q <= stop_next;
      cancel_q <= cancel_next;
    end
  end

  assign stop   = stop_q;
  assign detect = |detect_vector;

  // A request leaves pending one cycle after its cancel, so the engine never
  // sees the withdrawal and the next request of a channel together
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      search_pending[c] = chan_q[c].req_pending && !chan_q[c].manual && !cancel_q[c];
      search_from_loss[c] = chan_q[c].from_loss;
      search_d_last[c] = chan_q[c].d_last;
      search_cancel[c] = cancel_q[c];
      handing[c] = chan_q[c].handing;
    end
  end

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
          manual: chan_q[c].manual,
          sc_retries: chan_q[c].sc_retries,
          acq_tries: chan_q[c].acq_tries
      };
      mode[c] = chan_q[c].mode;
      cn0[c] = chan_q[c].cn0;
    end
  end

endmodule
