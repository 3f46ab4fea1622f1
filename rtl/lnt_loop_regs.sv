// Loop filter register window: eight coefficient profiles, LOOP_F_SC and LOOP_F_TICK
module lnt_loop_regs
  import lnt_pkg::*;
  import lnt_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    output profile_t [NUM_PROFILES-1:0] profiles,
    output logic     [      FREQ_W-1:0] f_sc,
    output logic     [      FREQ_W-1:0] f_tick
);

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned PROFILE_BLOCK_W = 6;
  localparam int unsigned PROFILE_AREA_W = PROFILE_BLOCK_W + PROFILE_W;
  localparam int unsigned REG_INDEX_W = PROFILE_BLOCK_W - 2;
  localparam int unsigned MANTISSA_LSB = 8;
  localparam int unsigned FLL_LONG_BIT = 8;
  localparam int unsigned ROUNDS_LSB = 12;

  localparam logic [REG_INDEX_W-1:0] PULLIN_AVG_INDEX = REG_INDEX_W'(NUM_COEFS);
  localparam logic [OFFSET_W-1:0] F_SC_OFFSET = 12'h400;
  localparam logic [OFFSET_W-1:0] F_TICK_OFFSET = 12'h404;

  localparam logic [LOG2_W-1:0] PULLIN_LOG2_RESET = 3'd4;
  localparam logic [ROUNDS_W-1:0] PULLIN_ROUNDS_RESET = 2'd1;
  localparam logic [FREQ_W-1:0] F_SC_RESET = 32'h5BA9_2A30;
  localparam logic [FREQ_W-1:0] F_TICK_RESET = 32'h0D18_2A99;

  typedef struct packed {
    logic signed [MANTISSA_W-1:0] mantissa;
    logic [MANTISSA_LSB-COEF_SHIFT_W-1:0] reserved;
    logic [COEF_SHIFT_W-1:0] shift;
  } coef_reg_t;

  profile_t [NUM_PROFILES-1:0] profiles_q;
  logic [FREQ_W-1:0] f_sc_q;
  logic [FREQ_W-1:0] f_tick_q;

  logic [OFFSET_W-1:0] offset;
  logic [PROFILE_W-1:0] profile;
  logic [REG_INDEX_W-1:0] index;
  logic in_profiles;
  logic hit_coef;
  logic hit_pullin_avg;
  logic hit_f_sc;
  logic hit_f_tick;
  logic mapped;
  logic refused;
  logic write_ok;
  coef_t read_coef;
  reg_data_t read_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;

  lnt_reg_slave #(
      .BASE(LOOP_BASE),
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
  assign profile = offset[PROFILE_BLOCK_W+:PROFILE_W];
  assign index = offset[2+:REG_INDEX_W];
  assign in_profiles = offset[OFFSET_W-1:PROFILE_AREA_W] == '0;

  assign hit_coef = in_profiles && (index < REG_INDEX_W'(NUM_COEFS));
  assign hit_pullin_avg = in_profiles && (index == PULLIN_AVG_INDEX);
  assign hit_f_sc = offset == F_SC_OFFSET;
  assign hit_f_tick = offset == F_TICK_OFFSET;

  assign mapped = hit_coef || hit_pullin_avg || hit_f_sc || hit_f_tick;
  assign refused = reg_bus.req_write && hit_pullin_avg &&
      (reg_bus.req_wdata[ROUNDS_LSB+:ROUNDS_W] == '0);
  // Writable registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
        profiles_q[p].coef <= '0;
        profiles_q[p].pullin_log2 <= PULLIN_LOG2_RESET;
        profiles_q[p].fll_long <= 1'b0;
        profiles_q[p].pullin_rounds <= PULLIN_ROUNDS_RESET;
      end
      f_sc_q   <= F_SC_RESET;
      f_tick_q <= F_TICK_RESET;
    end else if (write_ok) begin
      for (int unsigned i = 0; i < NUM_COEFS; i++) begin
        if (hit_coef && (index == REG_INDEX_W'(i))) begin
          profiles_q[profile].coef[i] <= coef_t'{
              mantissa: signed'(reg_bus.req_wdata[REG_DATA_W-1:MANTISSA_LSB]),
              shift: reg_bus.req_wdata[COEF_SHIFT_W-1:0]
          };
        end
      end
      if (hit_pullin_avg) begin
        profiles_q[profile].pullin_log2 <= reg_bus.req_wdata[LOG2_W-1:0];
        profiles_q[profile].fll_long <= reg_bus.req_wdata[FLL_LONG_BIT];
        profiles_q[profile].pullin_rounds <= reg_bus.req_wdata[ROUNDS_LSB+:ROUNDS_W];
      end
      if (hit_f_sc) begin
        f_sc_q <= reg_bus.req_wdata;
      end
      if (hit_f_tick) begin
        f_tick_q <= reg_bus.req_wdata;
      end
    end
  end

  // Read data; the coefficient is selected by compare so the read stays in range
  always_comb begin
    read_coef = '0;
    for (int unsigned i = 0; i < NUM_COEFS; i++) begin
      if (index == REG_INDEX_W'(i)) begin
        read_coef = profiles_q[profile].coef[i];
      end
    end
  end

  always_comb begin
    read_data = '0;
    if (hit_coef) begin
      read_data = coef_reg_t'{
          mantissa: read_coef.mantissa,
          reserved: '0,
          shift: read_coef.shift
      };
    end
    if (hit_pullin_avg) begin
      read_data[LOG2_W-1:0] = profiles_q[profile].pullin_log2;
      read_data[FLL_LONG_BIT] = profiles_q[profile].fll_long;
      read_data[ROUNDS_LSB+:ROUNDS_W] = profiles_q[profile].pullin_rounds;
    end
    if (hit_f_sc) begin
      read_data = f_sc_q;
    end
    if (hit_f_tick) begin
      read_data = f_tick_q;
    end
  end

  assign profiles = profiles_q;
  assign f_sc = f_sc_q;
  assign f_tick = f_tick_q;

endmodule
