// Secondary-code phase register writes from lnt_chan_seq to lnt_dump's registers
interface lnt_phase_wr_if;
  import lnt_pkg::*;

  // one write per cycle, no backpressure; a host write in the same cycle wins
  logic valid;
  logic [CHAN_W-1:0] channel;
  // 1 for DUMP_NH_PHASE, 0 for DUMP_SEC_PHASE
  logic nh;
  logic phase_valid;
  logic [SEC_OFFSET_W-1:0] offset;

  modport source(output valid, output channel, output nh, output phase_valid, output offset);

  modport sink(input valid, input channel, input nh, input phase_valid, input offset);
endinterface
