// Per-channel tracking status from lnt_chan_seq, for measurement records
interface lnt_chstat_if;
  import lnt_pkg::*;

  chan_state_e [NUM_CHANNELS-1:0] state;
  mode_e [NUM_CHANNELS-1:0] mode;
  logic [NUM_CHANNELS-1:0] pll_locked;
  logic [NUM_CHANNELS-1:0] code_locked;
  logic [NUM_CHANNELS-1:0] sc_locked;
  logic [NUM_CHANNELS-1:0][CN0_W-1:0] cn0;

  modport source(output state, output mode, output pll_locked, output code_locked,
                 output sc_locked, output cn0);

  modport sink(input state, input mode, input pll_locked, input code_locked, input sc_locked,
               input cn0);
endinterface
