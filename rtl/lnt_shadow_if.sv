// Shadow register writes from lnt_loop to lnt_nco
interface lnt_shadow_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  shadow_wr_t write;

  // LOOP_F_TICK, which bounds the slew rate
  logic [FREQ_W-1:0] f_tick;

  modport source(output valid, input ready, output write, output f_tick);

  modport sink(input valid, output ready, input write, input f_tick);
endinterface
