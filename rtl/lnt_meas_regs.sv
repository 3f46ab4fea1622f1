// Measurement register window: enable, busy flag and the epoch count
module lnt_meas_regs
  import lnt_pkg::*;
  import lnt_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    input  logic busy,
    input  logic epoch_taken,
    output logic enable
);

  localparam int unsigned CFG_EN_BIT = 0;

  typedef struct packed {
    logic [REG_DATA_W-2:0] reserved;
    logic en;
  } cfg_reg_t;

  typedef struct packed {
    logic [REG_DATA_W-2:0] reserved;
    logic busy;
  } status_reg_t;

  logic access;
  logic [MEAS_OFFSET_W-1:0] offset;
  logic in_window;
  logic aligned;
  logic full_strobe;

  logic hit_cfg;
  logic hit_status;
  logic hit_epochs;
  logic mapped;
  logic read_only;
  logic error;
  logic write_ok;

  logic enable_q;
  reg_data_t epochs_q;
  reg_data_t read_data;

  // Decode
  assign reg_bus.req_ready = rst_n;
  assign access = reg_bus.req_valid && reg_bus.req_ready;
  assign offset = reg_bus.req_addr[MEAS_OFFSET_W-1:0];
  assign in_window =
      reg_bus.req_addr[REG_ADDR_W-1:MEAS_OFFSET_W] == MEAS_BASE[REG_ADDR_W-1:MEAS_OFFSET_W];
  assign aligned = offset[1:0] == 2'b00;
  assign full_strobe = reg_bus.req_wstrb == '1;

  assign hit_cfg = offset == MEAS_CFG;
  assign hit_status = offset == MEAS_STATUS;
  assign hit_epochs = offset == MEAS_EPOCHS;

  assign mapped = hit_cfg || hit_status || hit_epochs;
  assign read_only = hit_status || hit_epochs;

  assign error = !in_window || !aligned || !mapped ||
      (reg_bus.req_write && (!full_strobe || read_only));
  assign write_ok = access && reg_bus.req_write && !error;

  // MEAS_CFG
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (write_ok && hit_cfg) begin
      enable_q <= reg_bus.req_wdata[CFG_EN_BIT];
    end
  end

  assign enable = enable_q;

  // MEAS_EPOCHS wraps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epochs_q <= '0;
    end else if (epoch_taken) begin
      epochs_q <= epochs_q + 1'b1;
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    if (hit_cfg) begin
      read_data = cfg_reg_t'{en: enable_q, default: '0};
    end
    if (hit_status) begin
      read_data = status_reg_t'{busy: busy, default: '0};
    end
    if (hit_epochs) begin
      read_data = epochs_q;
    end
  end

  // Response, one cycle after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_bus.rsp_valid <= 1'b0;
      reg_bus.rsp_error <= 1'b0;
      reg_bus.rsp_rdata <= '0;
    end else begin
      reg_bus.rsp_valid <= access;
      if (access) begin
        reg_bus.rsp_error <= error;
        reg_bus.rsp_rdata <= (error || reg_bus.req_write) ? '0 : read_data;
      end
    end
  end

endmodule
