// Shadow register writes from lnt_loop to lnt_nco, and the loop's frequency registers
interface lnt_shadow_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  shadow_wr_t write;

  // LOOP_F_TICK, which bounds the slew rate and advances the acquisition replica
  logic [FREQ_W-1:0] f_tick;
  // LOOP_F_SC, the B1I subcarrier offset of the handoff words and the B1I search center
  logic [FREQ_W-1:0] f_sc;

  modport source(output valid, input ready, output write, output f_tick, output f_sc);

  modport sink(input valid, output ready, input write, input f_tick);

  // lnt_chan_seq and lnt_acq read the two frequency registers only
  modport params(input f_tick, input f_sc);
endinterface
