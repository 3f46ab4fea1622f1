// FLL products of the epoch terms, cross = Im(h2) Re(h1) - Re(h2) Im(h1) and
// dot = Re(h2) Re(h1) + Im(h2) Im(h1), summed over the terms in four stages.
// The 27-bit operands are split into a signed high part and an unsigned 13-bit
// low part, and the parts of h1 once more into three pieces of at most 5 bits.
// The first stage holds the products of at most 14 x 6 bits and the second
// joins them into the products of the parts by weight. The third adds the
// parts of each product into a low sum of weight 1 and a high sum of weight
// 2^26, and the low sums of the two products of cross and of dot. The fourth
// adds the low sums and the high sums of the terms, and the output joins the
// two with the carry of the low total, so no stage holds a full-width add.
module lnt_dump_fll
  import lnt_pkg::*;
#(
    parameter int unsigned PROMPT_W = 27,
    parameter int unsigned TERMS    = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                                  start,
    input logic signed [TERMS-1:0][PROMPT_W-1:0] h1_re,
    input logic signed [TERMS-1:0][PROMPT_W-1:0] h1_im,
    input logic signed [TERMS-1:0][PROMPT_W-1:0] h1_re_dot,
    input logic signed [TERMS-1:0][PROMPT_W-1:0] h1_im_dot,
    input logic signed [TERMS-1:0][PROMPT_W-1:0] h2_re,
    input logic signed [TERMS-1:0][PROMPT_W-1:0] h2_im,

    // Four cycles after start, from the registers of the term sums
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
  localparam int unsigned TOTAL_CARRY_W = CARRY_W + unsigned'($clog2(TERMS));
  localparam int unsigned TOTAL_HIGH_W = HIGH_SUM_W + unsigned'($clog2(TERMS));
  localparam int unsigned TOTAL_LOW_W = JOIN_SHIFT + TOTAL_CARRY_W;
  localparam int unsigned TOTAL_W = (TOTAL_HIGH_W > TOTAL_LOW_W) ? TOTAL_HIGH_W : TOTAL_LOW_W;
  localparam int unsigned TOTAL_HALF_W = TOTAL_W / 2;
  localparam int unsigned JOINED_W = FLL_W - JOIN_SHIFT;
  localparam int unsigned HALF_W = JOINED_W / 2;
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_SHIFT = 5;
  localparam int unsigned PIECE_W = PIECE_SHIFT + 1;
  localparam int unsigned CUT_W = PIECES * PIECE_SHIFT;
  localparam int unsigned SUB_W = PART_OP_W + PIECE_W;

  if ((HIGH_W < LOW_W + 1) || (CUT_W < HIGH_W + 1)) begin : g_width_check
    $error("lnt_dump_fll needs a high part of LOW_W + 1 to CUT_W - 1 bits");
  end

  if ((TERMS < 2) || (JOINED_W < TOTAL_HIGH_W + 1)) begin : g_total_check
    $error("lnt_dump_fll needs two terms or more and FLL_W to hold the high total");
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
  // their carry into the high sum is an unsigned 2-bit value. The high sums of
  // the products are added in the term sums, two words a term and a constant
  // word, where the -2 and the +1 of each negated word come to -1 a term.
  localparam low_sum_t CROSS_LOW_BIAS = low_sum_t'(1) <<< (JOIN_SHIFT + 1);
  localparam int unsigned SUM_TERMS = 2 * TERMS + 1;

  typedef logic [JOIN_SHIFT+CARRY_W-1:0] pair_low_t;
  typedef logic [TOTAL_LOW_W-1:0] total_low_t;
  typedef logic signed [TOTAL_HIGH_W-1:0] total_high_t;
  typedef logic [TOTAL_W-1:0] total_t;

  localparam total_t CROSS_HIGH_BIAS = ~total_t'(TERMS - 1);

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

  // The terms are reduced to a sum and a carry word without carry chains, and
  // the two are added in halves with the upper half selected by the carry, so
  // the term sums hold no carry chain longer than TOTAL_HALF_W + 1 bits
  function automatic total_t term_sum(total_t terms[SUM_TERMS]);
    total_t sum;
    total_t carry;
    total_t term;
    logic [TOTAL_HALF_W:0] bottom;
    logic [TOTAL_W-TOTAL_HALF_W-1:0] top;
    logic [TOTAL_W-TOTAL_HALF_W-1:0] top_carry;
    sum   = terms[0];
    carry = terms[1];
    for (int unsigned t = 2; t < SUM_TERMS; t++) begin
      term  = sum;
      sum   = term ^ carry ^ terms[t];
      carry = ((term & carry) | (term & terms[t]) | (carry & terms[t])) << 1;
    end
    bottom = {1'b0, sum[TOTAL_HALF_W-1:0]} + {1'b0, carry[TOTAL_HALF_W-1:0]};
    top = sum[TOTAL_W-1:TOTAL_HALF_W] + carry[TOTAL_W-1:TOTAL_HALF_W];
    top_carry = (TOTAL_W - TOTAL_HALF_W)'(({sum[TOTAL_W-1:TOTAL_HALF_W], 1'b1} +
                                           {carry[TOTAL_W-1:TOTAL_HALF_W], 1'b1}) >> 1);
    if (bottom[TOTAL_HALF_W]) begin
      top = top_carry;
    end
    return {top, bottom[TOTAL_HALF_W-1:0]};
  endfunction

  // The carry goes into the low half of the high total, and the upper half is
  // taken as it is or plus one by the carry out of that, so the join holds no
  // carry chain longer than HALF_W + 1 bits
  function automatic logic signed [FLL_W-1:0] join_sums(total_high_t high, total_low_t low);
    logic signed [JOINED_W-1:0] high_wide;
    logic [HALF_W:0] bottom;
    logic [JOINED_W-HALF_W-1:0] top;
    high_wide = JOINED_W'(high);
    bottom = {1'b0, high_wide[HALF_W-1:0]} + (HALF_W + 1)'(low[JOIN_SHIFT+:TOTAL_CARRY_W]);
    top = unsigned'(high_wide[JOINED_W-1:HALF_W]);
    if (bottom[HALF_W]) begin
      top = top + (JOINED_W - HALF_W)'(1'b1);
    end
    return signed'({top, bottom[HALF_W-1:0], low[JOIN_SHIFT-1:0]});
  endfunction

  logic        pieces_valid_q;
  pieces_t     im2_re1_pieces_q   [TERMS];
  pieces_t     re2_im1_pieces_q   [TERMS];
  pieces_t     re2_re1_pieces_q   [TERMS];
  pieces_t     im2_im1_pieces_q   [TERMS];

  logic        parts_valid_q;
  parts_t      im2_re1_q          [TERMS];
  parts_t      re2_im1_q          [TERMS];
  parts_t      re2_re1_q          [TERMS];
  parts_t      im2_im1_q          [TERMS];

  low_sum_t    im2_re1_low        [TERMS];
  low_sum_t    re2_im1_low        [TERMS];
  low_sum_t    re2_re1_low        [TERMS];
  low_sum_t    im2_im1_low        [TERMS];
  high_sum_t   im2_re1_high       [TERMS];
  high_sum_t   re2_im1_high       [TERMS];
  high_sum_t   re2_re1_high       [TERMS];
  high_sum_t   im2_im1_high       [TERMS];

  logic        sums_valid_q;
  pair_low_t   cross_low_q        [TERMS];
  pair_low_t   dot_low_q          [TERMS];
  high_sum_t   im2_re1_high_q     [TERMS];
  high_sum_t   re2_im1_high_q     [TERMS];
  high_sum_t   re2_re1_high_q     [TERMS];
  high_sum_t   im2_im1_high_q     [TERMS];

  total_t      cross_low_terms    [SUM_TERMS];
  total_t      cross_high_terms   [SUM_TERMS];
  total_t      dot_low_terms      [SUM_TERMS];
  total_t      dot_high_terms     [SUM_TERMS];

  total_low_t  cross_low_total_q;
  total_high_t cross_high_total_q;
  total_low_t  dot_low_total_q;
  total_high_t dot_high_total_q;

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
      for (int unsigned t = 0; t < TERMS; t++) begin
        im2_re1_pieces_q[t] <= piece_products(signed'(h2_im[t]), signed'(h1_re[t]));
        re2_im1_pieces_q[t] <= piece_products(signed'(h2_re[t]), signed'(h1_im[t]));
        re2_re1_pieces_q[t] <= piece_products(signed'(h2_re[t]), signed'(h1_re_dot[t]));
        im2_im1_pieces_q[t] <= piece_products(signed'(h2_im[t]), signed'(h1_im_dot[t]));
      end
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (pieces_valid_q) begin
      for (int unsigned t = 0; t < TERMS; t++) begin
        im2_re1_q[t] <= join_pieces(im2_re1_pieces_q[t]);
        re2_im1_q[t] <= join_pieces(re2_im1_pieces_q[t]);
        re2_re1_q[t] <= join_pieces(re2_re1_pieces_q[t]);
        im2_im1_q[t] <= join_pieces(im2_im1_pieces_q[t]);
      end
    end
  end

  // Low and high sums of each product, and the low sums of each pair
  always_comb begin
    for (int unsigned t = 0; t < TERMS; t++) begin
      im2_re1_low[t]  = low_sum(im2_re1_q[t].low_low, im2_re1_q[t].middle[LOW_W-1:0]);
      re2_im1_low[t]  = low_sum(re2_im1_q[t].low_low, re2_im1_q[t].middle[LOW_W-1:0]);
      re2_re1_low[t]  = low_sum(re2_re1_q[t].low_low, re2_re1_q[t].middle[LOW_W-1:0]);
      im2_im1_low[t]  = low_sum(im2_im1_q[t].low_low, im2_im1_q[t].middle[LOW_W-1:0]);
      im2_re1_high[t] = high_sum(im2_re1_q[t].high_high, im2_re1_q[t].middle);
      re2_im1_high[t] = high_sum(re2_im1_q[t].high_high, re2_im1_q[t].middle);
      re2_re1_high[t] = high_sum(re2_re1_q[t].high_high, re2_re1_q[t].middle);
      im2_im1_high[t] = high_sum(im2_im1_q[t].high_high, im2_im1_q[t].middle);
    end
  end

  always_ff @(posedge clk) begin
    if (parts_valid_q) begin
      for (int unsigned t = 0; t < TERMS; t++) begin
        cross_low_q[t]    <= pair_low_t'(im2_re1_low[t] - re2_im1_low[t] + CROSS_LOW_BIAS);
        dot_low_q[t]      <= pair_low_t'(re2_re1_low[t] + im2_im1_low[t]);
        im2_re1_high_q[t] <= im2_re1_high[t];
        re2_im1_high_q[t] <= re2_im1_high[t];
        re2_re1_high_q[t] <= re2_re1_high[t];
        im2_im1_high_q[t] <= im2_im1_high[t];
      end
    end
  end

  // Term sums. The low sums take the unused words as zeros.
  always_comb begin
    cross_low_terms  = '{default: '0};
    dot_low_terms    = '{default: '0};
    cross_high_terms = '{default: '0};
    dot_high_terms   = '{default: '0};
    for (int unsigned t = 0; t < TERMS; t++) begin
      cross_low_terms[t]      = total_t'(cross_low_q[t]);
      dot_low_terms[t]        = total_t'(dot_low_q[t]);
      cross_high_terms[2*t]   = unsigned'(TOTAL_W'(im2_re1_high_q[t]));
      cross_high_terms[2*t+1] = ~unsigned'(TOTAL_W'(re2_im1_high_q[t]));
      dot_high_terms[2*t]     = unsigned'(TOTAL_W'(re2_re1_high_q[t]));
      dot_high_terms[2*t+1]   = unsigned'(TOTAL_W'(im2_im1_high_q[t]));
    end
    cross_high_terms[2*TERMS] = CROSS_HIGH_BIAS;
  end

  always_ff @(posedge clk) begin
    if (sums_valid_q) begin
      cross_low_total_q  <= total_low_t'(term_sum(cross_low_terms));
      cross_high_total_q <= signed'(TOTAL_HIGH_W'(term_sum(cross_high_terms)));
      dot_low_total_q    <= total_low_t'(term_sum(dot_low_terms));
      dot_high_total_q   <= signed'(TOTAL_HIGH_W'(term_sum(dot_high_terms)));
    end
  end

  // Sums
  assign cross_sum = join_sums(cross_high_total_q, cross_low_total_q);
  assign dot_sum   = join_sums(dot_high_total_q, dot_low_total_q);

endmodule
