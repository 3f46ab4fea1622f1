// Code phase carried to the confirmation snapshot. The replica of the detected
// hypothesis h moves by (S0' - S0) * LOOP_F_TICK / 2^31 half-ticks between the
// two snapshots. The product is reduced modulo 2 L_a * 2^31 bit by bit, with a
// doubling and two conditional subtractions per bit of the sample difference,
// so no wide multiplier or divider is needed. The doubling adds the tick in
// three slices over three cycles, so no carry runs across the whole remainder.
// The result is the first hypothesis of the confirmation pass, 256 before the
// carried phase.
module lnt_acq_align
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               start,
    input  logic [INDEX_W-1:0] delta,
    input  logic [ FREQ_W-1:0] f_tick,
    input  logic [  HYP_W-1:0] hyp,
    input  logic [  HYP_W-1:0] hyp_count,
    output logic               busy,
    output logic [  HYP_W-1:0] pass_pos
);

  localparam int unsigned FRAC_SHIFT = 31;
  localparam int unsigned REM_W = HYP_W + FRAC_SHIFT + 2;
  localparam int unsigned BIT_W = $clog2(INDEX_W);

  // Slices of the remainder for the tick add: two of the tick, then the carry.
  // The low slice is added as the remainder doubles.
  localparam int unsigned SLICE_W = FREQ_W / 2;
  localparam int unsigned TOP_LSB = 2 * SLICE_W;
  localparam int unsigned TOP_W = REM_W - TOP_LSB;

  // Only the bits from FRAC_SHIFT up meet the modulus
  localparam int unsigned WHOLE_W = REM_W - FRAC_SHIFT;

  if (FREQ_W % 2 != 0) begin : g_width_check
    $error("lnt_acq_align needs a tick of an even width");
  end

  typedef enum logic [2:0] {
    ALIGN_IDLE     = 3'd0,
    ALIGN_DOUBLE   = 3'd1,
    ALIGN_ADD_MID  = 3'd2,
    ALIGN_ADD_HIGH = 3'd3,
    ALIGN_REDUCE   = 3'd4,
    ALIGN_ROUND    = 3'd5,
    ALIGN_WRAP     = 3'd6,
    ALIGN_BACK     = 3'd7
  } align_state_e;

  align_state_e state_q;
  logic [INDEX_W-1:0] delta_q;
  logic [BIT_W-1:0] bit_q;
  logic reduce_again_q;
  logic add_tick_q;
  logic carry_q;
  logic [REM_W-1:0] rem_q;
  logic [SLICE_W:0] low_sum;
  logic [SLICE_W:0] mid_sum;
  logic [WHOLE_W:0] reduced;
  logic [HYP_W:0] phase_q;

  // Tick slices with their carries, and the remainder less the modulus with
  // its borrow on top
  assign low_sum = (SLICE_W + 1)'({rem_q[SLICE_W-2:0], 1'b0}) +
      (SLICE_W + 1)'(delta_q[INDEX_W-1] ? f_tick[SLICE_W-1:0] : '0);
  assign mid_sum = (SLICE_W + 1)'(rem_q[TOP_LSB-1:SLICE_W]) +
      (SLICE_W + 1)'(add_tick_q ? f_tick[FREQ_W-1:SLICE_W] : '0) + (SLICE_W + 1)'(carry_q);
  assign reduced = (WHOLE_W + 1)'(rem_q[REM_W-1:FRAC_SHIFT]) - (WHOLE_W + 1)'(hyp_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ALIGN_IDLE;
    end else begin
      case (state_q)
        ALIGN_IDLE: begin
          if (start) begin
            state_q <= ALIGN_DOUBLE;
          end
        end
        ALIGN_DOUBLE: state_q <= ALIGN_ADD_MID;
        ALIGN_ADD_MID: state_q <= ALIGN_ADD_HIGH;
        ALIGN_ADD_HIGH: state_q <= ALIGN_REDUCE;
        ALIGN_REDUCE: begin
          if (!reduce_again_q) begin
            state_q <= (bit_q == '0) ? ALIGN_ROUND : ALIGN_DOUBLE;
          end
        end
        ALIGN_ROUND: state_q <= ALIGN_WRAP;
        ALIGN_WRAP: state_q <= ALIGN_BACK;
        default: state_q <= ALIGN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      ALIGN_IDLE: begin
        delta_q <= delta;
        bit_q   <= BIT_W'(INDEX_W - 1);
        rem_q   <= '0;
      end

      // Horner step over the bits of the difference, most significant first
      ALIGN_DOUBLE: begin
        rem_q <= {rem_q[REM_W-2:SLICE_W-1], low_sum[SLICE_W-1:0]};
        carry_q <= low_sum[SLICE_W];
        add_tick_q <= delta_q[INDEX_W-1];
        delta_q <= delta_q << 1;
        reduce_again_q <= 1'b1;
      end
      ALIGN_ADD_MID: begin
        rem_q[TOP_LSB-1:SLICE_W] <= mid_sum[SLICE_W-1:0];
        carry_q <= mid_sum[SLICE_W];
      end
      ALIGN_ADD_HIGH: begin
        rem_q[REM_W-1:TOP_LSB] <= rem_q[REM_W-1:TOP_LSB] + TOP_W'(carry_q);
      end
      ALIGN_REDUCE: begin
        if (!reduced[WHOLE_W]) begin
          rem_q[REM_W-1:FRAC_SHIFT] <= reduced[WHOLE_W-1:0];
        end
        reduce_again_q <= 1'b0;
        if (!reduce_again_q) begin
          bit_q <= bit_q - 1'b1;
        end
      end

      // Nearest half-tick, then the hypothesis modulo 2 L_a
      ALIGN_ROUND: begin
        phase_q <= (HYP_W + 1)'(hyp) + (HYP_W + 1)'(rem_q[REM_W-1:FRAC_SHIFT]) +
            (HYP_W + 1)'(rem_q[FRAC_SHIFT-1]);
      end
      ALIGN_WRAP: begin
        if (phase_q >= (HYP_W + 1)'(hyp_count)) begin
          phase_q <= phase_q - (HYP_W + 1)'(hyp_count);
        end
      end
      ALIGN_BACK: begin
        pass_pos <= (phase_q[HYP_W-1:0] >= HYP_W'(CONFIRM_BACK)) ?
            phase_q[HYP_W-1:0] - HYP_W'(CONFIRM_BACK) :
            phase_q[HYP_W-1:0] + hyp_count - HYP_W'(CONFIRM_BACK);
      end
      default: begin
      end
    endcase
  end

  assign busy = state_q != ALIGN_IDLE;

endmodule
