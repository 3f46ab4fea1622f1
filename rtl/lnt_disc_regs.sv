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

  logic [OFFSET_W-1:0] offset;

  logic hit_cn0_scale;
  logic hit_lock_filter;
  logic mapped;
  logic refused;
  logic write_ok;

  logic [SMOOTH_SHIFT_W-1:0] write_shift;
  reg_data_t read_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;

  lnt_reg_slave #(
      .BASE(DISC_BASE),
      .OFFSET_W(OFFSET_W)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(reg_bus),
      .mapped(mapped),
      .read_only(1'b0),
      .refused(refused),
      .read_data(read_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  // Decode
  assign hit_cn0_scale = offset == CN0_SCALE_OFFSET;
  assign hit_lock_filter = offset == LOCK_FILTER_OFFSET;
  assign mapped = hit_cn0_scale || hit_lock_filter;

  // Refused values
  assign write_shift = reg_bus.req_wdata[SMOOTH_SHIFT_W-1:0];
  assign refused = hit_lock_filter && ((write_shift < SHIFT_MIN) || (write_shift > SHIFT_MAX));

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

endmodule
