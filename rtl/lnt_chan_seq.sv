// Channel sequencer. Each discriminator record runs through a short pipeline
// that forms lock flags, bit sync, pilot polarity and the ambiguity window, and
// at its update stage the channel's state machine acts on it. The fields the
// loop takes unchanged wait in a queue meanwhile and join the decision there,
// so one loop request leaves per record and in record order, except for the
// record that stops its channel, which sends none. A channel is busy from its
// record's take to its request's leave, and lnt_disc starts no record of a
// busy channel. A lost channel asks the acquisition engine for a search and is
// handed off from its result.
module lnt_chan_seq
  import lnt_pkg::*;
  import lnt_chan_seq_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_disc_if.sink       disc,
    lnt_loop_req_if.source loop_req,
    lnt_seqctl_if.source   seqctl,
    lnt_chanctl_if.seq     chanctl,
    lnt_chstat_if.source   chstat,
    lnt_phase_wr_if.source phase_wr,
    lnt_phase_if.sink      phase,
    lnt_cfg_if.sink        cfg,
    lnt_reg_if.slave       reg_bus,
    lnt_event_if.chan_seq  events,
    lnt_search_if.seq      search,
    lnt_handoff_if.seq     handoff,
    lnt_shadow_if.params   loop_params,
    lnt_start_if.seq       start
);

  // Four records in flight cover the pipeline at the rate lnt_disc delivers
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned PAYLOAD_W = $bits(seq_payload_t);
  localparam int unsigned DECISION_W = $bits(seq_decision_t);

  mode_e [NUM_CHANNELS-1:0] cfg_mode;
  seq_thr_t thr;
  seq_dwell_t dwell;
  seq_in_t accept_rec;
  logic cmd_valid;
  logic [CHAN_W-1:0] cmd_channel;
  seq_cmd_e cmd;

  logic accept;
  seq_payload_t accept_payload;
  logic payload_ready;
  seq_payload_t head_payload;

  // The decision queue never fills, and the payload queue is never empty while
  // a decision waits. The checker holds both to that.
  /* verilator lint_off UNUSEDSIGNAL */
  logic payload_valid;
  logic decision_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic head_valid;
  seq_decision_t head_decision;
  logic leave;
  logic [NUM_CHANNELS-1:0] busy_q;

  logic upd_valid;
  seq_rec_t upd_rec;
  logic [NUM_CHANNELS-1:0] upd_select;
  logic upd_current;
  logic upd_acts;
  logic upd_locked;
  logic upd_commit;
  logic upd_confirmed;
  logic upd_ambiguity;
  logic upd_ambig_pass;
  logic upd_step_b1c;
  logic upd_pilot_confirm;
  logic upd_pilot_clear;
  logic upd_bit_sync;
  logic decision_valid;
  seq_decision_t decision;

  logic nh_wr_valid;
  logic [CHAN_W-1:0] nh_wr_channel;
  logic [NH_OFFSET_W-1:0] nh_wr_offset;

  logic detect;
  logic [NUM_CHANNELS-1:0] handing;
  logic [NUM_CHANNELS-1:0] manual;
  logic hand_done;
  logic [CHAN_W-1:0] hand_channel;
  logic hand_refused;
  logic clear_valid;
  logic clear_ready;
  logic [CHAN_W-1:0] clear_channel;
  logic clear_nh;

  seq_status_t [NUM_CHANNELS-1:0] status;
  mode_e [NUM_CHANNELS-1:0] mode;
  logic [NUM_CHANNELS-1:0][CN0_W-1:0] cn0;
  seq_events_t [NUM_CHANNELS-1:0] event_set;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      cfg_mode[c] = cfg.chan[c].mode;
    end
  end

  // Registers
  lnt_chan_seq_regs u_regs (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .reg_bus    (reg_bus),
      .cfg_mode   (cfg_mode),
      .step_ok    (search.step_ok),
      .b1i_ok     (start.b1i_ok),
      .pilot_ok   (start.pilot_ok),
      .thr        (thr),
      .dwell      (dwell),
      .cmd_valid  (cmd_valid),
      .cmd_channel(cmd_channel),
      .cmd        (cmd),
      .status     (status),
      .event_set  (event_set),
      .chan_event (events.chan_event)
  );

  // Records in, while the payload queue has room
  assign disc.ready = payload_ready;
  assign accept = disc.valid && payload_ready;

  assign accept_payload = seq_payload_t'{
          channel: disc.disc.channel,
          gen: disc.disc.gen,
          epoch: disc.disc.epoch,
          epochs: disc.disc.epochs,
          mode: disc.disc.mode,
          first: disc.disc.first,
          e_pll: disc.disc.e_pll,
          e_fll: disc.disc.e_fll,
          e_fll_long: disc.disc.e_fll_long,
          dll: disc.disc.dll,
          e_sc_coherent: disc.disc.e_sc_coherent,
          e_sc_noncoherent: disc.disc.e_sc_noncoherent,
          in_force: disc.disc.in_force
      };

  assign accept_rec = seq_in_t'{
          channel: disc.disc.channel,
          gen: disc.disc.gen,
          epoch: disc.disc.epoch,
          epochs: disc.disc.epochs,
          mode: disc.disc.mode,
          first: disc.disc.first,
          nh_valid: disc.disc.wipe.nh_valid,
          sec_valid: disc.disc.wipe.sec_valid,
          pll_metric: disc.disc.pll_metric,
          cn0: disc.disc.cn0,
          sc_metric: disc.disc.sc_metric,
          prompt_re: disc.disc.prompt_i_re,
          prompt_im: disc.disc.prompt_i_im,
          pilot_re: disc.disc.prompt_c_re,
          delay_resid: disc.disc.in_force.delay_resid,
          doppler: (disc.disc.mode == MODE_B1I_LEGACY) ? disc.disc.in_force.next_b1i_freq :
              disc.disc.in_force.next_b1c_freq
      };

  lnt_corr_fifo #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_payload_queue (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .wr_valid(accept),
      .wr_ready(payload_ready),
      .wr_data (accept_payload),
      .rd_valid(payload_valid),
      .rd_ready(leave),
      .rd_data (head_payload)
  );

  // Record pipeline
  lnt_chan_seq_pipe u_pipe (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .in_valid         (accept),
      .in_rec           (accept_rec),
      .thr              (thr),
      .ambig_epochs     (dwell.ambig_epochs),
      .f_sc             (loop_params.f_sc),
      .nh_code          (phase.nh_code),
      .reg_nh_valid     (phase.nh_valid),
      .reg_sec_valid    (phase.sec_valid),
      .upd_valid        (upd_valid),
      .upd_rec          (upd_rec),
      .upd_select       (upd_select),
      .upd_current      (upd_current),
      .upd_acts         (upd_acts),
      .upd_locked       (upd_locked),
      .upd_commit       (upd_commit),
      .upd_confirmed    (upd_confirmed),
      .upd_ambiguity    (upd_ambiguity),
      .upd_ambig_pass   (upd_ambig_pass),
      .upd_step_b1c     (upd_step_b1c),
      .upd_pilot_confirm(upd_pilot_confirm),
      .upd_pilot_clear  (upd_pilot_clear),
      .upd_bit_sync     (upd_bit_sync),
      .phase_wr_valid   (nh_wr_valid),
      .phase_wr_channel (nh_wr_channel),
      .phase_wr_offset  (nh_wr_offset)
  );

  // State machines
  lnt_chan_seq_ctrl u_ctrl (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .dwell            (dwell),
      .cfg_mode         (cfg_mode),
      .track_en         (cfg.ctrl.track_en),
      .run              (chanctl.run),
      .start_late       (chanctl.start_late),
      .gen              (chanctl.gen),
      .host_stop        (chanctl.host_stop),
      .stop             (chanctl.stop),
      .cmd_valid        (cmd_valid),
      .cmd_channel      (cmd_channel),
      .cmd              (cmd),
      .upd_valid        (upd_valid),
      .upd_rec          (upd_rec),
      .upd_select       (upd_select),
      .upd_current      (upd_current),
      .upd_acts         (upd_acts),
      .upd_locked       (upd_locked),
      .upd_commit       (upd_commit),
      .upd_confirmed    (upd_confirmed),
      .upd_ambiguity    (upd_ambiguity),
      .upd_ambig_pass   (upd_ambig_pass),
      .upd_step_b1c     (upd_step_b1c),
      .upd_pilot_confirm(upd_pilot_confirm),
      .upd_pilot_clear  (upd_pilot_clear),
      .upd_bit_sync     (upd_bit_sync),
      .search_pending   (search.pending),
      .search_from_loss (search.from_loss),
      .search_d_last    (search.d_last),
      .search_cancel    (search.cancel),
      .search_take      (search.take),
      .res_valid        (search.res_valid),
      .res              (search.res),
      .detect           (detect),
      .handing          (handing),
      .hand_done        (hand_done),
      .hand_channel     (hand_channel),
      .hand_refused     (hand_refused),
      .decision_valid   (decision_valid),
      .decision         (decision),
      .status           (status),
      .mode             (mode),
      .cn0              (cn0),
      .event_set        (event_set)
  );

  // Handoff starts
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      manual[c] = status[c].manual;
    end
  end

  lnt_chan_seq_launch u_launch (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .track_en     (cfg.ctrl.track_en),
      .cfg_mode     (cfg_mode),
      .f_sc         (loop_params.f_sc),
      .f_tick       (loop_params.f_tick),
      .detect       (detect),
      .res          (search.res),
      .handing      (handing),
      .manual       (manual),
      .hand_done    (hand_done),
      .hand_channel (hand_channel),
      .hand_refused (hand_refused),
      .clear_valid  (clear_valid),
      .clear_ready  (clear_ready),
      .clear_channel(clear_channel),
      .clear_nh     (clear_nh),
      .offer_valid  (handoff.valid),
      .offer_ready  (handoff.ready),
      .offer_start  (handoff.start),
      .offer_refused(handoff.refused),
      .index        (handoff.index)
  );

  // Decisions wait here with their payloads. Every record with a decision still
  // holds a payload entry, so this queue never fills.
  lnt_corr_fifo #(
      .WIDTH(DECISION_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_decision_queue (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .wr_valid(decision_valid),
      .wr_ready(decision_ready),
      .wr_data (decision),
      .rd_valid(head_valid),
      .rd_ready(leave),
      .rd_data (head_decision)
  );

  // Loop requests, except for a withdrawn record, which leaves at once
  assign loop_req.valid = head_valid && !head_decision.withdraw;
  assign leave = head_valid && (head_decision.withdraw || loop_req.ready);

  // Busy channels, set on the take and cleared as the request leaves
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (accept && (disc.disc.channel == CHAN_W'(c))) begin
          busy_q[c] <= 1'b1;
        end else if (leave && (head_payload.channel == CHAN_W'(c))) begin
          busy_q[c] <= 1'b0;
        end
      end
    end
  end

  assign disc.seq_busy = busy_q;

  always_comb begin
    loop_req.req = loop_req_t'{
        channel: head_payload.channel,
        gen: head_payload.gen,
        epoch: head_payload.epoch,
        epochs: head_payload.epochs,
        mode: head_payload.mode,
        state: head_decision.state,
        freq_pull: head_decision.freq_pull,
        first: head_payload.first,
        commit: head_decision.commit,
        sc_closed: head_decision.sc_closed,
        step_b1c: head_decision.step_b1c,
        e_pll: head_payload.e_pll,
        e_fll: head_payload.e_fll,
        e_fll_long: head_payload.e_fll_long,
        dll: head_payload.dll,
        e_sc: '0,
        in_force: head_payload.in_force
    };
    if (head_decision.sc_closed) begin
      loop_req.req.e_sc = head_decision.sc_coherent ? head_payload.e_sc_coherent :
          head_payload.e_sc_noncoherent;
    end
  end

  // Phase writes: the NH phase of bit sync, or a clear before a handoff, which waits
  assign clear_ready = !nh_wr_valid;
  assign phase_wr.valid = nh_wr_valid || clear_valid;
  assign phase_wr.channel = nh_wr_valid ? nh_wr_channel : clear_channel;
  assign phase_wr.nh = nh_wr_valid || clear_nh;
  assign phase_wr.phase_valid = nh_wr_valid;
  assign phase_wr.offset = nh_wr_valid ? SEC_OFFSET_W'(nh_wr_offset) : '0;

  // Levels
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      seqctl.single_epoch[c] = (status[c].state == STATE_HANDOFF) ||
          (status[c].state == STATE_PULL_IN);
      seqctl.pilot_confirmed[c] = status[c].pilot_confirmed;
      chstat.state[c] = status[c].state;
      chstat.mode[c] = mode[c];
      chstat.pll_locked[c] = status[c].pll_locked;
      chstat.code_locked[c] = status[c].code_locked;
      chstat.sc_locked[c] = status[c].sc_locked;
      chstat.cn0[c] = cn0[c];
    end
  end

endmodule
