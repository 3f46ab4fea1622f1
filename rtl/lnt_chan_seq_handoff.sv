// Start context of a handoff, from a confirmed acquisition result. We form the
// carrier words, then the code word with one rounded constant multiply, then
// the code position P = h 2^31 + (S1 - S0 - 2) W_K and reduce its tick part
// modulo the code length. One shift-add multiplier serves all three products
// and a bit-serial restoring step does the reduction, so a handoff takes about
// 200 cycles and holds one request at a time.
module lnt_chan_seq_handoff
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   start_valid,
    output logic                   start_ready,
    // Only a detection is handed off, so the detected flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_res_t               result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mode_e                  mode,
    input  logic     [ FREQ_W-1:0] f_sc,
    input  logic     [ FREQ_W-1:0] f_tick,
    input  logic     [INDEX_W-1:0] index,

    output logic     done_valid,
    input  logic     done_ready,
    output handoff_t start
);

  // Frequency plan constants, round(2^32 / ratio)
  localparam logic [FREQ_W-1:0] RECIP_110 = 32'd39045157;
  localparam logic [FREQ_W-1:0] RECIP_770 = 32'd5577880;
  localparam logic [FREQ_W-1:0] RECIP_763 = 32'd5629053;

  localparam logic [INDEX_W-1:0] START_LEAD = INDEX_W'(4096);
  localparam logic [INDEX_W-1:0] GROUP_MIDDLE = INDEX_W'(2);

  // Shift-add multiplier: a 48-bit unsigned multiplier times a signed
  // multiplicand of up to 33 bits, one multiplier bit a cycle
  localparam int unsigned MUL_A_W = INDEX_W;
  localparam int unsigned MUL_B_W = FREQ_W + 2;
  localparam int unsigned STEP_W = 6;
  localparam logic [STEP_W-1:0] MUL_STEPS_LAST = STEP_W'(MUL_A_W - 1);

  // Tick part of P, h 2^31 being below 2^47 and the product below 2^80
  localparam int unsigned UPPER_W = INDEX_W + 1;
  localparam logic [STEP_W-1:0] REDUCE_STEPS_LAST = STEP_W'(UPPER_W - 1);
  localparam int unsigned REM_W = TICK_W + 1;

  localparam int unsigned PRIMARY_EPOCHS = TICKS_B1C / TICKS_B1I;

  typedef enum logic [3:0] {
    HO_IDLE = 4'd0,
    HO_CODE_MUL = 4'd1,
    HO_CODE_WORD = 4'd2,
    HO_B1I_MUL = 4'd3,
    HO_B1I_WORD = 4'd4,
    HO_POSITION_MUL = 4'd5,
    HO_ADD = 4'd6,
    HO_REDUCE = 4'd7,
    HO_EPOCH = 4'd8,
    HO_DONE = 4'd9
  } handoff_e;

  handoff_e state_q;
  logic [STEP_W-1:0] step_q;
  logic multiplying;

  // Request
  logic [CHAN_W-1:0] channel_q;
  mode_e mode_q;
  logic [ACQ_PHASE_W-1:0] code_phase_q;
  logic [FREQ_W-1:0] doppler_q;
  logic [INDEX_W-1:0] first_index_q;
  logic [FREQ_W-1:0] f_sc_q;
  logic [FREQ_W-1:0] f_tick_q;
  logic [INDEX_W-1:0] start_q;

  // Words
  logic [FREQ_W-1:0] b1c_freq_q;
  logic [FREQ_W-1:0] b1i_freq_q;
  logic [FREQ_W-1:0] code_freq_q;
  logic [FREQ_W-1:0] code_word;
  logic legacy;
  logic b1i_from_b1c;

  // Multiplier
  logic [MUL_A_W-1:0] mul_lo_q;
  logic signed [MUL_B_W-1:0] mul_hi_q;
  logic signed [MUL_B_W-1:0] mul_b_q;
  logic signed [MUL_B_W-1:0] mul_addend;
  logic signed [MUL_B_W-1:0] mul_sum;
  logic [FREQ_W-1:0] rounded;
  logic [INDEX_W-1:0] elapsed;

  // Position and reduction
  logic [FRAC_W:0] frac_sum;
  logic [UPPER_W-1:0] upper_q;
  logic [REM_W-1:0] rem_q;
  logic [REM_W-1:0] rem_shift;
  logic [REM_W-1:0] code_ticks;
  logic [TICK_W-1:0] tick_q;
  logic [FRAC_W-1:0] frac_q;
  logic [EPOCH_W-1:0] epoch;
  logic [EPOCH_W-1:0] epoch_q;

  assign legacy = mode_q == MODE_B1I_LEGACY;
  assign b1i_from_b1c = (mode_q == MODE_B1I_BPSK_LIKE) || (mode_q == MODE_JOINT);
  assign code_ticks = legacy ? REM_W'(TICKS_B1I) : REM_W'(TICKS_B1C);
  assign multiplying = state_q inside {HO_CODE_MUL, HO_B1I_MUL, HO_POSITION_MUL};

  // One multiplier step, and (W K + 2^31) >>> 32 of a finished q multiply
  assign mul_addend = mul_lo_q[0] ? mul_b_q : MUL_B_W'(signed'(0));
  assign mul_sum = mul_hi_q + mul_addend;
  assign rounded = {mul_hi_q[15:0], mul_lo_q[MUL_A_W-1:32]} + FREQ_W'(mul_lo_q[31]);
  assign code_word = f_tick_q + rounded;
  assign elapsed = start_q - first_index_q - GROUP_MIDDLE;

  // h 2^31 joins the product, half of h going into the tick part
  assign frac_sum = {1'b0, mul_lo_q[FRAC_W-1:0]} + {1'b0, code_phase_q[0], 31'd0};

  // Restoring step of the reduction modulo L
  assign rem_shift = {rem_q[REM_W-2:0], upper_q[UPPER_W-1]};

  always_comb begin
    epoch = '0;
    for (int unsigned k = 1; k < PRIMARY_EPOCHS; k++) begin
      if (rem_q >= REM_W'(k * TICKS_B1I)) begin
        epoch = EPOCH_W'(k);
      end
    end
    if (legacy) begin
      epoch = '0;
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= HO_IDLE;
      step_q  <= '0;
    end else begin
      step_q <= '0;
      case (state_q)
        HO_IDLE: begin
          if (start_valid) begin
            state_q <= HO_CODE_MUL;
          end
        end
        HO_CODE_MUL: begin
          step_q <= step_q + 1'b1;
          if (step_q == MUL_STEPS_LAST) begin
            state_q <= HO_CODE_WORD;
          end
        end
        HO_CODE_WORD: begin
          state_q <= b1i_from_b1c ? HO_B1I_MUL : HO_POSITION_MUL;
        end
        HO_B1I_MUL: begin
          step_q <= step_q + 1'b1;
          if (step_q == MUL_STEPS_LAST) begin
            state_q <= HO_B1I_WORD;
          end
        end
        HO_B1I_WORD: begin
          state_q <= HO_POSITION_MUL;
        end
        HO_POSITION_MUL: begin
          step_q <= step_q + 1'b1;
          if (step_q == MUL_STEPS_LAST) begin
            state_q <= HO_ADD;
          end
        end
        HO_ADD: begin
          state_q <= HO_REDUCE;
        end
        HO_REDUCE: begin
          step_q <= step_q + 1'b1;
          if (step_q == REDUCE_STEPS_LAST) begin
            state_q <= HO_EPOCH;
          end
        end
        HO_EPOCH: begin
          state_q <= HO_DONE;
        end
        HO_DONE: begin
          if (done_ready) begin
            state_q <= HO_IDLE;
          end
        end
        default: begin
          state_q <= HO_IDLE;
        end
      endcase
    end
  end

  assign start_ready = state_q == HO_IDLE;
  assign done_valid  = state_q == HO_DONE;

  // Request capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      channel_q <= '0;
      mode_q <= MODE_OFF;
      code_phase_q <= '0;
      doppler_q <= '0;
      first_index_q <= '0;
      f_sc_q <= '0;
      f_tick_q <= '0;
      start_q <= '0;
    end else if (start_valid && start_ready) begin
      channel_q <= result.channel;
      mode_q <= mode;
      code_phase_q <= result.code_phase;
      doppler_q <= result.doppler;
      first_index_q <= result.index;
      f_sc_q <= f_sc;
      f_tick_q <= f_tick;
      start_q <= index + START_LEAD;
    end
  end

  // Multiplier and words. Each multiply is loaded in the cycle before its
  // first step and read in the cycle after its last.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_lo_q <= '0;
      mul_hi_q <= '0;
      mul_b_q <= '0;
      b1c_freq_q <= '0;
      b1i_freq_q <= '0;
      code_freq_q <= '0;
    end else if (multiplying) begin
      mul_hi_q <= mul_sum >>> 1;
      mul_lo_q <= {mul_sum[0], mul_lo_q[MUL_A_W-1:1]};
    end else begin
      case (state_q)
        // W_K from q770(W_C), or from q763(W_I + F_SC) = q763(W_b) in mode 1
        HO_IDLE: begin
          if (start_valid) begin
            mul_lo_q <= MUL_A_W'((mode == MODE_B1I_LEGACY) ? RECIP_763 : RECIP_770);
            mul_hi_q <= '0;
            mul_b_q  <= MUL_B_W'(signed'(result.doppler));
          end
        end
        HO_CODE_WORD: begin
          b1c_freq_q <= legacy ? '0 : doppler_q;
          b1i_freq_q <= legacy ? doppler_q - f_sc_q : '0;
          code_freq_q <= code_word;
          mul_hi_q <= '0;
          if (b1i_from_b1c) begin
            mul_lo_q <= MUL_A_W'(RECIP_110);
          end else begin
            mul_lo_q <= elapsed;
            mul_b_q  <= signed'({2'b00, code_word});
          end
        end
        HO_B1I_WORD: begin
          b1i_freq_q <= doppler_q - rounded - f_sc_q;
          mul_hi_q <= '0;
          mul_lo_q <= elapsed;
          mul_b_q <= signed'({2'b00, code_freq_q});
        end
        default: ;
      endcase
    end
  end

  // Position: fraction and tick part, then the tick part modulo L, then E
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_q <= '0;
      rem_q   <= '0;
      frac_q  <= '0;
      tick_q  <= '0;
      epoch_q <= '0;
    end else begin
      case (state_q)
        HO_ADD: begin
          frac_q <= frac_sum[FRAC_W-1:0];
          upper_q <= UPPER_W'({mul_hi_q[FREQ_W-1:0], mul_lo_q[MUL_A_W-1:FRAC_W]}) +
              UPPER_W'(code_phase_q[ACQ_PHASE_W-1:1]) + UPPER_W'(frac_sum[FRAC_W]);
          rem_q <= '0;
        end
        HO_REDUCE: begin
          rem_q   <= (rem_shift >= code_ticks) ? rem_shift - code_ticks : rem_shift;
          upper_q <= upper_q << 1;
        end
        HO_EPOCH: begin
          tick_q  <= TICK_W'(rem_q);
          epoch_q <= epoch;
        end
        default: ;
      endcase
    end
  end

  assign start = '{
          channel: channel_q,
          start: start_q,
          tick: tick_q,
          frac: frac_q,
          epoch: epoch_q,
          b1c_freq: b1c_freq_q,
          b1i_freq: b1i_freq_q,
          code_freq: code_freq_q
      };

endmodule
