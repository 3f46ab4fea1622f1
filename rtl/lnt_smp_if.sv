// Sample stream from lnt_smp_in; the slot scheduler pulls, acquisition watches
interface lnt_smp_if;
  import lnt_pkg::*;

  logic valid;
  logic ready;
  sample_t sample;

  modport source(output valid, input ready, output sample);

  modport sink(input valid, output ready, input sample);

  modport monitor(input valid, input ready, input sample);
endinterface
