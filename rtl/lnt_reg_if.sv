// Register bus from lnt_regs to the unit that owns an address window
interface lnt_reg_if;
  import lnt_pkg::*;

  logic req_valid;
  logic req_ready;
  logic req_write;
  reg_addr_t req_addr;
  reg_data_t req_wdata;
  logic [REG_STRB_W-1:0] req_wstrb;

  logic rsp_valid;
  reg_data_t rsp_rdata;
  logic rsp_error;

  modport master(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_wdata,
      output req_wstrb,
      input rsp_valid,
      input rsp_rdata,
      input rsp_error
  );

  modport slave(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      output rsp_valid,
      output rsp_rdata,
      output rsp_error
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      input rsp_valid,
      input rsp_rdata,
      input rsp_error
  );
endinterface
