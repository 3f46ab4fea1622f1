// Context, shadow and staging types shared by the NCO submodules
package lnt_nco_pkg;
  import lnt_pkg::*;

  // Widths that lnt_pkg leaves to the NCO
  localparam int unsigned EPOCH_TICK_W = 11;
  localparam int unsigned EPOCH_MOD_W = 5;
  localparam int unsigned DITHER_W = 16;
  localparam int unsigned PRBS_W = 15;
  localparam int unsigned STEP_W = 2;
  localparam int unsigned START_HI_W = INDEX_W - REG_DATA_W;

  // Code NCO limits
  localparam logic [EPOCH_TICK_W-1:0] EPOCH_TICK_LAST = EPOCH_TICK_W'(TICKS_B1I - 1);
  localparam logic [EPOCH_TICK_W-1:0] HALF_TICK_LAST = EPOCH_TICK_W'(TICKS_HALF_EPOCH - 1);
  localparam logic [EPOCH_W-1:0] EPOCH_LAST = EPOCH_W'(EPOCHS_PER_FRAME - 1);
  localparam int unsigned EPOCH_MOD = 20;
  localparam logic [EPOCH_MOD_W-1:0] EPOCH_MOD_LAST = EPOCH_MOD_W'(EPOCH_MOD - 1);
  localparam int unsigned PRIMARY_EPOCHS = TICKS_B1C / TICKS_B1I;

  // Carrier dither LFSR and noise PRBS
  localparam logic [DITHER_W-1:0] DITHER_SEED = 16'hACE1;
  localparam logic [DITHER_W-1:0] DITHER_TAPS = 16'hB400;
  localparam int unsigned DITHER_SHIFT = 12;
  localparam logic [PRBS_W-1:0] PRBS_SEED = 15'h7FFF;
  localparam logic [PRBS_W-1:0] PRBS_TAPS = 15'h6000;

  // E-L offsets, a B1I sixteenth being 2^27 of a tick and a B1C sixteenth 2^28
  localparam int unsigned SPACING_B1I_LSB = 27;
  localparam int unsigned SPACING_B1C_LSB = 28;

  // Shadow fields in the bit order of NCO_COMMIT.FIELDS and NCO_STATUS.PENDING
  localparam int unsigned NUM_FIELDS = 5;
  localparam int unsigned FIELD_B1C_FREQ = 0;
  localparam int unsigned FIELD_B1I_FREQ = 1;
  localparam int unsigned FIELD_CODE_FREQ = 2;
  localparam int unsigned FIELD_SLEW = 3;
  localparam int unsigned FIELD_STEP = 4;

  typedef logic [NUM_FIELDS-1:0] fields_t;

  localparam int unsigned STEP_B1C = 0;
  localparam int unsigned STEP_B1I = 1;

  // Commit word, host NCO_COMMIT and the loop's SHADOW_COMMIT. The loop adds the
  // epoch tag of the integration its update was computed from, which is how a
  // late update is recognized.
  localparam int unsigned COMMIT_FIELDS_LSB = 0;
  localparam int unsigned COMMIT_GEN_LSB = 8;
  localparam int unsigned COMMIT_TAG_LSB = 16;

  // Host shadow registers, in address order
  typedef enum logic [2:0] {
    SHD_B1C_FREQ = 3'd0,
    SHD_B1I_FREQ = 3'd1,
    SHD_CODE_FREQ = 3'd2,
    SHD_SLEW_RATE = 3'd3,
    SHD_SLEW_COUNT = 3'd4,
    SHD_STEP = 3'd5
  } shadow_reg_e;

  typedef struct packed {
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] code_freq;
    logic [FREQ_W-1:0] slew_rate;
    logic [SLEW_COUNT_W-1:0] slew_count;
    logic [STEP_W-1:0] step;
  } shadow_t;

  // Staging registers of one channel
  typedef struct packed {
    logic [PHASE_W-1:0] b1c_phase;
    logic [FREQ_W-1:0]  b1c_freq;
    logic [PHASE_W-1:0] b1i_phase;
    logic [FREQ_W-1:0]  b1i_freq;
    logic [FRAC_W-1:0]  code_frac;
    logic [TICK_W-1:0]  code_tick;
    logic [FREQ_W-1:0]  code_freq;
    logic [EPOCH_W-1:0] epoch;
    logic [INDEX_W-1:0] start_index;
  } staging_t;

  // One carrier NCO, the cycle count above the phase
  typedef struct packed {
    logic [CYCLES_W-1:0] cycles;
    logic [PHASE_W-1:0]  phase;
    logic [FREQ_W-1:0]   freq;
  } carrier_t;

  // Slew and steps applied at the dump that began an integration
  typedef struct packed {
    logic [FREQ_W-1:0] slew_rate;
    logic [SLEW_COUNT_W-1:0] slew_count;
    logic step_b1c;
    logic step_b1i;
  } applied_t;

  // Tags of a half-epoch that ended, handed on with the next sample. The words
  // and the applied set are those of the integration that ended with it, and
  // the delay residual is that of the context after its dump sample, so they
  // are only set at a dump.
  typedef struct packed {
    logic due;
    logic [EPOCH_W-1:0] epoch;
    logic half;
    logic last;
    wipe_t wipe;
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] code_freq;
    applied_t applied;
    logic [PHASE_W-1:0] delay_resid;
  } push_t;

  // Context of one channel, one entry of a lane's array
  typedef struct packed {
    mode_e mode;
    logic [SPACING_W-1:0] spacing_b1i;
    logic [SPACING_W-1:0] spacing_b1c;
    carrier_t b1c;
    carrier_t b1i;
    logic [TICK_W-1:0] tick;
    logic [EPOCH_TICK_W-1:0] epoch_tick;
    logic [FRAC_W-1:0] frac;
    logic [FREQ_W-1:0] code_freq;
    logic [FREQ_W-1:0] code_rate;
    logic [FREQ_W-1:0] slew_rate;
    logic [SLEW_COUNT_W-1:0] slew_count;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCH_MOD_W-1:0] epoch_mod;
    logic [DITHER_W-1:0] dither;
    logic [PRBS_W-1:0] prbs;
    logic [EPOCHS_W-1:0] epochs_done;
    logic [EPOCHS_W-1:0] epochs_cur;
    logic end_next;
    wipe_t wipe;
    applied_t applied;
    push_t push;
  } context_t;

  // Run state of a channel
  typedef enum logic [2:0] {
    RUN_STOPPED = 3'd0,
    RUN_QUEUED  = 3'd1,
    RUN_REQUEST = 3'd2,
    RUN_ARMED   = 3'd3,
    RUN_RUNNING = 3'd4
  } run_e;

  // NCO_STATUS.RUN
  localparam logic [1:0] STATUS_STOPPED = 2'd0;
  localparam logic [1:0] STATUS_STARTING = 2'd1;
  localparam logic [1:0] STATUS_RUNNING = 2'd2;

  // Integration lengths as masks, bit n-1 standing for n epochs
  localparam logic [MAX_EPOCHS-1:0] LENGTHS_ONE = 20'h00001;
  localparam logic [MAX_EPOCHS-1:0] LENGTHS_DIVIDE_10 = 20'h00213;
  localparam logic [MAX_EPOCHS-1:0] LENGTHS_DIVIDE_20 = 20'h8021B;

  function automatic logic [TICK_W-1:0] code_ticks_last(mode_e mode);
    return (mode == MODE_B1I_LEGACY) ? TICK_W'(TICKS_B1I - 1) : TICK_W'(TICKS_B1C - 1);
  endfunction

  function automatic logic mode_has_primary_grid(mode_e mode);
    return (mode == MODE_B1C_PILOT) || (mode == MODE_B1C_DATA_PILOT);
  endfunction

  function automatic logic length_allowed(logic [MAX_EPOCHS-1:0] lengths,
                                          logic [EPOCHS_W-1:0] epochs);
    logic allowed;
    allowed = 1'b0;
    for (int unsigned n = 1; n <= MAX_EPOCHS; n++) begin
      if (epochs == EPOCHS_W'(n)) begin
        allowed = lengths[n-1];
      end
    end
    return allowed;
  endfunction

  // N_eff, the longest allowed length that does not exceed CH_MODE.EPOCHS
  function automatic logic [EPOCHS_W-1:0] epochs_allowed(mode_e mode, logic [EPOCHS_W-1:0] epochs,
                                                         logic nh_valid, logic pilot_confirmed,
                                                         logic single_epoch);
    logic [MAX_EPOCHS-1:0] lengths;
    logic [  EPOCHS_W-1:0] result;
    lengths = '1;
    if (mode_has_b1i_data(mode)) begin
      lengths &= nh_valid ? LENGTHS_DIVIDE_20 : LENGTHS_ONE;
    end
    if (mode_has_b1c(mode) && !pilot_confirmed) begin
      lengths &= LENGTHS_DIVIDE_10;
    end
    if (single_epoch) begin
      lengths &= LENGTHS_ONE;
    end
    result = EPOCHS_W'(1);
    for (int unsigned n = 2; n <= MAX_EPOCHS; n++) begin
      if (lengths[n-1] && (EPOCHS_W'(n) <= epochs)) begin
        result = EPOCHS_W'(n);
      end
    end
    return result;
  endfunction

  // Residue 0 to 19 is a multiple of a length that divides 20
  function automatic logic residue_on_length(logic [EPOCH_MOD_W-1:0] residue,
                                             logic [EPOCHS_W-1:0] length);
    case (length)
      5'd1: return 1'b1;
      5'd2: return !residue[0];
      5'd4: return residue[1:0] == 2'd0;
      5'd5: return residue inside {5'd0, 5'd5, 5'd10, 5'd15};
      5'd10: return residue inside {5'd0, 5'd10};
      5'd20: return residue == 5'd0;
      default: return 1'b0;
    endcase
  endfunction

  // Whether the epoch boundary that brings the epoch count to a value with
  // this residue modulo 20 lies on the channel's grid
  function automatic logic on_grid(mode_e mode, logic nh_valid, logic [NH_OFFSET_W-1:0] nh_offset,
                                   logic [EPOCHS_W-1:0] epochs_cur,
                                   logic [EPOCH_MOD_W-1:0] epoch_mod);
    logic [EPOCH_MOD_W:0] sum;
    logic [EPOCH_MOD_W-1:0] residue;
    logic has_grid;
    sum = {1'b0, epoch_mod} + (EPOCH_MOD_W + 1)'(nh_offset);
    if (sum >= (EPOCH_MOD_W + 1)'(2 * EPOCH_MOD)) begin
      sum = sum - (EPOCH_MOD_W + 1)'(2 * EPOCH_MOD);
    end else if (sum >= (EPOCH_MOD_W + 1)'(EPOCH_MOD)) begin
      sum = sum - (EPOCH_MOD_W + 1)'(EPOCH_MOD);
    end
    if (mode_has_b1i_data(mode)) begin
      has_grid = nh_valid;
      residue  = sum[EPOCH_MOD_W-1:0];
    end else begin
      has_grid = mode_has_primary_grid(mode) && length_allowed(LENGTHS_DIVIDE_10, epochs_cur);
      residue  = epoch_mod;
    end
    return has_grid && residue_on_length(residue, epochs_cur);
  endfunction

endpackage
