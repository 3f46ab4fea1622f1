// Shadow register writes from lnt_loop to lnt_nco
interface lnt_shadow_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  shadow_wr_t write;

  modport source(output valid, input ready, output write);

  modport sink(input valid, output ready, input write);
endinterface
