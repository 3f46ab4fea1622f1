// Peak list and peak test. The list holds up to four separate peaks in the
// order they entered, so the oldest entry is always the lowest. A candidate
// takes three pipelined cycles (distances and compares, neighbourhood, update)
// and candidates come at most every four cycles, so each one sees the list
// its predecessor left. At the end of a search the peak, the second peak and
// the ratio test are found serially in about 25 cycles.
module lnt_acq_peak
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             clear,
    input logic [HYP_W-1:0] hyp_count,

    // Candidates
    input logic       cand_valid,
    input candidate_t cand,

    // Peak test
    input  logic                   finish,
    input  logic     [RATIO_W-1:0] ratio,
    output logic                   test_done,
    output outcome_t               outcome,
    output logic                   busy
);

  localparam int unsigned PEAK_W = $clog2(NUM_PEAKS);
  localparam int unsigned NEAR_HYPS = 3;
  localparam int unsigned PRODUCT_W = VALUE_W + RATIO_W;
  localparam int unsigned SPLIT_W = PRODUCT_W / 2;
  localparam int unsigned ADDEND_HIGH_W = VALUE_W - SPLIT_W + 2;

  logic [NUM_PEAKS-1:0] ent_valid_q;
  candidate_t ent_q[NUM_PEAKS];

  // Stage 1, distances and value compares
  logic c1_valid_q;
  candidate_t c1_q;
  logic [NUM_PEAKS-1:0][HYP_W-1:0] c1_dist_q;
  logic [NUM_PEAKS-1:0] c1_greater_q;
  logic [NUM_PEAKS-1:0][NUM_PEAKS-1:0] c1_less_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= cand_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      c1_q <= cand;
      for (int unsigned e = 0; e < NUM_PEAKS; e++) begin
        c1_dist_q[e] <= (cand.hyp >= ent_q[e].hyp) ? cand.hyp - ent_q[e].hyp :
            ent_q[e].hyp - cand.hyp;
        c1_greater_q[e] <= cand.value > ent_q[e].value;
        for (int unsigned f = 0; f < NUM_PEAKS; f++) begin
          c1_less_q[e][f] <= ent_q[e].value < ent_q[f].value;
        end
      end
    end
  end

  // Stage 2, neighbours and the smallest entry, the oldest of equals
  logic c2_valid_q;
  candidate_t c2_q;
  logic [NUM_PEAKS-1:0] c2_near_q;
  logic [NUM_PEAKS-1:0] c2_greater_q;
  logic [NUM_PEAKS-1:0] c2_smallest_q;
  logic [NUM_PEAKS-1:0] smallest;

  always_comb begin
    for (int unsigned e = 0; e < NUM_PEAKS; e++) begin
      smallest[e] = ent_valid_q[e];
      for (int unsigned f = 0; f < NUM_PEAKS; f++) begin
        if ((f < e) && ent_valid_q[f] && !c1_less_q[e][f]) begin
          smallest[e] = 1'b0;
        end
        if ((f > e) && ent_valid_q[f] && c1_less_q[f][e]) begin
          smallest[e] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid_q) begin
      c2_q <= c1_q;
      c2_greater_q <= c1_greater_q;
      c2_smallest_q <= smallest;
      for (int unsigned e = 0; e < NUM_PEAKS; e++) begin
        c2_near_q[e] <= ent_valid_q[e] && ((c1_dist_q[e] <= HYP_W'(NEAR_HYPS)) ||
            (c1_dist_q[e] >= hyp_count - HYP_W'(NEAR_HYPS)));
      end
    end
  end

  // Stage 3, decision and update
  logic [NUM_PEAKS-1:0] remove;
  logic insert;
  logic [NUM_PEAKS-1:0] keep;
  logic [NUM_PEAKS-1:0] new_valid;
  candidate_t new_ent[NUM_PEAKS];

  always_comb begin
    remove = '0;
    insert = 1'b0;
    if (c2_near_q != '0) begin
      if ((c2_near_q & ~c2_greater_q) == '0) begin
        remove = c2_near_q;
        insert = 1'b1;
      end
    end else if (!ent_valid_q[NUM_PEAKS-1]) begin
      insert = 1'b1;
    end else if ((c2_smallest_q & c2_greater_q) != '0) begin
      remove = c2_smallest_q;
      insert = 1'b1;
    end
    if (!c2_valid_q) begin
      remove = '0;
      insert = 1'b0;
    end
  end

  assign keep = ent_valid_q & ~remove;

  // Survivors move down in order and the new entry goes last
  always_comb begin
    int unsigned position;
    position  = 0;
    new_valid = '0;
    for (int unsigned e = 0; e < NUM_PEAKS; e++) begin
      new_ent[e] = ent_q[e];
    end
    for (int unsigned e = 0; e < NUM_PEAKS; e++) begin
      if (keep[e]) begin
        new_ent[position[PEAK_W-1:0]] = ent_q[e];
        new_valid[position[PEAK_W-1:0]] = 1'b1;
        position = position + 1;
      end
    end
    if (insert) begin
      new_ent[position[PEAK_W-1:0]]   = c2_q;
      new_valid[position[PEAK_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_q <= '0;
    end else if (clear) begin
      ent_valid_q <= '0;
    end else if (c2_valid_q) begin
      ent_valid_q <= new_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c2_valid_q) begin
      for (int unsigned e = 0; e < NUM_PEAKS; e++) begin
        ent_q[e] <= new_ent[e];
      end
    end
  end

  // Peak test
  typedef enum logic [2:0] {
    TEST_IDLE   = 3'd0,
    TEST_PEAK   = 3'd1,
    TEST_SECOND = 3'd2,
    TEST_SCALE  = 3'd3,
    TEST_RESULT = 3'd4
  } test_state_e;

  test_state_e test_state_q;
  logic [PEAK_W-1:0] scan_q;
  logic [$clog2(RATIO_W)-1:0] bit_q;
  logic found_q;
  logic [PEAK_W-1:0] peak_index_q;
  logic [VALUE_W-1:0] peak_q;
  logic [VALUE_W-1:0] second_q;
  logic [SPLIT_W-1:0] product_low_q;
  logic [SPLIT_W-1:0] product_high_q;
  logic product_carry_q;
  logic [VALUE_W-1:0] addend;
  logic [SPLIT_W:0] low_sum;
  logic [ADDEND_HIGH_W-1:0] high_addend;
  logic [PRODUCT_W-1:0] product;
  logic scan_last;
  logic bit_last;

  assign scan_last = scan_q == PEAK_W'(NUM_PEAKS - 1);
  assign bit_last  = bit_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_state_q <= TEST_IDLE;
      scan_q       <= '0;
      bit_q        <= '0;
      found_q      <= 1'b0;
    end else begin
      case (test_state_q)
        TEST_IDLE: begin
          if (finish) begin
            test_state_q <= TEST_PEAK;
            scan_q       <= '0;
            found_q      <= 1'b0;
          end
        end
        TEST_PEAK: begin
          if (ent_valid_q[scan_q] && (!found_q || (ent_q[scan_q].value > peak_q))) begin
            found_q <= 1'b1;
          end
          scan_q <= scan_q + 1'b1;
          if (scan_last) begin
            test_state_q <= TEST_SECOND;
          end
        end
        TEST_SECOND: begin
          scan_q <= scan_q + 1'b1;
          if (scan_last) begin
            test_state_q <= TEST_SCALE;
            bit_q <= '1;
          end
        end
        TEST_SCALE: begin
          bit_q <= bit_q - 1'b1;
          if (bit_last) begin
            test_state_q <= TEST_RESULT;
          end
        end
        default: begin
          test_state_q <= TEST_IDLE;
        end
      endcase
    end
  end

  // Product of the second peak and RATIO, most significant bit first. The
  // accumulator is split in two halves, and the carry out of the lower half
  // is added into the upper half one step later, one place higher, so no
  // carry runs the full width in a step. The last carry is folded in at the
  // compare.
  assign addend = ratio[bit_q] ? second_q : '0;
  assign low_sum = {1'b0, product_low_q[SPLIT_W-2:0], 1'b0} + (SPLIT_W + 1)'(addend[SPLIT_W-1:0]);
  assign high_addend = ADDEND_HIGH_W'(addend[VALUE_W-1:SPLIT_W]) +
      ADDEND_HIGH_W'({product_carry_q, 1'b0});
  assign product = {product_high_q + SPLIT_W'(product_carry_q), product_low_q};

  // Largest entry, the oldest on a tie, then the largest other entry
  always_ff @(posedge clk) begin
    case (test_state_q)
      TEST_IDLE: begin
        peak_q          <= '0;
        second_q        <= '0;
        peak_index_q    <= '0;
        product_low_q   <= '0;
        product_high_q  <= '0;
        product_carry_q <= 1'b0;
      end
      TEST_PEAK: begin
        if (ent_valid_q[scan_q] && (!found_q || (ent_q[scan_q].value > peak_q))) begin
          peak_q       <= ent_q[scan_q].value;
          peak_index_q <= scan_q;
        end
      end
      TEST_SECOND: begin
        if (ent_valid_q[scan_q] && (scan_q != peak_index_q) &&
            (ent_q[scan_q].value > second_q)) begin
          second_q <= ent_q[scan_q].value;
        end
      end
      TEST_SCALE: begin
        product_low_q <= low_sum[SPLIT_W-1:0];
        product_carry_q <= low_sum[SPLIT_W];
        product_high_q <= {product_high_q[SPLIT_W-2:0], product_low_q[SPLIT_W-1]} +
            SPLIT_W'(high_addend);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_done <= 1'b0;
    end else begin
      test_done <= test_state_q == TEST_RESULT;
    end
  end

  always_ff @(posedge clk) begin
    if (test_state_q == TEST_RESULT) begin
      outcome <= '{
          detected: (peak_q != '0) && ((PRODUCT_W'(peak_q) << TEST_SHIFT) >= product),
          peak: peak_q,
          second: second_q,
          code_phase: found_q ? ent_q[peak_index_q].hyp : '0,
          bin: found_q ? ent_q[peak_index_q].bin : '0,
          doppler: found_q ? ent_q[peak_index_q].doppler : '0
      };
    end
  end

  assign busy = c1_valid_q || c2_valid_q || (test_state_q != TEST_IDLE) || test_done;

endmodule
