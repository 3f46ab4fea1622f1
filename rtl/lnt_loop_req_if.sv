// Loop updates from lnt_chan_seq to lnt_loop
interface lnt_loop_req_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  loop_req_t req;

  modport source(output valid, input ready, output req);

  modport sink(input valid, output ready, input req);
endinterface
