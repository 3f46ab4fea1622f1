// AXI4-Lite slave in front of the register bus
//
// AW, W and AR each land in a holding register of their own, so the host can present them in any
// order. Accesses run one at a time on the register bus, and each channel keeps its response in a
// register of its own until the host takes it, so a read can run while a write response waits and
// the reverse. A read and a write that both wait go in the order in which they became complete,
// and a write goes first when both completed in the same cycle. While write_hold is high the write
// response is kept back, which lets the register file finish a code-SRAM write behind the bus.
module lnt_axil_slave
  import lnt_pkg::*;
#(
    localparam int unsigned AXI_PROT_W = 3,
    localparam int unsigned AXI_RESP_W = 2
) (
    input logic clk_core,
    input logic rst_core_n,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    // Protection bits are ignored, because every register is open to every host.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_PROT_W-1:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_STRB_W-1:0] s_axil_wstrb,

    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [AXI_RESP_W-1:0] s_axil_bresp,

    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_PROT_W-1:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [AXI_RESP_W-1:0] s_axil_rresp,

    lnt_reg_if.master host,
    input logic write_hold
);

  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    SLAVE_IDLE,
    SLAVE_REQUEST,
    SLAVE_WAIT
  } slave_state_e;

  slave_state_e state;

  logic aw_held;
  logic w_held;
  logic ar_held;
  reg_addr_t aw_addr;
  reg_addr_t ar_addr;
  reg_data_t w_data;
  logic [REG_STRB_W-1:0] w_strb;

  logic aw_accept;
  logic w_accept;
  logic ar_accept;
  logic write_pending;
  logic read_pending;
  logic write_pending_next;
  logic read_pending_next;
  logic read_first;
  logic issue_write;
  logic issue_read;

  logic req_write;
  reg_addr_t req_addr;
  reg_data_t req_wdata;
  logic [REG_STRB_W-1:0] req_wstrb;
  logic rsp_done;

  // Responses waiting for the host
  logic b_full;
  logic b_error;
  logic r_full;
  logic r_error;
  reg_data_t r_data;
  logic b_taken;
  logic r_taken;

  // Handshakes
  // The readies are gated with the reset so they are low for the whole reset, also before the
  // first clock edge has cleared the holding registers.
  assign s_axil_awready = rst_core_n & ~aw_held;
  assign s_axil_wready = rst_core_n & ~w_held;
  assign s_axil_arready = rst_core_n & ~ar_held;

  assign aw_accept = s_axil_awvalid & s_axil_awready;
  assign w_accept = s_axil_wvalid & s_axil_wready;
  assign ar_accept = s_axil_arvalid & s_axil_arready;

  // Arbitration
  // The older access goes first even when it still waits for the host to take the response before
  // it, and an access runs only once that response has been taken, so every channel holds at most
  // one response.
  assign write_pending = aw_held & w_held;
  assign read_pending = ar_held;
  assign issue_write = (state == SLAVE_IDLE) & write_pending & ~b_full &
      ~(read_pending & read_first);
  assign issue_read = (state == SLAVE_IDLE) & read_pending & ~r_full &
      ~(write_pending & ~read_first);

  assign write_pending_next = ~issue_write & (aw_held | aw_accept) & (w_held | w_accept);
  assign read_pending_next = ~issue_read & (ar_held | ar_accept);

  // Holding registers
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      read_first <= 1'b0;
    end else begin
      if (aw_accept) begin
        aw_held <= 1'b1;
      end else if (issue_write) begin
        aw_held <= 1'b0;
      end

      if (w_accept) begin
        w_held <= 1'b1;
      end else if (issue_write) begin
        w_held <= 1'b0;
      end

      if (ar_accept) begin
        ar_held <= 1'b1;
      end else if (issue_read) begin
        ar_held <= 1'b0;
      end

      // The read is first only if it was already waiting when the write became complete.
      if (read_pending_next && write_pending_next) begin
        read_first <= read_pending & (~write_pending | read_first);
      end else begin
        read_first <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (aw_accept) begin
      aw_addr <= s_axil_awaddr;
    end
    if (w_accept) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (ar_accept) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Access sequence
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      state <= SLAVE_IDLE;
    end else begin
      case (state)
        SLAVE_IDLE: begin
          if (issue_write || issue_read) begin
            state <= SLAVE_REQUEST;
          end
        end
        SLAVE_REQUEST: begin
          if (host.req_ready) begin
            state <= host.rsp_valid ? SLAVE_IDLE : SLAVE_WAIT;
          end
        end
        SLAVE_WAIT: begin
          if (host.rsp_valid) begin
            state <= SLAVE_IDLE;
          end
        end
        default: begin
          state <= SLAVE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_core) begin
    if (issue_write) begin
      req_write <= 1'b1;
      req_addr  <= aw_addr;
      req_wdata <= w_data;
      req_wstrb <= w_strb;
    end else if (issue_read) begin
      req_write <= 1'b0;
      req_addr  <= ar_addr;
      req_wdata <= '0;
      req_wstrb <= '0;
    end
  end

  assign rsp_done = host.rsp_valid && (state != SLAVE_IDLE);

  // Register bus request
  assign host.req_valid = (state == SLAVE_REQUEST);
  assign host.req_write = req_write;
  assign host.req_addr  = req_addr;
  assign host.req_wdata = req_wdata;
  assign host.req_wstrb = req_wstrb;

  // Responses
  assign b_taken = s_axil_bvalid & s_axil_bready;
  assign r_taken = s_axil_rvalid & s_axil_rready;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      b_full <= 1'b0;
      r_full <= 1'b0;
    end else begin
      if (rsp_done && req_write) begin
        b_full <= 1'b1;
      end else if (b_taken) begin
        b_full <= 1'b0;
      end

      if (rsp_done && !req_write) begin
        r_full <= 1'b1;
      end else if (r_taken) begin
        r_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (rsp_done && req_write) begin
      b_error <= host.rsp_error;
    end
    if (rsp_done && !req_write) begin
      r_error <= host.rsp_error;
      r_data  <= host.rsp_error ? '0 : host.rsp_rdata;
    end
  end

  // The hold rises no later than the response it keeps back and falls once, so BVALID never drops
  // before BREADY.
  assign s_axil_bvalid = rst_core_n & b_full & ~write_hold;
  assign s_axil_bresp  = b_error ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = rst_core_n & r_full;
  assign s_axil_rresp  = r_error ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata  = r_data;

endmodule
