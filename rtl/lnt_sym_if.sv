// Symbol sums from lnt_dump to the record formatter
interface lnt_sym_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  sym_t sym;

  modport source(output valid, input ready, output sym);

  modport sink(input valid, output ready, input sym);
endinterface
