// Partial-sum FIFO outputs of the three engines to lnt_dump
interface lnt_psum_if;
  import lnt_pkg::*;

  logic [NUM_ENGINES-1:0] valid;
  logic [NUM_ENGINES-1:0] ready;
  psum_t [NUM_ENGINES-1:0] psum;

  modport source(output valid, input ready, output psum);

  modport sink(input valid, output ready, input psum);
endinterface
