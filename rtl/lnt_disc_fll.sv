// One-epoch FLL vector of lnt_disc. Each record's early, late and prompt sums
// of the FLL code are multiplied by the conjugates of the channel's previous
// sums, kept in a small RAM, and the three products are added into S. The
// previous sums count only when both integrations are one epoch long,
// consecutive, of one generation and on the same prompt; otherwise they are
// taken as zero, so S and its angle are 0.
module lnt_disc_fll
  import lnt_pkg::*;
  import lnt_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record start, and the integration held on the port until the take
    input logic                start,
    input logic                start_pilot,
    input logic [  CHAN_W-1:0] channel,
    input logic [   GEN_W-1:0] gen,
    input logic [ EPOCH_W-1:0] epoch,
    input logic [EPOCHS_W-1:0] epochs,
    input logic                first,

    // Early, prompt and late of both codes, the combined pilot prompt valid
    // from offset AT_FLL_PROMPT
    input fll_terms_t b1i_re,
    input fll_terms_t b1i_im,
    input fll_terms_t pilot_re,
    input fll_terms_t pilot_im,

    // S, complete on offset AT_FLL_PROMPT + 5 and held for the period
    output logic signed [FLL_W-1:0] s_re,
    output logic signed [FLL_W-1:0] s_im
);

  localparam int unsigned CHANNEL_CODES = 1 << CHAN_W;
  localparam int unsigned FRAME_LAST = EPOCHS_PER_FRAME - 1;

  // Operands are cut into a signed top piece and two unsigned pieces, so
  // every partial product is at most 10 x 10 bits
  localparam int unsigned PIECE_W = 9;
  localparam int unsigned PIECES = 3;
  localparam int unsigned CLASSES = 2 * PIECES - 1;
  localparam int unsigned PART_W = 2 * PIECE_W + 2;

  // A class adds at most six parts per product, three products per record
  localparam int unsigned CLASS_W = PART_W + 5;

  // S is below 2^57 in magnitude. It is put together from a low and a high
  // half in two stages.
  localparam int unsigned S_W = 58;
  localparam int unsigned LOW_W = 29;
  localparam int unsigned HIGH_W = S_W - LOW_W + 1;
  localparam int unsigned CARRY_W = 2;

  // Offsets of the product pipeline
  localparam int unsigned AT_PARTS = AT_FLL_EARLY + 2;
  localparam int unsigned AT_JOIN_LOW = AT_FLL_PROMPT + 3;
  localparam int unsigned AT_JOIN_HIGH = AT_FLL_PROMPT + 4;
  localparam int unsigned LAST_AT = AT_JOIN_HIGH;

  if ((AT_FLL_EARLY != 0) || (AT_FLL_LATE != 1) || (AT_FLL_PROMPT != 2) ||
      (AT_TAKE != 3) || (AT_FLL_LONG < AT_JOIN_HIGH + 1)) begin : g_schedule_check
    $error("lnt_disc_fll: the product schedule does not match the offsets");
  end

  if (FLL_SUM_W != (PIECES - 1) * PIECE_W + PIECE_W + 1) begin : g_piece_check
    $error("lnt_disc_fll: the pieces do not cover a sum");
  end

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] next_epoch;
    logic pilot;
    logic one_epoch;
    fll_terms_t sum_re;
    fll_terms_t sum_im;
  } previous_t;

  typedef logic signed [PIECE_W:0] piece_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [CLASS_W-1:0] class_t;
  typedef piece_t [PIECES-1:0] pieces_t;
  typedef piece_t [PIECES-1:0][PIECES-1:0] piece_grid_t;
  typedef part_t [PIECES-1:0][PIECES-1:0] parts_t;
  typedef class_t [CLASSES-1:0] classes_t;

  // Both pieces of every partial product of one product
  typedef struct packed {
    piece_grid_t a;
    piece_grid_t b;
  } operands_t;

  function automatic logic [EPOCH_W-1:0] next_epoch(logic [EPOCH_W-1:0] tag);
    return (tag == EPOCH_W'(FRAME_LAST)) ? '0 : tag + 1'b1;
  endfunction

  function automatic pieces_t cut(fll_sum_t value);
    pieces_t pieces;
    for (int unsigned p = 0; p < PIECES - 1; p++) begin
      pieces[p] = signed'({1'b0, value[p*PIECE_W+:PIECE_W]});
    end
    pieces[PIECES-1] = value[FLL_SUM_W-1-:PIECE_W+1];
    return pieces;
  endfunction

  function automatic operands_t spread(fll_sum_t a, fll_sum_t b);
    pieces_t   a_pieces;
    pieces_t   b_pieces;
    operands_t operands;
    a_pieces = cut(a);
    b_pieces = cut(b);
    for (int unsigned i = 0; i < PIECES; i++) begin
      for (int unsigned j = 0; j < PIECES; j++) begin
        operands.a[i][j] = a_pieces[i];
        operands.b[i][j] = b_pieces[j];
      end
    end
    return operands;
  endfunction

  function automatic parts_t multiply(operands_t operands);
    parts_t parts;
    for (int unsigned i = 0; i < PIECES; i++) begin
      for (int unsigned j = 0; j < PIECES; j++) begin
        parts[i][j] = PART_W'(operands.a[i][j] * operands.b[i][j]);
      end
    end
    return parts;
  endfunction

  // Parts of weight 2^(PIECE_W c) of a sum or a difference of two products
  function automatic class_t class_sum(parts_t a, parts_t b, logic subtract, int unsigned c);
    class_t sum;
    sum = '0;
    for (int unsigned i = 0; i < PIECES; i++) begin
      for (int unsigned j = 0; j < PIECES; j++) begin
        if (i + j == c) begin
          sum = sum + CLASS_W'(a[i][j]);
          sum = subtract ? sum - CLASS_W'(b[i][j]) : sum + CLASS_W'(b[i][j]);
        end
      end
    end
    return sum;
  endfunction

  // Low LOW_W bits of the classes, and their carry into the high half
  function automatic logic [LOW_W+CARRY_W-1:0] join_low(classes_t classes);
    logic [LOW_W+CARRY_W-1:0] sum;
    logic [LOW_W-1:0] term;
    sum = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      term = unsigned'(LOW_W'(S_W'(classes[c]) <<< (c * PIECE_W)));
      sum  = sum + (LOW_W + CARRY_W)'(term);
    end
    return sum;
  endfunction

  // High half of the classes without the carry of the low half
  function automatic logic signed [HIGH_W-1:0] join_high(classes_t classes);
    logic signed [HIGH_W-1:0] sum;
    logic signed [S_W-1:0] term;
    sum = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      term = S_W'(classes[c]) <<< (c * PIECE_W);
      sum  = sum + HIGH_W'(term >>> LOW_W);
    end
    return sum;
  endfunction

  logic [LAST_AT:0] at_q;
  logic pilot_q;
  logic [CHANNEL_CODES-1:0] known_q;

  logic read_enable;
  previous_t previous;
  logic usable;
  logic write_enable;
  previous_t current;

  logic product_start;
  fll_sum_t now_re;
  fll_sum_t now_im;
  fll_sum_t then_re;
  fll_sum_t then_im;
  (* keep *) operands_t re_re_operands_q;
  (* keep *) operands_t im_im_operands_q;
  (* keep *) operands_t im_re_operands_q;
  (* keep *) operands_t re_im_operands_q;

  parts_t re_re_q;
  parts_t im_im_q;
  parts_t im_re_q;
  parts_t re_im_q;
  logic parts_valid;
  classes_t dot_q;
  classes_t cross_q;
  logic [LOW_W+CARRY_W-1:0] dot_low_q;
  logic [LOW_W+CARRY_W-1:0] cross_low_q;
  logic signed [HIGH_W-1:0] dot_high_q;
  logic signed [HIGH_W-1:0] cross_high_q;
  logic signed [HIGH_W-1:0] dot_high;
  logic signed [HIGH_W-1:0] cross_high;

  // Offsets after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_q <= '0;
    end else begin
      at_q <= {at_q[LAST_AT-1:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pilot_q <= start_pilot;
    end
  end

  // Sums of this record on the FLL code
  assign current = previous_t'{
          gen: gen,
          next_epoch: next_epoch(epoch),
          pilot: pilot_q,
          one_epoch: epochs == EPOCHS_W'(1'b1),
          sum_re: pilot_q ? pilot_re : b1i_re,
          sum_im: pilot_q ? pilot_im : b1i_im
      };

  // Previous sums, read on the start and held on the three product offsets
  // by reading again. The write on the take is a full period before the
  // channel's next read.
  assign read_enable = start || at_q[AT_FLL_EARLY] || at_q[AT_FLL_LATE];
  assign write_enable = at_q[AT_TAKE];

  lnt_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(previous_t))
  ) u_previous (
      .wr_clk   (clk),
      .wr_enable(write_enable),
      .wr_addr  (channel),
      .wr_data  (current),
      .rd_clk   (clk),
      .rd_enable(read_enable),
      .rd_addr  (channel),
      .rd_data  (previous)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (write_enable) begin
      known_q[channel] <= 1'b1;
    end
  end

  assign usable = known_q[channel] && !first && current.one_epoch && previous.one_epoch &&
      (previous.gen == gen) && (previous.next_epoch == epoch) && (previous.pilot == pilot_q);

  // Operands of X_k conj(X_k-1), registered before the product
  assign product_start = at_q[AT_FLL_EARLY] || at_q[AT_FLL_LATE] || at_q[AT_FLL_PROMPT];

  always_comb begin
    now_re  = current.sum_re[FLL_EARLY];
    now_im  = current.sum_im[FLL_EARLY];
    then_re = previous.sum_re[FLL_EARLY];
    then_im = previous.sum_im[FLL_EARLY];
    if (at_q[AT_FLL_LATE]) begin
      now_re  = current.sum_re[FLL_LATE];
      now_im  = current.sum_im[FLL_LATE];
      then_re = previous.sum_re[FLL_LATE];
      then_im = previous.sum_im[FLL_LATE];
    end
    if (at_q[AT_FLL_PROMPT]) begin
      now_re  = current.sum_re[FLL_PROMPT];
      now_im  = current.sum_im[FLL_PROMPT];
      then_re = previous.sum_re[FLL_PROMPT];
      then_im = previous.sum_im[FLL_PROMPT];
    end
    if (!usable) begin
      then_re = '0;
      then_im = '0;
    end
  end

  // Every partial product gets its own copy of its two pieces, so that a
  // register drives one multiplier and no buffer tree sits in front of the
  // product. The copies are kept so that synthesis does not merge them back.
  always_ff @(posedge clk) begin
    if (product_start) begin
      re_re_operands_q <= spread(now_re, then_re);
      im_im_operands_q <= spread(now_im, then_im);
      im_re_operands_q <= spread(now_im, then_re);
      re_im_operands_q <= spread(now_re, then_im);
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (at_q[AT_FLL_EARLY+1] || at_q[AT_FLL_LATE+1] || at_q[AT_FLL_PROMPT+1]) begin
      re_re_q <= multiply(re_re_operands_q);
      im_im_q <= multiply(im_im_operands_q);
      im_re_q <= multiply(im_re_operands_q);
      re_im_q <= multiply(re_im_operands_q);
    end
  end

  // Dot (real part) and cross (imaginary part) by weight, summed over the
  // three products. The class sums are cleared on the offset before the first
  // product, so that no select of the old sum sits in front of the add.
  assign parts_valid = at_q[AT_PARTS] || at_q[AT_PARTS+1] || at_q[AT_PARTS+2];

  always_ff @(posedge clk) begin
    if (at_q[AT_PARTS-1]) begin
      dot_q   <= '0;
      cross_q <= '0;
    end else if (parts_valid) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        dot_q[c]   <= dot_q[c] + class_sum(re_re_q, im_im_q, 1'b0, c);
        cross_q[c] <= cross_q[c] + class_sum(im_re_q, re_im_q, 1'b1, c);
      end
    end
  end

  // S from its classes: both halves, then the carry of the low half
  always_ff @(posedge clk) begin
    if (at_q[AT_JOIN_LOW]) begin
      dot_low_q <= join_low(dot_q);
      cross_low_q <= join_low(cross_q);
      dot_high_q <= join_high(dot_q);
      cross_high_q <= join_high(cross_q);
    end
  end

  // The carry is added at the width of the high half, which is sign extended
  // after, so the carry chain stays HIGH_W bits long
  assign dot_high   = dot_high_q + signed'(HIGH_W'(dot_low_q[LOW_W+:CARRY_W]));
  assign cross_high = cross_high_q + signed'(HIGH_W'(cross_low_q[LOW_W+:CARRY_W]));

  always_ff @(posedge clk) begin
    if (at_q[AT_JOIN_HIGH]) begin
      s_re <= signed'({(FLL_W - LOW_W)'(dot_high), dot_low_q[LOW_W-1:0]});
      s_im <= signed'({(FLL_W - LOW_W)'(cross_high), cross_low_q[LOW_W-1:0]});
    end
  end

endmodule
