// Assertions on lnt_chan_seq for handshakes, one loop request per record in
// order (none for a record that stops its channel), the commit rules, requests and handoffs, and the levels against the
// state of each channel
module lnt_chan_seq_chk
  import lnt_pkg::*;
  import lnt_chan_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Records in and loop requests out
    input logic      disc_valid,
    input logic      disc_ready,
    input disc_t     disc,
    input logic      req_valid,
    input logic      req_ready,
    input loop_req_t req,
    input logic      [NUM_CHANNELS-1:0] seq_busy,

    // Queues inside the unit
    input logic decision_push,
    input logic decision_room,
    input logic head_valid,
    input logic payload_valid,
    input logic withdrawn,

    // Update stage
    input logic                    upd_valid,
    input logic [      CHAN_W-1:0] upd_channel,
    input logic [NUM_CHANNELS-1:0] upd_select,

    // Levels and pulses
    input logic        [NUM_CHANNELS-1:0] single_epoch,
    input logic        [NUM_CHANNELS-1:0] pilot_confirmed,
    input logic        [NUM_CHANNELS-1:0] stop,
    input logic        [NUM_CHANNELS-1:0] host_stop,
    input logic                           track_en,
    input logic        [NUM_CHANNELS-1:0][1:0] run,
    input seq_status_t [NUM_CHANNELS-1:0] status,
    input mode_e       [NUM_CHANNELS-1:0] mode,
    input seq_events_t [NUM_CHANNELS-1:0] event_set,
    input seq_events_t [NUM_CHANNELS-1:0] enables,
    input logic                           chan_event,

    input logic                    phase_wr_valid,
    input logic [      CHAN_W-1:0] phase_wr_channel,
    input logic                    phase_wr_nh,
    input logic                    phase_wr_phase_valid,
    input logic [SEC_OFFSET_W-1:0] phase_wr_offset,

    // Acquisition requests and handoffs
    input logic     [NUM_CHANNELS-1:0] search_pending,
    input logic     [NUM_CHANNELS-1:0] search_cancel,
    input logic     [NUM_CHANNELS-1:0] search_take,
    input logic                        res_valid,
    input acq_res_t                    res,
    input logic                        detect,
    input logic     [NUM_CHANNELS-1:0] handing,
    input logic                        launch_picking,
    input logic     [      CHAN_W-1:0] launch_pick,
    input logic                        launch_compute,
    input logic     [      CHAN_W-1:0] launch_channel,
    input acq_res_t                    launch_result,
    input logic                        launch_forward,
    input logic                        handoff_valid,
    input logic                        handoff_ready,
    input handoff_t                    handoff_start
);

  // What the loop must receive of each record
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    logic first;
    angle_t e_pll;
    angle_t e_fll;
    ratio_t dll;
    force_t in_force;
  } expect_t;

  expect_t expected[$];
  expect_t arriving;
  expect_t leaving;
  logic disc_take;
  logic req_take;
  logic req_leave;
  logic any_enabled_event;
  logic channel_inside;
  logic [NUM_CHANNELS-1:0] channels_inside;

  assign disc_take = disc_valid && disc_ready;
  assign req_take = req_valid && req_ready;
  assign req_leave = req_take || withdrawn;

  assign arriving = expect_t'{
          channel: disc.channel,
          gen: disc.gen,
          epoch: disc.epoch,
          epochs: disc.epochs,
          mode: disc.mode,
          first: disc.first,
          e_pll: disc.e_pll,
          e_fll: disc.e_fll,
          dll: disc.dll,
          in_force: disc.in_force
      };
  assign leaving = expect_t'{
          channel: req.channel,
          gen: req.gen,
          epoch: req.epoch,
          epochs: req.epochs,
          mode: req.mode,
          first: req.first,
          e_pll: req.e_pll,
          e_fll: req.e_fll,
          dll: req.dll,
          in_force: req.in_force
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (req_leave && (expected.size() != 0)) begin
        void'(expected.pop_front());
      end
      if (disc_take) begin
        expected.push_back(arriving);
      end
    end
  end

  // The pipeline relies on a channel's previous record having left
  always_comb begin
    channel_inside = 1'b0;
    channels_inside = '0;
    foreach (expected[i]) begin
      if (expected[i].channel == disc.channel) begin
        channel_inside = 1'b1;
      end
      if (expected[i].channel < CHAN_W'(NUM_CHANNELS)) begin
        channels_inside[expected[i].channel] = 1'b1;
      end
    end
  end

  always_comb begin
    any_enabled_event = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if ((event_set[c] & enables[c]) != '0) begin
        any_enabled_event = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes
  a_disc_known :
  assert property (disc_valid |-> !$isunknown(disc));

  a_disc_held :
  assert property (rst_n && (disc_valid && !disc_ready) |=> disc_valid && $stable(disc));

  // A channel number past the last channel would read zeros from the histories
  a_disc_channel :
  assert property (disc_valid |-> disc.channel < CHAN_W'(NUM_CHANNELS));

  a_req_known :
  assert property (req_valid |-> !$isunknown(req));

  a_req_held :
  assert property (rst_n && (req_valid && !req_ready) |=> req_valid && $stable(req));

  a_one_record_per_channel :
  assert property (disc_take |-> !channel_inside);

  // lnt_disc holds a channel's next record on this vector
  a_busy_inside :
  assert property (seq_busy == channels_inside);

  // One request per record, in order, with the record's fields unchanged. A
  // withdrawn record leaves in its turn without one.
  a_req_has_record :
  assert property (req_leave |-> expected.size() != 0);

  a_req_order :
  assert property (req_leave && (expected.size() != 0) |-> leaving == expected[0]);

  a_withdrawn_no_request :
  assert property (withdrawn |-> !req_valid);

  a_withdrawn_stopped :
  assert property (withdrawn |-> status[req.channel].state != STATE_PULL_IN &&
      !state_locked(status[req.channel].state));

  c_withdrawn :
  cover property (withdrawn);

  a_decision_room :
  assert property (decision_push |-> decision_room);

  a_payload_present :
  assert property (head_valid |-> payload_valid);

  // The early channel decode of the update stage
  a_update_select :
  assert property (upd_valid |-> upd_select == (NUM_CHANNELS'(1'b1) << upd_channel));

  // Commit rules
  a_commit_tracking :
  assert property (req_valid && req.commit |-> state_tracking(req.state));

  a_sc_joint_only :
  assert property (req_valid && req.sc_closed |-> req.mode == MODE_JOINT);

  a_sc_open_zero :
  assert property (req_valid && !req.sc_closed |-> req.e_sc == '0);

  a_step_committed :
  assert property (req_valid && req.step_b1c |-> req.commit && mode_has_b1c(req.mode));

  a_freq_pull_state :
  assert property (req_valid && req.freq_pull |-> req.state == STATE_PULL_IN);

  // Requests: one take per pending request, never together with its cancel
  a_take_pending :
  assert property ((search_take & ~search_pending) == '0);

  a_cancel_not_pending :
  assert property ((search_cancel & search_pending) == '0);

  a_res_known :
  assert property (res_valid |-> !$isunknown(res) && (res.channel < CHAN_W'(NUM_CHANNELS)));

  // Handoff offers
  a_handoff_known :
  assert property (handoff_valid |-> !$isunknown(handoff_start));

  a_handoff_held :
  assert property (rst_n && (handoff_valid && !handoff_ready) |=> handoff_valid && $stable(handoff_start));

  c_handoff :
  cover property (handoff_valid && handoff_ready);

  // Latest detection of each channel, in the cycle the control accepts it
  acq_res_t detections[NUM_CHANNELS];
  logic launch_compute_q;

  always_ff @(posedge clk) begin
    if (detect) begin
      detections[res.channel] <= res;
    end
    launch_compute_q <= rst_n && launch_compute;
  end

  // A launch computes from its channel's latest detection. A picked channel
  // waits for its handoff and has no search running, so no newer detection of
  // it can arrive before the first cycle of the computation.
  a_launch_detection :
  assert property (rst_n && launch_compute && !launch_compute_q |->
      launch_result == detections[launch_channel]);

  c_launch_forward :
  cover property (rst_n && launch_compute && !launch_compute_q && launch_forward);

  // Phase writes: a found NH phase, or a clear of a channel waiting for its handoff
  a_phase_wr_form :
  assert property (phase_wr_valid && phase_wr_phase_valid |-> phase_wr_nh &&
      (phase_wr_offset < SEC_OFFSET_W'(NH_LENGTH)) && mode_has_b1i_data(
      mode[phase_wr_channel]
  ));

  a_phase_clear_form :
  assert property (phase_wr_valid && !phase_wr_phase_valid |-> (phase_wr_offset == '0) &&
      handing[phase_wr_channel]);

  a_chan_event :
  assert property (chan_event |-> $past(any_enabled_event));

  c_bit_sync :
  cover property (phase_wr_valid);

  c_pilot_step :
  cover property (req_take && req.step_b1c);

  // Per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_single_epoch :
    assert property (single_epoch[c] ==
        ((status[c].state == STATE_HANDOFF) || (status[c].state == STATE_PULL_IN)));

    a_state_known :
    assert property (status[c].state inside {STATE_IDLE, STATE_HANDOFF, STATE_PULL_IN,
                                             STATE_PLL_LOCK, STATE_SC_ENABLE, STATE_AMBIGUITY,
                                             STATE_COHERENT, STATE_FALLBACK, STATE_REACQ});

    // Only joint mode has a subcarrier branch
    a_sc_states_joint :
    assert property (status[c].state inside {STATE_SC_ENABLE, STATE_AMBIGUITY, STATE_COHERENT,
                                             STATE_FALLBACK} |-> mode[c] == MODE_JOINT);

    a_pending_in_reacq :
    assert property (status[c].req_pending |-> status[c].state == STATE_REACQ);

    a_handing_in_reacq :
    assert property (handing[c] |-> status[c].state == STATE_REACQ && !status[c].req_pending);

    a_manual_no_request :
    assert property (status[c].manual |-> !search_pending[c]);

    // A waiting detection is kept in manual operation, and no launch begins
    a_manual_no_launch :
    assert property (launch_picking && (launch_pick == CHAN_W'(unsigned'(c))) |->
        !status[c].manual && handing[c]);

    a_confirmed_b1c :
    assert property (pilot_confirmed[c] |-> mode_has_b1c(mode[c]));

    a_stop_leaves :
    assert property (stop[c] |-> status[c].state inside {STATE_IDLE, STATE_REACQ});

    // A host STOP of a stopped channel ends its request and leaves it in IDLE
    a_host_stop_idle :
    assert property (rst_n && (host_stop[c] && (run[c] == CHAN_STOPPED)) |=>
        (status[c].state == STATE_IDLE) && !status[c].req_pending && !handing[c]);

    a_host_stop_cancel :
    assert property (rst_n && (host_stop[c] && status[c].req_pending) |=> search_cancel[c]);

    // Clearing TRACK_EN acts as a host STOP on every channel
    a_track_off_idle :
    assert property (rst_n && $fell(track_en) && (run[c] == CHAN_STOPPED) |=>
        (status[c].state == STATE_IDLE) && !status[c].req_pending && !handing[c]);

    a_track_off_cancel :
    assert property (rst_n && $fell(track_en) && status[c].req_pending |=> search_cancel[c]);

    c_host_stop_request :
    cover property (host_stop[c] && status[c].req_pending);

    a_state_event :
    assert property ((status[c].state != $past(status[c].state)) |-> $past(event_set[c].state));

    c_pll_lock :
    cover property (status[c].state == STATE_PLL_LOCK);

    c_reacq :
    cover property ($past(status[c].state) == STATE_PLL_LOCK && status[c].state == STATE_REACQ);

    c_coherent :
    cover property (status[c].state == STATE_COHERENT);

    c_fallback :
    cover property (status[c].state == STATE_FALLBACK);
  end

endmodule
