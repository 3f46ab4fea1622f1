// AXI4-Lite protocol assertions on the register slave
module lnt_axil_chk
  import lnt_pkg::*;
#(
    parameter int unsigned AXI_PROT_W = 3,
    parameter int unsigned AXI_RESP_W = 2,
    parameter int unsigned HOLD_LIMIT = 64
) (
    input logic clk_core,
    input logic rst_core_n,

    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic [AXI_PROT_W-1:0] s_axil_awprot,

    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic [REG_DATA_W-1:0] s_axil_wdata,
    input logic [REG_STRB_W-1:0] s_axil_wstrb,

    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [AXI_RESP_W-1:0] s_axil_bresp,

    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic [AXI_PROT_W-1:0] s_axil_arprot,

    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic [REG_DATA_W-1:0] s_axil_rdata,
    input logic [AXI_RESP_W-1:0] s_axil_rresp,

    input logic write_hold
);

  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_LIMIT + 1);

  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  // Accepted requests that still wait for their response
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;
  logic aw_accept;
  logic w_accept;
  logic ar_accept;
  logic b_taken;
  logic r_taken;
  logic [HOLD_COUNT_W-1:0] hold_cycles;

  assign aw_accept = s_axil_awvalid && s_axil_awready;
  assign w_accept  = s_axil_wvalid && s_axil_wready;
  assign ar_accept = s_axil_arvalid && s_axil_arready;
  assign b_taken   = s_axil_bvalid && s_axil_bready;
  assign r_taken   = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(aw_accept) - 2'(b_taken);
      w_open  <= w_open + 2'(w_accept) - 2'(b_taken);
      ar_open <= ar_open + 2'(ar_accept) - 2'(r_taken);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n || !write_hold) begin
      hold_cycles <= '0;
    end else if (hold_cycles != '1) begin
      hold_cycles <= hold_cycles + 1'b1;
    end
  end

  default clocking cb @(posedge clk_core);
  endclocking

  // Ready low in reset
  a_ready_low_in_reset :
  assert property (!rst_core_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_valid_low_in_reset :
  assert property (!rst_core_n |-> !s_axil_bvalid && !s_axil_rvalid);

  a_known_handshakes :
  assert property (disable iff (!rst_core_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ));

  // Every hold property also needs the reset sampled high, because at the edge that ends a
  // one-cycle reset the disable term already sees the reset released.

  // Host side: valid held with a stable payload until ready
  a_aw_stable :
  assert property (disable iff (!rst_core_n)
      rst_core_n && s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ));

  a_w_stable :
  assert property (disable iff (!rst_core_n)
      rst_core_n && s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_stable :
  assert property (disable iff (!rst_core_n)
      rst_core_n && s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ));

  // Slave side: response held with a stable payload until taken
  a_b_stable :
  assert property (disable iff (!rst_core_n)
      rst_core_n && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (disable iff (!rst_core_n)
      rst_core_n && s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // No response without a request
  a_b_has_request :
  assert property (disable iff (!rst_core_n) s_axil_bvalid |-> aw_open != '0 && w_open != '0);

  a_r_has_request :
  assert property (disable iff (!rst_core_n) s_axil_rvalid |-> ar_open != '0);

  // One access per channel in the slave
  // A holding register frees when its access is issued, so one more request per channel may be
  // taken while the previous one still waits for its response.
  a_write_open_limit :
  assert property (disable iff (!rst_core_n) aw_open <= 2'd2 && w_open <= 2'd2);

  a_read_open_limit :
  assert property (disable iff (!rst_core_n) ar_open <= 2'd2);

  // Response codes
  a_bresp_code :
  assert property (disable iff (!rst_core_n)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  a_rresp_code :
  assert property (disable iff (!rst_core_n)
      s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);

  a_refused_read_zero :
  assert property (disable iff (!rst_core_n)
      s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0);

  // A held write response stays hidden, and the hold ends within the access time limit
  a_hold_hides_b :
  assert property (disable iff (!rst_core_n) write_hold |-> !s_axil_bvalid);

  a_hold_bounded :
  assert property (disable iff (!rst_core_n) hold_cycles < HOLD_COUNT_W'(HOLD_LIMIT));

  c_read_during_hold :
  cover property (disable iff (!rst_core_n) write_hold && r_taken);

  c_write_refused :
  cover property (disable iff (!rst_core_n) b_taken && s_axil_bresp == RESP_SLVERR);

  c_read_write_same_cycle :
  cover property (disable iff (!rst_core_n) aw_accept && w_accept && ar_accept);

endmodule
