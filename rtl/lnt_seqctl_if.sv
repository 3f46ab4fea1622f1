// Per-channel sequencer levels read by lnt_nco, lnt_dump and lnt_disc
interface lnt_seqctl_if;
  import lnt_pkg::*;

  // HANDOFF or PULL_IN: one epoch per integration
  logic [NUM_CHANNELS-1:0] single_epoch;

  // pilot polarity confirmed: B1C modes may integrate past 10 epochs
  logic [NUM_CHANNELS-1:0] pilot_confirmed;

  modport source(output single_epoch, output pilot_confirmed);

  modport sink(input single_epoch, input pilot_confirmed);
endinterface
