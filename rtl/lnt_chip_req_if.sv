// Word requests to lnt_code_mem from acquisition (code words) or lnt_dump (secondary chips)
interface lnt_chip_req_if;
  import lnt_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [CODE_ENTRY_W-1:0] req_entry;
  logic [16:0] req_chip;

  logic rsp_valid;
  logic [31:0] rsp_chips;

  // entries of the code table whose length is a B1I or a B1C code
  logic [NUM_CODE_ENTRIES-1:0] entry_b1i;
  logic [NUM_CODE_ENTRIES-1:0] entry_b1c;

  modport source(
      output req_valid,
      input req_ready,
      output req_entry,
      output req_chip,
      input rsp_valid,
      input rsp_chips,
      input entry_b1i,
      input entry_b1c
  );

  modport sink(
      input req_valid,
      output req_ready,
      input req_entry,
      input req_chip,
      output rsp_valid,
      output rsp_chips,
      output entry_b1i,
      output entry_b1c
  );
endinterface
