// Profiles, state row and micro-instruction types of lnt_loop
package lnt_loop_pkg;
  import lnt_pkg::*;

  // Widths
  localparam int unsigned WORD_W = 32;
  localparam int unsigned STATE_W = 64;
  localparam int unsigned MANTISSA_W = 24;
  localparam int unsigned COEF_SHIFT_W = 6;
  localparam int unsigned LOG2_W = 3;
  localparam int unsigned ROUNDS_W = 2;
  localparam int unsigned PULLIN_COUNT_W = 8;
  localparam int unsigned N2_W = 9;
  localparam int unsigned GC_W = 16;

  // Register file of the datapath
  localparam int unsigned NUM_REGS = 16;
  localparam int unsigned REG_W = $clog2(NUM_REGS);
  localparam int unsigned UPC_W = 6;

  // Stages after issue: byte products, partial products, middle sum, halves,
  // shift, low add, high add
  localparam int unsigned PIPE_DEPTH = 7;

  // Coefficients in register order within a profile block
  localparam int unsigned NUM_COEFS = 9;

  typedef enum logic [3:0] {
    COEF_PLL_K1 = 4'd0,
    COEF_PLL_K2 = 4'd1,
    COEF_PLL_K3 = 4'd2,
    COEF_FLL_K1 = 4'd3,
    COEF_FLL_K2 = 4'd4,
    COEF_DLL_K1 = 4'd5,
    COEF_DLL_K2 = 4'd6,
    COEF_SC_K1  = 4'd7,
    COEF_SC_K2  = 4'd8
  } coef_e;

  typedef struct packed {
    logic signed [MANTISSA_W-1:0] mantissa;
    logic [COEF_SHIFT_W-1:0] shift;
  } coef_t;

  typedef struct packed {
    coef_t [NUM_COEFS-1:0] coef;
    logic [LOG2_W-1:0] pullin_log2;
    logic fll_long;
    logic [ROUNDS_W-1:0] pullin_rounds;
  } profile_t;

  // Mode table constants, round(2^32 / ratio)
  localparam logic signed [WORD_W-1:0] Q110 = 32'sd39045157;
  localparam logic signed [WORD_W-1:0] Q770 = 32'sd5577880;
  localparam logic signed [WORD_W-1:0] Q763 = 32'sd5629053;

  // Samples per half epoch and per epoch, for the phase carried by ehat
  localparam int unsigned SAMPLES_HALF_EPOCH = 20000;
  localparam int unsigned SAMPLES_EPOCH = 40000;

  // Pull-in correction
  localparam int unsigned DELTA_SHIFT = 14;
  localparam int unsigned SLEW_STEP_LOG2 = 26;
  localparam int unsigned B1I_GC_LSB = 10;

  // Per-channel state, one row of the state RAM
  typedef struct packed {
    logic [STATE_W-1:0] v;
    logic [STATE_W-1:0] a;
    logic [STATE_W-1:0] u;
    logic [STATE_W-1:0] z;
    logic [STATE_W-1:0] pullin_sum;
    logic [PULLIN_COUNT_W-1:0] pullin_count;
    logic [ROUNDS_W-1:0] pullin_round;
    logic [GEN_W-1:0] gen;
    mode_e mode;
    logic [SPACING_W-1:0] spacing_b1i;
    logic [SPACING_W-1:0] spacing_b1c;
    logic [PROFILE_W-1:0] profile_pullin;
    logic [PROFILE_W-1:0] profile_lock;
    logic [PROFILE_W-1:0] profile_coherent;
    logic [PROFILE_W-1:0] profile_freq;
  } state_row_t;

  localparam int unsigned STATE_ROW_W = $bits(state_row_t);

  // Register file entries. Words sit in the high half with a zero low half,
  // so a word added as the addend lines up with the rounded high half.
  typedef enum logic [REG_W-1:0] {
    R_V    = 4'd0,
    R_A    = 4'd1,
    R_U    = 4'd2,
    R_Z    = 4'd3,
    R_PS   = 4'd4,
    R_VW   = 4'd5,
    R_EHAT = 4'd6,
    R_SUM3 = 4'd7,
    R_SUM2 = 4'd8,
    R_DLL2 = 4'd9,
    R_SC2  = 4'd10,
    R_DLL  = 4'd11,
    R_SC   = 4'd12,
    R_WORD = 4'd13,
    R_B1I  = 4'd14,
    R_CODE = 4'd15
  } reg_e;

  // The pull-in delta reuses the entry of v_w, which is dead by then
  localparam reg_e R_DELTA = R_VW;

  // Operand A, 32 bits
  typedef enum logic [3:0] {
    A_REG_LO = 4'd0,
    A_REG_HI = 4'd1,
    A_E_PLL  = 4'd2,
    A_E_FLL  = 4'd3,
    A_DLL    = 4'd4,
    A_E_SC   = 4'd5,
    A_F_K    = 4'd6,
    A_F_K1   = 4'd7,
    A_F_SC   = 4'd8,
    A_F_TICK = 4'd9
  } a_sel_e;

  // Operand B, always signed 32 bits
  typedef enum logic [3:0] {
    B_ZERO      = 4'd0,
    B_ONE       = 4'd1,
    B_MINUS_ONE = 4'd2,
    B_N         = 4'd3,
    B_N2        = 4'd4,
    B_SPAN      = 4'd5,
    B_SPAN_K    = 4'd6,
    B_SPAN_K1   = 4'd7,
    B_COEF      = 4'd8,
    B_Q770      = 4'd9,
    B_Q763      = 4'd10,
    B_Q110_NEG  = 4'd11,
    B_GC        = 4'd12
  } b_sel_e;

  typedef enum logic [2:0] {
    SHIFT_NONE   = 3'd0,
    SHIFT_COEF   = 3'd1,
    SHIFT_WORD   = 3'd2,
    SHIFT_PULLIN = 3'd3,
    SHIFT_DELTA  = 3'd4
  } shift_e;

  // Constant added in the low half: 0, 2^31, or 2^31 - 1 for a negated rounding
  typedef enum logic [1:0] {
    ROUND_NONE = 2'd0,
    ROUND_HALF = 2'd1,
    ROUND_HALF_DOWN = 2'd2
  } round_e;

  typedef enum logic {
    RESULT_FULL = 1'b0,
    RESULT_WORD = 1'b1
  } result_e;

  typedef enum logic [2:0] {
    COND_ALWAYS      = 3'd0,
    COND_B1I_CARRIER = 3'd1,
    COND_B1C_CARRIER = 3'd2,
    COND_B1I_DERIVED = 3'd3,
    COND_PULLIN_SUM  = 3'd4,
    COND_PULLIN_LAST = 3'd5
  } cond_e;

  // dst = x + shift(a * b) + round, as written in the microcode ROM
  typedef struct packed {
    cond_e cond;
    a_sel_e a_sel;
    reg_e a_reg;
    logic a_signed;
    b_sel_e b_sel;
    coef_e coef;
    shift_e shift;
    logic x_en;
    reg_e x_reg;
    round_e round;
    result_e result;
    reg_e dst;
    logic last;
  } uop_t;

  localparam uop_t UOP_NOP = '{
      cond: COND_ALWAYS,
      a_sel: A_REG_LO,
      a_reg: R_V,
      a_signed: 1'b0,
      b_sel: B_ZERO,
      coef: COEF_PLL_K1,
      shift: SHIFT_NONE,
      x_en: 1'b0,
      x_reg: R_V,
      round: ROUND_NONE,
      result: RESULT_FULL,
      dst: R_V,
      last: 1'b0
  };

  // An operation with its operands resolved, as it enters the datapath
  typedef struct packed {
    logic [WORD_W-1:0] a;
    logic a_signed;
    logic signed [WORD_W-1:0] b;
    logic shift_left;
    logic [COEF_SHIFT_W-1:0] shift_amount;
    logic x_en;
    reg_e x_reg;
    round_e round;
    result_e result;
    reg_e dst;
  } issue_t;

  // Update of one channel, handed to the shadow writer
  localparam int unsigned DELTA_W = 34;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic b1c_en;
    logic b1i_en;
    logic slew_check;
    logic step_b1c;
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] code_freq;
    logic signed [DELTA_W-1:0] delta;
  } update_t;

endpackage
