// Replay of the snapshot for one pass. Groups are read at one per cycle,
// wiped off to the bin's Doppler and handed to the accumulators together with
// the shift of the live replica register. The replica position follows
// u_g = floor(g * 5 * LOOP_F_TICK / 2^31) and moves by at most one hypothesis
// per group.
module lnt_acq_replay
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass control
    input  logic                   pass_start,
    input  logic      [ COH_W-1:0] coh,
    input  logic      [FREQ_W-1:0] doppler_step5,
    input  logic      [FREQ_W+2:0] tick_step5,
    input  pass_ctx_t              pass_ctx,
    input  logic                   abort,
    output logic                   busy,
    output logic                   pass_started,
    output logic                   pass_done,

    // Snapshot reads
    output logic                   snap_rd_enable,
    output logic [SNAP_ADDR_W-1:0] snap_rd_addr,
    input  logic [SNAP_WORD_W-1:0] snap_rd_data,

    // Replica register
    output logic load_live,
    output logic shift_live,

    // Accumulators
    output logic                  acc_valid,
    output logic                  acc_first,
    output logic                  acc_last,
    output logic signed [Z_W-1:0] z_pos_re,
    output logic signed [Z_W-1:0] z_pos_im,
    output logic signed [Z_W-1:0] z_neg_re,
    output logic signed [Z_W-1:0] z_neg_im,

    // Dump bank loaded, with the block's grid position
    output logic       bank_load,
    output block_ctx_t bank_ctx
);

  localparam int unsigned TICK_FRAC_W = 31;

  typedef logic signed [Z_W-1:0] z_t;

  // Group sequencing
  logic running_q;
  logic [GROUP_W-1:0] group_q;
  logic [BLOCK_COUNT_W-1:0] block_pos_q;
  logic [BLOCK_W-1:0] block_q;
  logic [COH_W-1:0] coh_q;
  logic [FREQ_W-1:0] doppler_step5_q;
  logic [FREQ_W+2:0] tick_step5_q;
  logic [PHASE_W-1:0] rho_q;
  logic [TICK_FRAC_W-1:0] tick_frac_q;
  logic [FREQ_W+2:0] tick_sum;
  logic block_end;
  logic pass_end;
  logic group_inc;
  pass_ctx_t pass_ctx_q;

  assign block_end = block_pos_q == block_last_count(coh_q);
  assign pass_end  = block_end && (block_q == blocks_last(coh_q));
  assign tick_sum  = tick_step5_q + (FREQ_W + 3)'(tick_frac_q);

  // The first group of a pass is at u = 0. Later groups advance when the
  // fraction passes 2^31.
  assign group_inc = (group_q != '0) && (tick_sum[FREQ_W+2:TICK_FRAC_W] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (pass_start) begin
      running_q <= 1'b1;
    end else if (abort || (running_q && pass_end)) begin
      running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      group_q         <= '0;
      block_pos_q     <= '0;
      block_q         <= '0;
      coh_q           <= coh;
      doppler_step5_q <= doppler_step5;
      tick_step5_q    <= tick_step5;
      rho_q           <= '0;
      tick_frac_q     <= '0;
      pass_ctx_q      <= pass_ctx;
    end else if (running_q) begin
      group_q <= group_q + 1'b1;
      rho_q   <= rho_q + doppler_step5_q;
      if (group_q != '0) begin
        tick_frac_q <= tick_sum[TICK_FRAC_W-1:0];
      end
      if (block_end) begin
        block_pos_q <= '0;
        block_q     <= block_q + 1'b1;
      end else begin
        block_pos_q <= block_pos_q + 1'b1;
      end
    end
  end

  assign snap_rd_enable = running_q;
  assign snap_rd_addr   = group_q[GROUP_W-1:2];

  // Wipe-off stage
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_block_first_q;
  logic s1_inc_q;
  logic s1_last_q;
  logic s1_pass_end_q;
  logic [1:0] s1_byte_q;
  logic [CARRIER_IDX_W-1:0] s1_k_q;
  block_ctx_t s1_ctx_q;
  logic [GROUP_BYTE_W-1:0] group_byte;
  logic signed [Q_W-1:0] q_re;
  logic signed [Q_W-1:0] q_im;
  trig_t cos_value;
  trig_t sin_value;
  z_t z_re;
  z_t z_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= running_q && !abort;
    end
  end

  always_ff @(posedge clk) begin
    s1_first_q <= group_q == '0;
    s1_block_first_q <= block_pos_q == '0;
    s1_inc_q <= group_inc;
    s1_last_q <= block_end;
    s1_pass_end_q <= pass_end;
    s1_byte_q <= group_q[1:0];
    s1_k_q <= rho_q[PHASE_W-1-:CARRIER_IDX_W];
    s1_ctx_q <= '{first: block_q == '0, last: block_q == blocks_last(coh_q), pass: pass_ctx_q};
  end

  assign group_byte = snap_rd_data[{s1_byte_q, 3'b000}+:GROUP_BYTE_W];
  assign q_re = signed'(group_byte[Q_W-1:0]);
  assign q_im = signed'(group_byte[GROUP_BYTE_W-1:Q_W]);
  assign cos_value = wipe_cos(s1_k_q);
  assign sin_value = wipe_sin(s1_k_q);
  assign z_re = z_t'(q_re) * z_t'(cos_value) + z_t'(q_im) * z_t'(sin_value);
  assign z_im = z_t'(q_im) * z_t'(cos_value) - z_t'(q_re) * z_t'(sin_value);

  assign load_live = s1_valid_q && s1_first_q;
  assign shift_live = s1_valid_q && s1_inc_q;
  assign pass_started = load_live;

  // Accumulate stage
  logic s2_pass_end_q;
  block_ctx_t s2_ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= s1_valid_q && !abort;
    end
  end

  always_ff @(posedge clk) begin
    acc_first     <= s1_block_first_q;
    acc_last      <= s1_last_q;
    s2_pass_end_q <= s1_pass_end_q;
    s2_ctx_q      <= s1_ctx_q;
    z_pos_re      <= z_re;
    z_pos_im      <= z_im;
    z_neg_re      <= -z_re;
    z_neg_im      <= -z_im;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_load <= 1'b0;
      pass_done <= 1'b0;
    end else begin
      bank_load <= acc_valid && acc_last;
      pass_done <= acc_valid && acc_last && s2_pass_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid && acc_last) begin
      bank_ctx <= s2_ctx_q;
    end
  end

  assign busy = running_q || s1_valid_q || acc_valid || bank_load;

endmodule
