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

  logic [MEAS_OFFSET_W-1:0] offset;

  logic hit_cfg;
  logic hit_status;
  logic hit_epochs;
  logic mapped;
  logic read_only;
  logic write_ok;

  logic enable_q;
  reg_data_t epochs_q;
  reg_data_t read_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;

  lnt_reg_slave #(
      .BASE(MEAS_BASE),
      .OFFSET_W(MEAS_OFFSET_W)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(reg_bus),
      .mapped(mapped),
      .read_only(read_only),
      .refused(1'b0),
      .read_data(read_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  // Decode
  assign hit_cfg = offset == MEAS_CFG;
  assign hit_status = offset == MEAS_STATUS;
  assign hit_epochs = offset == MEAS_EPOCHS;

  assign mapped = hit_cfg || hit_status || hit_epochs;
  assign read_only = hit_status || hit_epochs;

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

endmodule
