// Core-side sample conditioning: format conversion, DC removal and pulse
// blanking, then the sample index and a two-entry output queue. The DC
// accumulators and the blanking hold counter close a three-cycle loop, so a
// sample is issued at most every third cycle, well above the one-in-ten rate
// of the sample clock. Issue also waits for room in the queue, so the pipeline
// itself never stalls.
module lnt_smp_cond
  import lnt_pkg::*;
#(
    parameter int unsigned BITS_W  = 4,
    parameter int unsigned SHIFT_W = 5,
    parameter int unsigned HOLD_W  = 16
) (
    input logic clk,
    input logic rst_n,

    // FIFO read side, data one cycle after the pop
    input  logic                rd_valid,
    output logic                rd_pop,
    input  logic                rd_ovf,
    input  logic                rd_epoch,
    input  logic [SAMPLE_W-1:0] rd_i,
    input  logic [SAMPLE_W-1:0] rd_q,
    input  logic                link_lost,

    // Settings
    input logic [  BITS_W-1:0] cfg_bits,
    input logic                cfg_sign_mag,
    input logic                cfg_dc_en,
    input logic [ SHIFT_W-1:0] cfg_dc_shift,
    input logic                cfg_blank_en,
    input logic [SAMPLE_W-1:0] cfg_thresh,
    input logic [  HOLD_W-1:0] cfg_hold,

    // Histogram tap
    output logic                       hist_valid,
    output logic signed [SAMPLE_W-1:0] hist_i,
    output logic signed [SAMPLE_W-1:0] hist_q,

    // Status and events
    output logic [REG_DATA_W-1:0] dc_estimate,
    output logic                  overflow_event,
    output logic                  blanked_event,
    output logic [   INDEX_W-1:0] delivered,

    // Sample stream
    output logic    out_valid,
    input  logic    out_ready,
    output sample_t out_sample
);

  localparam int unsigned DC_ACC_W = 32;
  localparam int unsigned EST_W = REG_DATA_W / 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // The estimate is limited to LIMIT_W bits before it is subtracted. Any
  // estimate outside that range clamps the output the same way, so the short
  // subtraction gives the exact result.
  localparam int unsigned LIMIT_W = 10;
  localparam int unsigned DIFF_W = LIMIT_W + 1;
  localparam int unsigned UPPER_W = DC_ACC_W - SAMPLE_W;

  typedef logic signed [SAMPLE_W-1:0] value_t;
  typedef logic signed [DC_ACC_W-1:0] acc_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [UPPER_W-1:0] upper_t;

  localparam limit_t LIMIT_MAX = limit_t'(2 ** (LIMIT_W - 1) - 1);
  localparam limit_t LIMIT_MIN = limit_t'(-(2 ** (LIMIT_W - 1)));
  localparam value_t SAMPLE_MAX = value_t'(2 ** (SAMPLE_W - 1) - 1);
  localparam value_t SAMPLE_MIN = value_t'(-(2 ** (SAMPLE_W - 1)));

  // Settings of the blanking stage, carried down the pipeline
  typedef struct packed {
    logic                dc_en;
    logic                blank_en;
    logic [SAMPLE_W-1:0] thresh;
    logic [HOLD_W-1:0]   hold;
  } late_settings_t;

  typedef struct packed {
    logic [BITS_W-1:0]  bits;
    logic               sign_mag;
    logic [SHIFT_W-1:0] dc_shift;
    late_settings_t     late;
  } settings_t;

  // Two's complement or sign-magnitude input, scaled to full 8-bit range
  function automatic value_t convert(logic [SAMPLE_W-1:0] raw, logic [BITS_W-1:0] bits,
                                     logic sign_mag);
    logic [  BITS_W-1:0] shift;
    logic [SAMPLE_W-1:0] aligned;
    logic [SAMPLE_W-1:0] half_step;
    logic [SAMPLE_W-1:0] magnitude;
    shift = BITS_W'(SAMPLE_W) - bits;
    aligned = raw << shift;
    half_step = (shift != 0) ? SAMPLE_W'(1) << (shift - 1'b1) : '0;
    magnitude = {1'b0, aligned[SAMPLE_W-2:0]} | half_step;
    if (!sign_mag) begin
      return $signed(aligned);
    end
    return $signed(aligned[SAMPLE_W-1] ? -magnitude : magnitude);
  endfunction

  // Adding half an LSB before the shift would put a 32-bit carry chain ahead
  // of the shifter. We shift first and add the bit just below the new LSB,
  // which rounds the same way for every shift from 1 on (DC_SHIFT is 4 to 20).
  function automatic acc_t round_shift(acc_t acc, logic [SHIFT_W-1:0] shift);
    acc_t below;
    below = acc_t'(acc[shift-1'b1]);
    return (acc >>> shift) + below;
  endfunction

  // The rounded estimate limited to LIMIT_W bits. The rounding bit is added
  // after the range test, so only a LIMIT_W-bit carry follows the shifter. A
  // shifted value of LIMIT_MAX stays there when rounded up, and one below
  // LIMIT_MIN reaches LIMIT_MIN at most.
  function automatic limit_t round_limit(acc_t acc, logic [SHIFT_W-1:0] shift);
    acc_t shifted;
    shifted = acc >>> shift;
    if (shifted >= acc_t'(LIMIT_MAX)) begin
      return LIMIT_MAX;
    end
    if (shifted < acc_t'(LIMIT_MIN)) begin
      return LIMIT_MIN;
    end
    return shifted[LIMIT_W-1:0] + limit_t'(acc[shift-1'b1]);
  endfunction

  function automatic value_t clamp(diff_t value);
    if (value > diff_t'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end
    if (value < diff_t'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic logic [SAMPLE_W-1:0] magnitude_of(value_t value);
    return $unsigned(value[SAMPLE_W-1] ? -value : value);
  endfunction

  // Only the low SAMPLE_W bits of the sum wait for a carry chain from the
  // sample. Its carry and sign then pick the upper bits as they are, one up or
  // one down. Both steps are registered in stage 1, which is exact because the
  // accumulator holds still until the sample reaches stage 3.
  function automatic acc_t add_sample(acc_t acc, value_t value, upper_t up, upper_t down);
    logic [SAMPLE_W:0] low;
    logic carry;
    logic negative;
    upper_t upper;
    low = {1'b0, acc[SAMPLE_W-1:0]} + {1'b0, value};
    carry = low[SAMPLE_W];
    negative = $unsigned(value[SAMPLE_W-1]);
    upper = (carry == negative) ? $unsigned(acc[DC_ACC_W-1:SAMPLE_W]) : (carry ? up : down);
    return $signed({upper, low[SAMPLE_W-1:0]});
  endfunction

  // Loop state
  acc_t acc_i_q;
  acc_t acc_q_q;
  logic [HOLD_W-1:0] hold_q;

  // Stage 1, the FIFO read
  logic s1_valid;
  logic s1_gap;
  settings_t s1_set;
  value_t s1_v_i;
  value_t s1_v_q;
  acc_t s1_shifted_i;
  acc_t s1_shifted_q;
  logic s1_round_i;
  logic s1_round_q;
  upper_t s1_upper_i;
  upper_t s1_upper_q;

  // Stage 2, subtraction
  logic s2_valid;
  logic s2_epoch;
  logic s2_gap;
  late_settings_t s2_set;
  value_t s2_v_i;
  value_t s2_v_q;
  acc_t s2_shifted_i;
  acc_t s2_shifted_q;
  logic s2_round_i;
  logic s2_round_q;
  upper_t s2_upper_up_i;
  upper_t s2_upper_up_q;
  upper_t s2_upper_down_i;
  upper_t s2_upper_down_q;
  acc_t s2_est_i;
  acc_t s2_est_q;
  limit_t s2_limit_i;
  limit_t s2_limit_q;
  value_t s2_y_i;
  value_t s2_y_q;

  // Stage 3, blanking and accumulator update
  logic s3_valid;
  logic s3_epoch;
  logic s3_gap;
  late_settings_t s3_set;
  value_t s3_y_i;
  value_t s3_y_q;
  logic [SAMPLE_W-1:0] s3_abs_i;
  logic [SAMPLE_W-1:0] s3_abs_q;
  acc_t s3_sum_i;
  acc_t s3_sum_q;
  acc_t s3_est_i;
  acc_t s3_est_q;
  logic [SAMPLE_W-1:0] s3_magnitude;
  logic s3_over;
  logic s3_held;
  logic s3_blanked;

  logic [EST_W-1:0] host_est_i;
  logic [EST_W-1:0] host_est_q;

  // Output queue
  sample_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_q;
  logic [QUEUE_PTR_W-1:0] queue_rd_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  sample_t queue_entry;
  logic [INDEX_W-1:0] index_q;
  logic gap_pending_q;

  // Issue
  // The previous sample must have reached stage 3, where the loop state is
  // written, and every sample in flight needs a queue entry.
  assign rd_pop = rd_valid && !s1_valid && !s2_valid &&
      ((QUEUE_COUNT_W'(s3_valid) + queue_count_q) < QUEUE_COUNT_W'(QUEUE_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_pending_q <= 1'b0;
    end else begin
      gap_pending_q <= link_lost || (gap_pending_q && !rd_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_gap   <= 1'b0;
    end else begin
      s1_valid <= rd_pop;
      s1_gap   <= rd_pop && gap_pending_q;
    end
  end

  // Settings are taken once per sample, at issue
  always_ff @(posedge clk) begin
    if (rd_pop) begin
      s1_set <= '{
          bits: cfg_bits,
          sign_mag: cfg_sign_mag,
          dc_shift: cfg_dc_shift,
          late: '{dc_en: cfg_dc_en, blank_en: cfg_blank_en, thresh: cfg_thresh, hold: cfg_hold}
      };
    end
  end

  // Conversion and DC estimate
  assign s1_v_i = convert(rd_i, s1_set.bits, s1_set.sign_mag);
  assign s1_v_q = convert(rd_q, s1_set.bits, s1_set.sign_mag);
  // The rounding bit of the estimate is added in stage 2, where its carry
  // chain has a cycle of its own
  assign s1_shifted_i = s1_set.late.dc_en ? acc_i_q >>> s1_set.dc_shift : acc_t'(0);
  assign s1_shifted_q = s1_set.late.dc_en ? acc_q_q >>> s1_set.dc_shift : acc_t'(0);
  assign s1_round_i = s1_set.late.dc_en && acc_i_q[s1_set.dc_shift-1'b1];
  assign s1_round_q = s1_set.late.dc_en && acc_q_q[s1_set.dc_shift-1'b1];
  assign s1_upper_i = $unsigned(acc_i_q[DC_ACC_W-1:SAMPLE_W]);
  assign s1_upper_q = $unsigned(acc_q_q[DC_ACC_W-1:SAMPLE_W]);

  assign overflow_event = s1_valid && rd_ovf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_epoch <= rd_epoch;
      s2_gap <= s1_gap || rd_ovf;
      s2_set <= s1_set.late;
      s2_v_i <= s1_v_i;
      s2_v_q <= s1_v_q;
      s2_shifted_i <= s1_shifted_i;
      s2_shifted_q <= s1_shifted_q;
      s2_round_i <= s1_round_i;
      s2_round_q <= s1_round_q;
      s2_upper_up_i <= s1_upper_i + 1'b1;
      s2_upper_up_q <= s1_upper_q + 1'b1;
      s2_upper_down_i <= s1_upper_i - 1'b1;
      s2_upper_down_q <= s1_upper_q - 1'b1;
      s2_limit_i <= s1_set.late.dc_en ? round_limit(acc_i_q, s1_set.dc_shift) : limit_t'(0);
      s2_limit_q <= s1_set.late.dc_en ? round_limit(acc_q_q, s1_set.dc_shift) : limit_t'(0);
    end
  end

  // Histogram sees the converted value, before DC removal
  assign hist_valid = s2_valid;
  assign hist_i = s2_v_i;
  assign hist_q = s2_v_q;

  assign s2_est_i = s2_shifted_i + acc_t'(s2_round_i);
  assign s2_est_q = s2_shifted_q + acc_t'(s2_round_q);

  // DC removal
  assign s2_y_i = clamp(diff_t'(s2_v_i) - diff_t'(s2_limit_i));
  assign s2_y_q = clamp(diff_t'(s2_v_q) - diff_t'(s2_limit_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_epoch <= s2_epoch;
      s3_gap   <= s2_gap;
      s3_set   <= s2_set;
      s3_y_i   <= s2_y_i;
      s3_y_q   <= s2_y_q;
      s3_abs_i <= magnitude_of(s2_y_i);
      s3_abs_q <= magnitude_of(s2_y_q);
      s3_sum_i <= add_sample(acc_i_q, s2_v_i, s2_upper_up_i, s2_upper_down_i);
      s3_sum_q <= add_sample(acc_q_q, s2_v_q, s2_upper_up_q, s2_upper_down_q);
      s3_est_i <= s2_est_i;
      s3_est_q <= s2_est_q;
    end
  end

  // Blanking
  assign s3_magnitude = (s3_abs_i > s3_abs_q) ? s3_abs_i : s3_abs_q;
  assign s3_over = s3_magnitude > s3_set.thresh;
  assign s3_held = hold_q != '0;
  assign s3_blanked = s3_set.blank_en && (s3_over || s3_held);
  assign blanked_event = s3_valid && s3_blanked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q  <= '0;
      acc_i_q <= '0;
      acc_q_q <= '0;
    end else if (s3_valid) begin
      if (!s3_set.blank_en) begin
        hold_q <= '0;
      end else if (s3_over) begin
        hold_q <= s3_set.hold;
      end else if (s3_held) begin
        hold_q <= hold_q - 1'b1;
      end

      if (!s3_set.dc_en) begin
        acc_i_q <= '0;
        acc_q_q <= '0;
      end else if (!s3_blanked) begin
        acc_i_q <= s3_sum_i - s3_est_i;
        acc_q_q <= s3_sum_q - s3_est_q;
      end
    end
  end

  // Estimate for the host, from the present accumulators and settings, which
  // is what the next sample will use
  assign host_est_i = cfg_dc_en ? $unsigned(EST_W'(round_shift(acc_i_q, cfg_dc_shift))) : '0;
  assign host_est_q = cfg_dc_en ? $unsigned(EST_W'(round_shift(acc_q_q, cfg_dc_shift))) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_estimate <= '0;
    end else begin
      dc_estimate <= {host_est_q, host_est_i};
    end
  end

  // Output queue
  // The index is a plain 48-bit increment. Its carry chain is an AND prefix
  // tree, much shorter than a 32-bit add, so it stays in one cycle.
  assign queue_push = s3_valid;
  assign queue_pop = out_valid && out_ready;
  assign queue_entry = '{
          i: s3_blanked ? value_t'(0) : s3_y_i,
          q: s3_blanked ? value_t'(0) : s3_y_q,
          index: index_q,
          epoch: s3_epoch,
          blank: s3_blanked,
          gap: s3_gap
      };

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_wr_q] <= queue_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
      index_q <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
        index_q <= index_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  assign out_valid  = queue_count_q != '0;
  assign out_sample = queue_q[queue_rd_q];
  assign delivered  = out_valid ? out_sample.index : index_q;

endmodule
