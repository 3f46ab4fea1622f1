// Read port of the NCO words of each integration, lnt_dump to lnt_nco
interface lnt_words_if;
  import lnt_pkg::*;

  logic read;
  logic [CHAN_W-1:0] channel;
  logic parity;
  // one cycle after the read
  force_t data;

  modport source(input read, input channel, input parity, output data);

  modport sink(output read, output channel, output parity, input data);
endinterface
