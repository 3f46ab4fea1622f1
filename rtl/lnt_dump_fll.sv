// FLL products of one epoch, cross = Im(h2) Re(h1) - Re(h2) Im(h1) and
// dot = Re(h2) Re(h1) + Im(h2) Im(h1), in two stages. The 27-bit operands are
// split into a signed high part and an unsigned 13-bit low part, so the first
// stage holds sixteen products of at most 14 x 14 bits and the second adds them.
module lnt_dump_fll
  import lnt_pkg::*;
#(
    parameter int unsigned PROMPT_W = 27
) (
    input logic clk,
    input logic rst_n,

    input logic                       start,
    input logic signed [PROMPT_W-1:0] h1_re,
    input logic signed [PROMPT_W-1:0] h1_im,
    input logic signed [PROMPT_W-1:0] h2_re,
    input logic signed [PROMPT_W-1:0] h2_im,

    // Two cycles after start
    output logic signed [FLL_W-1:0] cross_sum,
    output logic signed [FLL_W-1:0] dot_sum
);

  localparam int unsigned LOW_W = 13;
  localparam int unsigned HIGH_W = PROMPT_W - LOW_W;
  localparam int unsigned PART_OP_W = HIGH_W;
  localparam int unsigned PART_W = 2 * PART_OP_W;
  localparam int unsigned SUM_W = 2 * PROMPT_W + 2;

  if (HIGH_W < LOW_W + 1) begin : g_width_check
    $error("lnt_dump_fll needs operands of at least 2 LOW_W + 1 bits");
  end

  typedef struct packed {
    logic signed [PART_W-1:0] high_high;
    logic signed [PART_W-1:0] high_low;
    logic signed [PART_W-1:0] low_high;
    logic signed [PART_W-1:0] low_low;
  } parts_t;

  function automatic parts_t split_product(logic signed [PROMPT_W-1:0] a,
                                           logic signed [PROMPT_W-1:0] b);
    logic signed [PART_OP_W-1:0] a_high;
    logic signed [PART_OP_W-1:0] b_high;
    logic signed [PART_OP_W-1:0] a_low;
    logic signed [PART_OP_W-1:0] b_low;
    parts_t parts;
    a_high = signed'(a[PROMPT_W-1:LOW_W]);
    b_high = signed'(b[PROMPT_W-1:LOW_W]);
    a_low = signed'(PART_OP_W'(a[LOW_W-1:0]));
    b_low = signed'(PART_OP_W'(b[LOW_W-1:0]));
    parts.high_high = PART_W'(a_high * b_high);
    parts.high_low = PART_W'(a_high * b_low);
    parts.low_high = PART_W'(a_low * b_high);
    parts.low_low = PART_W'(a_low * b_low);
    return parts;
  endfunction

  function automatic logic signed [SUM_W-1:0] join_product(parts_t parts);
    logic signed [SUM_W-1:0] high;
    logic signed [SUM_W-1:0] middle;
    logic signed [SUM_W-1:0] low;
    high = SUM_W'(parts.high_high) <<< (2 * LOW_W);
    middle = (SUM_W'(parts.high_low) + SUM_W'(parts.low_high)) <<< LOW_W;
    low = SUM_W'(parts.low_low);
    return high + middle + low;
  endfunction

  logic   parts_valid_q;
  parts_t im2_re1_q;
  parts_t re2_im1_q;
  parts_t re2_re1_q;
  parts_t im2_im1_q;

  // Partial products
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parts_valid_q <= 1'b0;
    end else begin
      parts_valid_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      im2_re1_q <= split_product(h2_im, h1_re);
      re2_im1_q <= split_product(h2_re, h1_im);
      re2_re1_q <= split_product(h2_re, h1_re);
      im2_im1_q <= split_product(h2_im, h1_im);
    end
  end

  // Sums
  always_ff @(posedge clk) begin
    if (parts_valid_q) begin
      cross_sum <= FLL_W'(join_product(im2_re1_q) - join_product(re2_im1_q));
      dot_sum   <= FLL_W'(join_product(re2_re1_q) + join_product(im2_im1_q));
    end
  end

endmodule
