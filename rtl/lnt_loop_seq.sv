// Record sequencer of the loop. A record's channel row is read from the state
// RAM, checked against the channel's generation, and loaded into the datapath's
// register file; the microcode then runs with a scoreboard stall on multiplier
// operands, and once the pipeline drains the row is written back and the words
// go to the shadow writer. Channel starts are taken between records, ahead of
// any waiting record, so the state RAM has one writer at a time.
module lnt_loop_seq
  import lnt_pkg::*;
  import lnt_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_loop_req_if.sink req,
    lnt_start_if.loop    start,
    lnt_cfg_if.sink      cfg,

    // Generation of each channel as NCO_STATUS shows it
    input logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen,

    input profile_t [NUM_PROFILES-1:0] profiles,
    input logic     [      FREQ_W-1:0] f_sc,
    input logic     [      FREQ_W-1:0] f_tick,

    // State RAM
    output logic                    ram_rd_en,
    output logic       [CHAN_W-1:0] ram_rd_addr,
    input  state_row_t              ram_rd_data,
    output logic                    ram_wr_en,
    output logic       [CHAN_W-1:0] ram_wr_addr,
    output state_row_t              ram_wr_data,

    // Microcode
    output logic [UPC_W-1:0] upc,
    input  uop_t             uop,

    // Datapath
    output logic                               issue_valid,
    output issue_t                             issue,
    output logic                               load_en,
    output logic   [ STATE_W-1:0]              load_v,
    output logic   [ STATE_W-1:0]              load_a,
    output logic   [ STATE_W-1:0]              load_u,
    output logic   [ STATE_W-1:0]              load_z,
    output logic   [ STATE_W-1:0]              load_ps,
    input  logic   [NUM_REGS-1:0][STATE_W-1:0] regs,
    input  logic   [NUM_REGS-1:0]              busy,
    input  logic                               mac_idle,

    // Shadow writer
    output logic    update_take,
    output update_t update,
    input  logic    writer_idle,

    output logic stale_drop
);

  localparam int unsigned SPAN_K_W = 19;
  localparam int unsigned SPAN_K1_W = 20;
  localparam logic [COEF_SHIFT_W-1:0] WORD_SHIFT = COEF_SHIFT_W'(WORD_W);
  localparam logic [COEF_SHIFT_W-1:0] DELTA_SHIFT_AMOUNT = COEF_SHIFT_W'(DELTA_SHIFT);
  localparam logic [SPACING_W:0] B1I_GC_BASE = (SPACING_W + 1)'(32);

  typedef enum logic [2:0] {
    SEQ_IDLE  = 3'd0,
    SEQ_LOAD  = 3'd1,
    SEQ_RUN   = 3'd2,
    SEQ_DRAIN = 3'd3,
    SEQ_START = 3'd4
  } seq_state_e;

  // Fields of a loop request that the update uses
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    chan_state_e state;
    logic freq_pull;
    logic commit;
    logic sc_closed;
    logic step_b1c;
    logic [WORD_W-1:0] e_pll;
    logic [WORD_W-1:0] e_fll;
    logic [WORD_W-1:0] e_fll_long;
    logic [WORD_W-1:0] dll;
    logic [WORD_W-1:0] e_sc;
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] next_b1c_freq;
    logic [FREQ_W-1:0] next_b1i_freq;
  } record_t;

  // Row fields that pass through an update unchanged
  typedef struct packed {
    mode_e mode;
    logic [SPACING_W-1:0] spacing_b1i;
    logic [SPACING_W-1:0] spacing_b1c;
    logic [PROFILE_W-1:0] profile_pullin;
    logic [PROFILE_W-1:0] profile_lock;
    logic [PROFILE_W-1:0] profile_coherent;
    logic [PROFILE_W-1:0] profile_freq;
  } config_t;

  seq_state_e state_q;
  logic [UPC_W-1:0] upc_q;
  logic [NUM_CHANNELS-1:0] started_q;
  logic acked_valid_q;
  logic [CHAN_W-1:0] acked_channel_q;
  logic [GEN_W-1:0] acked_gen_q;

  // Record, taken at the accept
  record_t record_q;
  logic old_gen_q;
  logic [N2_W-1:0] n2_q;
  logic [SPAN_K_W-1:0] span_k_q;
  logic [SPAN_K1_W-1:0] span_k1_q;

  // Operands of the update, taken at the load
  config_t config_q;
  logic [PULLIN_COUNT_W-1:0] pullin_count_q;
  logic [ROUNDS_W-1:0] pullin_round_q;
  logic [LOG2_W-1:0] pullin_log2_q;
  logic b1i_carrier_q;
  logic b1i_derived_q;
  logic pullin_sum_q;
  logic pullin_last_q;
  logic [FREQ_W-1:0] f_k_q;
  logic [FREQ_W-1:0] f_k1_q;
  logic [WORD_W-1:0] e_sc_q;
  logic signed [WORD_W-1:0] span_q;
  logic signed [WORD_W-1:0] span_k_neg_q;
  logic signed [WORD_W-1:0] span_k1_neg_q;
  logic [GC_W-1:0] gc_q;
  coef_t [NUM_COEFS-1:0] coef_q;
  logic fll_long_q;
  logic [FREQ_W-1:0] f_sc_q;
  logic [FREQ_W-1:0] f_tick_q;

  logic start_new;
  logic accept;
  logic [GEN_W-1:0] accept_gen;
  logic started;
  logic stale;
  logic run;
  config_t row_config;
  logic sc_closed;
  logic [PROFILE_W-1:0] profile_sel;
  logic [LOG2_W-1:0] pullin_log2;
  logic [ROUNDS_W-1:0] pullin_rounds;
  logic [PULLIN_COUNT_W-1:0] pullin_target;
  logic pullin_sum;
  logic pullin_last;
  logic [GC_W-1:0] gc;
  logic [GC_W-1:0] gc_pilot;
  logic mode_b1i_carrier;

  logic cond_ok;
  logic a_from_regs;
  logic hazard;
  logic step_done;
  logic [WORD_W-1:0] a_value;
  logic signed [WORD_W-1:0] b_value;
  logic shift_left;
  logic [COEF_SHIFT_W-1:0] shift_amount;
  coef_t coef;

  logic finish;
  logic start_write;
  config_t start_config;
  state_row_t start_row;
  state_row_t update_row;

  // Start and record hand-offs
  assign start_new = start.req_valid &&
      !(acked_valid_q && (acked_channel_q == start.req_channel) && (acked_gen_q == start.req_gen));
  assign req.ready = (state_q == SEQ_IDLE) && !start_new;
  assign accept = req.valid && req.ready;

  // Load checks, with lookups by compare so they stay in range
  always_comb begin
    started = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (record_q.channel == CHAN_W'(c)) begin
        started = started_q[c];
      end
    end
  end

  assign row_config = config_t'{
          mode: ram_rd_data.mode,
          spacing_b1i: ram_rd_data.spacing_b1i,
          spacing_b1c: ram_rd_data.spacing_b1c,
          profile_pullin: ram_rd_data.profile_pullin,
          profile_lock: ram_rd_data.profile_lock,
          profile_coherent: ram_rd_data.profile_coherent,
          profile_freq: ram_rd_data.profile_freq
      };
  // A record is stale when its run was stopped or restarted, which the NCO
  // shows at once, or when the start has already rewritten the row
  assign stale = (state_q == SEQ_LOAD) &&
      (!started || old_gen_q || (ram_rd_data.gen != record_q.gen));
  assign run = (state_q == SEQ_LOAD) && !stale && record_q.commit;
  assign stale_drop = stale;

  assign mode_b1i_carrier = ram_rd_data.mode == MODE_B1I_LEGACY;
  assign sc_closed = record_q.sc_closed && (ram_rd_data.mode == MODE_JOINT);

  always_comb begin
    case (record_q.state)
      STATE_PULL_IN: begin
        profile_sel = record_q.freq_pull ? ram_rd_data.profile_freq : ram_rd_data.profile_pullin;
      end
      STATE_COHERENT: profile_sel = ram_rd_data.profile_coherent;
      default: profile_sel = ram_rd_data.profile_lock;
    endcase
  end

  // Pull-in rounds follow the PULLIN profile, also while the FREQ profile runs.
  // A round ends once its count reaches the target, so a smaller LOG2 written
  // in mid-round ends it at the next update.
  assign pullin_log2 = profiles[ram_rd_data.profile_pullin].pullin_log2;
  assign pullin_rounds = profiles[ram_rd_data.profile_pullin].pullin_rounds;
  assign pullin_target = PULLIN_COUNT_W'(1'b1) << pullin_log2;
  assign pullin_sum = (record_q.state == STATE_PULL_IN) &&
      (ram_rd_data.pullin_round < pullin_rounds);
  assign pullin_last = pullin_sum && (ram_rd_data.pullin_count >= pullin_target - 1'b1);

  // Gc for pilot E-L, round((32 - 3 S_C) 2^15 / 48); other spacings are refused
  always_comb begin
    case (ram_rd_data.spacing_b1c)
      5'd1: gc_pilot = 16'd19797;
      5'd2: gc_pilot = 16'd17749;
      5'd3: gc_pilot = 16'd15701;
      5'd4: gc_pilot = 16'd13653;
      5'd5: gc_pilot = 16'd11605;
      5'd6: gc_pilot = 16'd9557;
      5'd7: gc_pilot = 16'd7509;
      5'd8: gc_pilot = 16'd5461;
      default: gc_pilot = '0;
    endcase
  end

  always_comb begin
    case (ram_rd_data.mode)
      MODE_B1C_PILOT, MODE_B1C_DATA_PILOT: gc = gc_pilot;
      default: begin
        gc = {B1I_GC_BASE - (SPACING_W + 1)'(ram_rd_data.spacing_b1i), B1I_GC_LSB'(1'b0)};
      end
    endcase
  end

  // State RAM reads
  assign ram_rd_en   = accept;
  assign ram_rd_addr = req.req.channel;

  always_comb begin
    accept_gen = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (req.req.channel == CHAN_W'(c)) begin
        accept_gen = chan_gen[c];
      end
    end
  end

  // Record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_q <= '0;
      old_gen_q <= 1'b0;
      n2_q <= '0;
      span_k_q <= '0;
      span_k1_q <= '0;
    end else if (accept) begin
      record_q <= record_t'{
          channel: req.req.channel,
          gen: req.req.gen,
          epoch: req.req.epoch,
          epochs: req.req.epochs,
          state: req.req.state,
          freq_pull: req.req.freq_pull,
          commit: req.req.commit,
          sc_closed: req.req.sc_closed,
          step_b1c: req.req.step_b1c,
          e_pll: unsigned'(req.req.e_pll),
          e_fll: unsigned'(req.req.e_fll),
          e_fll_long: unsigned'(req.req.e_fll_long),
          dll: unsigned'(req.req.dll),
          e_sc: unsigned'(req.req.e_sc),
          b1c_freq: req.req.in_force.b1c_freq,
          b1i_freq: req.req.in_force.b1i_freq,
          next_b1c_freq: req.req.in_force.next_b1c_freq,
          next_b1i_freq: req.req.in_force.next_b1i_freq
      };
      old_gen_q <= req.req.gen != accept_gen;
      n2_q <= N2_W'(req.req.epochs) * N2_W'(req.req.epochs);
      span_k_q <= SPAN_K_W'(req.req.epochs) * SPAN_K_W'(SAMPLES_HALF_EPOCH);
      span_k1_q <= SPAN_K1_W'(req.req.in_force.next_epochs) * SPAN_K1_W'(SAMPLES_EPOCH);
    end
  end

  // Operands of the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_q <= '0;
      pullin_count_q <= '0;
      pullin_round_q <= '0;
      pullin_log2_q <= '0;
      b1i_carrier_q <= 1'b0;
      b1i_derived_q <= 1'b0;
      pullin_sum_q <= 1'b0;
      pullin_last_q <= 1'b0;
      f_k_q <= '0;
      f_k1_q <= '0;
      e_sc_q <= '0;
      span_q <= '0;
      span_k_neg_q <= '0;
      span_k1_neg_q <= '0;
      gc_q <= '0;
      coef_q <= '0;
      fll_long_q <= 1'b0;
      f_sc_q <= '0;
      f_tick_q <= '0;
    end else if (run) begin
      config_q <= row_config;
      pullin_count_q <= pullin_last ? '0 : ram_rd_data.pullin_count + PULLIN_COUNT_W'(pullin_sum);
      pullin_round_q <= ram_rd_data.pullin_round + ROUNDS_W'(pullin_last);
      pullin_log2_q <= pullin_log2;
      b1i_carrier_q <= mode_b1i_carrier;
      b1i_derived_q <= (ram_rd_data.mode == MODE_B1I_BPSK_LIKE) || (ram_rd_data.mode == MODE_JOINT);
      pullin_sum_q <= pullin_sum;
      pullin_last_q <= pullin_last;
      f_k_q <= mode_b1i_carrier ? record_q.b1i_freq : record_q.b1c_freq;
      f_k1_q <= mode_b1i_carrier ? record_q.next_b1i_freq : record_q.next_b1c_freq;
      e_sc_q <= sc_closed ? record_q.e_sc : '0;
      span_q <= signed'(WORD_W'(span_k_q) + WORD_W'(span_k1_q));
      span_k_neg_q <= signed'(-WORD_W'(span_k_q));
      span_k1_neg_q <= signed'(-WORD_W'(span_k1_q));
      gc_q <= gc;
      coef_q <= profiles[profile_sel].coef;
      fll_long_q <= profiles[profile_sel].fll_long;
      f_sc_q <= f_sc;
      f_tick_q <= f_tick;
    end
  end

  // Register file load; an open subcarrier branch starts from z = 0
  assign load_en = run;
  assign load_v  = ram_rd_data.v;
  assign load_a  = ram_rd_data.a;
  assign load_u  = ram_rd_data.u;
  assign load_z  = sc_closed ? ram_rd_data.z : '0;
  assign load_ps = ram_rd_data.pullin_sum;

  // Step condition
  always_comb begin
    case (uop.cond)
      COND_B1I_CARRIER: cond_ok = b1i_carrier_q;
      COND_B1C_CARRIER: cond_ok = !b1i_carrier_q;
      COND_B1I_DERIVED: cond_ok = b1i_derived_q;
      COND_PULLIN_SUM: cond_ok = pullin_sum_q;
      COND_PULLIN_LAST: cond_ok = pullin_last_q;
      default: cond_ok = 1'b1;
    endcase
  end

  // Operand A
  always_comb begin
    case (uop.a_sel)
      A_REG_LO: a_value = regs[uop.a_reg][WORD_W-1:0];
      A_REG_HI: a_value = regs[uop.a_reg][STATE_W-1:WORD_W];
      A_E_PLL: a_value = record_q.e_pll;
      A_E_FLL: a_value = fll_long_q ? record_q.e_fll_long : record_q.e_fll;
      A_DLL: a_value = record_q.dll;
      A_E_SC: a_value = e_sc_q;
      A_F_K: a_value = f_k_q;
      A_F_K1: a_value = f_k1_q;
      A_F_SC: a_value = f_sc_q;
      A_F_TICK: a_value = f_tick_q;
      default: a_value = '0;
    endcase
  end

  // Operand B
  always_comb begin
    coef = coef_q[COEF_PLL_K1];
    for (int unsigned i = 0; i < NUM_COEFS; i++) begin
      if (uop.coef == coef_e'(i)) begin
        coef = coef_q[i];
      end
    end
  end

  always_comb begin
    case (uop.b_sel)
      B_ONE: b_value = 32'sd1;
      B_MINUS_ONE: b_value = -32'sd1;
      B_N: b_value = signed'(WORD_W'(record_q.epochs));
      B_N2: b_value = signed'(WORD_W'(n2_q));
      B_SPAN: b_value = span_q;
      B_SPAN_K: b_value = span_k_neg_q;
      B_SPAN_K1: b_value = span_k1_neg_q;
      B_COEF: b_value = WORD_W'(coef.mantissa);
      B_Q770: b_value = Q770;
      B_Q763: b_value = Q763;
      B_Q110_NEG: b_value = -Q110;
      B_GC: b_value = signed'(WORD_W'(gc_q));
      default: b_value = '0;
    endcase
  end

  // Shift
  always_comb begin
    case (uop.shift)
      SHIFT_COEF: begin
        shift_left   = 1'b0;
        shift_amount = coef.shift;
      end
      SHIFT_WORD: begin
        shift_left   = 1'b1;
        shift_amount = WORD_SHIFT;
      end
      SHIFT_PULLIN: begin
        shift_left   = 1'b1;
        shift_amount = WORD_SHIFT - COEF_SHIFT_W'(pullin_log2_q);
      end
      SHIFT_DELTA: begin
        shift_left   = 1'b0;
        shift_amount = DELTA_SHIFT_AMOUNT;
      end
      default: begin
        shift_left   = 1'b1;
        shift_amount = '0;
      end
    endcase
  end

  // Issue
  assign a_from_regs = (uop.a_sel == A_REG_LO) || (uop.a_sel == A_REG_HI);
  assign hazard = a_from_regs && busy[uop.a_reg];
  assign issue_valid = (state_q == SEQ_RUN) && cond_ok && !hazard;
  assign step_done = (state_q == SEQ_RUN) && (!cond_ok || !hazard);

  assign issue = issue_t'{
          a: a_value,
          a_signed: uop.a_signed,
          b: b_value,
          shift_left: shift_left,
          shift_amount: shift_amount,
          x_en: uop.x_en,
          x_reg: uop.x_reg,
          round: uop.round,
          result: uop.result,
          dst: uop.dst
      };
  assign upc = upc_q;

  // Finish: state write-back and the words to the shadow writer
  assign finish = (state_q == SEQ_DRAIN) && mac_idle && writer_idle;

  // The round's sum restarts after its correction
  assign update_row = state_row_t'{
          v: regs[R_V],
          a: regs[R_A],
          u: regs[R_U],
          z: regs[R_Z],
          pullin_sum: pullin_last_q ? '0 : regs[R_PS],
          pullin_count: pullin_count_q,
          pullin_round: pullin_round_q,
          gen: record_q.gen,
          mode: config_q.mode,
          spacing_b1i: config_q.spacing_b1i,
          spacing_b1c: config_q.spacing_b1c,
          profile_pullin: config_q.profile_pullin,
          profile_lock: config_q.profile_lock,
          profile_coherent: config_q.profile_coherent,
          profile_freq: config_q.profile_freq
      };

  assign update_take = finish;
  assign update = update_t'{
          channel: record_q.channel,
          gen: record_q.gen,
          epoch: record_q.epoch,
          b1c_en: !b1i_carrier_q,
          b1i_en: b1i_carrier_q || b1i_derived_q,
          slew_check: pullin_last_q,
          step_b1c: record_q.step_b1c,
          b1c_freq: regs[R_WORD][STATE_W-1:WORD_W],
          b1i_freq: b1i_carrier_q ? regs[R_WORD][STATE_W-1:WORD_W] : regs[R_B1I][STATE_W-1:WORD_W],
          code_freq: regs[R_CODE][STATE_W-1:WORD_W],
          delta: signed'(regs[R_DELTA][DELTA_W-1:0])
      };

  // Start: the filters begin at the staged word of the controlled carrier
  always_comb begin
    start_config = '0;
    start_config.mode = start.req_mode;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (start.req_channel == CHAN_W'(c)) begin
        start_config.spacing_b1i = cfg.chan[c].spacing_b1i;
        start_config.spacing_b1c = cfg.chan[c].spacing_b1c;
        start_config.profile_pullin = cfg.chan[c].profile_pullin;
        start_config.profile_lock = cfg.chan[c].profile_lock;
        start_config.profile_coherent = cfg.chan[c].profile_coherent;
        start_config.profile_freq = cfg.chan[c].profile_freq;
      end
    end
  end

  assign start_row = state_row_t'{
          v: {
            (start.req_mode == MODE_B1I_LEGACY) ? start.req_b1i_freq : start.req_b1c_freq,
            {WORD_W{1'b0}}
          },
          a: '0,
          u: '0,
          z: '0,
          pullin_sum: '0,
          pullin_count: '0,
          pullin_round: '0,
          gen: start.req_gen,
          mode: start_config.mode,
          spacing_b1i: start_config.spacing_b1i,
          spacing_b1c: start_config.spacing_b1c,
          profile_pullin: start_config.profile_pullin,
          profile_lock: start_config.profile_lock,
          profile_coherent: start_config.profile_coherent,
          profile_freq: start_config.profile_freq
      };

  // State RAM writes, a start or a finished update. The start's write and its
  // acknowledge go together, and only to a request still held.
  assign start_write = (state_q == SEQ_START) && start.req_valid;
  assign ram_wr_en = start_write || finish;
  assign ram_wr_addr = start_write ? start.req_channel : record_q.channel;
  assign ram_wr_data = start_write ? start_row : update_row;
  assign start.loop_ack = start_write;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      upc_q <= '0;
      started_q <= '0;
      acked_valid_q <= 1'b0;
      acked_channel_q <= '0;
      acked_gen_q <= '0;
    end else begin
      if (!start.req_valid) begin
        acked_valid_q <= 1'b0;
      end

      case (state_q)
        SEQ_IDLE: begin
          if (start_new) begin
            if (writer_idle) begin
              state_q <= SEQ_START;
            end
          end else if (accept) begin
            state_q <= SEQ_LOAD;
          end
        end
        SEQ_LOAD: begin
          upc_q   <= '0;
          state_q <= run ? SEQ_RUN : SEQ_IDLE;
        end
        SEQ_RUN: begin
          if (step_done) begin
            if (uop.last) begin
              state_q <= SEQ_DRAIN;
            end else begin
              upc_q <= upc_q + 1'b1;
            end
          end
        end
        SEQ_DRAIN: begin
          if (finish) begin
            state_q <= SEQ_IDLE;
          end
        end
        SEQ_START: begin
          if (start_write) begin
            started_q[start.req_channel] <= 1'b1;
          end
          acked_valid_q <= start.req_valid;
          acked_channel_q <= start.req_channel;
          acked_gen_q <= start.req_gen;
          state_q <= SEQ_IDLE;
        end
        default: begin
          state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

endmodule
