// Register offsets, constants and RAM entry types of the measurement unit
package lnt_meas_pkg;
  import lnt_pkg::*;

  // Register offsets in the measurement window
  localparam int unsigned MEAS_OFFSET_W = 12;
  localparam logic [MEAS_OFFSET_W-1:0] MEAS_CFG = 12'h000;
  localparam logic [MEAS_OFFSET_W-1:0] MEAS_STATUS = 12'h004;
  localparam logic [MEAS_OFFSET_W-1:0] MEAS_EPOCHS = 12'h008;

  // Delay units
  localparam int unsigned TS_PER_TICK = 14;
  localparam int unsigned PRIMARY_EPOCHS = TICKS_B1C / TICKS_B1I;
  localparam int unsigned FRAME_TS = EPOCHS_PER_FRAME * TICKS_B1I * TS_PER_TICK;
  localparam int unsigned FRAME_TICKS_W = 26;
  localparam int unsigned EPOCH_TICK_W = 11;

  // Latched state kept for the records, one entry per channel
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [TICK_W-1:0] code_tick;
    logic [FRAC_W-1:0] code_frac;
    logic [PHASE_W-1:0] b1c_phase;
    logic [CYCLES_W-1:0] b1c_cycles;
    logic [FREQ_W-1:0] b1c_freq;
    logic [PHASE_W-1:0] b1i_phase;
    logic [CYCLES_W-1:0] b1i_cycles;
    logic [FREQ_W-1:0] b1i_freq;
  } meas_entry_t;

  // Combined delay of one channel, integer and fraction of T_s
  typedef struct packed {
    logic [COMB_INT_W-1:0] whole;
    logic [FRAC_W-1:0] frac;
  } meas_delay_t;

endpackage
