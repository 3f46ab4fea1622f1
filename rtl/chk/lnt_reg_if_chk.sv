// Register bus assertions, one request outstanding and exactly one response per request
module lnt_reg_if_chk
  import lnt_pkg::*;
#(
    parameter int unsigned RSP_TIMEOUT = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic                       req_valid,
    input logic                       req_ready,
    input logic                       req_write,
    input reg_addr_t                  req_addr,
    input reg_data_t                  req_wdata,
    input logic      [REG_STRB_W-1:0] req_wstrb,

    input logic      rsp_valid,
    input reg_data_t rsp_rdata,
    input logic      rsp_error
);

  localparam int unsigned WAIT_W = $clog2(RSP_TIMEOUT + 1);

  logic req_accept;
  logic outstanding;
  logic write_open;
  logic rsp_write;
  logic [WAIT_W-1:0] wait_cycles;

  assign req_accept = req_valid && req_ready;
  assign rsp_write  = req_accept ? req_write : write_open;

  // Request taken and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      write_open  <= 1'b0;
      wait_cycles <= '0;
    end else begin
      if (req_accept && !rsp_valid) begin
        outstanding <= 1'b1;
      end else if (rsp_valid) begin
        outstanding <= 1'b0;
      end

      if (req_accept) begin
        write_open <= req_write;
      end

      if (outstanding && !rsp_valid) begin
        wait_cycles <= wait_cycles + 1'b1;
      end else begin
        wait_cycles <= '0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Checked from the second cycle of reset, since the first edge is the one that resets the master
  a_no_request_in_reset :
  assert property (!rst_n ##1 !rst_n |-> !req_valid);

  a_known_handshakes :
  assert property (disable iff (!rst_n) !$isunknown({req_valid, rsp_valid}));

  // Request held with a stable payload until taken
  a_req_stable :
  assert property (disable iff (!rst_n) rst_n && req_valid && !req_ready |=> req_valid && $stable(
      req_write
  ) && $stable(
      req_addr
  ) && $stable(
      req_wdata
  ) && $stable(
      req_wstrb
  ));

  // One request outstanding
  a_one_outstanding :
  assert property (disable iff (!rst_n) outstanding |-> !req_valid);

  // A response belongs to a request taken in this cycle or earlier, and comes once
  a_rsp_has_request :
  assert property (disable iff (!rst_n) rsp_valid |-> outstanding || req_accept);

  a_rsp_in_time :
  assert property (disable iff (!rst_n) wait_cycles < WAIT_W'(RSP_TIMEOUT));

  a_rsp_known :
  assert property (disable iff (!rst_n) rsp_valid |-> !$isunknown(rsp_error));

  a_read_data_known :
  assert property (disable iff (!rst_n) rsp_valid && !rsp_write |-> !$isunknown(rsp_rdata));

  c_refused :
  cover property (disable iff (!rst_n) rsp_valid && rsp_error);

endmodule
