// Capture front end. Each delivered sample is mixed to the request's center,
// five samples are summed into a group, and the group is requantized to 4-bit
// I and Q and packed four to a snapshot word. A sample with the gap flag throws
// the capture away, and it starts again with the next delivered sample.
module lnt_acq_front
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Delivered samples
    input logic                       in_valid,
    input logic signed [SAMPLE_W-1:0] in_i,
    input logic signed [SAMPLE_W-1:0] in_q,
    input logic        [ INDEX_W-1:0] in_index,
    input logic                       in_gap,

    // Control
    input  logic               start,
    input  logic               abort,
    input  logic [ FREQ_W-1:0] center,
    output logic               busy,
    output logic               done,
    output logic [INDEX_W-1:0] first_index,

    // Snapshot writes
    output logic                   wr_valid,
    output logic [SNAP_ADDR_W-1:0] wr_addr,
    output logic [SNAP_WORD_W-1:0] wr_data
);

  typedef logic signed [MIXED_W-1:0] mixed_t;
  typedef logic signed [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic signed [Q_W-1:0] quant_t;

  logic capturing_q;
  logic [SAMPLE_COUNT_W-1:0] count_q;
  logic [PHASE_W-1:0] phase_q;
  logic take;
  logic take_last;

  // Mixer stage
  logic mix_valid_q;
  logic mix_first_q;
  logic mix_last_q;
  logic signed [SAMPLE_W-1:0] mix_i_q;
  logic signed [SAMPLE_W-1:0] mix_q_q;
  logic [CARRIER_IDX_W-1:0] mix_k_q;
  trig_t mix_cos;
  trig_t mix_sin;

  // Group sum stage
  logic sum_valid_q;
  logic sum_first_q;
  logic sum_last_q;
  mixed_t sum_in_i_q;
  mixed_t sum_in_q_q;
  logic [2:0] sum_phase_q;
  group_sum_t sum_i_q;
  group_sum_t sum_q_q;
  logic sum_close;

  // Requantize stage
  logic group_starts_q;
  logic group_valid_q;
  logic group_first_q;
  logic group_last_q;
  group_sum_t group_i_q;
  group_sum_t group_q_q;
  quant_t quant_i;
  quant_t quant_q;
  logic [GROUP_W-1:0] group_count_q;
  logic [SNAP_WORD_W-GROUP_BYTE_W-1:0] pack_q;
  logic last_written_q;

  // Sample acceptance
  assign take = capturing_q && !abort && in_valid && !in_gap;
  assign take_last = take && (count_q == SAMPLE_COUNT_W'(CAPTURE_SAMPLES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capturing_q <= 1'b0;
      count_q     <= '0;
      phase_q     <= '0;
      first_index <= '0;
    end else if (start) begin
      capturing_q <= 1'b1;
      count_q     <= '0;
      phase_q     <= '0;
    end else if (abort || take_last) begin
      capturing_q <= 1'b0;
    end else if (capturing_q && in_valid && in_gap) begin
      count_q <= '0;
      phase_q <= '0;
    end else if (take) begin
      if (count_q == '0) begin
        first_index <= in_index;
      end
      count_q <= count_q + 1'b1;
      phase_q <= phase_q + center;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mix_valid_q <= 1'b0;
    end else begin
      mix_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    mix_first_q <= count_q == '0;
    mix_last_q  <= take_last;
    mix_i_q     <= in_i;
    mix_q_q     <= in_q;
    mix_k_q     <= phase_q[PHASE_W-1-:CARRIER_IDX_W];
  end

  // Mixer
  assign mix_cos = wipe_cos(mix_k_q);
  assign mix_sin = wipe_sin(mix_k_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= mix_valid_q && !abort;
    end
  end

  always_ff @(posedge clk) begin
    sum_first_q <= mix_first_q;
    sum_last_q  <= mix_last_q;
    sum_in_i_q  <= mixed_t'(mix_i_q) * mixed_t'(mix_cos) + mixed_t'(mix_q_q) * mixed_t'(mix_sin);
    sum_in_q_q  <= mixed_t'(mix_q_q) * mixed_t'(mix_cos) - mixed_t'(mix_i_q) * mixed_t'(mix_sin);
  end

  // Five-sample sum
  assign sum_close = sum_valid_q && !sum_first_q && (sum_phase_q == 3'd4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_phase_q <= '0;
    end else if (sum_valid_q) begin
      if (sum_first_q) begin
        sum_phase_q <= 3'd1;
      end else if (sum_phase_q == 3'd4) begin
        sum_phase_q <= '0;
      end else begin
        sum_phase_q <= sum_phase_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      if (sum_first_q || (sum_phase_q == '0)) begin
        sum_i_q <= GROUP_SUM_W'(sum_in_i_q);
        sum_q_q <= GROUP_SUM_W'(sum_in_q_q);
      end else begin
        sum_i_q <= sum_i_q + GROUP_SUM_W'(sum_in_i_q);
        sum_q_q <= sum_q_q + GROUP_SUM_W'(sum_in_q_q);
      end
    end
  end

  // The group closes on its fifth sample, so the sum of four is added here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= sum_close && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_starts_q <= 1'b0;
    end else if (sum_valid_q && sum_first_q) begin
      group_starts_q <= 1'b1;
    end else if (sum_close) begin
      group_starts_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_close) begin
      group_first_q <= group_starts_q;
      group_last_q  <= sum_last_q;
      group_i_q     <= sum_i_q + GROUP_SUM_W'(sum_in_i_q);
      group_q_q     <= sum_q_q + GROUP_SUM_W'(sum_in_q_q);
    end
  end

  // Requantize
  function automatic quant_t requantize(group_sum_t sum);
    group_sum_t rounded;
    rounded = (sum + group_sum_t'(REQUANT_ROUND)) >>> REQUANT_SHIFT;
    if (rounded < group_sum_t'(Q_MIN)) begin
      return quant_t'(Q_MIN);
    end else if (rounded > group_sum_t'(Q_MAX)) begin
      return quant_t'(Q_MAX);
    end
    return quant_t'(rounded);
  endfunction

  assign quant_i = requantize(group_i_q);
  assign quant_q = requantize(group_q_q);

  // Packing, group g in byte g mod 4 with I in the low nibble
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_q <= '0;
    end else if (group_valid_q) begin
      group_count_q <= group_first_q ? GROUP_W'(1) : group_count_q + 1'b1;
    end
  end

  logic [GROUP_W-1:0] group_index;
  assign group_index = group_first_q ? '0 : group_count_q;

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      pack_q <= {quant_q, quant_i, pack_q[SNAP_WORD_W-GROUP_BYTE_W-1:GROUP_BYTE_W]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid       <= 1'b0;
      last_written_q <= 1'b0;
    end else begin
      wr_valid       <= group_valid_q && (group_index[1:0] == 2'd3);
      last_written_q <= group_valid_q && group_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      wr_addr <= group_index[GROUP_W-1:2];
      wr_data <= {quant_q, quant_i, pack_q};
    end
  end

  assign done = last_written_q;
  assign busy = capturing_q || mix_valid_q || sum_valid_q || group_valid_q || wr_valid ||
      last_written_q;

endmodule
