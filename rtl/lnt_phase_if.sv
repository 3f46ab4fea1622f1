// Written secondary-code phases from lnt_dump's registers, taken by lnt_nco at each dump
interface lnt_phase_if;
  import lnt_pkg::*;

  logic [NUM_CHANNELS-1:0] nh_valid;
  logic [NUM_CHANNELS-1:0][NH_OFFSET_W-1:0] nh_offset;
  logic [NUM_CHANNELS-1:0] sec_valid;
  logic [NUM_CHANNELS-1:0][SEC_OFFSET_W-1:0] sec_offset;
  logic [MAX_EPOCHS-1:0] nh_code;

  modport source(output nh_valid, output nh_offset, output sec_valid, output sec_offset,
                 output nh_code);

  modport sink(input nh_valid, input nh_offset, input sec_valid, input sec_offset,
               input nh_code);
endinterface
