// FLL products of one epoch, cross = Im(h2) Re(h1) - Re(h2) Im(h1) and
// dot = Re(h2) Re(h1) + Im(h2) Im(h1), in four stages. The 27-bit operands are
// split into a signed high part and an unsigned 13-bit low part, and the parts
// of h1 once more into three pieces of at most 5 bits. The first stage holds 48
// products of at most 14 x 6 bits and the second joins them into the products
// of the parts by weight. The third adds the parts of the two products of cross
// and of dot into a low sum of weight 1 and a high sum of weight 2^26, and the
// fourth joins the two with the carry of the low sum, so no stage holds a
// full-width add.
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
    input logic signed [PROMPT_W-1:0] h1_re_dot,
    input logic signed [PROMPT_W-1:0] h1_im_dot,
    input logic signed [PROMPT_W-1:0] h2_re,
    input logic signed [PROMPT_W-1:0] h2_im,

    // Four cycles after start
    output logic signed [FLL_W-1:0] cross_sum,
    output logic signed [FLL_W-1:0] dot_sum
);

  localparam int unsigned LOW_W = 13;
  localparam int unsigned HIGH_W = PROMPT_W - LOW_W;
  localparam int unsigned PART_OP_W = HIGH_W;
  localparam int unsigned PART_W = 2 * PART_OP_W;
  localparam int unsigned MIDDLE_W = PART_W + 1;
  localparam int unsigned PRODUCT_W = 2 * PROMPT_W;
  localparam int unsigned JOIN_SHIFT = 2 * LOW_W;
  localparam int unsigned LOW_SUM_W = JOIN_SHIFT + 3;
  localparam int unsigned HIGH_SUM_W = PRODUCT_W - JOIN_SHIFT + 2;
  localparam int unsigned CARRY_W = 2;
  localparam int unsigned HALF_W = HIGH_SUM_W / 2;
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_SHIFT = 5;
  localparam int unsigned PIECE_W = PIECE_SHIFT + 1;
  localparam int unsigned CUT_W = PIECES * PIECE_SHIFT;
  localparam int unsigned SUB_W = PART_OP_W + PIECE_W;

  if ((HIGH_W < LOW_W + 1) || (CUT_W < HIGH_W + 1)) begin : g_width_check
    $error("lnt_dump_fll needs a high part of LOW_W + 1 to CUT_W - 1 bits");
  end

  typedef logic signed [SUB_W-1:0] sub_t;
  typedef sub_t [PIECES-1:0] row_t;

  // Products of a part of the first operand and the pieces of a part of the
  // second, piece k of weight 2^(PIECE_SHIFT k)
  typedef struct packed {
    row_t high_high;
    row_t high_low;
    row_t low_high;
    row_t low_low;
  } pieces_t;

  // Products of the parts by weight: 2^(2 LOW_W), 2^LOW_W and 1
  typedef struct packed {
    logic signed [PART_W-1:0]   high_high;
    logic signed [MIDDLE_W-1:0] middle;
    logic signed [PART_W-1:0]   low_low;
  } parts_t;

  // A product as high_sum 2^JOIN_SHIFT + low_sum, and sums of two such
  typedef logic signed [LOW_SUM_W-1:0] low_sum_t;
  typedef logic signed [HIGH_SUM_W-1:0] high_sum_t;

  // The low sum of cross gets 2^(JOIN_SHIFT + 1) and its high sum -2, so
  // that both low sums are below 2^(JOIN_SHIFT + 2) and never negative, and
  // their carry into the high sum is an unsigned 2-bit value
  localparam low_sum_t CROSS_LOW_BIAS = low_sum_t'(1) <<< (JOIN_SHIFT + 1);
  localparam high_sum_t CROSS_HIGH_BIAS = high_sum_t'(2);

  typedef logic [JOIN_SHIFT+CARRY_W-1:0] pair_low_t;

  // A part of the second operand, extended to CUT_W bits, gives unsigned
  // pieces and a signed top piece
  function automatic row_t row_products(sub_t factor, logic signed [CUT_W-1:0] part);
    row_t row;
    sub_t piece;
    for (int unsigned k = 0; k < PIECES - 1; k++) begin
      piece  = signed'(SUB_W'(part[k*PIECE_SHIFT+:PIECE_SHIFT]));
      row[k] = factor * piece;
    end
    piece = SUB_W'(signed'(part[CUT_W-1-:PIECE_SHIFT]));
    row[PIECES-1] = factor * piece;
    return row;
  endfunction

  function automatic pieces_t piece_products(logic signed [PROMPT_W-1:0] a,
                                             logic signed [PROMPT_W-1:0] b);
    sub_t a_high;
    sub_t a_low;
    logic signed [CUT_W-1:0] b_high;
    logic signed [CUT_W-1:0] b_low;
    pieces_t pieces;
    a_high = SUB_W'(signed'(a[PROMPT_W-1:LOW_W]));
    a_low = signed'(SUB_W'(a[LOW_W-1:0]));
    b_high = CUT_W'(signed'(b[PROMPT_W-1:LOW_W]));
    b_low = signed'(CUT_W'(b[LOW_W-1:0]));
    pieces.high_high = row_products(a_high, b_high);
    pieces.high_low = row_products(a_high, b_low);
    pieces.low_high = row_products(a_low, b_high);
    pieces.low_low = row_products(a_low, b_low);
    return pieces;
  endfunction

  function automatic logic signed [MIDDLE_W-1:0] join_row(row_t row);
    logic signed [MIDDLE_W-1:0] sum;
    sum = '0;
    for (int unsigned k = 0; k < PIECES; k++) begin
      sum = sum + (MIDDLE_W'(row[k]) <<< (k * PIECE_SHIFT));
    end
    return sum;
  endfunction

  // The two middle products add as one carry-save sum of their pieces
  function automatic parts_t join_pieces(pieces_t pieces);
    parts_t parts;
    logic signed [MIDDLE_W-1:0] middle;
    parts.high_high = PART_W'(join_row(pieces.high_high));
    middle = '0;
    for (int unsigned k = 0; k < PIECES; k++) begin
      middle = middle + (MIDDLE_W'(pieces.high_low[k]) <<< (k * PIECE_SHIFT)) +
          (MIDDLE_W'(pieces.low_high[k]) <<< (k * PIECE_SHIFT));
    end
    parts.middle  = middle;
    parts.low_low = PART_W'(join_row(pieces.low_low));
    return parts;
  endfunction

  // The middle part is cut at JOIN_SHIFT: its low LOW_W bits go to the low
  // sum, the rest, shifted arithmetically, to the high sum
  function automatic low_sum_t low_sum(logic signed [PART_W-1:0] low_low,
                                       logic [LOW_W-1:0] middle_low);
    low_sum_t middle;
    middle = low_sum_t'(signed'({1'b0, middle_low}));
    return low_sum_t'(low_low) + (middle <<< LOW_W);
  endfunction

  function automatic high_sum_t high_sum(logic signed [PART_W-1:0] high_high,
                                         logic signed [MIDDLE_W-1:0] middle);
    high_sum_t middle_high;
    middle_high = high_sum_t'(middle) >>> LOW_W;
    return high_sum_t'(high_high) + middle_high;
  endfunction

  // The carry goes into the low half of the high sum, and the upper half is
  // taken as it is or plus one by the carry out of that, so the last stage
  // holds no carry chain longer than HALF_W + 1 bits
  function automatic logic signed [FLL_W-1:0] join_sums(high_sum_t high, pair_low_t low);
    logic [HALF_W:0] bottom;
    logic [HIGH_SUM_W-HALF_W-1:0] top;
    logic signed [HIGH_SUM_W-1:0] joined;
    bottom = {1'b0, high[HALF_W-1:0]} + (HALF_W + 1)'(low[JOIN_SHIFT+:CARRY_W]);
    top = unsigned'(high[HIGH_SUM_W-1:HALF_W]);
    if (bottom[HALF_W]) begin
      top = top + (HIGH_SUM_W - HALF_W)'(1'b1);
    end
    joined = signed'({top, bottom[HALF_W-1:0]});
    return signed'({(FLL_W - JOIN_SHIFT)'(joined), low[JOIN_SHIFT-1:0]});
  endfunction

  logic      pieces_valid_q;
  pieces_t   im2_re1_pieces_q;
  pieces_t   re2_im1_pieces_q;
  pieces_t   re2_re1_pieces_q;
  pieces_t   im2_im1_pieces_q;

  logic      parts_valid_q;
  parts_t    im2_re1_q;
  parts_t    re2_im1_q;
  parts_t    re2_re1_q;
  parts_t    im2_im1_q;

  low_sum_t  im2_re1_low;
  low_sum_t  re2_im1_low;
  low_sum_t  re2_re1_low;
  low_sum_t  im2_im1_low;
  high_sum_t im2_re1_high;
  high_sum_t re2_im1_high;
  high_sum_t re2_re1_high;
  high_sum_t im2_im1_high;

  logic      sums_valid_q;
  pair_low_t cross_low_q;
  high_sum_t cross_high_q;
  pair_low_t dot_low_q;
  high_sum_t dot_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pieces_valid_q <= 1'b0;
      parts_valid_q  <= 1'b0;
      sums_valid_q   <= 1'b0;
    end else begin
      pieces_valid_q <= start;
      parts_valid_q  <= pieces_valid_q;
      sums_valid_q   <= parts_valid_q;
    end
  end

  // Piece products. The dot products take h1 from their own copy of its
  // register, which halves the load on each h1 bit.
  always_ff @(posedge clk) begin
    if (start) begin
      im2_re1_pieces_q <= piece_products(h2_im, h1_re);
      re2_im1_pieces_q <= piece_products(h2_re, h1_im);
      re2_re1_pieces_q <= piece_products(h2_re, h1_re_dot);
      im2_im1_pieces_q <= piece_products(h2_im, h1_im_dot);
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (pieces_valid_q) begin
      im2_re1_q <= join_pieces(im2_re1_pieces_q);
      re2_im1_q <= join_pieces(re2_im1_pieces_q);
      re2_re1_q <= join_pieces(re2_re1_pieces_q);
      im2_im1_q <= join_pieces(im2_im1_pieces_q);
    end
  end

  // Low and high sums of each product, then of each pair
  assign im2_re1_low  = low_sum(im2_re1_q.low_low, im2_re1_q.middle[LOW_W-1:0]);
  assign re2_im1_low  = low_sum(re2_im1_q.low_low, re2_im1_q.middle[LOW_W-1:0]);
  assign re2_re1_low  = low_sum(re2_re1_q.low_low, re2_re1_q.middle[LOW_W-1:0]);
  assign im2_im1_low  = low_sum(im2_im1_q.low_low, im2_im1_q.middle[LOW_W-1:0]);
  assign im2_re1_high = high_sum(im2_re1_q.high_high, im2_re1_q.middle);
  assign re2_im1_high = high_sum(re2_im1_q.high_high, re2_im1_q.middle);
  assign re2_re1_high = high_sum(re2_re1_q.high_high, re2_re1_q.middle);
  assign im2_im1_high = high_sum(im2_im1_q.high_high, im2_im1_q.middle);

  always_ff @(posedge clk) begin
    if (parts_valid_q) begin
      cross_low_q  <= pair_low_t'(im2_re1_low - re2_im1_low + CROSS_LOW_BIAS);
      cross_high_q <= im2_re1_high - re2_im1_high - CROSS_HIGH_BIAS;
      dot_low_q    <= pair_low_t'(re2_re1_low + im2_im1_low);
      dot_high_q   <= re2_re1_high + im2_im1_high;
    end
  end

  // Sums
  always_ff @(posedge clk) begin
    if (sums_valid_q) begin
      cross_sum <= join_sums(cross_high_q, cross_low_q);
      dot_sum   <= join_sums(dot_high_q, dot_low_q);
    end
  end

endmodule
