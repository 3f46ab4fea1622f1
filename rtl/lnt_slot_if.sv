// Slot streams of the three engines: lnt_nco to lnt_code_mem, and lnt_code_mem to lnt_corr
interface lnt_slot_if;
  import lnt_pkg::*;

  logic [NUM_ENGINES-1:0] valid;
  slot_t [NUM_ENGINES-1:0] slot;

  modport source(output valid, output slot);

  modport sink(input valid, input slot);
endinterface
