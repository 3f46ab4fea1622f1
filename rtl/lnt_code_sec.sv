// Secondary-code SRAM and its port, shared by the integrate-and-dump unit and
// the host. Dump reads go first, but a host access that has waited
// HOST_WAIT_LIMIT cycles for them takes the next cycle. Read data comes back
// two cycles after the grant.
module lnt_code_sec
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

          lnt_chip_req_if.sink                                       sec_port,
    input logic                [NUM_SEC_ENTRIES-1:0][SEC_ADDR_W-1:0] sec_base,

    input  logic                  host_valid,
    input  logic                  host_write,
    input  logic [SEC_ADDR_W-1:0] host_addr,
    input  logic [    WORD_W-1:0] host_wdata,
    output logic                  host_grant,
    output logic                  host_rvalid,
    output logic [    WORD_W-1:0] host_rdata
);

  typedef enum logic [1:0] {
    SEC_NONE = 2'd0,
    SEC_DUMP = 2'd1,
    SEC_HOST = 2'd2
  } sec_owner_e;

  logic dump_grant;
  logic [SEC_ADDR_W-1:0] dump_addr;
  logic [HOST_WAIT_W-1:0] host_wait_q;
  logic host_urgent;

  logic port_enable_q;
  logic port_write_q;
  logic [SEC_ADDR_W-1:0] port_addr_q;
  logic [WORD_W-1:0] port_wdata_q;
  sec_owner_e port_owner_q;
  sec_owner_e read_owner_q;
  logic [WORD_W-1:0] ram_rdata;

  // Priority
  assign host_urgent = host_valid && (host_wait_q == HOST_WAIT_W'(HOST_WAIT_LIMIT));
  assign sec_port.req_ready = rst_n && !host_urgent;
  assign dump_grant = sec_port.req_valid && sec_port.req_ready;
  assign host_grant = rst_n && host_valid && (host_urgent || !sec_port.req_valid);

  // Cycles the waiting host access has given to dump reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (!host_valid || host_grant) begin
      host_wait_q <= '0;
    end else if (dump_grant) begin
      host_wait_q <= host_wait_q + 1'b1;
    end
  end

  assign dump_addr = sec_base[sec_port.req_entry] + SEC_ADDR_W'(sec_port.req_chip >> BUFFER_W);

  // Port registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
      port_write_q  <= 1'b0;
      port_owner_q  <= SEC_NONE;
    end else begin
      port_enable_q <= dump_grant || host_grant;
      port_write_q  <= !dump_grant && host_grant && host_write;
      if (dump_grant) begin
        port_owner_q <= SEC_DUMP;
      end else if (host_grant && !host_write) begin
        port_owner_q <= SEC_HOST;
      end else begin
        port_owner_q <= SEC_NONE;
      end
    end
  end

  always_ff @(posedge clk) begin
    port_addr_q  <= dump_grant ? dump_addr : host_addr;
    port_wdata_q <= host_wdata;
  end

  lnt_ram_1p #(
      .DEPTH(SEC_WORDS),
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
      read_owner_q <= SEC_NONE;
    end else begin
      read_owner_q <= port_owner_q;
    end
  end

  assign sec_port.rsp_valid = read_owner_q == SEC_DUMP;
  assign sec_port.rsp_chips = ram_rdata;
  assign host_rvalid = read_owner_q == SEC_HOST;
  assign host_rdata = ram_rdata;

endmodule
