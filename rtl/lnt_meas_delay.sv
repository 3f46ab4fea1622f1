// Combined delay of one latched channel per cycle, in five stages. We never
// form the 61-bit code delay c: its low 32 bits only decide the rounding carry,
// so the integer part comes from the tick count times 14 plus a small
// adjustment. The result lies within T_s/2 of c, so the frame reduction is a
// single conditional add or subtract.
module lnt_meas_delay
  import lnt_pkg::*;
  import lnt_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [ CHAN_W-1:0] in_channel,
    input logic               in_last,
    input logic [EPOCH_W-1:0] in_epoch,
    input logic [ TICK_W-1:0] in_tick,
    input logic [ FRAC_W-1:0] in_frac,
    input logic [PHASE_W-1:0] in_b1c_phase,
    input logic [PHASE_W-1:0] in_b1i_phase,

    output logic                     out_valid,
    output logic        [CHAN_W-1:0] out_channel,
    output logic                     out_last,
    output meas_delay_t              out_delay
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned FRAC_TS_W = FRAC_W + 4;
  localparam int unsigned ROUND_W = FRAC_W + 2;
  localparam int unsigned ADJUST_W = 6;
  localparam int unsigned WHOLE_W = COMB_INT_W + 2;

  localparam logic [ROUND_W-1:0] HALF_TS = ROUND_W'(64'd1 << (FRAC_W - 1));
  localparam logic signed [WHOLE_W-1:0] FRAME = WHOLE_W'(FRAME_TS);

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic last;
  } tag_t;

  logic [STAGES-1:0] valid_q;
  tag_t [STAGES-1:0] tag_q;

  logic [TICK_W-1:0] primary_base;
  logic [PHASE_W-1:0] phase_diff;
  logic [FRAC_W-1:0] sub_delay;

  logic [EPOCH_TICK_W-1:0] epoch_tick_1;
  logic [FRAME_TICKS_W-1:0] epoch_ticks_1;
  logic [FRAC_TS_W-1:0] frac_ts_1;
  logic [FRAC_W-1:0] sub_delay_1;

  logic [FRAME_TICKS_W-1:0] ticks_2;
  logic signed [ROUND_W-1:0] round_2;
  logic [FRAC_TS_W-FRAC_W-1:0] frac_carry_2;
  logic [FRAC_W-1:0] sub_delay_2;

  logic signed [WHOLE_W-1:0] ticks_ts_3;
  logic signed [ADJUST_W-1:0] adjust_3;
  logic [FRAC_W-1:0] sub_delay_3;

  logic [ADJUST_W:0] adjust_low;
  logic [WHOLE_W-ADJUST_W-1:0] ticks_high;
  logic [WHOLE_W-ADJUST_W-1:0] ticks_high_up;
  logic [WHOLE_W-ADJUST_W-1:0] ticks_high_down;
  logic [WHOLE_W-ADJUST_W-1:0] whole_high;

  logic signed [WHOLE_W-1:0] whole_4;
  logic [FRAC_W-1:0] sub_delay_4;

  meas_delay_t delay_5;

  // Valid and channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q  <= {valid_q[STAGES-2:0], in_valid};
      tag_q[0] <= tag_t'{channel: in_channel, last: in_last};
      for (int unsigned s = 1; s < STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_channel = tag_q[STAGES-1].channel;
  assign out_last = tag_q[STAGES-1].last;

  // Stage 1: tick within the epoch, epoch and fraction scaled, subcarrier delay
  // In modes 2 to 5 the tick count spans ten epochs, so the base of the epoch
  // is found by comparing against the nine inner epoch edges.
  always_comb begin
    primary_base = '0;
    for (int unsigned e = 1; e < PRIMARY_EPOCHS; e++) begin
      if (in_tick >= TICK_W'(e * TICKS_B1I)) begin
        primary_base = TICK_W'(e * TICKS_B1I);
      end
    end
  end

  // s = 2 (Phi_C - Phi_I) - 1/2 wraps to the top bit of the difference flipped
  assign phase_diff = in_b1c_phase - in_b1i_phase;
  assign sub_delay  = {~phase_diff[PHASE_W-2], phase_diff[PHASE_W-3:0], 1'b0};

  // Times 2046 and 14 as 2048 - 2 and 16 - 2
  always_ff @(posedge clk) begin
    if (in_valid) begin
      epoch_tick_1 <= EPOCH_TICK_W'(in_tick - primary_base);
      epoch_ticks_1 <= (FRAME_TICKS_W'(in_epoch) << 11) - (FRAME_TICKS_W'(in_epoch) << 1);
      frac_ts_1 <= (FRAC_TS_W'(in_frac) << 4) - (FRAC_TS_W'(in_frac) << 1);
      sub_delay_1 <= sub_delay;
    end
  end

  // Stage 2: ticks into the frame, rounding of the fraction against s
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      ticks_2 <= epoch_ticks_1 + FRAME_TICKS_W'(epoch_tick_1);
      round_2 <= $signed(ROUND_W'(frac_ts_1[FRAC_W-1:0]) + HALF_TS - ROUND_W'(sub_delay_1));
      frac_carry_2 <= frac_ts_1[FRAC_TS_W-1:FRAC_W];
      sub_delay_2 <= sub_delay_1;
    end
  end

  // Stage 3: ticks in T_s, whole T_s carried out of the fraction
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ticks_ts_3 <= $signed((WHOLE_W'(ticks_2) << 4) - (WHOLE_W'(ticks_2) << 1));
      adjust_3 <= $signed(ADJUST_W'(frac_carry_2)) + ADJUST_W'(round_2 >>> FRAC_W);
      sub_delay_3 <= sub_delay_2;
    end
  end

  // Stage 4: rounded integer w, from -1 to the frame length
  // The adjustment is added to the low bits alone. Its carry and sign then
  // pick the high bits, their increment or their decrement, so no carry runs
  // the full width behind the small adder.
  assign adjust_low = {1'b0, ticks_ts_3[ADJUST_W-1:0]} + {1'b0, adjust_3};
  assign ticks_high = ticks_ts_3[WHOLE_W-1:ADJUST_W];
  assign ticks_high_up = ticks_high + 1'b1;
  assign ticks_high_down = ticks_high - 1'b1;

  always_comb begin
    whole_high = ticks_high;
    if (adjust_low[ADJUST_W] && !adjust_3[ADJUST_W-1]) begin
      whole_high = ticks_high_up;
    end else if (!adjust_low[ADJUST_W] && adjust_3[ADJUST_W-1]) begin
      whole_high = ticks_high_down;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      whole_4 <= $signed({whole_high, adjust_low[ADJUST_W-1:0]});
      sub_delay_4 <= sub_delay_3;
    end
  end

  // Stage 5: reduce modulo the frame
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (whole_4 < 0) begin
        delay_5.whole <= COMB_INT_W'($unsigned(whole_4 + FRAME));
      end else if (whole_4 >= FRAME) begin
        delay_5.whole <= COMB_INT_W'($unsigned(whole_4 - FRAME));
      end else begin
        delay_5.whole <= COMB_INT_W'($unsigned(whole_4));
      end
      delay_5.frac <= sub_delay_4;
    end
  end

  assign out_delay = delay_5;

endmodule
