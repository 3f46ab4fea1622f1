// The NCO unit holds the slot scheduler, three lanes of eight channel contexts,
// the shadow registers, channel starts and the epoch latch banks. Each round takes
// one sample and every lane advances its eight slots by that sample, sending
// one slot record per cycle to the code memory. Host and loop updates wait in
// the shadows and the lanes apply them at each channel's dump. A channel starts
// from a host GO or from a sequencer handoff, both checked the same way.
module lnt_nco
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_smp_if.sink     smp,
    lnt_cfg_if.sink     cfg,
    lnt_reg_if.slave    reg_bus,
    lnt_slot_if.source  slot,
    lnt_shadow_if.sink  loop_shadow,
    lnt_phase_if.sink   phase,
    lnt_seqctl_if.sink  seqctl,
    lnt_start_if.source start,
    lnt_chanctl_if.nco  chanctl,
    lnt_handoff_if.nco  handoff,
    lnt_latch_if.source latch,
    lnt_words_if.source words,
    lnt_event_if.nco    events
);

  // Schedule
  logic take;
  logic rd_valid;
  logic [SLOT_W-1:0] rd_slot;
  logic signed [SAMPLE_W-1:0] round_i;
  logic signed [SAMPLE_W-1:0] round_q;
  logic [INDEX_W-1:0] round_index;
  logic [INDEX_W-1:0] next_index;
  logic round_latch;

  // Channel state
  run_e [NUM_CHANNELS-1:0] run_state;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen;
  logic [NUM_CHANNELS-1:0] running;
  logic [NUM_CHANNELS-1:0] armed;
  logic [NUM_CHANNELS-1:0] start_late;
  logic [NUM_CHANNELS-1:0] gen_bump;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] start_index;
  logic [NUM_CHANNELS-1:0] slewing_q;
  logic [NUM_CHANNELS-1:0] slew_applying_q;
  logic [NUM_CHANNELS-1:0] slew_applied_q;
  logic [NUM_CHANNELS-1:0] slewing_status;

  // Per-channel inputs of the dump
  wipe_t [NUM_CHANNELS-1:0] phase_in;
  logic [NUM_CHANNELS-1:0][EPOCHS_W-1:0] epochs;
  shadow_t [NUM_CHANNELS-1:0] host_shadow;
  shadow_t [NUM_CHANNELS-1:0] pending;
  fields_t [NUM_CHANNELS-1:0] pending_fields;

  // Lanes
  logic [NUM_ENGINES-1:0] words_write;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] words_slot;
  logic [NUM_ENGINES-1:0] words_parity;
  force_t [NUM_ENGINES-1:0] words_data;
  logic [NUM_ENGINES-1:0] started_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] started_slot;
  logic [NUM_ENGINES-1:0] dump_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] dump_slot;
  logic [NUM_ENGINES-1:0][EPOCH_W-1:0] dump_epoch;
  logic [NUM_ENGINES-1:0] wb_write;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] wb_slot;
  logic [NUM_ENGINES-1:0] wb_slewing;
  logic [NUM_ENGINES-1:0] latch_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] latch_slot;
  latch_t [NUM_ENGINES-1:0] latch_data;

  // Starts
  logic host_go_valid;
  logic [CHAN_W-1:0] host_go_channel;
  staging_t host_go_staging;
  logic host_go_done;
  logic host_go_refused;
  logic go_valid;
  logic [CHAN_W-1:0] go_channel;
  mode_e go_mode;
  logic [TICK_W-1:0] go_tick;
  logic [INDEX_W-1:0] go_index;
  logic [FREQ_W-1:0] go_b1c_freq;
  logic [FREQ_W-1:0] go_b1i_freq;

  // Register window
  logic stop_valid;
  logic [NUM_CHANNELS-1:0] host_stop_q;
  logic [CHAN_W-1:0] stop_channel;
  logic shd_wr_en;
  logic [CHAN_W-1:0] shd_wr_channel;
  shadow_reg_e shd_wr_register;
  reg_data_t shd_wr_data;
  logic commit_valid;
  logic [CHAN_W-1:0] commit_channel;
  fields_t commit_fields;
  logic commit_stale;
  logic [NUM_ENGINES-1:0] ctx_rd_en;
  logic [SLOT_W-1:0] ctx_rd_slot;
  logic [NUM_ENGINES-1:0] ctx_rd_grant;
  context_t [NUM_ENGINES-1:0] ctx_rd_data;
  logic [NUM_ENGINES-1:0] ctx_wr_en;
  logic [SLOT_W-1:0] ctx_wr_slot;
  context_t ctx_wr_data;
  logic [NUM_ENGINES-1:0] ctx_wr_grant;

  // Events
  logic loop_stale;
  logic loop_late;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      phase_in[c].nh_valid = phase.nh_valid[c];
      phase_in[c].nh_offset = phase.nh_offset[c];
      phase_in[c].sec_valid = phase.sec_valid[c];
      phase_in[c].sec_offset = phase.sec_offset[c];
      epochs[c] = cfg.chan[c].epochs;
    end
  end

  lnt_nco_sched u_sched (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .smp_valid(smp.valid),
      .smp_ready(smp.ready),
      .smp_i(smp.sample.i),
      .smp_q(smp.sample.q),
      .smp_index(smp.sample.index),
      .take(take),
      .rd_valid(rd_valid),
      .rd_slot(rd_slot),
      .round_i(round_i),
      .round_q(round_q),
      .round_index(round_index),
      .next_index(next_index)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lane
    localparam int unsigned FIRST = e * NUM_SLOTS;

    lnt_nco_lane #(
        .ENGINE(e)
    ) u_lane (
        .clk(clk_core),
        .rst_n(rst_core_n),
        .rd_valid(rd_valid),
        .rd_slot(rd_slot),
        .sample_i(round_i),
        .sample_q(round_q),
        .sample_index(round_index),
        .round_latch(round_latch),
        .gen(gen[FIRST+:NUM_SLOTS]),
        .running(running[FIRST+:NUM_SLOTS]),
        .armed(armed[FIRST+:NUM_SLOTS]),
        .start_index(start_index[FIRST+:NUM_SLOTS]),
        .started_valid(started_valid[e]),
        .started_slot(started_slot[e]),
        .epochs(epochs[FIRST+:NUM_SLOTS]),
        .single_epoch(seqctl.single_epoch[FIRST+:NUM_SLOTS]),
        .pilot_confirmed(seqctl.pilot_confirmed[FIRST+:NUM_SLOTS]),
        .phase(phase_in[FIRST+:NUM_SLOTS]),
        .pending(pending[FIRST+:NUM_SLOTS]),
        .pending_fields(pending_fields[FIRST+:NUM_SLOTS]),
        .dump_valid(dump_valid[e]),
        .dump_slot(dump_slot[e]),
        .dump_epoch(dump_epoch[e]),
        .host_rd_en(ctx_rd_en[e]),
        .host_rd_slot(ctx_rd_slot),
        .host_rd_grant(ctx_rd_grant[e]),
        .host_rd_data(ctx_rd_data[e]),
        .host_wr_en(ctx_wr_en[e]),
        .host_wr_slot(ctx_wr_slot),
        .host_wr_data(ctx_wr_data),
        .host_wr_grant(ctx_wr_grant[e]),
        .wb_write(wb_write[e]),
        .wb_slot(wb_slot[e]),
        .wb_slewing(wb_slewing[e]),
        .latch_valid(latch_valid[e]),
        .latch_slot(latch_slot[e]),
        .latch_data(latch_data[e]),
        .words_write(words_write[e]),
        .words_slot(words_slot[e]),
        .words_parity(words_parity[e]),
        .words_data(words_data[e]),
        .slot_valid(slot.valid[e]),
        .slot_record(slot.slot[e])
    );
  end

  lnt_nco_words u_words (
      .clk(clk_core),
      .write(words_write),
      .write_slot(words_slot),
      .write_parity(words_parity),
      .write_words(words_data),
      .words(words)
  );

  lnt_nco_shadow u_shadow (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .host_wr_en(shd_wr_en),
      .host_wr_channel(shd_wr_channel),
      .host_wr_register(shd_wr_register),
      .host_wr_data(shd_wr_data),
      .host_shadow(host_shadow),
      .host_commit_valid(commit_valid),
      .host_commit_channel(commit_channel),
      .host_commit_fields(commit_fields),
      .loop_valid(loop_shadow.valid),
      .loop_ready(loop_shadow.ready),
      .loop_write(loop_shadow.write),
      .gen(gen),
      .running(running),
      .gen_bump(gen_bump),
      .dump_valid(dump_valid),
      .dump_slot(dump_slot),
      .dump_epoch(dump_epoch),
      .pending(pending),
      .pending_fields(pending_fields),
      .loop_stale(loop_stale),
      .loop_late(loop_late)
  );

  lnt_nco_start u_start (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .track_en(cfg.ctrl.track_en),
      .go_valid(go_valid),
      .go_channel(go_channel),
      .go_mode(go_mode),
      .go_tick(go_tick),
      .go_index(go_index),
      .go_b1c_freq(go_b1c_freq),
      .go_b1i_freq(go_b1i_freq),
      .stop_valid(stop_valid),
      .stop_channel(stop_channel),
      .chan_stop(chanctl.stop),
      .started_valid(started_valid),
      .started_slot(started_slot),
      .next_index(next_index),
      .req_valid(start.req_valid),
      .req_channel(start.req_channel),
      .req_gen(start.req_gen),
      .req_mode(start.req_mode),
      .req_tick(start.req_tick),
      .req_b1c_freq(start.req_b1c_freq),
      .req_b1i_freq(start.req_b1i_freq),
      .dump_ack(start.dump_ack),
      .loop_ack(start.loop_ack),
      .code_ack(start.code_ack),
      .run_state(run_state),
      .gen(gen),
      .running(running),
      .armed(armed),
      .start_late(start_late),
      .gen_bump(gen_bump),
      .start_index(start_index)
  );

  lnt_nco_go u_go (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .track_en(cfg.ctrl.track_en),
      .chan_cfg(cfg.chan),
      .b1i_ok(start.b1i_ok),
      .pilot_ok(start.pilot_ok),
      .data_ok(start.data_ok),
      .run_state(run_state),
      .host_valid(host_go_valid),
      .host_channel(host_go_channel),
      .host_staging(host_go_staging),
      .host_done(host_go_done),
      .host_refused(host_go_refused),
      .handoff_valid(handoff.valid),
      .handoff_ready(handoff.ready),
      .handoff_start(handoff.start),
      .handoff_refused(handoff.refused),
      .go_valid(go_valid),
      .go_channel(go_channel),
      .go_mode(go_mode),
      .go_tick(go_tick),
      .go_index(go_index),
      .go_b1c_freq(go_b1c_freq),
      .go_b1i_freq(go_b1i_freq),
      .ctx_wr_en(ctx_wr_en),
      .ctx_wr_slot(ctx_wr_slot),
      .ctx_wr_data(ctx_wr_data),
      .ctx_wr_grant(ctx_wr_grant)
  );

  lnt_nco_regs u_regs (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .req_valid(reg_bus.req_valid),
      .req_ready(reg_bus.req_ready),
      .req_write(reg_bus.req_write),
      .req_addr(reg_bus.req_addr),
      .req_wdata(reg_bus.req_wdata),
      .req_wstrb(reg_bus.req_wstrb),
      .rsp_valid(reg_bus.rsp_valid),
      .rsp_rdata(reg_bus.rsp_rdata),
      .rsp_error(reg_bus.rsp_error),
      .f_tick(loop_shadow.f_tick),
      .run_state(run_state),
      .gen(gen),
      .start_late(start_late),
      .slewing(slewing_status),
      .pending_fields(pending_fields),
      .host_shadow(host_shadow),
      .go_valid(host_go_valid),
      .go_channel(host_go_channel),
      .go_staging(host_go_staging),
      .go_done(host_go_done),
      .go_refused(host_go_refused),
      .stop_valid(stop_valid),
      .stop_channel(stop_channel),
      .shd_wr_en(shd_wr_en),
      .shd_wr_channel(shd_wr_channel),
      .shd_wr_register(shd_wr_register),
      .shd_wr_data(shd_wr_data),
      .commit_valid(commit_valid),
      .commit_channel(commit_channel),
      .commit_fields(commit_fields),
      .commit_stale(commit_stale),
      .ctx_rd_en(ctx_rd_en),
      .ctx_rd_slot(ctx_rd_slot),
      .ctx_rd_grant(ctx_rd_grant),
      .ctx_rd_data(ctx_rd_data)
  );

  lnt_nco_latch u_latch (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .take(take),
      .take_epoch(smp.sample.epoch),
      .take_index(smp.sample.index),
      .round_latch(round_latch),
      .wr_valid(latch_valid),
      .wr_slot(latch_slot),
      .wr_data(latch_data),
      .epoch(latch.epoch),
      .epoch_index(latch.epoch_index),
      .missed(latch.missed),
      .pending(latch.pending),
      .reader_busy(latch.reader_busy),
      .rd_en(latch.rd_en),
      .rd_channel(latch.rd_channel),
      .rd_valid(latch.rd_valid),
      .rd_data(latch.rd_data),
      .done(latch.done)
  );

  // SLEWING follows the slew count of each write-back, and a start clears it.
  // The dump clears a pending slew a few cycles before its write-back, so we
  // report the slew being applied in between, to keep PENDING and SLEWING of
  // one status read consistent.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      slewing_q <= '0;
      slew_applying_q <= '0;
      slew_applied_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (go_valid && (go_channel == CHAN_W'(c))) begin
          slewing_q[c] <= 1'b0;
          slew_applying_q[c] <= 1'b0;
        end else if (wb_write[c/NUM_SLOTS] && (wb_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS))) begin
          slewing_q[c] <= wb_slewing[c/NUM_SLOTS];
          slew_applying_q[c] <= 1'b0;
        end else if (dump_valid[c/NUM_SLOTS] && (dump_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS)) &&
                     pending_fields[c][FIELD_SLEW]) begin
          slew_applying_q[c] <= 1'b1;
          slew_applied_q[c]  <= pending[c].slew_count != '0;
        end
      end
    end
  end

  assign slewing_status = (slew_applying_q & slew_applied_q) | (~slew_applying_q & slewing_q);

  // Run levels for the sequencer, as NCO_STATUS shows them
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      case (run_state[c])
        RUN_STOPPED: chanctl.run[c] = STATUS_STOPPED;
        RUN_RUNNING: chanctl.run[c] = STATUS_RUNNING;
        default: chanctl.run[c] = STATUS_STARTING;
      endcase
    end
  end

  assign chanctl.start_late = start_late;
  assign chanctl.gen = gen;

  // Host STOP, aligned with the run status it changes
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      host_stop_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        host_stop_q[c] <= stop_valid && (stop_channel == CHAN_W'(c));
      end
    end
  end

  assign chanctl.host_stop = host_stop_q;

  // I of a handoff
  assign handoff.index = round_index;

  // Counter increments
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      events.late_update <= '0;
      events.stale_drop_nco <= '0;
    end else begin
      events.late_update <= EVENT_INC_W'(loop_late);
      events.stale_drop_nco <= EVENT_INC_W'(loop_stale) + EVENT_INC_W'(commit_stale);
    end
  end

endmodule
