// Discriminator records from lnt_disc to lnt_chan_seq
interface lnt_disc_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  disc_t disc;

  // Channels with a record taken by lnt_chan_seq whose loop request has not
  // left yet. lnt_disc starts no integration of these channels.
  logic [NUM_CHANNELS-1:0] seq_busy;

  modport source(output valid, input ready, output disc, input seq_busy);

  modport sink(input valid, output ready, input disc, output seq_busy);
endinterface
