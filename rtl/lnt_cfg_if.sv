// Global control and per-channel configuration from lnt_regs
interface lnt_cfg_if;
  import lnt_pkg::*;

  global_ctrl_t ctrl;
  chan_cfg_t [NUM_CHANNELS-1:0] chan;

  // IRQ status bit SAMPLE_GAP, the gap flag of measurement records
  logic gap;

  modport source(output ctrl, output chan, output gap);

  modport sink(input ctrl, input chan, input gap);
endinterface
