// Non-coherent sums. After each coherent block the dump bank is drained one
// lane every four cycles through a pipelined magnitude, (Re^2 + Im^2) >> 10,
// and added into the lane's word of the non-coherent RAM. The sums of the last
// block are final and go to the peak list with their hypothesis and bin.
module lnt_acq_noncoh
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dump bank
    input  logic                        bank_load,
    input  block_ctx_t                  bank_ctx,
    input  logic        [    HYP_W-1:0] hyp_count,
    output logic                        drain_shift,
    input  logic signed [ACC_SUM_W-1:0] in_re,
    input  logic signed [ACC_SUM_W-1:0] in_im,

    // Final sums
    output logic       cand_valid,
    output candidate_t cand,
    output logic       busy
);

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [2*MAG_HALF_W-1:0] product_t;

  // Drain sequencing
  logic draining_q;
  logic [LANE_W-1:0] lane_q;
  localparam int unsigned INTERVAL_W = $clog2(DRAIN_INTERVAL);

  logic [INTERVAL_W-1:0] spacing_q;
  logic issue;
  block_ctx_t ctx_q;

  assign issue = draining_q && (spacing_q == '0);
  assign drain_shift = issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
      lane_q     <= '0;
      spacing_q  <= '0;
    end else if (bank_load) begin
      draining_q <= 1'b1;
      lane_q     <= '0;
      spacing_q  <= '0;
    end else if (draining_q) begin
      spacing_q <= (spacing_q == INTERVAL_W'(DRAIN_INTERVAL - 1)) ? '0 : spacing_q + 1'b1;
      if (issue) begin
        lane_q <= lane_q + 1'b1;
        if (lane_q == LANE_W'(NUM_LANES - 1)) begin
          draining_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bank_load) begin
      ctx_q <= bank_ctx;
    end
  end

  // Stage 1, magnitudes of the components
  logic d1_valid_q;
  logic [LANE_W-1:0] d1_lane_q;
  mag_t d1_re_q;
  mag_t d1_im_q;

  function automatic mag_t magnitude(logic signed [ACC_SUM_W-1:0] value);
    return MAG_W'(unsigned'(value[ACC_SUM_W-1] ? -value : value));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      d1_lane_q <= lane_q;
      d1_re_q   <= magnitude(in_re);
      d1_im_q   <= magnitude(in_im);
    end
  end

  // Stage 2, partial products of the squares
  logic d2_valid_q;
  logic [LANE_W-1:0] d2_lane_q;
  product_t d2_re_hh_q;
  product_t d2_re_hl_q;
  product_t d2_re_ll_q;
  product_t d2_im_hh_q;
  product_t d2_im_hl_q;
  product_t d2_im_ll_q;
  logic [HYP_W:0] d2_hyp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid_q) begin
      d2_lane_q <= d1_lane_q;
      d2_re_hh_q <= product_t'(d1_re_q[MAG_W-1-:MAG_HALF_W]) * product_t'(d1_re_q[MAG_W-1-:MAG_HALF_W]);
      d2_re_hl_q <= product_t'(d1_re_q[MAG_W-1-:MAG_HALF_W]) * product_t'(d1_re_q[MAG_HALF_W-1:0]);
      d2_re_ll_q <= product_t'(d1_re_q[MAG_HALF_W-1:0]) * product_t'(d1_re_q[MAG_HALF_W-1:0]);
      d2_im_hh_q <= product_t'(d1_im_q[MAG_W-1-:MAG_HALF_W]) * product_t'(d1_im_q[MAG_W-1-:MAG_HALF_W]);
      d2_im_hl_q <= product_t'(d1_im_q[MAG_W-1-:MAG_HALF_W]) * product_t'(d1_im_q[MAG_HALF_W-1:0]);
      d2_im_ll_q <= product_t'(d1_im_q[MAG_HALF_W-1:0]) * product_t'(d1_im_q[MAG_HALF_W-1:0]);
      d2_hyp_q <= (HYP_W + 1)'(ctx_q.pass.start) + (HYP_W + 1)'(d1_lane_q);
    end
  end

  // Stage 3, squares and the hypothesis of the lane
  logic d3_valid_q;
  logic [LANE_W-1:0] d3_lane_q;
  logic [SQUARE_W-1:0] d3_re_sq_q;
  logic [SQUARE_W-1:0] d3_im_sq_q;
  logic [HYP_W-1:0] d3_hyp_q;
  logic d3_skip_q;
  logic [HYP_W:0] hyp_over;

  function automatic logic [SQUARE_W-1:0] square(product_t hh, product_t hl, product_t ll);
    return (SQUARE_W'(hh) << (2 * MAG_HALF_W)) + (SQUARE_W'(hl) << (MAG_HALF_W + 1)) +
        SQUARE_W'(ll);
  endfunction

  assign hyp_over = d2_hyp_q - (HYP_W + 1)'(hyp_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d3_valid_q <= 1'b0;
    end else begin
      d3_valid_q <= d2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      d3_lane_q  <= d2_lane_q;
      d3_re_sq_q <= square(d2_re_hh_q, d2_re_hl_q, d2_re_ll_q);
      d3_im_sq_q <= square(d2_im_hh_q, d2_im_hl_q, d2_im_ll_q);
      // hyp_over is not negative once the lane passes the last hypothesis
      if (!hyp_over[HYP_W]) begin
        d3_hyp_q  <= hyp_over[HYP_W-1:0];
        d3_skip_q <= !ctx_q.pass.wrap;
      end else begin
        d3_hyp_q  <= d2_hyp_q[HYP_W-1:0];
        d3_skip_q <= 1'b0;
      end
    end
  end

  // Non-coherent RAM, read in stage 3, written in stage 6
  logic [VALUE_W-1:0] ram_rd_data;
  logic d5_valid_q;
  logic [LANE_W-1:0] d5_lane_q;
  logic [VALUE_W-1:0] d5_value_q;

  lnt_ram_1r1w #(
      .DEPTH(NUM_LANES),
      .WIDTH(VALUE_W)
  ) u_sums (
      .wr_clk   (clk),
      .wr_enable(d5_valid_q),
      .wr_addr  (d5_lane_q),
      .wr_data  (d5_value_q),
      .rd_clk   (clk),
      .rd_enable(d2_valid_q && !ctx_q.first),
      .rd_addr  (d2_lane_q),
      .rd_data  (ram_rd_data)
  );

  // Stage 4, block magnitude. Re^2 + Im^2 < 2^41, so m < 2^31 and the
  // specified limit of 2^32 - 1 is never reached.
  logic d4_valid_q;
  logic [LANE_W-1:0] d4_lane_q;
  logic [HYP_W-1:0] d4_hyp_q;
  logic d4_skip_q;
  logic [VALUE_W-1:0] d4_mag_q;
  logic [VALUE_W-1:0] d4_old_q;
  logic [POWER_W-1:0] power;

  assign power = POWER_W'(d3_re_sq_q) + POWER_W'(d3_im_sq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d4_valid_q <= 1'b0;
    end else begin
      d4_valid_q <= d3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d3_valid_q) begin
      d4_lane_q <= d3_lane_q;
      d4_hyp_q  <= d3_hyp_q;
      d4_skip_q <= d3_skip_q;
      d4_mag_q  <= VALUE_W'(power >> POWER_SHIFT);
      d4_old_q  <= ctx_q.first ? '0 : ram_rd_data;
    end
  end

  // Stage 5, running sum. Four blocks of 1 ms or two of 2 ms stay below 2^31,
  // so the sum never reaches the limit either.
  logic [HYP_W-1:0] d5_hyp_q;
  logic d5_skip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d5_valid_q <= 1'b0;
    end else begin
      d5_valid_q <= d4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d4_valid_q) begin
      d5_lane_q  <= d4_lane_q;
      d5_hyp_q   <= d4_hyp_q;
      d5_skip_q  <= d4_skip_q;
      d5_value_q <= d4_old_q + d4_mag_q;
    end
  end

  // Final sums
  assign cand_valid = d5_valid_q && ctx_q.last && !d5_skip_q;
  assign cand = '{
          value: d5_value_q,
          hyp: d5_hyp_q,
          bin: ctx_q.pass.bin,
          doppler: ctx_q.pass.doppler
      };

  assign busy = draining_q || d1_valid_q || d2_valid_q || d3_valid_q || d4_valid_q || d5_valid_q;

endmodule
