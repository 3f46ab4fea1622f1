// Acquisition engine. A request from the host or a channel sequencer waits in
// a four-entry queue. Its search captures 32,768 groups of five samples into
// the snapshot SRAM, then replays them once per Doppler bin and pass of 512
// hypotheses into 512 complex accumulators, and keeps the four best separate
// peaks of the non-coherent sums. Host outcomes go to a result FIFO behind the
// register window, sequencer outcomes to lnt_chan_seq after a confirmation.
module lnt_acq
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_smp_if.monitor     smp,
    lnt_cfg_if.sink        cfg,
    lnt_reg_if.slave       reg_bus,
    lnt_chip_req_if.source chips,
    lnt_search_if.acq      search,
    lnt_shadow_if.params   loop_params,
    lnt_event_if.acq       events
);

  // Registers and queue
  logic [FREQ_W-1:0] reg_dopp_start;
  logic [STEP_W-1:0] reg_step;
  logic [BIN_W-1:0] reg_bins;
  logic [COH_W-1:0] reg_coh;
  logic [RATIO_W-1:0] reg_ratio;
  logic push;
  request_t push_request;
  logic refused;
  logic pop_result;
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] queued_host;
  logic [COUNT_W-1:0] host_total;
  logic head_valid;
  logic head_cancel;
  request_t head;
  logic pop_request;

  // Results
  logic host_result_valid;
  host_result_t host_result;
  logic result_valid;
  host_result_t result_head;
  logic [COUNT_W-1:0] result_count;
  logic seq_result_valid;
  acq_res_t seq_result;
  logic busy;
  logic running_host;

  // Capture
  logic capture_start;
  logic capture_abort;
  logic [FREQ_W-1:0] center;
  logic capture_busy;
  logic capture_done;
  logic [INDEX_W-1:0] first_index;
  logic snap_wr_valid;
  logic [SNAP_ADDR_W-1:0] snap_wr_addr;
  logic [SNAP_WORD_W-1:0] snap_wr_data;
  logic snap_rd_enable;
  logic [SNAP_ADDR_W-1:0] snap_rd_addr;
  logic [SNAP_WORD_W-1:0] snap_rd_data;

  // Replica
  logic copy_start;
  logic [CODE_ENTRY_W-1:0] copy_entry;
  logic boc;
  logic copy_busy;
  logic preload_start;
  logic [HYP_W-1:0] preload_pos;
  logic preload_busy;
  logic load_live;
  logic shift_live;
  logic [NUM_LANES-1:0] live;

  // Replay and accumulators
  logic pass_start;
  logic [COH_W-1:0] coh;
  logic [FREQ_W-1:0] doppler_step5;
  logic [FREQ_W+2:0] tick_step5;
  pass_ctx_t pass_ctx;
  logic replay_abort;
  logic replay_busy;
  logic pass_started;
  logic pass_done;
  logic acc_valid;
  logic acc_first;
  logic acc_last;
  logic signed [Z_W-1:0] z_pos_re;
  logic signed [Z_W-1:0] z_pos_im;
  logic signed [Z_W-1:0] z_neg_re;
  logic signed [Z_W-1:0] z_neg_im;
  logic bank_load;
  block_ctx_t bank_ctx;
  logic drain_shift;
  logic signed [ACC_SUM_W-1:0] bank_re;
  logic signed [ACC_SUM_W-1:0] bank_im;

  // Sums and peaks
  logic [HYP_W-1:0] hyp_count;
  logic noncoh_busy;
  logic cand_valid;
  candidate_t cand;
  logic peak_clear;
  logic peak_finish;
  logic [RATIO_W-1:0] ratio;
  logic peak_busy;
  logic test_done;
  outcome_t outcome;

  // Channel settings of sequencer requests
  mode_e [NUM_CHANNELS-1:0] chan_mode;
  logic [NUM_CHANNELS-1:0][CODE_ENTRY_W-1:0] chan_code_b1i;
  logic [NUM_CHANNELS-1:0][CODE_ENTRY_W-1:0] chan_code_pilot;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    assign chan_mode[c] = cfg.chan[c].mode;
    assign chan_code_b1i[c] = cfg.chan[c].code_b1i;
    assign chan_code_pilot[c] = cfg.chan[c].code_pilot;
  end

  lnt_acq_regs u_regs (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .reg_bus     (reg_bus),
      .dopp_start  (reg_dopp_start),
      .step        (reg_step),
      .bin_count   (reg_bins),
      .coh         (reg_coh),
      .ratio       (reg_ratio),
      .step_ok     (search.step_ok),
      .push        (push),
      .push_request(push_request),
      .refused     (refused),
      .entry_b1i   (chips.entry_b1i),
      .entry_b1c   (chips.entry_b1c),
      .queued      (queued),
      .host_total  (host_total),
      .busy        (busy),
      .result_valid(result_valid),
      .result      (result_head),
      .result_count(result_count),
      .pop         (pop_result)
  );

  lnt_acq_queue u_queue (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .host_push      (push),
      .host_request   (push_request),
      .pending        (search.pending),
      .from_loss      (search.from_loss),
      .d_last         (search.d_last),
      .cancel         (search.cancel),
      .chan_mode      (chan_mode),
      .chan_code_b1i  (chan_code_b1i),
      .chan_code_pilot(chan_code_pilot),
      .take           (search.take),
      .reg_dopp_start (reg_dopp_start),
      .reg_step       (reg_step),
      .reg_bins       (reg_bins),
      .reg_coh        (reg_coh),
      .reg_ratio      (reg_ratio),
      .f_sc           (loop_params.f_sc),
      .pop            (pop_request),
      .head_valid     (head_valid),
      .head_cancel    (head_cancel),
      .head           (head),
      .count          (queued),
      .host_count     (queued_host)
  );

  // Host requests queued, running or unread, at most four
  assign host_total = queued_host + COUNT_W'(running_host) + result_count;

  lnt_acq_results u_results (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .push       (host_result_valid),
      .push_result(host_result),
      .pop        (pop_result),
      .head_valid (result_valid),
      .head       (result_head),
      .count      (result_count)
  );

  lnt_acq_ctrl u_ctrl (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .acq_en           (cfg.ctrl.acq_en),
      .f_tick           (loop_params.f_tick),
      .head_valid       (head_valid),
      .head_cancel      (head_cancel),
      .head             (head),
      .pop              (pop_request),
      .cancel           (search.cancel),
      .host_result_valid(host_result_valid),
      .host_result      (host_result),
      .seq_result_valid (seq_result_valid),
      .seq_result       (seq_result),
      .busy             (busy),
      .running_host     (running_host),
      .capture_start    (capture_start),
      .capture_abort    (capture_abort),
      .center           (center),
      .capture_busy     (capture_busy),
      .capture_done     (capture_done),
      .first_index      (first_index),
      .copy_start       (copy_start),
      .copy_entry       (copy_entry),
      .boc              (boc),
      .copy_busy        (copy_busy),
      .preload_start    (preload_start),
      .preload_pos      (preload_pos),
      .preload_busy     (preload_busy),
      .pass_start       (pass_start),
      .coh              (coh),
      .doppler_step5    (doppler_step5),
      .tick_step5       (tick_step5),
      .pass_ctx         (pass_ctx),
      .replay_abort     (replay_abort),
      .replay_busy      (replay_busy),
      .pass_started     (pass_started),
      .pass_done        (pass_done),
      .hyp_count        (hyp_count),
      .noncoh_busy      (noncoh_busy),
      .peak_clear       (peak_clear),
      .peak_finish      (peak_finish),
      .ratio            (ratio),
      .peak_busy        (peak_busy),
      .test_done        (test_done),
      .outcome          (outcome)
  );

  lnt_acq_front u_front (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .in_valid   (smp.valid && smp.ready),
      .in_i       (smp.sample.i),
      .in_q       (smp.sample.q),
      .in_index   (smp.sample.index),
      .in_gap     (smp.sample.gap),
      .start      (capture_start),
      .abort      (capture_abort),
      .center     (center),
      .busy       (capture_busy),
      .done       (capture_done),
      .first_index(first_index),
      .wr_valid   (snap_wr_valid),
      .wr_addr    (snap_wr_addr),
      .wr_data    (snap_wr_data)
  );

  // Snapshot SRAM, written by the capture and read by the replay, never both
  lnt_ram_1p #(
      .DEPTH(SNAP_WORDS),
      .WIDTH(SNAP_WORD_W)
  ) u_snapshot (
      .clk   (clk_core),
      .enable(snap_wr_valid || snap_rd_enable),
      .write (snap_wr_valid),
      .addr  (snap_wr_valid ? snap_wr_addr : snap_rd_addr),
      .wdata (snap_wr_data),
      .rdata (snap_rd_data)
  );

  lnt_acq_replica u_replica (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .chips        (chips),
      .copy_start   (copy_start),
      .copy_entry   (copy_entry),
      .boc          (boc),
      .copy_busy    (copy_busy),
      .preload_start(preload_start),
      .preload_pos  (preload_pos),
      .preload_busy (preload_busy),
      .load_live    (load_live),
      .shift_live   (shift_live),
      .live         (live)
  );

  lnt_acq_replay u_replay (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .pass_start    (pass_start),
      .coh           (coh),
      .doppler_step5 (doppler_step5),
      .tick_step5    (tick_step5),
      .pass_ctx      (pass_ctx),
      .abort         (replay_abort),
      .busy          (replay_busy),
      .pass_started  (pass_started),
      .pass_done     (pass_done),
      .snap_rd_enable(snap_rd_enable),
      .snap_rd_addr  (snap_rd_addr),
      .snap_rd_data  (snap_rd_data),
      .load_live     (load_live),
      .shift_live    (shift_live),
      .acc_valid     (acc_valid),
      .acc_first     (acc_first),
      .acc_last      (acc_last),
      .z_pos_re      (z_pos_re),
      .z_pos_im      (z_pos_im),
      .z_neg_re      (z_neg_re),
      .z_neg_im      (z_neg_im),
      .bank_load     (bank_load),
      .bank_ctx      (bank_ctx)
  );

  lnt_acq_corr u_corr (
      .clk        (clk_core),
      .acc_valid  (acc_valid),
      .acc_first  (acc_first),
      .acc_last   (acc_last),
      .z_pos_re   (z_pos_re),
      .z_pos_im   (z_pos_im),
      .z_neg_re   (z_neg_re),
      .z_neg_im   (z_neg_im),
      .live       (live),
      .drain_shift(drain_shift),
      .out_re     (bank_re),
      .out_im     (bank_im)
  );

  lnt_acq_noncoh u_noncoh (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .bank_load  (bank_load),
      .bank_ctx   (bank_ctx),
      .hyp_count  (hyp_count),
      .drain_shift(drain_shift),
      .in_re      (bank_re),
      .in_im      (bank_im),
      .cand_valid (cand_valid),
      .cand       (cand),
      .busy       (noncoh_busy)
  );

  lnt_acq_peak u_peak (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .clear     (peak_clear),
      .hyp_count (hyp_count),
      .cand_valid(cand_valid),
      .cand      (cand),
      .finish    (peak_finish),
      .ratio     (ratio),
      .test_done (test_done),
      .outcome   (outcome),
      .busy      (peak_busy)
  );

  // Sequencer results
  assign search.res_valid = seq_result_valid;
  assign search.res = seq_result;

  // Events
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      events.acq_refused <= '0;
      events.acq_done    <= 1'b0;
    end else begin
      events.acq_refused <= EVENT_INC_W'(refused);
      events.acq_done    <= host_result_valid;
    end
  end

endmodule
