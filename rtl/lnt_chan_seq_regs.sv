// Channel sequencer register window with thresholds, dwells, commands, state and events
module lnt_chan_seq_regs
  import lnt_pkg::*;
  import lnt_chan_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    input mode_e [NUM_CHANNELS-1:0] cfg_mode,
    // ACQUIRE checks: the search step and the entry the search reads
    input logic step_ok,
    input logic [NUM_CHANNELS-1:0] b1i_ok,
    input logic [NUM_CHANNELS-1:0] pilot_ok,
    output seq_thr_t thr,
    output seq_dwell_t dwell,

    // Commands, one per accepted write of SEQ_CH_CMD
    output logic                  cmd_valid,
    output logic     [CHAN_W-1:0] cmd_channel,
    output seq_cmd_e              cmd,

    input seq_status_t [NUM_CHANNELS-1:0] status,
    input seq_events_t [NUM_CHANNELS-1:0] event_set,
    output logic chan_event
);

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned REGISTER_W = 2;

  localparam logic [OFFSET_W-1:0] PLL_LOCK_THR_OFFSET = 12'h000;
  localparam logic [OFFSET_W-1:0] CODE_LOCK_THR_OFFSET = 12'h004;
  localparam logic [OFFSET_W-1:0] SC_LOCK_THR_OFFSET = 12'h008;
  localparam logic [OFFSET_W-1:0] DWELL_PULLIN_OFFSET = 12'h00C;
  localparam logic [OFFSET_W-1:0] DWELL_PLL_OFFSET = 12'h010;
  localparam logic [OFFSET_W-1:0] DWELL_SC_OFFSET = 12'h014;
  localparam logic [OFFSET_W-1:0] AMBIG_EPOCHS_OFFSET = 12'h018;
  localparam logic [OFFSET_W-1:0] FALLBACK_DWELL_OFFSET = 12'h01C;
  localparam logic [OFFSET_W-1:0] RETRY_LIMIT_OFFSET = 12'h020;
  localparam logic [OFFSET_W-1:0] LOSS_COUNT_OFFSET = 12'h024;
  localparam logic [OFFSET_W-1:0] DWELL_FLL_OFFSET = 12'h028;
  localparam logic [OFFSET_W-1:0] EVENT_SUMMARY_OFFSET = 12'h040;

  // Channel blocks of 16 bytes from 0x100
  localparam logic [BLOCK_W-1:0] FIRST_BLOCK = 8'h10;
  localparam logic [REGISTER_W-1:0] CH_CMD_REG = 2'd0;
  localparam logic [REGISTER_W-1:0] CH_STATE_REG = 2'd1;
  localparam logic [REGISTER_W-1:0] CH_EVENT_REG = 2'd2;
  localparam logic [REGISTER_W-1:0] CH_EVENT_EN_REG = 2'd3;

  localparam logic [THR_W-1:0] PLL_LOCK_THR_RESET = 16'h4CCD;
  localparam logic [THR_W-1:0] CODE_LOCK_THR_RESET = 16'h1A00;
  localparam logic [THR_W-1:0] SC_LOCK_THR_RESET = 16'h4CCD;
  localparam logic [DWELL_W-1:0] DWELL_PULLIN_RESET = 16'd120;
  localparam logic [DWELL_W-1:0] DWELL_PLL_RESET = 16'd50;
  localparam logic [DWELL_W-1:0] DWELL_SC_RESET = 16'd50;
  localparam logic [DWELL_W-1:0] AMBIG_EPOCHS_RESET = 16'd50;
  localparam logic [DWELL_W-1:0] FALLBACK_DWELL_RESET = 16'd1000;
  localparam logic [RETRY_W-1:0] RETRY_SC_RESET = 4'd3;
  localparam logic [RETRY_W-1:0] RETRY_ACQ_RESET = 4'd3;
  localparam logic [DWELL_W-1:0] LOSS_COUNT_RESET = 16'd20;
  localparam logic [DWELL_W-1:0] DWELL_FLL_RESET = 16'd0;

  localparam int unsigned RETRY_SC_LSB = 0;
  localparam int unsigned RETRY_ACQ_LSB = 8;

  typedef struct packed {
    logic [REG_DATA_W-RETRY_ACQ_LSB-RETRY_W-1:0] reserved_high;
    logic [RETRY_W-1:0] acq;
    logic [RETRY_ACQ_LSB-RETRY_W-1:0] reserved_low;
    logic [RETRY_W-1:0] sc;
  } retry_reg_t;

  // SEQ_CH_STATE
  typedef struct packed {
    logic [REG_DATA_W-20-1:0] reserved;
    logic [RETRY_W-1:0] acq_tries;
    logic [RETRY_W-1:0] sc_retries;
    logic manual;
    logic req_pending;
    logic pilot_confirmed;
    logic sec_valid;
    logic nh_valid;
    logic sc_locked;
    logic code_locked;
    logic pll_locked;
    chan_state_e state;
  } state_reg_t;

  logic [THR_W-1:0] pll_lock_thr_q;
  logic [THR_W-1:0] code_lock_thr_q;
  logic [THR_W-1:0] sc_lock_thr_q;
  logic [DWELL_W-1:0] dwell_pullin_q;
  logic [DWELL_W-1:0] dwell_pll_q;
  logic [DWELL_W-1:0] dwell_sc_q;
  logic [DWELL_W-1:0] ambig_epochs_q;
  logic [DWELL_W-1:0] fallback_dwell_q;
  logic [RETRY_W-1:0] retry_sc_q;
  logic [RETRY_W-1:0] retry_acq_q;
  logic [DWELL_W-1:0] loss_count_q;
  logic [DWELL_W-1:0] dwell_fll_q;
  logic [DEADLINE_W-1:0] pll_deadline_q;
  logic [DEADLINE_W-1:0] sc_deadline_q;
  seq_events_t [NUM_CHANNELS-1:0] events_q;
  seq_events_t [NUM_CHANNELS-1:0] enables_q;
  logic [NUM_CHANNELS-1:0] event_hit_q;

  logic cmd_valid_q;
  logic [CHAN_W-1:0] cmd_channel_q;
  seq_cmd_e cmd_q;

  logic [OFFSET_W-1:0] offset;
  logic [BLOCK_W-1:0] block;
  logic [BLOCK_W-1:0] block_index;
  logic [CHAN_W-1:0] channel;
  logic [REGISTER_W-1:0] block_register;
  logic hit_block;
  mode_e channel_mode;
  logic channel_b1i_ok;
  logic channel_pilot_ok;
  logic entry_ok;
  seq_status_t channel_status;
  seq_events_t channel_events;
  seq_events_t channel_enables;

  logic hit_pll_lock_thr;
  logic hit_code_lock_thr;
  logic hit_sc_lock_thr;
  logic hit_dwell_pullin;
  logic hit_dwell_pll;
  logic hit_dwell_sc;
  logic hit_ambig_epochs;
  logic hit_fallback_dwell;
  logic hit_retry_limit;
  logic hit_loss_count;
  logic hit_dwell_fll;
  logic hit_summary;
  logic hit_cmd;
  logic hit_state;
  logic hit_event;
  logic hit_event_en;
  logic hit_dwell;

  logic mapped;
  logic read_only;
  logic refused;
  logic write_ok;

  logic [DWELL_W-1:0] write_dwell;
  logic [RETRY_W-1:0] write_retry_sc;
  logic [RETRY_W-1:0] write_retry_acq;
  logic [3:0] write_cmd;
  logic cmd_known;
  seq_events_t write_events;
  logic [NUM_CHANNELS-1:0] summary;
  reg_data_t read_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;

  lnt_reg_slave #(
      .BASE(SEQ_BASE),
      .OFFSET_W(OFFSET_W)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(reg_bus),
      .mapped(mapped),
      .read_only(read_only),
      .refused(refused),
      .read_data(read_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  // Decode
  assign block = offset[OFFSET_W-1:4];
  assign block_index = block - FIRST_BLOCK;
  assign channel = block_index[CHAN_W-1:0];
  assign block_register = offset[3:2];
  assign hit_block = (block >= FIRST_BLOCK) && (block_index < BLOCK_W'(NUM_CHANNELS));

  assign hit_pll_lock_thr = offset == PLL_LOCK_THR_OFFSET;
  assign hit_code_lock_thr = offset == CODE_LOCK_THR_OFFSET;
  assign hit_sc_lock_thr = offset == SC_LOCK_THR_OFFSET;
  assign hit_dwell_pullin = offset == DWELL_PULLIN_OFFSET;
  assign hit_dwell_pll = offset == DWELL_PLL_OFFSET;
  assign hit_dwell_sc = offset == DWELL_SC_OFFSET;
  assign hit_ambig_epochs = offset == AMBIG_EPOCHS_OFFSET;
  assign hit_fallback_dwell = offset == FALLBACK_DWELL_OFFSET;
  assign hit_retry_limit = offset == RETRY_LIMIT_OFFSET;
  assign hit_loss_count = offset == LOSS_COUNT_OFFSET;
  assign hit_dwell_fll = offset == DWELL_FLL_OFFSET;
  assign hit_summary = offset == EVENT_SUMMARY_OFFSET;
  assign hit_cmd = hit_block && (block_register == CH_CMD_REG);
  assign hit_state = hit_block && (block_register == CH_STATE_REG);
  assign hit_event = hit_block && (block_register == CH_EVENT_REG);
  assign hit_event_en = hit_block && (block_register == CH_EVENT_EN_REG);

  assign hit_dwell = hit_dwell_pullin || hit_dwell_pll || hit_dwell_sc || hit_ambig_epochs ||
      hit_fallback_dwell || hit_loss_count;

  assign mapped = hit_pll_lock_thr || hit_code_lock_thr || hit_sc_lock_thr || hit_dwell ||
      hit_dwell_fll || hit_retry_limit || hit_summary || hit_block;
  assign read_only = hit_summary || hit_state;

  // Channel select, by compare so that no read passes the end of an array
  always_comb begin
    channel_mode = MODE_OFF;
    channel_b1i_ok = 1'b0;
    channel_pilot_ok = 1'b0;
    channel_status = '0;
    channel_events = '0;
    channel_enables = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel == CHAN_W'(c)) begin
        channel_mode = cfg_mode[c];
        channel_b1i_ok = b1i_ok[c];
        channel_pilot_ok = pilot_ok[c];
        channel_status = status[c];
        channel_events = events_q[c];
        channel_enables = enables_q[c];
      end
    end
  end

  // Refused values
  assign write_dwell = reg_bus.req_wdata[DWELL_W-1:0];
  assign write_retry_sc = reg_bus.req_wdata[RETRY_SC_LSB+:RETRY_W];
  assign write_retry_acq = reg_bus.req_wdata[RETRY_ACQ_LSB+:RETRY_W];
  assign write_cmd = reg_bus.req_wdata[3:0];
  assign write_events = seq_events_t'(reg_bus.req_wdata[NUM_EVENTS-1:0]);
  assign cmd_known = (write_cmd == CMD_ACQUIRE) || (write_cmd == CMD_STOP) ||
      (write_cmd == CMD_MANUAL) || (write_cmd == CMD_AUTO);

  // The search reads the B1I entry in mode 1 and the pilot entry in modes 2 to 5
  assign entry_ok = (channel_mode == MODE_B1I_LEGACY) ? channel_b1i_ok : channel_pilot_ok;

  always_comb begin
    refused = 1'b0;
    if (hit_dwell) begin
      refused = write_dwell == '0;
    end
    if (hit_retry_limit) begin
      refused = write_retry_acq == '0;
    end
    if (hit_cmd) begin
      refused = !cmd_known || ((write_cmd == CMD_ACQUIRE) &&
          ((channel_mode == MODE_OFF) || !step_ok || !entry_ok));
    end
  end

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pll_lock_thr_q <= PLL_LOCK_THR_RESET;
      code_lock_thr_q <= CODE_LOCK_THR_RESET;
      sc_lock_thr_q <= SC_LOCK_THR_RESET;
      dwell_pullin_q <= DWELL_PULLIN_RESET;
      dwell_pll_q <= DWELL_PLL_RESET;
      dwell_sc_q <= DWELL_SC_RESET;
      ambig_epochs_q <= AMBIG_EPOCHS_RESET;
      fallback_dwell_q <= FALLBACK_DWELL_RESET;
      retry_sc_q <= RETRY_SC_RESET;
      retry_acq_q <= RETRY_ACQ_RESET;
      loss_count_q <= LOSS_COUNT_RESET;
      dwell_fll_q <= DWELL_FLL_RESET;
    end else if (write_ok) begin
      if (hit_pll_lock_thr) begin
        pll_lock_thr_q <= reg_bus.req_wdata[THR_W-1:0];
      end
      if (hit_code_lock_thr) begin
        code_lock_thr_q <= reg_bus.req_wdata[THR_W-1:0];
      end
      if (hit_sc_lock_thr) begin
        sc_lock_thr_q <= reg_bus.req_wdata[THR_W-1:0];
      end
      if (hit_dwell_pullin) begin
        dwell_pullin_q <= write_dwell;
      end
      if (hit_dwell_pll) begin
        dwell_pll_q <= write_dwell;
      end
      if (hit_dwell_sc) begin
        dwell_sc_q <= write_dwell;
      end
      if (hit_ambig_epochs) begin
        ambig_epochs_q <= write_dwell;
      end
      if (hit_fallback_dwell) begin
        fallback_dwell_q <= write_dwell;
      end
      if (hit_retry_limit) begin
        retry_sc_q  <= write_retry_sc;
        retry_acq_q <= write_retry_acq;
      end
      if (hit_loss_count) begin
        loss_count_q <= write_dwell;
      end
      if (hit_dwell_fll) begin
        dwell_fll_q <= write_dwell;
      end
    end
  end

  // The deadlines are summed here, out of the update stage's path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pll_deadline_q <= DEADLINE_W'(DWELL_PLL_RESET) + DEADLINE_W'(LOSS_COUNT_RESET);
      sc_deadline_q  <= DEADLINE_W'(DWELL_SC_RESET) + DEADLINE_W'(LOSS_COUNT_RESET);
    end else begin
      pll_deadline_q <= DEADLINE_W'(dwell_pll_q) + DEADLINE_W'(loss_count_q);
      sc_deadline_q  <= DEADLINE_W'(dwell_sc_q) + DEADLINE_W'(loss_count_q);
    end
  end

  assign thr = seq_thr_t'{
          pll_lock: $signed(pll_lock_thr_q),
          code_lock: code_lock_thr_q,
          sc_lock: $signed(sc_lock_thr_q)
      };

  assign dwell = seq_dwell_t'{
          dwell_pullin: dwell_pullin_q,
          dwell_fll: dwell_fll_q,
          dwell_pll: dwell_pll_q,
          dwell_sc: dwell_sc_q,
          ambig_epochs: ambig_epochs_q,
          fallback_dwell: fallback_dwell_q,
          loss_count: loss_count_q,
          pll_deadline: pll_deadline_q,
          sc_deadline: sc_deadline_q,
          retry_sc: retry_sc_q,
          retry_acq: retry_acq_q
      };

  // Commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_channel_q <= '0;
      cmd_q <= CMD_STOP;
    end else begin
      cmd_valid_q <= write_ok && hit_cmd;
      if (write_ok && hit_cmd) begin
        cmd_channel_q <= channel;
        cmd_q <= seq_cmd_e'(write_cmd);
      end
    end
  end

  assign cmd_valid = cmd_valid_q;
  assign cmd_channel = cmd_channel_q;
  assign cmd = cmd_q;

  // Events and enables, where a set in the cycle of a clear wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q  <= '0;
      enables_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (write_ok && hit_event && (channel == CHAN_W'(c))) begin
          events_q[c] <= (events_q[c] & ~write_events) | event_set[c];
        end else begin
          events_q[c] <= events_q[c] | event_set[c];
        end
      end
      if (write_ok && hit_event_en) begin
        enables_q[channel] <= write_events;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      summary[c] = (events_q[c] & enables_q[c]) != '0;
    end
  end

  // Every enabled event raises CHAN_EVENT, even when its bit is already set.
  // We register the hit of each channel and OR the flops, because the event
  // set comes late in the cycle (after the acquisition take) and the register
  // unit takes chan_event straight into a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_hit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        event_hit_q[c] <= (event_set[c] & enables_q[c]) != '0;
      end
    end
  end

  assign chan_event = event_hit_q != '0;

  // Read data
  always_comb begin
    read_data = '0;
    if (hit_pll_lock_thr) begin
      read_data = REG_DATA_W'(pll_lock_thr_q);
    end
    if (hit_code_lock_thr) begin
      read_data = REG_DATA_W'(code_lock_thr_q);
    end
    if (hit_sc_lock_thr) begin
      read_data = REG_DATA_W'(sc_lock_thr_q);
    end
    if (hit_dwell_pullin) begin
      read_data = REG_DATA_W'(dwell_pullin_q);
    end
    if (hit_dwell_pll) begin
      read_data = REG_DATA_W'(dwell_pll_q);
    end
    if (hit_dwell_sc) begin
      read_data = REG_DATA_W'(dwell_sc_q);
    end
    if (hit_ambig_epochs) begin
      read_data = REG_DATA_W'(ambig_epochs_q);
    end
    if (hit_fallback_dwell) begin
      read_data = REG_DATA_W'(fallback_dwell_q);
    end
    if (hit_retry_limit) begin
      read_data = retry_reg_t'{acq: retry_acq_q, sc: retry_sc_q, default: '0};
    end
    if (hit_loss_count) begin
      read_data = REG_DATA_W'(loss_count_q);
    end
    if (hit_dwell_fll) begin
      read_data = REG_DATA_W'(dwell_fll_q);
    end
    if (hit_summary) begin
      read_data = REG_DATA_W'(summary);
    end
    if (hit_state) begin
      read_data = state_reg_t'{
          state: channel_status.state,
          pll_locked: channel_status.pll_locked,
          code_locked: channel_status.code_locked,
          sc_locked: channel_status.sc_locked,
          nh_valid: channel_status.nh_valid,
          sec_valid: channel_status.sec_valid,
          pilot_confirmed: channel_status.pilot_confirmed,
          req_pending: channel_status.req_pending,
          manual: channel_status.manual,
          sc_retries: channel_status.sc_retries,
          acq_tries: channel_status.acq_tries,
          default: '0
      };
    end
    if (hit_event) begin
      read_data = REG_DATA_W'(channel_events);
    end
    if (hit_event_en) begin
      read_data = REG_DATA_W'(channel_enables);
    end
  end

endmodule
