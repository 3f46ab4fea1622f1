// Code phase carried to the confirmation snapshot. The replica of the detected
// hypothesis h moves by (S0' - S0) * LOOP_F_TICK / 2^31 half-ticks between the
// two snapshots. The product is reduced modulo 2 L_a * 2^31 bit by bit, with a
// doubling and two conditional subtractions per bit of the sample difference,
// so no wide multiplier or divider is needed. The result is the first
// hypothesis of the confirmation pass, 256 before the carried phase.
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
  localparam logic [REM_W-1:0] HALF_STEP = REM_W'(1) << (FRAC_SHIFT - 1);

  typedef enum logic [2:0] {
    ALIGN_IDLE   = 3'd0,
    ALIGN_DOUBLE = 3'd1,
    ALIGN_REDUCE = 3'd2,
    ALIGN_ROUND  = 3'd3,
    ALIGN_WRAP   = 3'd4,
    ALIGN_BACK   = 3'd5
  } align_state_e;

  align_state_e state_q;
  logic [INDEX_W-1:0] delta_q;
  logic [BIT_W-1:0] bit_q;
  logic reduce_again_q;
  logic [REM_W-1:0] rem_q;
  logic [REM_W-1:0] modulus;
  logic [HYP_W:0] phase_q;

  assign modulus = REM_W'(hyp_count) << FRAC_SHIFT;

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
        ALIGN_DOUBLE: state_q <= ALIGN_REDUCE;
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
        rem_q <= (rem_q << 1) + (delta_q[INDEX_W-1] ? REM_W'(f_tick) : '0);
        delta_q <= delta_q << 1;
        reduce_again_q <= 1'b1;
      end
      ALIGN_REDUCE: begin
        if (rem_q >= modulus) begin
          rem_q <= rem_q - modulus;
        end
        reduce_again_q <= 1'b0;
        if (!reduce_again_q) begin
          bit_q <= bit_q - 1'b1;
        end
      end

      // Nearest half-tick, then the hypothesis modulo 2 L_a
      ALIGN_ROUND: begin
        phase_q <= (HYP_W + 1)'(hyp) + (HYP_W + 1)'((rem_q + HALF_STEP) >> FRAC_SHIFT);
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
