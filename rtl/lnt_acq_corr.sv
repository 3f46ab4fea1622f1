// The 512 complex accumulators of a pass and the dump bank behind them. Lane
// j adds the wiped group with the sign of replica tap j. The last group of a
// coherent block lands in the dump bank instead, which then shifts out one lane
// at a time toward lane 0 while the next block accumulates.
module lnt_acq_corr
  import lnt_acq_pkg::*;
(
    input logic clk,

    // Groups
    input logic                        acc_valid,
    input logic                        acc_first,
    input logic                        acc_last,
    input logic signed [      Z_W-1:0] z_pos_re,
    input logic signed [      Z_W-1:0] z_pos_im,
    input logic signed [      Z_W-1:0] z_neg_re,
    input logic signed [      Z_W-1:0] z_neg_im,
    input logic        [NUM_LANES-1:0] live,

    // Dump bank
    input  logic                        drain_shift,
    output logic signed [ACC_SUM_W-1:0] out_re,
    output logic signed [ACC_SUM_W-1:0] out_im
);

  typedef logic signed [ACC_SUM_W-1:0] sum_t;

  sum_t acc_re_q[NUM_LANES];
  sum_t acc_im_q[NUM_LANES];
  sum_t bank_re_q[NUM_LANES];
  sum_t bank_im_q[NUM_LANES];
  sum_t sum_re[NUM_LANES];
  sum_t sum_im[NUM_LANES];

  // Lane sums, a set tap is a chip of -1
  always_comb begin
    for (int unsigned j = 0; j < NUM_LANES; j++) begin
      sum_re[j] = (acc_first ? sum_t'(0) : acc_re_q[j]) +
          (live[j] ? sum_t'(z_neg_re) : sum_t'(z_pos_re));
      sum_im[j] = (acc_first ? sum_t'(0) : acc_im_q[j]) +
          (live[j] ? sum_t'(z_neg_im) : sum_t'(z_pos_im));
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        acc_re_q[j] <= sum_re[j];
        acc_im_q[j] <= sum_im[j];
      end
    end
  end

  // Dump bank
  always_ff @(posedge clk) begin
    if (acc_valid && acc_last) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        bank_re_q[j] <= sum_re[j];
        bank_im_q[j] <= sum_im[j];
      end
    end else if (drain_shift) begin
      for (int unsigned j = 0; j < NUM_LANES - 1; j++) begin
        bank_re_q[j] <= bank_re_q[j+1];
        bank_im_q[j] <= bank_im_q[j+1];
      end
      bank_re_q[NUM_LANES-1] <= '0;
      bank_im_q[NUM_LANES-1] <= '0;
    end
  end

  assign out_re = bank_re_q[0];
  assign out_im = bank_im_q[0];

endmodule
