// Discriminator register window: C/N0 offset and lock filter shift
module lnt_disc_regs
  import lnt_pkg::*;
  import lnt_disc_pkg::SCALE_W;
  import lnt_disc_pkg::SMOOTH_SHIFT_W;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    output logic signed [       SCALE_W-1:0] cn0_scale,
    output logic        [SMOOTH_SHIFT_W-1:0] lock_shift
);

  localparam int unsigned OFFSET_W = 12;

  localparam logic [OFFSET_W-1:0] CN0_SCALE_OFFSET = 12'h000;
  localparam logic [OFFSET_W-1:0] LOCK_FILTER_OFFSET = 12'h004;

  localparam logic [SMOOTH_SHIFT_W-1:0] SHIFT_RESET = 4'd4;
  localparam logic [SMOOTH_SHIFT_W-1:0] SHIFT_MIN = 4'd1;
  localparam logic [SMOOTH_SHIFT_W-1:0] SHIFT_MAX = 4'd10;

  logic access;
  logic [OFFSET_W-1:0] offset;
  logic in_window;
  logic aligned;
  logic full_strobe;

  logic hit_cn0_scale;
  logic hit_lock_filter;
  logic mapped;
  logic refused;
  logic error;
  logic write_ok;

  logic [SMOOTH_SHIFT_W-1:0] write_shift;
  reg_data_t read_data;

  // Decode
  assign reg_bus.req_ready = rst_n;
  assign access = reg_bus.req_valid && reg_bus.req_ready;
  assign offset = reg_bus.req_addr[OFFSET_W-1:0];
  assign in_window = reg_bus.req_addr[REG_ADDR_W-1:OFFSET_W] == DISC_BASE[REG_ADDR_W-1:OFFSET_W];
  assign aligned = offset[1:0] == 2'b00;
  assign full_strobe = reg_bus.req_wstrb == '1;

  assign hit_cn0_scale = offset == CN0_SCALE_OFFSET;
  assign hit_lock_filter = offset == LOCK_FILTER_OFFSET;
  assign mapped = hit_cn0_scale || hit_lock_filter;

  // Refused values
  assign write_shift = reg_bus.req_wdata[SMOOTH_SHIFT_W-1:0];
  assign refused = hit_lock_filter && ((write_shift < SHIFT_MIN) || (write_shift > SHIFT_MAX));

  assign error = !in_window || !aligned || !mapped ||
      (reg_bus.req_write && (!full_strobe || refused));
  assign write_ok = access && reg_bus.req_write && !error;

  // Writable registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cn0_scale  <= '0;
      lock_shift <= SHIFT_RESET;
    end else if (write_ok) begin
      if (hit_cn0_scale) begin
        cn0_scale <= signed'(reg_bus.req_wdata[SCALE_W-1:0]);
      end
      if (hit_lock_filter) begin
        lock_shift <= write_shift;
      end
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    if (hit_cn0_scale) begin
      read_data = REG_DATA_W'(unsigned'(cn0_scale));
    end
    if (hit_lock_filter) begin
      read_data = REG_DATA_W'(lock_shift);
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
