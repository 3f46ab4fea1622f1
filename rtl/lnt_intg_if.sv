// Completed integrations from lnt_dump's queue to lnt_disc
interface lnt_intg_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  intg_t intg;

  modport source(output valid, input ready, output intg);

  modport sink(input valid, output ready, input intg);
endinterface
