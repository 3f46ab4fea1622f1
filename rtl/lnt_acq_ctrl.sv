// Search sequencing. The controller takes the request at the queue head,
// starts the capture and the code copy, then runs the grid bin by bin and pass
// by pass, preloading each pass's replica taps while the previous pass
// replays. After the last pass it waits for the non-coherent sums to drain,
// runs the peak test and hands the outcome to the result FIFO or the
// sequencer. A detection of a sequencer request is confirmed by a narrow
// search on a fresh snapshot before the sequencer gets its result.
module lnt_acq_ctrl
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              acq_en,
    input logic [FREQ_W-1:0] f_tick,

    // Queue head
    input  logic     head_valid,
    input  logic     head_cancel,
    input  request_t head,
    output logic     pop,

    // Cancel of sequencer requests
    input logic [NUM_CHANNELS-1:0] cancel,

    // Results
    output logic         host_result_valid,
    output host_result_t host_result,
    output logic         seq_result_valid,
    output acq_res_t     seq_result,
    output logic         busy,
    output logic         running_host,

    // Capture
    output logic               capture_start,
    output logic               capture_abort,
    output logic [ FREQ_W-1:0] center,
    input  logic               capture_busy,
    input  logic               capture_done,
    input  logic [INDEX_W-1:0] first_index,

    // Replica
    output logic                    copy_start,
    output logic [CODE_ENTRY_W-1:0] copy_entry,
    output logic                    boc,
    input  logic                    copy_busy,
    output logic                    preload_start,
    output logic [       HYP_W-1:0] preload_pos,
    input  logic                    preload_busy,

    // Replay
    output logic                   pass_start,
    output logic      [ COH_W-1:0] coh,
    output logic      [FREQ_W-1:0] doppler_step5,
    output logic      [FREQ_W+2:0] tick_step5,
    output pass_ctx_t              pass_ctx,
    output logic                   replay_abort,
    input  logic                   replay_busy,
    input  logic                   pass_started,
    input  logic                   pass_done,

    // Sums and peak list
    output logic     [  HYP_W-1:0] hyp_count,
    input  logic                   noncoh_busy,
    output logic                   peak_clear,
    output logic                   peak_finish,
    output logic     [RATIO_W-1:0] ratio,
    input  logic                   peak_busy,
    input  logic                   test_done,
    input  outcome_t               outcome
);

  typedef enum logic [3:0] {
    CTRL_IDLE    = 4'd0,
    CTRL_SPAN    = 4'd1,
    CTRL_ORIGIN  = 4'd2,
    CTRL_CAPTURE = 4'd3,
    CTRL_PRELOAD = 4'd4,
    CTRL_PASS    = 4'd5,
    CTRL_RUN     = 4'd6,
    CTRL_NEXT    = 4'd7,
    CTRL_DRAIN   = 4'd8,
    CTRL_TEST    = 4'd9,
    CTRL_RESULT  = 4'd10,
    CTRL_CONFIRM = 4'd11,
    CTRL_ABORT   = 4'd12,
    CTRL_ALIGN   = 4'd13,
    CTRL_LOAD    = 4'd14
  } ctrl_state_e;

  localparam int unsigned SPAN_W = STEP_W + BIN_W;

  ctrl_state_e state_q;
  request_t req_q;
  logic confirm_q;
  logic captured_q;
  logic started_q;

  // Grid of the running search
  logic [STEP_W-1:0] step_q;
  logic [BIN_W-1:0] bins_q;
  logic [FREQ_W-1:0] start_q;
  logic [SPAN_W-1:0] span_q;
  logic [BIN_W-1:0] bin_q;
  logic [PASS_W-1:0] pass_q;
  logic [PASS_W-1:0] passes;
  logic [FREQ_W-1:0] doppler_q;
  logic [FREQ_W-1:0] doppler5_q;
  logic [FREQ_W-1:0] step5;
  logic [HYP_W-1:0] confirm_pos;
  logic [HYP_W-1:0] detected_hyp_q;
  logic [INDEX_W-1:0] first_index_q;
  logic [FREQ_W-1:0] f_tick_q;
  logic align_busy;
  logic [HYP_W-1:0] next_pos;
  logic last_pass;
  logic last_bin;
  logic running_cancelled;
  logic aborting;
  logic all_idle;

  assign hyp_count = req_q.boc ? HYP_W'(HYPS_B1C) : HYP_W'(HYPS_B1I);
  assign passes = confirm_q ? PASS_W'(1) : (req_q.boc ? PASS_W'(PASSES_B1C) : PASS_W'(PASSES_B1I));
  assign last_pass = pass_q == passes - 1'b1;
  assign last_bin = bin_q == bins_q - 1'b1;
  assign step5 = (FREQ_W'(step_q) << 2) + FREQ_W'(step_q);

  // Hypothesis of lane 0 in a pass
  function automatic logic [HYP_W-1:0] pass_origin(logic [PASS_W-1:0] pass, logic confirm,
                                                   logic [HYP_W-1:0] confirm_origin);
    return confirm ? confirm_origin : {pass, LANE_W'(0)};
  endfunction

  assign next_pos = pass_origin(last_pass ? '0 : pass_q + 1'b1, confirm_q, confirm_pos);

  // The confirmation pass is centered on the detected phase carried to the
  // fresh snapshot
  lnt_acq_align u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    ((state_q == CTRL_ALIGN) && captured_q),
      .delta    (first_index - first_index_q),
      .f_tick   (f_tick_q),
      .hyp      (detected_hyp_q),
      .hyp_count(hyp_count),
      .busy     (align_busy),
      .pass_pos (confirm_pos)
  );

  // A cancel of the running sequencer request
  always_comb begin
    running_cancelled = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if ((req_q.channel == CHAN_W'(c)) && cancel[c]) begin
        running_cancelled = 1'b1;
      end
    end
  end

  assign aborting = (state_q != CTRL_IDLE) && (state_q != CTRL_ABORT) && !req_q.host &&
      running_cancelled;
  assign all_idle = !capture_busy && !copy_busy && !preload_busy && !replay_busy &&
      !noncoh_busy && !peak_busy && !align_busy;

  assign pop = (state_q == CTRL_IDLE) && head_valid && !head_cancel && acq_en;

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= CTRL_IDLE;
      confirm_q  <= 1'b0;
      captured_q <= 1'b0;
    end else if (aborting) begin
      state_q <= CTRL_ABORT;
    end else begin
      case (state_q)
        CTRL_IDLE: begin
          confirm_q <= 1'b0;
          if (pop) begin
            state_q <= CTRL_SPAN;
          end
        end
        CTRL_SPAN: state_q <= CTRL_ORIGIN;
        CTRL_ORIGIN: begin
          state_q    <= CTRL_CAPTURE;
          captured_q <= 1'b0;
        end
        CTRL_CAPTURE: begin
          if (capture_done) begin
            captured_q <= 1'b1;
          end
          if ((captured_q || capture_done) && !copy_busy) begin
            state_q <= confirm_q ? CTRL_ALIGN : CTRL_LOAD;
          end
        end
        CTRL_ALIGN: begin
          captured_q <= 1'b0;
          if (!captured_q && !align_busy) begin
            state_q <= CTRL_LOAD;
          end
        end
        CTRL_LOAD: state_q <= CTRL_PRELOAD;
        CTRL_PRELOAD: begin
          if (!preload_busy) begin
            state_q <= CTRL_PASS;
          end
        end
        CTRL_PASS: state_q <= CTRL_RUN;
        CTRL_RUN: begin
          if (pass_done) begin
            state_q <= (last_pass && last_bin) ? CTRL_DRAIN : CTRL_NEXT;
          end
        end
        CTRL_NEXT: begin
          if (!preload_busy) begin
            state_q <= CTRL_PASS;
          end
        end
        CTRL_DRAIN: begin
          if (!noncoh_busy && !peak_busy) begin
            state_q <= CTRL_TEST;
          end
        end
        CTRL_TEST: begin
          if (test_done) begin
            state_q <= CTRL_RESULT;
          end
        end
        CTRL_RESULT: begin
          if (!req_q.host && !confirm_q && outcome.detected) begin
            state_q   <= CTRL_CONFIRM;
            confirm_q <= 1'b1;
          end else begin
            state_q <= CTRL_IDLE;
          end
        end
        CTRL_CONFIRM: begin
          if (acq_en) begin
            state_q <= CTRL_SPAN;
          end
        end
        default: begin
          if (all_idle) begin
            state_q <= CTRL_IDLE;
          end
        end
      endcase
    end
  end

  // Request and grid
  always_ff @(posedge clk) begin
    if (pop) begin
      req_q <= head;
    end
    case (state_q)
      CTRL_SPAN: begin
        if (!confirm_q) begin
          step_q  <= req_q.step;
          bins_q  <= req_q.bin_count;
          start_q <= req_q.dopp_start;
        end
        // Bins centered on d_last after a loss
        span_q <= (req_q.centered && !confirm_q) ?
            (SPAN_W'(req_q.bin_count - 1'b1) >> 1) * SPAN_W'(req_q.step) : '0;
        tick_step5 <= ((FREQ_W + 3)'(f_tick) << 2) + (FREQ_W + 3)'(f_tick);
        f_tick_q <= f_tick;
      end
      CTRL_ORIGIN: begin
        start_q    <= start_q - FREQ_W'(span_q);
        doppler_q  <= start_q - FREQ_W'(span_q);
        bin_q      <= '0;
        pass_q     <= '0;
      end
      // The replay takes the first bin's step at the first pass start, well after this
      CTRL_LOAD: begin
        doppler5_q <= (doppler_q << 2) + doppler_q;
      end
      CTRL_RUN: begin
        if (pass_done) begin
          if (last_pass) begin
            pass_q     <= '0;
            bin_q      <= bin_q + 1'b1;
            doppler_q  <= doppler_q + FREQ_W'(step_q);
            doppler5_q <= doppler5_q + step5;
          end else begin
            pass_q <= pass_q + 1'b1;
          end
        end
      end
      CTRL_RESULT: begin
        // Five bin_count at half the step around the detected bin
        step_q         <= step_q >> 1;
        bins_q         <= BIN_W'(CONFIRM_BINS);
        start_q        <= outcome.doppler - (FREQ_W'(step_q >> 1) << 1);
        detected_hyp_q <= outcome.code_phase;
        first_index_q  <= first_index;
      end
      default: begin
      end
    endcase
  end

  // The taps of the next pass are preloaded once the replica register has
  // taken this pass's taps, because the feeds swap roles in that cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= pass_started && (state_q == CTRL_RUN);
    end
  end

  // Commands
  assign capture_start = (state_q == CTRL_ORIGIN);
  assign copy_start = (state_q == CTRL_ORIGIN) && !confirm_q;
  assign capture_abort = state_q == CTRL_ABORT;
  assign replay_abort = state_q == CTRL_ABORT;
  assign peak_clear = state_q == CTRL_ORIGIN;

  assign preload_start = (state_q == CTRL_LOAD) ||
      ((state_q == CTRL_RUN) && started_q && !(last_pass && last_bin));
  assign preload_pos = (state_q == CTRL_LOAD) ? pass_origin(
      pass_q, confirm_q, confirm_pos
  ) : next_pos;

  assign pass_start = state_q == CTRL_PASS;
  assign pass_ctx = '{
          bin: bin_q,
          doppler: doppler_q,
          start: pass_origin(pass_q, confirm_q, confirm_pos),
          wrap: confirm_q
      };
  assign doppler_step5 = doppler5_q;
  assign peak_finish = (state_q == CTRL_DRAIN) && !noncoh_busy && !peak_busy;

  assign center = req_q.center;
  assign copy_entry = req_q.entry;
  assign boc = req_q.boc;
  assign coh = req_q.coh;
  assign ratio = req_q.ratio;

  // Outcome
  assign host_result_valid = (state_q == CTRL_RESULT) && req_q.host;
  assign host_result = '{outcome: outcome, tag: req_q.tag, index: first_index};

  assign seq_result_valid = (state_q == CTRL_RESULT) && !req_q.host &&
      (confirm_q || !outcome.detected) && !aborting;
  assign seq_result = '{
          channel: req_q.channel,
          detected: outcome.detected,
          code_phase: outcome.code_phase,
          doppler: outcome.doppler,
          index: first_index
      };

  assign busy = state_q != CTRL_IDLE;
  assign running_host = busy && req_q.host;

endmodule
