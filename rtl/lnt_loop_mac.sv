// Multiply-accumulate datapath of the loop and its register file. A 32 x 32
// product is built from eight 17 x 9 products, joined into four 17 x 17
// partial products, then summed over two stages and shifted. Each 17 x 9
// product is written as the sum of its nine rows. The addend and rounding
// constant are added in two 32-bit halves, the low half one cycle before the
// high half, so an addend read by the next step is always up to date; only the
// multiplier operands need the scoreboard.
module lnt_loop_mac
  import lnt_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   issue_valid,
    input issue_t issue,

    // State load, only while the pipeline is empty
    input logic               load_en,
    input logic [STATE_W-1:0] load_v,
    input logic [STATE_W-1:0] load_a,
    input logic [STATE_W-1:0] load_u,
    input logic [STATE_W-1:0] load_z,
    input logic [STATE_W-1:0] load_ps,

    output logic [NUM_REGS-1:0][STATE_W-1:0] regs,
    output logic [NUM_REGS-1:0]              busy,
    output logic                             idle
);

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned PART_W = HALF_W + 1;
  localparam int unsigned PRODUCT_W = 2 * PART_W;
  localparam int unsigned MID_W = PRODUCT_W + 1;
  localparam int unsigned CARRY_W = 2;
  localparam int unsigned BYTE_W = HALF_W / 2;
  localparam int unsigned PIECE_W = BYTE_W + 1;
  localparam int unsigned SUB_W = PART_W + PIECE_W;

  // Stages of the work after the operands
  localparam int unsigned STAGE_SHIFT = 4;
  localparam int unsigned STAGE_LOW = 5;
  localparam int unsigned STAGE_HIGH = 6;

  // Control that travels with an operation
  typedef struct packed {
    logic shift_left;
    logic [COEF_SHIFT_W-1:0] shift_amount;
    logic x_en;
    reg_e x_reg;
    round_e round;
    result_e result;
    reg_e dst;
  } ctl_t;

  logic [PIPE_DEPTH-1:0] valid_q;
  ctl_t [PIPE_DEPTH-1:0] ctl_q;

  logic [NUM_REGS-1:0][STATE_W-1:0] regs_q;

  // Operand halves of a, bytes of b
  logic signed [PART_W-1:0] a_lo_q;
  logic signed [PART_W-1:0] a_hi_q;
  logic signed [PIECE_W-1:0] b_0_q;
  logic signed [PIECE_W-1:0] b_1_q;
  logic signed [PIECE_W-1:0] b_2_q;
  logic signed [PIECE_W-1:0] b_3_q;

  // Byte products, named by the half of a and the byte of b
  logic signed [SUB_W-1:0] s_lo0_q;
  logic signed [SUB_W-1:0] s_lo1_q;
  logic signed [SUB_W-1:0] s_lo2_q;
  logic signed [SUB_W-1:0] s_lo3_q;
  logic signed [SUB_W-1:0] s_hi0_q;
  logic signed [SUB_W-1:0] s_hi1_q;
  logic signed [SUB_W-1:0] s_hi2_q;
  logic signed [SUB_W-1:0] s_hi3_q;

  // Partial products
  logic [WORD_W-1:0] p_ll_q;
  logic signed [PRODUCT_W-1:0] p_lh_q;
  logic signed [PRODUCT_W-1:0] p_hl_q;
  logic [WORD_W-1:0] p_hh_q;

  // Middle sum
  logic [WORD_W-1:0] ll_q;
  logic signed [MID_W-1:0] mid_q;
  logic [WORD_W-1:0] hh_q;

  // Product halves
  logic [WORD_W:0] low_sum;
  logic [WORD_W-1:0] product_lo_q;
  logic product_carry_q;
  logic [WORD_W-1:0] high_pre_q;

  // Carry and shift
  logic [STATE_W-1:0] product;
  logic [STATE_W-1:0] shifted;
  logic [STATE_W-1:0] shifted_q;

  // Low and high adds
  logic round_half_q;
  logic round_down_q;
  logic [WORD_W+CARRY_W-1:0] low_addend;
  logic [WORD_W+CARRY_W-1:0] low_complement;
  logic [WORD_W-1:0] x_lo_q;
  logic forward_low;
  logic forward_zero;
  logic [WORD_W+CARRY_W-1:0] add_lo;
  logic [CARRY_W-1:0] add_carry_q;
  logic [WORD_W-1:0] shifted_hi_q;
  logic [WORD_W-1:0] x_hi;
  logic [WORD_W-1:0] x_hi_q;
  logic [WORD_W-1:0] add_hi;
  logic [NUM_REGS-1:0] low_write_q;
  logic [NUM_REGS-1:0] low_clear_q;
  logic [NUM_REGS-1:0] high_dst_q;

  // Product of a half of a and a byte of b, as the sum of the rows of the byte
  // with the top row subtracted. The rows are written out because synthesis
  // builds the plain product around a recoder that takes most of the cycle.
  function automatic logic signed [SUB_W-1:0] piece_product(input logic signed [PART_W-1:0] half,
                                                            input logic signed [PIECE_W-1:0] piece);
    logic [PIECE_W-1:0][SUB_W-1:0] rows;
    logic [SUB_W-1:0] sum;
    for (int unsigned j = 0; j < PIECE_W; j++) begin
      rows[j] = {SUB_W{piece[j]}} & (unsigned'(SUB_W'(half)) << j);
    end
    sum = '0;
    for (int unsigned j = 0; j < PIECE_W - 1; j++) begin
      sum = sum + rows[j];
    end
    return signed'(sum - rows[PIECE_W-1]);
  endfunction

  // Valid and control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      ctl_q   <= '0;
    end else begin
      valid_q <= {valid_q[PIPE_DEPTH-2:0], issue_valid};
      ctl_q[0] <= ctl_t'{
          shift_left: issue.shift_left,
          shift_amount: issue.shift_amount,
          x_en: issue.x_en,
          x_reg: issue.x_reg,
          round: issue.round,
          result: issue.result,
          dst: issue.dst
      };
      for (int unsigned s = 1; s < PIPE_DEPTH; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  // Operand halves, the low half unsigned and the high half signed when asked
  always_ff @(posedge clk) begin
    a_lo_q <= signed'({1'b0, issue.a[HALF_W-1:0]});
    a_hi_q <= signed'({issue.a_signed && issue.a[WORD_W-1], issue.a[WORD_W-1:HALF_W]});
    b_0_q  <= signed'({1'b0, issue.b[0+:BYTE_W]});
    b_1_q  <= signed'({1'b0, issue.b[BYTE_W+:BYTE_W]});
    b_2_q  <= signed'({1'b0, issue.b[2*BYTE_W+:BYTE_W]});
    b_3_q  <= signed'({issue.b[WORD_W-1], issue.b[3*BYTE_W+:BYTE_W]});
  end

  // Byte products
  always_ff @(posedge clk) begin
    s_lo0_q <= piece_product(a_lo_q, b_0_q);
    s_lo1_q <= piece_product(a_lo_q, b_1_q);
    s_lo2_q <= piece_product(a_lo_q, b_2_q);
    s_lo3_q <= piece_product(a_lo_q, b_3_q);
    s_hi0_q <= piece_product(a_hi_q, b_0_q);
    s_hi1_q <= piece_product(a_hi_q, b_1_q);
    s_hi2_q <= piece_product(a_hi_q, b_2_q);
    s_hi3_q <= piece_product(a_hi_q, b_3_q);
  end

  // Partial products; only the low 32 bits of the outer two reach the product
  always_ff @(posedge clk) begin
    p_ll_q <= unsigned'(WORD_W'(s_lo0_q)) + (unsigned'(WORD_W'(s_lo1_q)) << BYTE_W);
    p_lh_q <= PRODUCT_W'(s_lo2_q) + (PRODUCT_W'(s_lo3_q) <<< BYTE_W);
    p_hl_q <= PRODUCT_W'(s_hi0_q) + (PRODUCT_W'(s_hi1_q) <<< BYTE_W);
    p_hh_q <= unsigned'(WORD_W'(s_hi2_q)) + (unsigned'(WORD_W'(s_hi3_q)) << BYTE_W);
  end

  // Middle sum
  always_ff @(posedge clk) begin
    ll_q  <= p_ll_q;
    mid_q <= MID_W'(p_lh_q) + MID_W'(p_hl_q);
    hh_q  <= p_hh_q;
  end

  // Halves; the carry out of the low half is added one stage later
  assign low_sum = {1'b0, ll_q} + {1'b0, mid_q[HALF_W-1:0], HALF_W'(0)};

  always_ff @(posedge clk) begin
    product_lo_q <= low_sum[WORD_W-1:0];
    product_carry_q <= low_sum[WORD_W];
    high_pre_q <= hh_q + WORD_W'(unsigned'(mid_q >>> HALF_W));
  end

  // Carry and shift
  assign product = {high_pre_q + WORD_W'(product_carry_q), product_lo_q};

  always_comb begin
    if (ctl_q[STAGE_SHIFT].shift_left) begin
      shifted = product << ctl_q[STAGE_SHIFT].shift_amount;
    end else begin
      shifted = unsigned'($signed(product) >>> ctl_q[STAGE_SHIFT].shift_amount);
    end
  end

  always_ff @(posedge clk) begin
    shifted_q <= shifted;
  end

  // Addends, read a stage ahead. The step in the add stage may be writing the
  // register this very cycle, so its result is forwarded. A word result writes
  // a zero low half, which is selected beside the sum rather than after it.
  assign forward_low  = valid_q[STAGE_LOW] && (ctl_q[STAGE_LOW].dst == ctl_q[STAGE_SHIFT].x_reg);
  assign forward_zero = forward_low && (ctl_q[STAGE_LOW].result == RESULT_WORD);

  always_ff @(posedge clk) begin
    if (!ctl_q[STAGE_SHIFT].x_en || forward_zero) begin
      x_lo_q <= '0;
    end else if (forward_low) begin
      x_lo_q <= add_lo[WORD_W-1:0];
    end else begin
      x_lo_q <= regs_q[ctl_q[STAGE_SHIFT].x_reg][WORD_W-1:0];
    end
    if (!ctl_q[STAGE_LOW].x_en) begin
      x_hi_q <= '0;
    end else if (valid_q[STAGE_HIGH] && (ctl_q[STAGE_HIGH].dst == ctl_q[STAGE_LOW].x_reg)) begin
      x_hi_q <= add_hi;
    end else begin
      x_hi_q <= regs_q[ctl_q[STAGE_LOW].x_reg][STATE_W-1:WORD_W];
    end
  end

  // Write strobes of the register file, decoded a stage ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_write_q <= '0;
      low_clear_q <= '0;
      high_dst_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REGS; r++) begin
        low_write_q[r] <= valid_q[STAGE_SHIFT] && (ctl_q[STAGE_SHIFT].dst == reg_e'(r)) &&
            (ctl_q[STAGE_SHIFT].result != RESULT_WORD);
        low_clear_q[r] <= valid_q[STAGE_SHIFT] && (ctl_q[STAGE_SHIFT].dst == reg_e'(r)) &&
            (ctl_q[STAGE_SHIFT].result == RESULT_WORD);
        high_dst_q[r] <= valid_q[STAGE_LOW] && (ctl_q[STAGE_LOW].dst == reg_e'(r));
      end
    end
  end

  // Rounding, decoded a stage ahead. The constant is 2^31 for ROUND_HALF and
  // 2^31 - 1 for ROUND_HALF_DOWN.
  always_ff @(posedge clk) begin
    round_half_q <= (ctl_q[STAGE_SHIFT].round == ROUND_HALF) ||
        (ctl_q[STAGE_SHIFT].round == ROUND_HALF_DOWN);
    round_down_q <= ctl_q[STAGE_SHIFT].round == ROUND_HALF_DOWN;
  end

  // Low half with the addend and the rounding constant. The 2^31 goes into the
  // top bit of the shifted word. The -1 is taken as an extra carry into the sum
  // of the complements, x + s - 1 = ~(~x + ~s + 2), which keeps the add at two
  // operands over its whole carry chain.
  assign low_addend = {
    1'b0,
    shifted_q[WORD_W-1] && round_half_q,
    shifted_q[WORD_W-1] ^ round_half_q,
    shifted_q[WORD_W-2:0]
  };
  assign low_complement = ~(WORD_W + CARRY_W)'(x_lo_q) + ~low_addend +
      (WORD_W + CARRY_W)'({round_down_q, !round_down_q});
  assign add_lo = ~low_complement;

  always_ff @(posedge clk) begin
    add_carry_q  <= add_lo[WORD_W+:CARRY_W];
    shifted_hi_q <= shifted_q[STATE_W-1:WORD_W];
  end

  // High half
  assign x_hi   = x_hi_q;
  assign add_hi = x_hi + shifted_hi_q + WORD_W'(add_carry_q);

  // Register file
  always_ff @(posedge clk) begin
    if (load_en) begin
      regs_q[R_V]  <= load_v;
      regs_q[R_A]  <= load_a;
      regs_q[R_U]  <= load_u;
      regs_q[R_Z]  <= load_z;
      regs_q[R_PS] <= load_ps;
    end else begin
      for (int unsigned r = 0; r < NUM_REGS; r++) begin
        if (low_write_q[r]) begin
          regs_q[r][WORD_W-1:0] <= add_lo[WORD_W-1:0];
        end else if (low_clear_q[r]) begin
          regs_q[r][WORD_W-1:0] <= '0;
        end
        if (high_dst_q[r]) begin
          regs_q[r][STATE_W-1:WORD_W] <= add_hi;
        end
      end
    end
  end

  // Scoreboard
  always_comb begin
    busy = '0;
    for (int unsigned s = 0; s < PIPE_DEPTH; s++) begin
      if (valid_q[s]) begin
        busy[ctl_q[s].dst] = 1'b1;
      end
    end
  end

  assign idle = valid_q == '0;
  assign regs = regs_q;

endmodule
