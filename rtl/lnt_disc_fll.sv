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

    // S, complete on offset AT_FLL_PROMPT + 3 and held for the period
    output logic signed [FLL_W-1:0] s_re,
    output logic signed [FLL_W-1:0] s_im
);

  localparam int unsigned LAST_AT = AT_TAKE;
  localparam int unsigned CHANNEL_CODES = 1 << CHAN_W;
  localparam int unsigned FRAME_LAST = EPOCHS_PER_FRAME - 1;

  if ((AT_FLL_EARLY != 0) || (AT_FLL_LATE != 1) || (AT_FLL_PROMPT != 2) ||
      (AT_TAKE != 3) || (AT_FLL_LONG < AT_FLL_PROMPT + 3)) begin : g_schedule_check
    $error("lnt_disc_fll: the product schedule does not match the offsets");
  end

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] next_epoch;
    logic pilot;
    logic one_epoch;
    fll_terms_t sum_re;
    fll_terms_t sum_im;
  } previous_t;

  function automatic logic [EPOCH_W-1:0] next_epoch(logic [EPOCH_W-1:0] tag);
    return (tag == EPOCH_W'(FRAME_LAST)) ? '0 : tag + 1'b1;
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
  logic signed [FLL_W-1:0] product_cross;
  logic signed [FLL_W-1:0] product_dot;
  logic [2:0] sum_step_q;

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
  assign read_enable  = start || at_q[AT_FLL_EARLY] || at_q[AT_FLL_LATE];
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

  // Products X_k conj(X_k-1): dot is the real part and cross the imaginary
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
    if (!product_start || !usable) begin
      then_re = '0;
      then_im = '0;
    end
  end

  lnt_dump_fll #(
      .PROMPT_W(FLL_SUM_W)
  ) u_product (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (product_start),
      .h1_re    (then_re),
      .h1_im    (then_im),
      .h2_re    (now_re),
      .h2_im    (now_im),
      .cross_sum(product_cross),
      .dot_sum  (product_dot)
  );

  // Sum of the three products, two cycles behind their operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_step_q <= '0;
    end else begin
      sum_step_q <= {sum_step_q[1:0], at_q[AT_FLL_LATE]};
    end
  end

  always_ff @(posedge clk) begin
    if (sum_step_q[0]) begin
      s_re <= product_dot;
      s_im <= product_cross;
    end else if (sum_step_q[1] || sum_step_q[2]) begin
      s_re <= s_re + product_dot;
      s_im <= s_im + product_cross;
    end
  end

endmodule
