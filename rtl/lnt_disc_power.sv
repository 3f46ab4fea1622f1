// Power and real part of the square of one complex prompt per cycle:
// sum = re^2 + im^2 and diff = re^2 - im^2, exact. Each 32-bit square is
// built from three 16x16 products, and each of these from two 16x8 products
// one stage earlier.
module lnt_disc_power
  import lnt_disc_pkg::*;
(
    input logic clk,

    input prompt_t in_re,
    input prompt_t in_im,

    output operand_t out_sum,
    output operand_t out_diff
);

  localparam int unsigned MAG_W = PROMPT_W - 1;
  localparam int unsigned HALF_W = MAG_W / 2;
  localparam int unsigned PRODUCT_W = 2 * HALF_W;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned LOW_W = PRODUCT_W + 1;
  // The middle product enters the square twice, at bit HALF_W
  localparam int unsigned MIDDLE_SHIFT = HALF_W + 1;
  localparam int unsigned PART_COUNT = 2;
  localparam int unsigned BYTE_W = HALF_W / 2;
  localparam int unsigned SLICE_W = HALF_W + BYTE_W;

  typedef struct packed {
    logic [PRODUCT_W-1:0] high;
    logic [PRODUCT_W-1:0] middle;
    logic [PRODUCT_W-1:0] low;
  } partial_t;

  // Products of a half by the upper and the lower byte of a half
  typedef struct packed {
    logic [SLICE_W-1:0] upper;
    logic [SLICE_W-1:0] lower;
  } slices_t;

  typedef struct packed {
    slices_t high;
    slices_t middle;
    slices_t low;
  } sliced_t;

  logic [PART_COUNT-1:0][MAG_W-1:0] magnitude_q;
  sliced_t [PART_COUNT-1:0] sliced_q;
  partial_t [PART_COUNT-1:0] partial_q;
  logic [PART_COUNT-1:0][LOW_W-1:0] low_q;
  logic [PART_COUNT-1:0][PRODUCT_W-1:0] high_q;
  logic [PART_COUNT-1:0][MIDDLE_SHIFT-1:0] middle_high_q;
  logic [PART_COUNT-1:0][SQUARE_W-1:0] square_q;

  operand_t square_re;
  operand_t square_im;

  // Magnitudes. The combined pilot prompt stays below 2^32 in magnitude, so
  // the 33-bit input leaves a 32-bit magnitude.
  always_ff @(posedge clk) begin
    magnitude_q[0] <= unsigned'(MAG_W'(in_re < 0 ? -in_re : in_re));
    magnitude_q[1] <= unsigned'(MAG_W'(in_im < 0 ? -in_im : in_im));
  end

  // Partial products
  function automatic slices_t slice_product(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b);
    slices_t slices;
    slices.upper = SLICE_W'(a) * SLICE_W'(b[HALF_W-1:BYTE_W]);
    slices.lower = SLICE_W'(a) * SLICE_W'(b[BYTE_W-1:0]);
    return slices;
  endfunction

  function automatic logic [PRODUCT_W-1:0] join_slices(slices_t slices);
    return (PRODUCT_W'(slices.upper) << BYTE_W) + PRODUCT_W'(slices.lower);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < PART_COUNT; p++) begin
      sliced_q[p].high <= slice_product(magnitude_q[p][MAG_W-1:HALF_W],
                                        magnitude_q[p][MAG_W-1:HALF_W]);
      sliced_q[p].middle <= slice_product(magnitude_q[p][MAG_W-1:HALF_W],
                                          magnitude_q[p][HALF_W-1:0]);
      sliced_q[p].low <= slice_product(magnitude_q[p][HALF_W-1:0], magnitude_q[p][HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < PART_COUNT; p++) begin
      partial_q[p].high <= join_slices(sliced_q[p].high);
      partial_q[p].middle <= join_slices(sliced_q[p].middle);
      partial_q[p].low <= join_slices(sliced_q[p].low);
    end
  end

  // Low word of the square with its carry, then the high word
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < PART_COUNT; p++) begin
      low_q[p] <= {1'b0, partial_q[p].low} +
          {1'b0, partial_q[p].middle[PRODUCT_W-MIDDLE_SHIFT-1:0], MIDDLE_SHIFT'(0)};
      high_q[p] <= partial_q[p].high;
      middle_high_q[p] <= partial_q[p].middle[PRODUCT_W-1:PRODUCT_W-MIDDLE_SHIFT];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < PART_COUNT; p++) begin
      square_q[p] <= {
        high_q[p] + PRODUCT_W'(middle_high_q[p]) + PRODUCT_W'(low_q[p][LOW_W-1]),
        low_q[p][PRODUCT_W-1:0]
      };
    end
  end

  // Sum and difference
  assign square_re = signed'(OPERAND_W'(square_q[0]));
  assign square_im = signed'(OPERAND_W'(square_q[1]));

  lnt_disc_add #(
      .WIDTH(OPERAND_W)
  ) u_sum (
      .clk     (clk),
      .subtract(1'b0),
      .a       (square_re),
      .b       (square_im),
      .sum     (out_sum)
  );

  lnt_disc_add #(
      .WIDTH(OPERAND_W)
  ) u_diff (
      .clk     (clk),
      .subtract(1'b1),
      .a       (square_re),
      .b       (square_im),
      .sum     (out_diff)
  );


endmodule
