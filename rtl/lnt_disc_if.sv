// Discriminator records from lnt_disc to lnt_chan_seq
interface lnt_disc_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  disc_t disc;

  modport source(output valid, input ready, output disc);

  modport sink(input valid, output ready, input disc);
endinterface
