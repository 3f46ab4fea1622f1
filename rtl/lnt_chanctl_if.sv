// Channel run status from lnt_nco and stop requests from lnt_chan_seq
interface lnt_chanctl_if;
  import lnt_pkg::*;

  // NCO_STATUS of each channel: RUN (0 stopped, 1 starting, 2 running), START_LATE, GEN
  logic [NUM_CHANNELS-1:0][1:0] run;
  logic [NUM_CHANNELS-1:0] start_late;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen;

  // one-cycle pulse per channel, acts as an NCO_START STOP
  logic [NUM_CHANNELS-1:0] stop;

  // one-cycle pulse per channel for a host NCO_START STOP, stopped channels included,
  // in the cycle the run status shows the stop
  logic [NUM_CHANNELS-1:0] host_stop;

  modport nco(output run, output start_late, output gen, output host_stop, input stop);

  modport seq(input run, input start_late, input gen, input host_stop, output stop);

  // the loop drops work of a generation that is no longer the channel's
  modport loop(input gen);
endinterface
