// Measurement records from lnt_meas to the record formatter
interface lnt_meas_rec_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  meas_rec_t rec;

  modport source(output valid, input ready, output rec);

  modport sink(input valid, output ready, input rec);
endinterface
