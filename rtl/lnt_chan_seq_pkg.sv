// Types shared by the channel sequencer's submodules
package lnt_chan_seq_pkg;
  import lnt_pkg::*;

  // Run status as NCO_STATUS.RUN shows it
  localparam logic [1:0] CHAN_STOPPED = 2'd0;
  localparam logic [1:0] CHAN_STARTING = 2'd1;
  localparam logic [1:0] CHAN_RUNNING = 2'd2;

  localparam int unsigned THR_W = 16;
  localparam int unsigned DWELL_W = 16;
  localparam int unsigned DEADLINE_W = DWELL_W + 1;
  localparam int unsigned RETRY_W = 4;

  // Ambiguity window: up to 65,554 epochs of a residual below 2^31 in magnitude
  localparam int unsigned AMBIG_SUM_W = 49;
  localparam int unsigned AMBIG_EPOCHS_W = DEADLINE_W;
  // A quarter of T_s in the 2^32-per-T_s units of the residual
  localparam int unsigned AMBIG_QUARTER_SHIFT = 30;

  // Bit sync
  localparam int unsigned NH_LENGTH = MAX_EPOCHS;
  localparam int unsigned SCORE_W = 7;
  localparam int unsigned SYNC_PAIRS = 100;
  localparam int unsigned SYNC_MIN_SCORE = 90;
  localparam int unsigned SYNC_MARGIN = 10;

  // Pilot polarity sums up to ten 32-bit prompts
  localparam int unsigned PILOT_EPOCHS = 10;
  localparam int unsigned PILOT_SUM_W = 36;

  typedef enum logic [3:0] {
    CMD_ACQUIRE = 4'd1,
    CMD_STOP = 4'd2,
    CMD_MANUAL = 4'd3,
    CMD_AUTO = 4'd4
  } seq_cmd_e;

  // SEQ_CH_EVENT, bit 0 last
  typedef struct packed {
    logic start_late;
    logic acq_fail;
    logic pilot;
    logic bit_sync;
    logic sc_loss;
    logic carrier_loss;
    logic code_loss;
    logic state;
  } seq_events_t;

  localparam int unsigned NUM_EVENTS = $bits(seq_events_t);

  // Lock thresholds
  typedef struct packed {
    logic signed [THR_W-1:0] pll_lock;
    logic [THR_W-1:0] code_lock;
    logic signed [THR_W-1:0] sc_lock;
  } seq_thr_t;

  // Dwells, loss count and retry limits
  typedef struct packed {
    logic [DWELL_W-1:0] dwell_pullin;
    logic [DWELL_W-1:0] dwell_fll;
    logic [DWELL_W-1:0] dwell_pll;
    logic [DWELL_W-1:0] dwell_sc;
    logic [DWELL_W-1:0] ambig_epochs;
    logic [DWELL_W-1:0] fallback_dwell;
    logic [DWELL_W-1:0] loss_count;
    // SEQ_DWELL_PLL + SEQ_LOSS_COUNT and SEQ_DWELL_SC + SEQ_LOSS_COUNT
    logic [DEADLINE_W-1:0] pll_deadline;
    logic [DEADLINE_W-1:0] sc_deadline;
    logic [RETRY_W-1:0] retry_sc;
    logic [RETRY_W-1:0] retry_acq;
  } seq_dwell_t;

  // Per-channel fields of SEQ_CH_STATE held by the control
  typedef struct packed {
    chan_state_e state;
    logic pll_locked;
    logic code_locked;
    logic sc_locked;
    logic nh_valid;
    logic sec_valid;
    logic pilot_confirmed;
    logic req_pending;
    logic manual;
    logic [RETRY_W-1:0] sc_retries;
    logic [RETRY_W-1:0] acq_tries;
  } seq_status_t;

  // Fields of a record that the loop takes unchanged
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    logic first;
    angle_t e_pll;
    angle_t e_fll;
    angle_t e_fll_long;
    ratio_t dll;
    angle_t e_sc_coherent;
    angle_t e_sc_noncoherent;
    force_t in_force;
  } seq_payload_t;

  // Fields decided by the sequencer for one record. A record that stops its
  // channel is withdrawn: it leaves the queues without a loop request, so the
  // loop never meets it after the stop and counts no stale drop for it.
  typedef struct packed {
    logic withdraw;
    chan_state_e state;
    logic freq_pull;
    logic commit;
    logic sc_closed;
    logic sc_coherent;
    logic step_b1c;
  } seq_decision_t;

  // Fields of a record that the pipeline works on
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    logic first;
    logic nh_valid;
    logic sec_valid;
    logic signed [METRIC_W-1:0] pll_metric;
    logic [CN0_W-1:0] cn0;
    logic signed [METRIC_W-1:0] sc_metric;
    intg_sum_t prompt_re;
    intg_sum_t prompt_im;
    intg_sum_t pilot_re;
    logic signed [31:0] delay_resid;
    // carrier word of the search, W_C or W_I + F_SC of the next integration
    logic [FREQ_W-1:0] doppler;
  } seq_in_t;

  // A record as the update stage sees it
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    logic nh_valid;
    logic sec_valid;
    logic pll_ok;
    logic code_ok;
    logic sc_ok;
    logic [CN0_W-1:0] cn0;
    logic [FREQ_W-1:0] doppler;
  } seq_rec_t;

  function automatic logic state_tracking(chan_state_e state);
    return (state == STATE_PULL_IN) || (state == STATE_PLL_LOCK) ||
        (state == STATE_SC_ENABLE) || (state == STATE_AMBIGUITY) ||
        (state == STATE_COHERENT) || (state == STATE_FALLBACK);
  endfunction

  // Tracking states from PLL_LOCK on, where the loss checks run
  function automatic logic state_locked(chan_state_e state);
    return state_tracking(state) && (state != STATE_PULL_IN);
  endfunction

  function automatic logic state_sc_closed(chan_state_e state);
    return (state == STATE_SC_ENABLE) || (state == STATE_AMBIGUITY) || (state == STATE_COHERENT);
  endfunction

endpackage
