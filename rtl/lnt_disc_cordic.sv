// Pipelined CORDIC shared by all discriminators. It takes one vector per cycle
// and runs it in vectoring mode, circular for an angle and a magnitude, linear
// for a ratio y / x. Each vector is first scaled by a power of two so that its
// larger component, or the hint if that is larger, has its leading one at
// NORM_TOP, which keeps the angle error far below 2^-16 cycle for any input.
// Every iteration takes two stages, the low halves of its three adds in the
// first and the high halves with the carries in the second, so no stage holds
// a carry chain longer than half a word.
module lnt_disc_cordic
  import lnt_pkg::angle_t;
  import lnt_pkg::ratio_t;
  import lnt_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic                    in_linear,
    input cordic_id_t              in_id,
    input operand_t                in_x,
    input operand_t                in_y,
    input logic       [SPAN_W-1:0] in_hint,

    output logic       out_valid,
    output cordic_id_t out_id,
    output angle_t     out_angle,
    output angle_t     out_half_angle,
    output ratio_t     out_ratio,
    output work_t      out_magnitude
);

  localparam int unsigned ANGLE_W = $bits(angle_t);
  localparam int unsigned RATIO_W = $bits(ratio_t);
  localparam int unsigned RATIO_FRAC_W = RATIO_W - 1;
  localparam int unsigned WINDOW_LSB = OPERAND_W - 2 - NORM_TOP;
  localparam int unsigned MAX_ITER = 24;

  // Stage numbers: scale in three stages, fold, two stages per iteration, format
  localparam int unsigned FOLD_STAGE = 3;
  localparam int unsigned ITER_STAGES = 2;
  localparam int unsigned LAST_STAGE = FOLD_STAGE + ITER_STAGES * CORDIC_ITER + 1;

  localparam logic [Z_W-1:0] HALF_CYCLE = Z_W'(1) << (ANGLE_W - 1);
  localparam angle_t QUARTER = angle_t'(1) <<< (ANGLE_W - 2);
  localparam angle_t HALF = angle_t'(1) <<< (ANGLE_W - 1);
  localparam ratio_t RATIO_MAX = ratio_t'({1'b0, {(RATIO_W - 1) {1'b1}}});
  localparam ratio_t RATIO_MIN = ratio_t'({1'b1, {(RATIO_W - 1) {1'b0}}});

  // Copies of the steering bits of an iteration, one for each half of each
  // word. The halves are LOW_W and HIGH_W bits wide.
  localparam int unsigned LOW_W = WORK_W / 2;
  localparam int unsigned HIGH_W = WORK_W - LOW_W;
  localparam int unsigned X_LOW = 0;
  localparam int unsigned X_HIGH = 1;
  localparam int unsigned Y_LOW = 2;
  localparam int unsigned Y_HIGH = 3;
  localparam int unsigned Z_LOW = 4;
  localparam int unsigned Z_HIGH = 5;
  localparam int unsigned COPIES = 6;

  // Copies carried into the second stage of an iteration
  localparam int unsigned HIGH_X = 0;
  localparam int unsigned HIGH_Y = 1;
  localparam int unsigned HIGH_Z = 2;
  localparam int unsigned HIGH_COPIES = 3;
  localparam int unsigned LINEAR_X = 0;
  localparam int unsigned LINEAR_Z = 1;
  localparam int unsigned LINEAR_COPIES = 2;

  if (CORDIC_ITER > MAX_ITER) begin : g_iter_check
    $error("lnt_disc_cordic has arctangent steps for at most 24 iterations");
  end

  if (Z_W != WORK_W) begin : g_width_check
    $error("lnt_disc_cordic needs angle and working words of one width");
  end

  if (CORDIC_LATENCY != LAST_STAGE + 1) begin : g_latency_check
    $error("lnt_disc_cordic has a latency other than CORDIC_LATENCY");
  end

  typedef struct packed {
    cordic_id_t id;
    logic linear;
    logic x_zero;
    logic y_zero;
    logic x_negative;
    logic y_negative;
  } flags_t;

  // atan(2^-i) in 2^-32 cycle
  function automatic logic [Z_W-1:0] atan_step(int unsigned i);
    case (i)
      0: return Z_W'(536870912);
      1: return Z_W'(316933406);
      2: return Z_W'(167458907);
      3: return Z_W'(85004756);
      4: return Z_W'(42667331);
      5: return Z_W'(21354465);
      6: return Z_W'(10679838);
      7: return Z_W'(5340245);
      8: return Z_W'(2670163);
      9: return Z_W'(1335087);
      10: return Z_W'(667544);
      11: return Z_W'(333772);
      12: return Z_W'(166886);
      13: return Z_W'(83443);
      14: return Z_W'(41722);
      15: return Z_W'(20861);
      16: return Z_W'(10430);
      17: return Z_W'(5215);
      18: return Z_W'(2608);
      19: return Z_W'(1304);
      20: return Z_W'(652);
      21: return Z_W'(326);
      22: return Z_W'(163);
      default: return Z_W'(81);
    endcase
  endfunction

  // Magnitude bits, one's complement for a negative value
  function automatic logic [SPAN_W-1:0] magnitude_bits(operand_t value);
    return unsigned'(value[SPAN_W-1:0]) ^ {SPAN_W{value < 0}};
  endfunction

  function automatic logic [SHIFT_W-1:0] leading_zeros(logic [SPAN_W-1:0] span);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(SPAN_W);
    for (int unsigned i = 0; i < SPAN_W; i++) begin
      if (span[i]) begin
        count = SHIFT_W'(SPAN_W - 1 - i);
      end
    end
    return count;
  endfunction

  function automatic work_t window(operand_t value, logic [SHIFT_W-1:0] shift);
    return WORK_W'((value <<< shift) >>> WINDOW_LSB);
  endfunction

  // Low half of a + b or a - b, with its carry out on top
  function automatic logic [LOW_W:0] add_low(logic [LOW_W-1:0] a, logic [LOW_W-1:0] b,
                                             logic subtract);
    return (LOW_W + 1)'(a) + (LOW_W + 1)'(b ^ {LOW_W{subtract}}) + (LOW_W + 1)'(subtract);
  endfunction

  // High half of a + b or a - b, given the carry of the low half
  function automatic logic [HIGH_W-1:0] add_high(logic [HIGH_W-1:0] a, logic [HIGH_W-1:0] b,
                                                 logic subtract, logic carry);
    return a + (b ^ {HIGH_W{subtract}}) + HIGH_W'(carry);
  endfunction

  // Steering bits of the next iteration from the sign of its y
  function automatic logic [COPIES-1:0] subtract_copies(logic y_negative);
    logic [COPIES-1:0] copies;
    copies[X_LOW]  = y_negative;
    copies[X_HIGH] = y_negative;
    copies[Y_LOW]  = !y_negative;
    copies[Y_HIGH] = !y_negative;
    copies[Z_LOW]  = y_negative;
    copies[Z_HIGH] = y_negative;
    return copies;
  endfunction

  logic [LAST_STAGE:0] valid_q;
  flags_t flags_q[LAST_STAGE+1];

  operand_t raw_x_q;
  operand_t raw_y_q;
  logic [SPAN_W-1:0] span_q;
  operand_t wide_x_q;
  operand_t wide_y_q;
  logic [SHIFT_W-1:0] shift_q;
  work_t scaled_x_q;
  work_t scaled_y_q;

  work_t x_q[CORDIC_ITER+1];
  work_t y_q[CORDIC_ITER+1];
  logic [Z_W-1:0] z_q[CORDIC_ITER+1];

  // The direction and the mode each reach about a hundred bits of an
  // iteration. Each half word gets its own copy of them, kept so that
  // synthesis does not merge the copies into one heavily loaded register.
  (* keep *) logic [COPIES-1:0] subtract_q[CORDIC_ITER];
  (* keep *) logic [COPIES-1:0] linear_q[CORDIC_ITER];
  work_t fold_y;

  // Between the two stages of an iteration: the low halves of the sums with
  // their carries, the high halves of the operands, and the high copies
  logic [LOW_W-1:0] x_low_q[CORDIC_ITER];
  logic [LOW_W-1:0] y_low_q[CORDIC_ITER];
  logic [LOW_W-1:0] z_low_q[CORDIC_ITER];
  logic [HIGH_COPIES-1:0] carry_q[CORDIC_ITER];
  logic [HIGH_W-1:0] x_high_q[CORDIC_ITER];
  logic [HIGH_W-1:0] y_high_q[CORDIC_ITER];
  logic [HIGH_W-1:0] z_high_q[CORDIC_ITER];
  (* keep *) logic [HIGH_COPIES-1:0] high_subtract_q[CORDIC_ITER];
  (* keep *) logic [LINEAR_COPIES-1:0] high_linear_q[CORDIC_ITER];

  flags_t last;
  angle_t angle;
  angle_t half_angle;
  angle_t folded;
  ratio_t ratio;
  logic [Z_W-1:0] z_final;

  // Valid and labels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    flags_q[0] <= flags_t'{
        id: in_id,
        linear: in_linear,
        x_zero: in_x == '0,
        y_zero: in_y == '0,
        x_negative: in_x < 0,
        y_negative: in_y < 0
    };
    for (int unsigned s = 1; s <= LAST_STAGE; s++) begin
      flags_q[s] <= flags_q[s-1];
    end
  end

  // Scale by a power of two
  always_ff @(posedge clk) begin
    raw_x_q <= in_x;
    raw_y_q <= in_y;
    span_q  <= magnitude_bits(in_x) | magnitude_bits(in_y) | in_hint;
  end

  always_ff @(posedge clk) begin
    wide_x_q <= raw_x_q;
    wide_y_q <= raw_y_q;
    shift_q  <= leading_zeros(span_q);
  end

  always_ff @(posedge clk) begin
    scaled_x_q <= window(wide_x_q, shift_q);
    scaled_y_q <= window(wide_y_q, shift_q);
  end

  // Fold into the right half plane. The ratio does not change and the angle
  // starts from half a cycle.
  assign fold_y = (scaled_x_q < 0) ? -scaled_y_q : scaled_y_q;

  always_ff @(posedge clk) begin
    if (scaled_x_q < 0) begin
      x_q[0] <= -scaled_x_q;
      z_q[0] <= flags_q[FOLD_STAGE-1].linear ? '0 : HALF_CYCLE;
    end else begin
      x_q[0] <= scaled_x_q;
      z_q[0] <= '0;
    end
    y_q[0] <= fold_y;
    subtract_q[0] <= subtract_copies(fold_y < 0);
    linear_q[0] <= {COPIES{flags_q[FOLD_STAGE-1].linear}};
  end

  // Iterations, driving y to zero
  for (genvar k = 0; k < CORDIC_ITER; k++) begin : g_iter
    localparam logic [Z_W-1:0] LINEAR_STEP = Z_W'(1) << (RATIO_FRAC_W - k);
    localparam logic [Z_W-1:0] CIRCULAR_STEP = atan_step(k);

    logic [COPIES-1:0] subtract;
    logic [COPIES-1:0] linear;
    logic [WORK_W-1:0] x_word;
    logic [WORK_W-1:0] y_word;
    logic [LOW_W-1:0] x_step_low;
    logic [LOW_W-1:0] y_step_low;
    logic [LOW_W-1:0] z_step_low;
    logic [LOW_W:0] x_sum_low;
    logic [LOW_W:0] y_sum_low;
    logic [LOW_W:0] z_sum_low;

    logic [HIGH_COPIES-1:0] high_subtract;
    logic [LINEAR_COPIES-1:0] high_linear;
    logic [HIGH_W-1:0] x_step_high;
    logic [HIGH_W-1:0] y_step_high;
    logic [HIGH_W-1:0] z_step_high;
    logic [HIGH_W-1:0] x_sum_high;
    logic [HIGH_W-1:0] y_sum_high;
    logic [HIGH_W-1:0] z_sum_high;

    // First stage: low halves
    assign subtract = subtract_q[k];
    assign linear = linear_q[k];
    assign x_word = unsigned'(x_q[k]);
    assign y_word = unsigned'(y_q[k]);
    assign x_step_low = LOW_W'(unsigned'(x_q[k] >>> k));
    assign y_step_low = LOW_W'(unsigned'(y_q[k] >>> k));
    assign z_step_low = linear[Z_LOW] ? LINEAR_STEP[LOW_W-1:0] : CIRCULAR_STEP[LOW_W-1:0];

    assign x_sum_low = add_low(x_word[LOW_W-1:0], y_step_low, subtract[X_LOW]);
    assign y_sum_low = add_low(y_word[LOW_W-1:0], x_step_low, subtract[Y_LOW]);
    assign z_sum_low = add_low(z_q[k][LOW_W-1:0], z_step_low, subtract[Z_LOW]);

    // A ratio keeps x
    always_ff @(posedge clk) begin
      x_low_q[k] <= linear[X_LOW] ? x_word[LOW_W-1:0] : x_sum_low[LOW_W-1:0];
      y_low_q[k] <= y_sum_low[LOW_W-1:0];
      z_low_q[k] <= z_sum_low[LOW_W-1:0];
      carry_q[k][HIGH_X] <= x_sum_low[LOW_W];
      carry_q[k][HIGH_Y] <= y_sum_low[LOW_W];
      carry_q[k][HIGH_Z] <= z_sum_low[LOW_W];
      x_high_q[k] <= x_word[WORK_W-1:LOW_W];
      y_high_q[k] <= y_word[WORK_W-1:LOW_W];
      z_high_q[k] <= z_q[k][Z_W-1:LOW_W];
      high_subtract_q[k][HIGH_X] <= subtract[X_HIGH];
      high_subtract_q[k][HIGH_Y] <= subtract[Y_HIGH];
      high_subtract_q[k][HIGH_Z] <= subtract[Z_HIGH];
      high_linear_q[k][LINEAR_X] <= linear[X_HIGH];
      high_linear_q[k][LINEAR_Z] <= linear[Z_HIGH];
    end

    // Second stage: high halves. The high half of a shifted word is the
    // shifted high half, since the bits above it are all sign.
    assign high_subtract = high_subtract_q[k];
    assign high_linear = high_linear_q[k];
    assign x_step_high = HIGH_W'(unsigned'(work_t'(signed'(x_high_q[k])) >>> k));
    assign y_step_high = HIGH_W'(unsigned'(work_t'(signed'(y_high_q[k])) >>> k));
    assign z_step_high = high_linear[LINEAR_Z] ? LINEAR_STEP[Z_W-1:LOW_W] :
        CIRCULAR_STEP[Z_W-1:LOW_W];

    assign x_sum_high = add_high(x_high_q[k], y_step_high, high_subtract[HIGH_X],
                                 carry_q[k][HIGH_X]);
    assign y_sum_high = add_high(y_high_q[k], x_step_high, high_subtract[HIGH_Y],
                                 carry_q[k][HIGH_Y]);
    assign z_sum_high = add_high(z_high_q[k], z_step_high, high_subtract[HIGH_Z],
                                 carry_q[k][HIGH_Z]);

    always_ff @(posedge clk) begin
      x_q[k+1] <= signed'({high_linear[LINEAR_X] ? x_high_q[k] : x_sum_high, x_low_q[k]});
      y_q[k+1] <= signed'({y_sum_high, y_low_q[k]});
      z_q[k+1] <= {z_sum_high, z_low_q[k]};
    end

    if (k < CORDIC_ITER - 1) begin : g_steer
      always_ff @(posedge clk) begin
        subtract_q[k+1] <= subtract_copies(y_sum_high[HIGH_W-1]);
        linear_q[k+1] <= {COPIES{flags_q[FOLD_STAGE+ITER_STAGES*k+1].linear}};
      end
    end
  end

  // Format. Vectors on an axis get their exact angle.
  assign last = flags_q[LAST_STAGE-1];
  assign z_final = z_q[CORDIC_ITER];

  always_comb begin
    if (last.x_zero) begin
      if (last.y_zero) begin
        angle = '0;
      end else begin
        angle = last.y_negative ? -QUARTER : QUARTER;
      end
    end else if (last.y_zero) begin
      angle = last.x_negative ? HALF : angle_t'(0);
    end else begin
      angle = angle_t'(z_final[ANGLE_W-1:0]);
    end
  end

  // Half-plane angle: a vector with negative x turns by half a cycle, and
  // the CORDIC error near the y axis is clamped to a quarter
  assign folded = last.x_negative ? angle_t'({~angle[ANGLE_W-1], angle[ANGLE_W-2:0]}) : angle;

  always_comb begin
    if (last.x_zero) begin
      half_angle = angle;
    end else if (folded > QUARTER) begin
      half_angle = QUARTER;
    end else if (folded < -QUARTER) begin
      half_angle = -QUARTER;
    end else begin
      half_angle = folded;
    end
  end

  always_comb begin
    if (!last.linear || last.x_zero || last.y_zero) begin
      ratio = '0;
    end else if (signed'(z_final) > Z_W'(RATIO_MAX)) begin
      ratio = RATIO_MAX;
    end else if (signed'(z_final) < Z_W'(RATIO_MIN)) begin
      ratio = RATIO_MIN;
    end else begin
      ratio = ratio_t'(z_final[RATIO_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    out_id <= last.id;
    out_angle <= angle;
    out_half_angle <= half_angle;
    out_ratio <= ratio;
    out_magnitude <= x_q[CORDIC_ITER];
  end

  assign out_valid = valid_q[LAST_STAGE];

endmodule
