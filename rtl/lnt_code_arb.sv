// Code SRAM and its one port. Refills, acquisition reads and host accesses
// share the port with fixed priority in that order, except that a host access
// that has waited HOST_WAIT_LIMIT cycles becomes urgent: it goes ahead of
// acquisition reads, and the refill picker holds until the refill reads
// already picked have passed, so the host is granted within three more
// cycles. The winner of a cycle is registered into the SRAM inputs, and its
// read data comes back two cycles after the grant, routed by the owner kept
// beside the access.
module lnt_code_arb
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Refill reads
    input  logic                        fill_read_valid,
    input  logic      [CODE_ADDR_W-1:0] fill_read_addr,
    input  fill_tag_t                   fill_read_tag,
    output logic                        fill_valid,
    output fill_tag_t                   fill_tag,
    output logic      [     WORD_W-1:0] fill_word,

    // Acquisition reads
           lnt_chip_req_if.sink                                         acq_port,
    input  logic                [NUM_CODE_ENTRIES-1:0][CODE_ADDR_W-1:0] code_base,
    output logic                                                        acq_busy,
    output logic                                                        fill_hold,

    // Host accesses
    input  logic                   host_valid,
    input  logic                   host_write,
    input  logic [CODE_ADDR_W-1:0] host_addr,
    input  logic [     WORD_W-1:0] host_wdata,
    output logic                   host_grant,
    output logic                   host_rvalid,
    output logic [     WORD_W-1:0] host_rdata
);

  logic acq_grant;
  logic [CODE_ADDR_W-1:0] acq_addr;
  logic [HOST_WAIT_W-1:0] host_wait_q;
  logic host_urgent;

  logic port_enable_q;
  logic port_write_q;
  logic [CODE_ADDR_W-1:0] port_addr_q;
  logic [WORD_W-1:0] port_wdata_q;
  owner_e port_owner_q;
  fill_tag_t port_tag_q;

  owner_e read_owner_q;
  fill_tag_t read_tag_q;
  logic [WORD_W-1:0] ram_rdata;

  // Priority
  assign host_urgent = host_valid && (host_wait_q == HOST_WAIT_W'(HOST_WAIT_LIMIT));
  assign acq_port.req_ready = rst_n && !fill_read_valid && !host_urgent;
  assign acq_grant = acq_port.req_valid && acq_port.req_ready;
  assign host_grant = rst_n && host_valid && !fill_read_valid &&
      (host_urgent || !acq_port.req_valid);

  assign fill_hold = host_urgent;

  // Cycles the host access has waited
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (!host_valid || host_grant) begin
      host_wait_q <= '0;
    end else if (!host_urgent) begin
      host_wait_q <= host_wait_q + 1'b1;
    end
  end

  assign acq_addr = code_base[acq_port.req_entry] + CODE_ADDR_W'(acq_port.req_chip >> BUFFER_W);

  // Port registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
      port_write_q  <= 1'b0;
      port_owner_q  <= OWNER_NONE;
    end else begin
      port_enable_q <= fill_read_valid || acq_grant || host_grant;
      port_write_q  <= host_grant && host_write;
      if (fill_read_valid) begin
        port_owner_q <= OWNER_PREFETCH;
      end else if (acq_grant) begin
        port_owner_q <= OWNER_ACQ;
      end else if (host_grant && !host_write) begin
        port_owner_q <= OWNER_HOST;
      end else begin
        port_owner_q <= OWNER_NONE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_read_valid) begin
      port_addr_q <= fill_read_addr;
    end else if (acq_grant) begin
      port_addr_q <= acq_addr;
    end else begin
      port_addr_q <= host_addr;
    end
    port_wdata_q <= host_wdata;
    port_tag_q   <= fill_read_tag;
  end

  lnt_ram_1p #(
      .DEPTH(CODE_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk   (clk),
      .enable(port_enable_q),
      .write (port_write_q),
      .addr  (port_addr_q),
      .wdata (port_wdata_q),
      .rdata (ram_rdata)
  );

  // Read data routing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owner_q <= OWNER_NONE;
    end else begin
      read_owner_q <= port_owner_q;
    end
  end

  always_ff @(posedge clk) begin
    read_tag_q <= port_tag_q;
  end

  assign fill_valid = read_owner_q == OWNER_PREFETCH;
  assign fill_tag = read_tag_q;
  assign fill_word = ram_rdata;

  assign acq_port.rsp_valid = read_owner_q == OWNER_ACQ;
  assign acq_port.rsp_chips = ram_rdata;

  assign host_rvalid = read_owner_q == OWNER_HOST;
  assign host_rdata = ram_rdata;

  assign acq_busy = acq_port.req_valid || (port_owner_q == OWNER_ACQ) ||
      (read_owner_q == OWNER_ACQ);

endmodule
