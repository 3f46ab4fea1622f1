// Carrier wipe-off of one sample with the 3-bit table, y = x * (COS[k] - j SIN[k]),
// over three register stages: table lookup, the four products, and their sums.
// Each stage loads only behind a valid sample, so an idle carrier does not toggle.
module lnt_corr_wipe
  import lnt_pkg::*;
#(
    parameter int unsigned WIPE_W = SAMPLE_W + 3
) (
    input logic clk,
    input logic rst_n,

    input logic                            in_valid,
    input logic signed [     SAMPLE_W-1:0] in_i,
    input logic signed [     SAMPLE_W-1:0] in_q,
    input logic        [CARRIER_IDX_W-1:0] in_index,

    output logic signed [WIPE_W-1:0] out_re,
    output logic signed [WIPE_W-1:0] out_im
);

  localparam int unsigned TABLE_W = 3;
  localparam int unsigned PRODUCT_W = WIPE_W - 1;
  localparam logic [CARRIER_IDX_W-1:0] QUARTER = CARRIER_IDX_W'(8);

  typedef logic signed [TABLE_W-1:0] table_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Chosen for the means of neighbouring entries, which the two-step dither reads
  function automatic table_t table_cos(logic [CARRIER_IDX_W-1:0] k);
    case (k)
      5'd0, 5'd2, 5'd3, 5'd4, 5'd27, 5'd28, 5'd29, 5'd31: return 3'sd3;
      5'd1, 5'd30: return 3'sd2;
      5'd5, 5'd6, 5'd25, 5'd26: return 3'sd1;
      5'd7, 5'd8, 5'd23, 5'd24: return 3'sd0;
      5'd9, 5'd10, 5'd21, 5'd22: return -3'sd1;
      5'd14, 5'd17: return -3'sd2;
      default: return -3'sd3;
    endcase
  endfunction

  // Sine is the cosine a quarter turn earlier
  function automatic table_t table_sin(logic [CARRIER_IDX_W-1:0] k);
    return table_cos(k - QUARTER);
  endfunction

  logic [1:0] valid_q;

  logic signed [SAMPLE_W-1:0] x_i_q;
  logic signed [SAMPLE_W-1:0] x_q_q;
  table_t cos_q;
  table_t sin_q;

  product_t i_cos_q;
  product_t q_sin_q;
  product_t q_cos_q;
  product_t i_sin_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid};
    end
  end

  // Table lookup
  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_i_q <= in_i;
      x_q_q <= in_q;
      cos_q <= table_cos(in_index);
      sin_q <= table_sin(in_index);
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      i_cos_q <= PRODUCT_W'(x_i_q) * PRODUCT_W'(cos_q);
      q_sin_q <= PRODUCT_W'(x_q_q) * PRODUCT_W'(sin_q);
      q_cos_q <= PRODUCT_W'(x_q_q) * PRODUCT_W'(cos_q);
      i_sin_q <= PRODUCT_W'(x_i_q) * PRODUCT_W'(sin_q);
    end
  end

  // Sums
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      out_re <= WIPE_W'(i_cos_q) + WIPE_W'(q_sin_q);
      out_im <= WIPE_W'(q_cos_q) - WIPE_W'(i_sin_q);
    end
  end

endmodule
