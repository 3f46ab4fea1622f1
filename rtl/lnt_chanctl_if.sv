// Channel run status from lnt_nco and stop requests from lnt_chan_seq
interface lnt_chanctl_if;
  import lnt_pkg::*;

  // NCO_STATUS of each channel: RUN (0 stopped, 1 starting, 2 running), START_LATE, GEN
  logic [NUM_CHANNELS-1:0][1:0] run;
  logic [NUM_CHANNELS-1:0] start_late;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen;

  // one-cycle pulse per channel, acts as an NCO_START STOP
  logic [NUM_CHANNELS-1:0] stop;

  modport nco(output run, output start_late, output gen, input stop);

  modport seq(input run, input start_late, input gen, output stop);
endinterface
